#!/usr/bin/env python3
"""Check the reference model's INT8 vectors against onnxruntime MatMulInteger and ConvInteger."""

import sys

import numpy as np
import onnx
import onnxruntime
from onnx import TensorProto, helper


def matmul_session():
    graph = helper.make_graph(
        [helper.make_node("MatMulInteger", ["A", "B"], ["Y"])],
        "gemm",
        [
            helper.make_tensor_value_info("A", TensorProto.INT8, ["M", "K"]),
            helper.make_tensor_value_info("B", TensorProto.INT8, ["K", "N"]),
        ],
        [helper.make_tensor_value_info("Y", TensorProto.INT32, ["M", "N"])],
    )
    model = helper.make_model(graph, opset_imports=[helper.make_opsetid("", 13)])
    model.ir_version = 8
    onnx.checker.check_model(model)
    return onnxruntime.InferenceSession(model.SerializeToString(), providers=["CPUExecutionProvider"])


def conv_session(geometry):
    strides, dilations, pads = geometry
    graph = helper.make_graph(
        [helper.make_node("ConvInteger", ["X", "W"], ["Y"], strides=list(strides),
                          dilations=list(dilations), pads=list(pads))],
        "conv",
        [
            helper.make_tensor_value_info("X", TensorProto.INT8, ["N", "C", "H", "W"]),
            helper.make_tensor_value_info("W", TensorProto.INT8, ["F", "C", "R", "S"]),
        ],
        [helper.make_tensor_value_info("Y", TensorProto.INT32, ["N", "F", "P", "Q"])],
    )
    model = helper.make_model(graph, opset_imports=[helper.make_opsetid("", 13)])
    model.ir_version = 8
    onnx.checker.check_model(model)
    return onnxruntime.InferenceSession(model.SerializeToString(), providers=["CPUExecutionProvider"])


def convolve(x, w, conv):
    """ConvInteger over NHWC x and (C_out, R, S, C_in) w, cut to OH x OW.

    The descriptor's OH and OW need not match the size ONNX derives, so the
    bottom and right padding are chosen to cover them and the rest is cut.
    """
    batch, ih, iw, c_in, c_out, r, s, sy, sx, dy, dx, pt, pl, oh, ow = conv
    pb = max(0, (oh - 1) * sy + dy * (r - 1) + 1 - ih - pt)
    pr = max(0, (ow - 1) * sx + dx * (s - 1) + 1 - iw - pl)
    session = conv_session(((sy, sx), (dy, dx), (pt, pl, pb, pr)))
    y = session.run(None, {
        "X": np.ascontiguousarray(x.transpose(0, 3, 1, 2)).astype(np.int8),
        "W": np.ascontiguousarray(w.transpose(0, 3, 1, 2)).astype(np.int8),
    })[0]
    if y.shape[2] < oh or y.shape[3] < ow:
        raise ValueError(f"ConvInteger gave {y.shape[2]}x{y.shape[3]} outputs, job needs {oh}x{ow}")
    return y[:, :, :oh, :ow].transpose(0, 2, 3, 1).reshape(batch * oh * ow, c_out).astype(np.int64)


def wrap32(value):
    value &= 0xFFFFFFFF
    return value - (1 << 32) if value & 0x80000000 else value


def requantize(acc, mult, shift, act, clamp_lo, clamp_hi):
    # Integer arithmetic throughout, rounding half to even
    product = acc * mult
    if shift == 0:
        y = product
    else:
        quotient, remainder = divmod(product, 1 << shift)
        half = 1 << (shift - 1)
        if remainder > half or (remainder == half and quotient & 1):
            quotient += 1
        y = quotient
    if act == 1:
        y = max(y, 0)
    elif act == 2:
        y = min(max(y, clamp_lo), clamp_hi)
    return min(max(y, -128), 127)


JOB_NAMES = {0: "GEMM", 1: "CONV", 2: "ATTN_QK", 3: "ATTN_PV"}


