#!/usr/bin/env python3
"""Check the reference model's INT8 GEMM vectors against onnxruntime MatMulInteger."""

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


def read_jobs(path):
    with open(path) as handle:
        lines = handle.read().split("\n")
    position = 0
    while position < len(lines):
        header = lines[position].split()
        position += 1
        if not header:
            continue
        if header[0] != "job" or len(header) != 9:
            raise ValueError(f"{path}:{position}: unparsed line {lines[position - 1]!r}")
        m, n, k, fmt_d, init, act, clamp_lo, clamp_hi = (int(x) for x in header[1:])

        def rows(count):
            nonlocal position
            block = [[int(x) for x in lines[position + i].split()] for i in range(count)]
            position += count
            return block

        a = np.array(rows(m), dtype=np.int64).reshape(m, k)
        b = np.array(rows(k), dtype=np.int64).reshape(k, n)
        params = np.array(rows(n), dtype=np.int64).reshape(n, 3)
        results = np.array(rows(m), dtype=np.int64).reshape(m, n, 2)
        yield (m, n, k, fmt_d, init, act, clamp_lo, clamp_hi), a, b, params, results


def main():
    if len(sys.argv) != 2:
        print("usage: xcheck_int8.py VECTORS")
        return 2
    session = matmul_session()
    jobs = 0
    failures = 0
    for header, a, b, params, results in read_jobs(sys.argv[1]):
        m, n, k, fmt_d, init, act, clamp_lo, clamp_hi = header
        jobs += 1
        if a.min() < -128 or a.max() > 127 or b.min() < -128 or b.max() > 127:
            print(f"job {jobs}: operand out of INT8 range")
            failures += 1
            continue
        reference = session.run(None, {"A": a.astype(np.int8), "B": b.astype(np.int8)})[0]
        model_sums = results[:, :, 0]
        mismatch = np.argwhere(reference.astype(np.int64) != model_sums)
        if mismatch.size:
            row, col = mismatch[0]
            print(f"job {jobs} ({m}x{n}x{k}): MatMulInteger {reference[row, col]} model {model_sums[row, col]} at [{row}][{col}]")
            failures += 1
            continue

        # Post-processing in plain Python integers
        bad_post = 0
        for row in range(m):
            for col in range(n):
                bias, mult, shift = (int(x) for x in params[col])
                value = wrap32(int(reference[row, col]) + bias)
                expected = value if fmt_d == 0 else requantize(value, mult, shift, act, clamp_lo, clamp_hi)
                if expected != int(results[row, col, 1]):
                    if bad_post == 0:
                        print(f"job {jobs} ({m}x{n}x{k}): output [{row}][{col}] expected {expected} model {results[row, col, 1]}")
                    bad_post += 1
        if bad_post:
            failures += 1
    if jobs == 0:
        print("no jobs in the vector file")
        return 1
    print(f"xcheck_int8: {jobs} jobs, {failures} mismatched")
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
