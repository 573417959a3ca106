#!/usr/bin/env python3
"""Check the reference model's 2:4 sparse INT8 vectors against onnxruntime on the decompressed B."""

import sys

import numpy as np

from xcheck_int8 import check_post, convolve, matmul_session, wrap32


def decompress(values, indices, k):
    """Two dense K-vectors holding the first and the second kept value of each group.

    Equal positions in one group cannot share a dense vector, so the two kept
    values of a group always go to different vectors and the products are
    summed afterwards. Positions at or past K meet a zero of A and are dropped.
    """
    groups = (k + 3) // 4
    if len(values) != 2 * groups or len(indices) != (k + 7) // 8:
        raise ValueError(f"{len(values)} values and {len(indices)} index bytes for K = {k}")
    first = np.zeros(k, dtype=np.int64)
    second = np.zeros(k, dtype=np.int64)
    for q in range(groups):
        nibble = (indices[q // 2] >> (4 * (q % 2))) & 0xF
        for dense, value, position in ((first, values[2 * q], nibble & 3), (second, values[2 * q + 1], nibble >> 2)):
            if 4 * q + position < k:
                dense[4 * q + position] = value
    return first, second


def read_jobs(path):
    """Yield (kind, name, A or input, two dense B halves, post, params, results) per job."""
    with open(path) as handle:
        lines = handle.read().split("\n")
    position = 0

    def numbers(width):
        nonlocal position
        values = [int(x) for x in lines[position].split()]
        if len(values) != width:
            raise ValueError(f"{path}:{position + 1}: {len(values)} values, expected {width}")
        position += 1
        return values

    def rows(count, width):
        return np.array([numbers(width) for _ in range(count)], dtype=np.int64).reshape(count, width)

    def columns(n, k):
        halves = (np.zeros((k, n), dtype=np.int64), np.zeros((k, n), dtype=np.int64))
        for col in range(n):
            values = numbers(2 * ((k + 3) // 4))
            indices = numbers((k + 7) // 8)
            if any(i < 0 or i > 255 for i in indices):
                raise ValueError(f"{path}:{position}: index byte out of range")
            for half, dense in zip(halves, decompress(values, indices, k)):
                half[:, col] = dense
        return halves

    while position < len(lines):
        header = lines[position].split()
        position += 1
        if not header:
            continue
        if header[0] == "sjob" and len(header) == 10:
            m, n, k, fmt_d, init, act, clamp_lo, clamp_hi, _ = (int(x) for x in header[1:])
            a = rows(m, k)
            halves = columns(n, k)
            post = (m, n, fmt_d, init, act, clamp_lo, clamp_hi)
            yield "gemm", f"sparse GEMM {m}x{n}x{k}", a, halves, post, rows(n, 3), rows(m, 2 * n).reshape(m, n, 2)
        elif header[0] == "sconv" and len(header) == 22:
            conv = [int(x) for x in header[1:16]]
            fmt_d, init, act, clamp_lo, clamp_hi = (int(x) for x in header[16:21])
            batch, ih, iw, c_in, c_out, r, s, sy, sx, dy, dx, pt, pl, oh, ow = conv
            padded = 32 * ((c_in + 31) // 32)
            k = r * s * padded
            x = rows(batch * ih * iw, c_in).reshape(batch, ih, iw, c_in)
            halves = columns(c_out, k)
            # Tap-major K with channels padded to whole 32-element blocks
            weights = tuple(half.T.reshape(c_out, r, s, padded)[:, :, :, :c_in] for half in halves)
            m = batch * oh * ow
            post = (m, c_out, fmt_d, init, act, clamp_lo, clamp_hi)
            name = (f"sparse CONV {batch}x{ih}x{iw}x{c_in} -> {oh}x{ow}x{c_out} kernel {r}x{s} "
                    f"stride {sy},{sx} dilation {dy},{dx} pad {pt},{pl}")
            yield "conv", name, (x, conv), weights, post, rows(c_out, 3), rows(m, 2 * c_out).reshape(m, c_out, 2)
        else:
            raise ValueError(f"{path}:{position}: unparsed line {lines[position - 1]!r}")


def self_test():
    """Decompression against the interface example and an equal pair."""
    # Values 05 FE 07 00 with index byte 0x0D: positions 1 and 3, then 0 and 0
    first, second = decompress([5, -2, 7, 0], [0x0D], 8)
    assert first.tolist() == [0, 5, 0, 0, 7, 0, 0, 0]
    assert second.tolist() == [0, 0, 0, -2, 0, 0, 0, 0]
    # Equal positions keep both values, and K = 3 drops position 3
    first, second = decompress([3, 4], [0x0F], 3)
    assert first.tolist() == [0, 0, 0] and second.tolist() == [0, 0, 0]
    first, second = decompress([3, 4], [0x0A], 3)
    assert first.tolist() == [0, 0, 3] and second.tolist() == [0, 0, 4]


def main():
    if len(sys.argv) != 2:
        print("usage: xcheck_sparse.py VECTORS")
        return 2
    self_test()
    session = matmul_session()
    counts = {"gemm": 0, "conv": 0}
    failures = 0
    for kind, name, operand, halves, post, params, results in read_jobs(sys.argv[1]):
        counts[kind] += 1
        if any(v.size and (v.min() < -128 or v.max() > 127) for v in (operand if kind == "gemm" else operand[0],
                                                                        *halves)):
            print(f"{name}: operand out of INT8 range")
            failures += 1
            continue
        if kind == "conv":
            x, conv = operand
            partial = [convolve(x, w, conv) for w in halves]
        else:
            partial = [session.run(None, {"A": operand.astype(np.int8), "B": b.astype(np.int8)})[0].astype(np.int64)
                       for b in halves]
        reference = np.vectorize(wrap32)(partial[0] + partial[1])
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
    if counts["gemm"] == 0 or counts["conv"] == 0:
        print(f"xcheck_sparse: {counts['gemm']} matrix products and {counts['conv']} convolutions, need both")
        return 1
    print(f"xcheck_sparse: {counts['gemm']} matrix products, {counts['conv']} convolutions, {failures} mismatched")
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