def read_jobs(path):
    """Yield (kind, header, reference inputs, params, results) per job record."""
    with open(path) as handle:
        lines = handle.read().split("\n")
    position = 0

    def rows(count, width):
        nonlocal position
        block = []
        for i in range(count):
            values = [int(x) for x in lines[position + i].split()]
            if len(values) != width:
                raise ValueError(f"{path}:{position + i + 1}: {len(values)} values, expected {width}")
            block.append(values)
        position += count
        return np.array(block, dtype=np.int64).reshape(count, width)

    while position < len(lines):
        header = lines[position].split()
        position += 1
        if not header:
            continue
        if header[0] == "job" and len(header) in (9, 12):
            fields = [int(x) for x in header[1:]] + [0, 0, 0]
            m, n, k, fmt_d, init, act, clamp_lo, clamp_hi, opcode, b_kn, entry = fields[:11]
            a = rows(m, k)
            b = rows(k, n)
            post = (m, n, fmt_d, init, act, clamp_lo, clamp_hi)
            name = f"{JOB_NAMES.get(opcode, opcode)}{' b_kn' if b_kn else ''}"
            if opcode in (2, 3):
                name += f" entry {entry}"
            yield "gemm", f"{name} {m}x{n}x{k}", (a, b), post, rows(n, 3), rows(m, 2 * n).reshape(m, n, 2)
        elif header[0] == "conv" and len(header) == 21:
            conv = [int(x) for x in header[1:16]]
            fmt_d, init, act, clamp_lo, clamp_hi = (int(x) for x in header[16:21])
            batch, ih, iw, c_in, c_out, r, s, sy, sx, dy, dx, pt, pl, oh, ow = conv
            x = rows(batch * ih * iw, c_in).reshape(batch, ih, iw, c_in)
            w = rows(c_out, r * s * c_in).reshape(c_out, r, s, c_in)
            m = batch * oh * ow
            post = (m, c_out, fmt_d, init, act, clamp_lo, clamp_hi)
            name = (f"CONV {batch}x{ih}x{iw}x{c_in} -> {oh}x{ow}x{c_out} kernel {r}x{s} "
                    f"stride {sy},{sx} dilation {dy},{dx} pad {pt},{pl}")
            yield "conv", name, (x, w, conv), post, rows(c_out, 3), rows(m, 2 * c_out).reshape(m, c_out, 2)
        else:
            raise ValueError(f"{path}:{position}: unparsed line {lines[position - 1]!r}")


def check_post(name, post, reference, params, results):
    """INT32 wrap or INT8 requantization in plain Python integers."""
    m, n, fmt_d, init, act, clamp_lo, clamp_hi = post
    for row in range(m):
        for col in range(n):
            bias, mult, shift = (int(x) for x in params[col])
            value = wrap32(int(reference[row, col]) + bias)
            expected = value if fmt_d == 0 else requantize(value, mult, shift, act, clamp_lo, clamp_hi)
            if expected != int(results[row, col, 1]):
                print(f"{name}: output [{row}][{col}] expected {expected} model {results[row, col, 1]}")
                return False
    return True


def self_test():
    """ConvInteger's wiring (layouts, padding, cut) against hand-worked sums."""
    x = np.arange(1, 10).reshape(1, 3, 3, 1)
    w = np.ones((1, 2, 2, 1), dtype=np.int64)
    plain = convolve(x, w, (1, 3, 3, 1, 1, 2, 2, 1, 1, 1, 1, 0, 0, 2, 2))
    assert plain[:, 0].tolist() == [12, 16, 24, 28]
    # One padded row and column on top and left, and a third output column
    # that only exists through the padding on the right
    padded = convolve(x, w, (1, 3, 3, 1, 1, 2, 2, 1, 1, 1, 1, 1, 1, 2, 4))
    assert padded[:, 0].tolist() == [1, 3, 5, 3, 5, 12, 16, 9]
    # Stride 2 down, dilation 2 across, two channels
    x2 = np.stack([x[..., 0], -x[..., 0]], axis=-1)
    w2 = np.array([1, 0, 0, 1]).reshape(1, 1, 2, 2)
    strided = convolve(x2, w2, (1, 3, 3, 2, 1, 1, 2, 2, 1, 1, 2, 0, 0, 2, 1))
    assert strided[:, 0].tolist() == [1 - 3, 7 - 9]


def main():
    if len(sys.argv) != 2:
        print("usage: xcheck_int8.py VECTORS")
        return 2
    self_test()
    session = matmul_session()
    counts = {"gemm": 0, "conv": 0}
    failures = 0
    for kind, name, inputs, post, params, results in read_jobs(sys.argv[1]):
        counts[kind] += 1
        operands = inputs[:2]
        if any(v.size and (v.min() < -128 or v.max() > 127) for v in operands):
            print(f"{name}: operand out of INT8 range")
            failures += 1
            continue
        if kind == "conv":
            reference = convolve(*inputs)
        else:
            a, b = inputs
            reference = session.run(None, {"A": a.astype(np.int8), "B": b.astype(np.int8)})[0].astype(np.int64)
        model_sums = results[:, :, 0]
        mismatch = np.argwhere(reference != model_sums)
        if mismatch.size:
            row, col = mismatch[0]
            reference_name = "ConvInteger" if kind == "conv" else "MatMulInteger"
            print(f"{name}: {reference_name} {reference[row, col]} model {model_sums[row, col]} at [{row}][{col}], "
                  f"{len(mismatch)} mismatched")
            failures += 1
            continue
        if not check_post(name, post, reference, params, results):
            failures += 1
    jobs = counts["gemm"] + counts["conv"]
    if jobs == 0:
        print("no jobs in the vector file")
        return 1
    print(f"xcheck_int8: {counts['gemm']} matrix products, {counts['conv']} convolutions, {failures} mismatched")
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
