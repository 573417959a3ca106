#!/usr/bin/env python3
"""Check the reference model's floating-point and MX job vectors."""

import math
import sys
from fractions import Fraction

import ml_dtypes
import numpy as np
import softfloatpy as sf

FMT_INT8 = 0
ELEMENT_TYPES = {
    1: ml_dtypes.float8_e4m3fn,
    2: ml_dtypes.float8_e5m2,
    3: ml_dtypes.float4_e2m1fn,
    4: ml_dtypes.float8_e4m3fn,
    5: ml_dtypes.float8_e5m2,
    6: ml_dtypes.float4_e2m1fn,
    7: np.float16,
    8: ml_dtypes.bfloat16,
}
ACC_INT32, ACC_FP32, ACC_FP16 = 0, 1, 2
ACT_NONE, ACT_RELU, ACT_CLAMP, ACT_LEAKY = 0, 1, 2, 3
OUT_FP32, OUT_FP16, OUT_BF16, OUT_E4M3, OUT_E5M2 = 2, 3, 4, 5, 6
OUT_MXE4M3, OUT_MXE5M2, OUT_MXFP4 = 7, 8, 9
SPC_FINITE, SPC_PINF, SPC_NINF, SPC_NAN = 0, 1, 2, 3
NAN = "nan"

NAN_FP32 = 0x7FC00000
NAN_FP16 = 0x7E00
NAN_BF16 = 0x7FC0

# Element formats of the outputs: ml-dtypes type, largest finite value, NaN code
FP8_OUTPUTS = {
    OUT_E4M3: (ml_dtypes.float8_e4m3fn, 448.0, 0x7F),
    OUT_E5M2: (ml_dtypes.float8_e5m2, 57344.0, 0x7E),
}
MX_OUTPUTS = {
    OUT_MXE4M3: (ml_dtypes.float8_e4m3fn, 448.0, 0x7F, 8),
    OUT_MXE5M2: (ml_dtypes.float8_e5m2, 57344.0, 0x7E, 15),
    OUT_MXFP4: (ml_dtypes.float4_e2m1fn, 6.0, None, 2),
}


class Mismatch(Exception):
    pass


# Operand decoding with ml-dtypes
_decoded = {}


def decode(bits, fmt):
    key = (bits, fmt)
    if key not in _decoded:
        kind = ELEMENT_TYPES[fmt]
        storage = np.uint16 if fmt in (7, 8) else np.uint8
        value = float(np.array([bits], dtype=storage).view(kind)[0])
        if math.isnan(value):
            _decoded[key] = NAN
        elif math.isinf(value):
            _decoded[key] = ("inf", value < 0)
        else:
            _decoded[key] = Fraction(value)
    return _decoded[key]


def floor_log2(value):
    numerator, denominator = value.numerator, value.denominator
    exponent = numerator.bit_length() - denominator.bit_length()
    if exponent >= 0:
        if denominator << exponent > numerator:
            exponent -= 1
    elif numerator << -exponent < denominator:
        exponent -= 1
    return exponent


def scale_value(byte):
    return Fraction(2) ** (byte - 127)


def group_sum(a_values, b_values, scale_a, scale_b, window):
    """Group sum by the numerical specification, from exact rationals.

    Returns (spc, S, X, products, place), products being the exact scaled
    products of the nonzero terms and place the scaled window place.
    """
    if scale_a == 0xFF or scale_b == 0xFF:
        return SPC_NAN, 0, 0, [], 0
    nan = positive = negative = False
    terms = []
    for x, y in zip(a_values, b_values):
        if x is NAN or y is NAN:
            nan = True
        elif isinstance(x, tuple) or isinstance(y, tuple):
            if (not isinstance(x, tuple) and x == 0) or (not isinstance(y, tuple) and y == 0):
                nan = True
            else:
                sign = (x[1] if isinstance(x, tuple) else x < 0) != (y[1] if isinstance(y, tuple) else y < 0)
                negative |= sign
                positive |= not sign
        elif x != 0 and y != 0:
            terms.append((x * y, floor_log2(abs(x)) + floor_log2(abs(y))))
    if nan or (positive and negative):
        return SPC_NAN, 0, 0, [], 0
    if positive or negative:
        return (SPC_PINF if positive else SPC_NINF), 0, 0, [], 0
    if not terms:
        return SPC_FINITE, 0, 0, [], 0
    largest = max(exponent for _, exponent in terms)
    place = Fraction(2) ** (largest + 2 - window)
    total = 0
    for product, _ in terms:
        places = abs(product) // place
        total += -places if product < 0 else places
    scale = scale_value(scale_a) * scale_value(scale_b)
    exponent = largest + 2 - window + (scale_a - 127) + (scale_b - 127)
    return SPC_FINITE, int(total), exponent, [p * scale for p, _ in terms], place * scale


# Softfloat helpers. Values travel as raw bit patterns.
def f32(bits):
    return sf.Float32.from_bytes(bits.to_bytes(4, "big"))


def f16(bits):
    return sf.Float16.from_bytes(bits.to_bytes(2, "big"))


def raw(value):
    return int.from_bytes(value.to_bytes(), "big")


def f128_from_raw(bits):
    return sf.Float128.from_bytes(bits.to_bytes(16, "big"))


def power_of_two(exponent):
    return f128_from_raw((exponent + 16383) << 112)


def acc_to_f128(bits, mode):
    if mode == ACC_FP16:
        return sf.f16_to_f128(f16(bits & 0xFFFF))
    if mode == ACC_FP32:
        return sf.f32_to_f128(f32(bits))
    signed = bits - (1 << 32) if bits & 0x80000000 else bits
    return sf.i64_to_f128(sf.Int64.from_int(signed))


def round_sum(acc_bits, mantissa, exponent, mode):
    """acc + S * 2^X rounded once: binary128 round-to-odd, then nearest even."""
    group = sf.f128_mul(sf.i64_to_f128(sf.Int64.from_int(mantissa)), power_of_two(exponent))
    sf.set_rounding_mode(sf.RoundingMode.MIN_MAG)
    sf.set_exception_flags(0)
    total = sf.f128_add(acc_to_f128(acc_bits, mode), group)
    inexact = sf.test_exception_flags(sf.ExceptionFlag.INEXACT)
    sf.set_rounding_mode(sf.RoundingMode.NEAR_EVEN)
    if inexact:
        total = f128_from_raw(raw(total) | 1)
    if mode == ACC_FP16:
        return raw(sf.f128_to_f16(total))
    return raw(sf.f128_to_f32(total))


def acc_is(bits, mode):
    if mode == ACC_FP16:
        value = f16(bits & 0xFFFF)
        return sf.f16_is_nan(value), sf.f16_is_inf(value), bool(bits & 0x8000)
    value = f32(bits)
    return sf.f32_is_nan(value), sf.f32_is_inf(value), bool(bits & 0x80000000)


def acc_add(acc_bits, spc, mantissa, exponent, mode):
    if mode == ACC_INT32:
        return (acc_bits + mantissa) & 0xFFFFFFFF
    if spc == SPC_FINITE and mantissa == 0:
        return acc_bits
    nan, infinite, negative = acc_is(acc_bits, mode)
    canonical = NAN_FP16 if mode == ACC_FP16 else NAN_FP32
    if nan or spc == SPC_NAN:
        return canonical
    if infinite and spc in (SPC_PINF, SPC_NINF) and negative != (spc == SPC_NINF):
        return canonical
    if infinite:
        return acc_bits
    if spc != SPC_FINITE:
        negative = spc == SPC_NINF
        return (0xFC00 if negative else 0x7C00) if mode == ACC_FP16 else (0xFF800000 if negative else 0x7F800000)
    return round_sum(acc_bits, mantissa, exponent, mode)


def acc_fraction(bits, mode):
    if mode == ACC_FP16:
        return Fraction(float(np.array([bits & 0xFFFF], dtype=np.uint16).view(np.float16)[0]))
    return Fraction(float(np.array([bits], dtype=np.uint32).view(np.float32)[0]))


# Post-processing
def is_nan32(bits):
    return sf.f32_is_nan(f32(bits))


def activate(acc_bits, mode, act, scale, clamp_lo, clamp_hi, leaky):
    product = sf.f128_mul(acc_to_f128(acc_bits, mode), sf.f32_to_f128(f32(scale)))
    y = raw(sf.f128_to_f32(product))
    if is_nan32(y):
        return NAN_FP32
    if act == ACT_RELU:
        return y if sf.f32_lt(f32(0), f32(y)) else 0
    if act == ACT_CLAMP:
        if sf.f32_lt(f32(y), f32(clamp_lo)):
            y = clamp_lo
        if sf.f32_lt(f32(clamp_hi), f32(y)):
            y = clamp_hi
        return y
    if act == ACT_LEAKY and sf.f32_lt(f32(y), f32(0)):
        y = raw(sf.f32_mul(f32(y), f32(leaky)))
        return NAN_FP32 if is_nan32(y) else y
    return y


def fp32_float(bits):
    return float(np.array([bits], dtype=np.uint32).view(np.float32)[0])


def to_small(value, kind, largest, nan_code, saturate=True):
    """Convert a float to an FP8 or FP4 code: specials, saturation, then ml-dtypes."""
    if math.isnan(value):
        return nan_code
    if math.isinf(value):
        if nan_code == 0x7F:
            return 0x7F
        return 0xFC if value < 0 else 0x7C
    if saturate and abs(value) >= largest:
        value = math.copysign(largest, value)
    code = int(np.array([value], dtype=np.float64).astype(kind).view(np.uint8)[0])
    return code


def convert(y, fmt_d):
    if fmt_d == OUT_FP32:
        return NAN_FP32 if is_nan32(y) else y
    if fmt_d == OUT_FP16:
        return NAN_FP16 if is_nan32(y) else raw(sf.f32_to_f16(f32(y)))
    if fmt_d == OUT_BF16:
        return NAN_BF16 if is_nan32(y) else raw(sf.f32_to_bf16(f32(y)))
    kind, largest, nan_code = FP8_OUTPUTS[fmt_d]
    return to_small(fp32_float(y), kind, largest, nan_code)


def mx_block(fmt_d, ys):
    kind, largest, nan_code, emax = MX_OUTPUTS[fmt_d]
    values = [fp32_float(y) for y in ys]
    finite = [abs(v) for v in values if math.isfinite(v)]
    special = any(not math.isfinite(v) for v in values)
    if fmt_d == OUT_MXFP4 and special:
        return 0xFF, [0] * len(values)
    amax = max(finite) if finite else 0.0
    if amax == 0.0:
        shared = -127
    else:
        shared = min(max(math.frexp(amax)[1] - 1 - emax, -127), 127)
    codes = []
    for v in values:
        if math.isfinite(v):
            codes.append(to_small(math.ldexp(v, -shared), kind, largest, nan_code))
        else:
            codes.append(to_small(v, kind, largest, nan_code))
    return shared + 127, codes


# Vector file
def read_jobs(path):
    with open(path) as handle:
        lines = [line.split() for line in handle]
    position = 0
    while position < len(lines):
        words = lines[position]
        position += 1
        if not words:
            continue
        if words[0] != "fjob" or len(words) != 17:
            raise ValueError(f"{path}:{position}: unparsed line {' '.join(words)!r}")
        header = dict(zip(
            ("opcode", "fmt_a", "fmt_b", "fmt_d", "acc", "init", "act", "m", "n", "k", "groups"),
            (int(x) for x in words[1:12])))
        header["clamp_lo_f"], header["clamp_hi_f"], header["leaky"] = (int(x, 16) for x in words[12:15])
        job = {"header": header, "a": {}, "sa": {}, "b": {}, "sb": {}, "p": {}, "e": [], "x": {}}
        trace = []
        while True:
            if position >= len(lines):
                raise ValueError(f"{path}: job without end")
            words = lines[position]
            position += 1
            tag = words[0] if words else ""
            if tag == "end":
                break
            if tag in ("a", "b", "sa", "sb"):
                job[tag][int(words[1])] = [int(x, 16) for x in words[2:]]
            elif tag == "p":
                job["p"][int(words[1])] = (int(words[2], 16), int(words[3], 16), int(words[4]), int(words[5]))
            elif tag == "g":
                trace.append((int(words[1]), int(words[2]), int(words[3]), int(words[4], 16)))
            elif tag == "e":
                row, col = int(words[1]), int(words[2])
                start, acc, y, out = (int(x, 16) for x in words[3:7])
                job["e"].append((row, col, start, acc, y, out, trace))
                trace = []
            elif tag == "x":
                job["x"][(int(words[1]), int(words[2]))] = int(words[3], 16)
            elif tag == "cgeo" and len(words) == 15:
                job["cgeo"] = [int(x) for x in words[1:]]
            elif tag in ("xr", "xs", "cr"):
                job.setdefault(tag, {})[int(words[1])] = [int(x, 16) for x in words[2:]]
            else:
                raise ValueError(f"{path}:{position}: unparsed line {' '.join(words)!r}")
        yield job


def check_element(job, row, col, start, acc, trace, counts):
    header = job["header"]
    mode, k, fmt_a, fmt_b = header["acc"], header["k"], header["fmt_a"], header["fmt_b"]
    a_row, b_col = job["a"][row], job["b"][col]

    if fmt_a == FMT_INT8:
        total = sum((x - 256 if x & 0x80 else x) * (y - 256 if y & 0x80 else y) for x, y in zip(a_row, b_col))
        expected = (start + total) & 0xFFFFFFFF
        if expected != acc:
            raise Mismatch(f"[{row}][{col}] INT32 accumulator {acc:08x}, exact sum gives {expected:08x}")
        counts["integer"] += 1
        return

    terms = 8 if fmt_a in (7, 8) else 32
    window = 32 if fmt_a in (7, 8) else 16
    groups = header["groups"]
    if len(trace) != groups:
        raise Mismatch(f"[{row}][{col}] {len(trace)} group sums, expected {groups}")
    # Exact value, error bound and special class after every group. The
    # class follows IEEE rules from the exact group classes, and an overflow to
    # infinity must be possible (and is required) by the bound of its prefix.
    unit, underflow, top = (Fraction(1, 2 ** 11), Fraction(1, 2 ** 25), 15) if mode == ACC_FP16 else \
        (Fraction(1, 2 ** 24), Fraction(1, 2 ** 150), 127)
    threshold = (2 - unit) * Fraction(2) ** top
    start_nan, start_inf, start_negative = acc_is(start, mode)
    expected_class = "nan" if start_nan else ("-inf" if start_negative else "+inf") if start_inf else "finite"
    c = acc_fraction(start, mode) if expected_class == "finite" else 0
    value = start
    exact = c
    truncation = 0
    magnitudes = 0
    steps = 0
    overflow = False
    for g in range(groups):
        first = g * terms
        a_values = [decode(bits, fmt_a) for bits in a_row[first:first + terms]]
        b_values = [decode(bits, fmt_b) for bits in b_col[first:first + terms]]
        spc, mantissa, exponent, products, place = group_sum(
            a_values, b_values, job["sa"][row][g], job["sb"][col][g], window)
        got = trace[g]
        if (spc, mantissa, exponent) != got[:3]:
            raise Mismatch(f"[{row}][{col}] group {g}: model spc {got[0]} S {got[1]} X {got[2]}, "
                           f"specification {spc} {mantissa} {exponent}")
        counts["groups"] += 1
        if spc == SPC_FINITE and products:
            # Truncation toward zero inside the window bound
            sum_value = Fraction(mantissa) * Fraction(2) ** exponent
            error = abs(sum_value - sum(products))
            if error > (len(products) - 1) * place or (len(products) > 1 and error == (len(products) - 1) * place):
                raise Mismatch(f"[{row}][{col}] group {g}: truncation error {float(error)} beyond the bound")
        value = acc_add(value, spc, mantissa, exponent, mode)
        if value != got[3]:
            raise Mismatch(f"[{row}][{col}] group {g}: model accumulator {got[3]:08x}, softfloat {value:08x}")
        counts["roundings"] += 1

        if spc == SPC_NAN:
            expected_class = "nan"
        elif spc in (SPC_PINF, SPC_NINF):
            sign = "-inf" if spc == SPC_NINF else "+inf"
            if expected_class == "finite":
                expected_class = sign
            elif expected_class != sign:
                expected_class = "nan"
        elif expected_class == "finite" and products:
            exact += sum(products)
            truncation += (len(products) - 1) * place
            magnitudes += abs(Fraction(mantissa) * Fraction(2) ** exponent)
            steps += 1
            gamma = steps * unit / (1 - steps * unit)
            bound = truncation + gamma * (abs(c) + magnitudes) + steps * underflow
            nan, infinite, negative = acc_is(value, mode)
            if nan:
                raise Mismatch(f"[{row}][{col}] group {g}: NaN from finite operands")
            if infinite:
                if abs(exact) + bound < threshold or (abs(exact) > bound and negative != (exact < 0)):
                    raise Mismatch(f"[{row}][{col}] group {g}: overflow to infinity, but the exact "
                                   f"{float(exact)} lies within {float(bound)} of no overflow")
                expected_class = "-inf" if negative else "+inf"
                overflow = True
            else:
                if abs(exact) - bound >= threshold:
                    raise Mismatch(f"[{row}][{col}] group {g}: finite {float(acc_fraction(value, mode))} "
                                   f"where the exact {float(exact)} overflows")
                if abs(acc_fraction(value, mode) - exact) > bound:
                    raise Mismatch(f"[{row}][{col}] group {g}: accumulator {float(acc_fraction(value, mode))} "
                                   f"is more than {float(bound)} from the exact {float(exact)}")
    if value != acc:
        raise Mismatch(f"[{row}][{col}] final accumulator {acc:08x}, trace ends at {value:08x}")

    nan, infinite, negative = acc_is(acc, mode)
    got_class = "nan" if nan else ("-inf" if negative else "+inf") if infinite else "finite"
    if got_class != expected_class:
        raise Mismatch(f"[{row}][{col}] accumulator {acc:08x} is {got_class}, the exact classes give {expected_class}")
    if nan and acc != start and acc != (NAN_FP16 if mode == ACC_FP16 else NAN_FP32):
        raise Mismatch(f"[{row}][{col}] NaN accumulator {acc:08x} is not the canonical NaN")
    if got_class == "finite":
        counts["bounds"] += 1
    elif overflow:
        counts["overflows"] += 1
    else:
        counts["specials"] += 1


def check_im2col(job, counts):
    """The convolution's A rows and A scales, rebuilt from the raw input tensor."""
    header = job["header"]
    batch, ih, iw, c_in, r, s, sy, sx, dy, dx, pt, pl, oh, ow = job["cgeo"]
    fmt_a = header["fmt_a"]
    padded = 32 * -(-c_in // 32)
    mx = fmt_a in (4, 5, 6)
    terms = 8 if fmt_a in (7, 8) else 32
    if header["m"] != batch * oh * ow or header["k"] != r * s * padded:
        raise Mismatch(f"convolution GEMM {header['m']}x{header['k']}, geometry gives "
                       f"{batch * oh * ow}x{r * s * padded}")
    pixels = job["xr"]
    scales = job.get("xs", {})
    for row in range(header["m"]):
        image, rest = divmod(row, oh * ow)
        oy, ox = divmod(rest, ow)

        def pixel(k):
            tap, channel = divmod(k, padded)
            iy = oy * sy + (tap // s) * dy - pt
            ix = ox * sx + (tap % s) * dx - pl
            inside = 0 <= iy < ih and 0 <= ix < iw
            return inside, image * ih + iy, ix, channel

        expected = []
        for k in range(header["k"]):
            inside, image_row, ix, channel = pixel(k)
            expected.append(pixels[image_row][ix * c_in + channel] if inside and channel < c_in else 0)
        if expected != job["a"][row]:
            k = next(i for i, (x, y) in enumerate(zip(expected, job["a"][row])) if x != y)
            raise Mismatch(f"A[{row}][{k}] {job['a'][row][k]:x}, im2col of the input gives {expected[k]:x}")
        for g, got in enumerate(job["sa"][row]):
            inside, image_row, ix, channel = pixel(g * terms)
            if not mx:
                want = 127
            elif inside:
                want = scales[image_row][ix * (padded // 32) + channel // 32]
            else:
                want = 0
            if got != want:
                raise Mismatch(f"A scale of row {row} group {g} {got:02x}, input scale {want:02x}")
    counts["im2col"] += 1


def check_start(job, row, col, start, bias, counts):
    header = job["header"]
    if header["init"] == 0:
        expected = 0
    elif header["init"] == 1:
        expected = bias
        if header["acc"] == ACC_FP16:
            expected = NAN_FP16 if is_nan32(bias) else raw(sf.f32_to_f16(f32(bias)))
    else:
        # Prior C element n of the row, csize bytes little-endian, taken as is
        size = 2 if header["acc"] == ACC_FP16 else 4
        if row not in job.get("cr", {}) or len(job["cr"][row]) != header["n"] * size:
            raise Mismatch(f"[{row}][{col}] prior C start without its C row")
        expected = int.from_bytes(bytes(job["cr"][row][col * size:(col + 1) * size]), "little")
        counts["prior"] += 1
    if expected != start:
        raise Mismatch(f"[{row}][{col}] start value {start:08x}, expected {expected:08x}")


def check_job(job, counts):
    header = job["header"]
    fmt_d = header["fmt_d"]
    blocks = {}
    if header["opcode"] == 1:
        if "cgeo" not in job:
            raise Mismatch("convolution without its input tensor")
        check_im2col(job, counts)
    for row, col, start, acc, y, out, trace in job["e"]:
        check_element(job, row, col, start, acc, trace, counts)
        scale, bias, _, _ = job["p"][col]
        check_start(job, row, col, start, bias, counts)
        expected_y = activate(acc, header["acc"], header["act"], scale, header["clamp_lo_f"],
                              header["clamp_hi_f"], header["leaky"])
        if expected_y != y:
            raise Mismatch(f"[{row}][{col}] activated value {y:08x}, softfloat {expected_y:08x}")
        if fmt_d in MX_OUTPUTS:
            blocks.setdefault((row, col // 32), []).append((col, y, out))
        else:
            expected = convert(y, fmt_d)
            if expected != out:
                raise Mismatch(f"[{row}][{col}] output {out:x}, expected {expected:x}")
        counts["outputs"] += 1
    for (row, block), members in blocks.items():
        members.sort()
        scale_byte, codes = mx_block(fmt_d, [y for _, y, _ in members])
        if job["x"].get((row, block)) != scale_byte:
            raise Mismatch(f"row {row} block {block}: scale byte {job['x'].get((row, block))}, expected {scale_byte}")
        for (col, _, out), code in zip(members, codes):
            if out != code:
                raise Mismatch(f"[{row}][{col}] MX element {out:x}, expected {code:x}")
    if len(job["e"]) != header["m"] * header["n"]:
        raise Mismatch(f"{len(job['e'])} output elements, expected {header['m'] * header['n']}")


def self_test():
    """The converters this check leans on, against hand-worked values."""
    # One rounding from binary64 (a detour through FP32 would tie and round down)
    assert to_small(1 + 2 ** -4 + 2 ** -30, ml_dtypes.float8_e4m3fn, 448.0, 0x7F) == 0x39
    assert to_small(1000.0, ml_dtypes.float8_e4m3fn, 448.0, 0x7F) == 0x7E
    assert to_small(-1e6, ml_dtypes.float8_e5m2, 57344.0, 0x7E) == 0xFB
    assert to_small(7.0, ml_dtypes.float4_e2m1fn, 6.0, None) == 0x7
    assert mx_block(OUT_MXE4M3, [0x447A0000, 0x3F800000]) == (128, [0x7E, 0x30])
    # FP16 accumulator overflow: 65504 + 16 ties to 2^16
    assert acc_add(0x7BFF, SPC_FINITE, 1, 4, ACC_FP16) == 0x7C00
    # Two MXFP4 groups
    assert acc_add(0x42000000, SPC_FINITE, 1 << 14, 6, ACC_FP32) == 0x49800100
    # A far smaller group only decides the rounding direction
    assert acc_add(0x3F800000, SPC_FINITE, 1, -200, ACC_FP32) == 0x3F800000
    assert acc_add(0x3F800000, SPC_FINITE, -1, -200, ACC_FP32) == 0x3F800000
    assert acc_add(0x3F800001, SPC_FINITE, -1, -200, ACC_FP32) == 0x3F800001
    assert acc_add(0x3F800000, SPC_FINITE, (1 << 24) + 1, -48, ACC_FP32) == 0x3F800001


def outcome_self_test():
    """The bound and class checks must refuse a wrong accumulator even where
    the softfloat replay agrees with it, so replay them with a faulty adder."""
    global acc_add
    header = {"acc": ACC_FP32, "k": 8, "fmt_a": 7, "fmt_b": 7, "groups": 1}
    job = {"header": header, "a": {0: [0x3C00] + [0] * 7}, "b": {0: [0x7BFF] + [0] * 7},
           "sa": {0: [127]}, "sb": {0: [127]}}
    counts = {"groups": 0, "roundings": 0, "bounds": 0, "overflows": 0, "specials": 0, "integer": 0}
    good = acc_add
    cases = [
        (0x3F800000, lambda acc, spc, s, x, mode: 0x7F800000, "overflow to infinity"),
        (0x3F800000, lambda acc, spc, s, x, mode: 0x477FF000, "more than"),
        (0x7F7FFFFF, lambda acc, spc, s, x, mode: 0x7FC00000, "NaN from finite"),
        (0x7F800000, lambda acc, spc, s, x, mode: 0x7F7FFFFF, "the exact classes give +inf"),
    ]
    try:
        for start, faulty, reason in cases:
            acc_add = faulty
            spc, mantissa, exponent, _, _ = group_sum([decode(0x3C00, 7)] + [Fraction(0)] * 7,
                                                      [decode(0x7BFF, 7)] + [Fraction(0)] * 7, 127, 127, 32)
            value = faulty(start, spc, mantissa, exponent, ACC_FP32)
            try:
                check_element(job, 0, 0, start, value, [(spc, mantissa, exponent, value)], counts)
            except Mismatch as problem:
                assert reason in str(problem), str(problem)
            else:
                raise AssertionError(f"faulty accumulator {value:08x} from {start:08x} passed")
    finally:
        acc_add = good
    # 1 + 65504 is exact in FP32
    check_element(job, 0, 0, 0x3F800000, 0x477FE100, [(SPC_FINITE, 0x7FF00000, -15, 0x477FE100)], counts)
    assert counts["bounds"] == 1


def main():
    if len(sys.argv) != 2:
        print("usage: xcheck_fp.py VECTORS")
        return 2
    self_test()
    outcome_self_test()
    counts = {"jobs": 0, "outputs": 0, "groups": 0, "roundings": 0, "bounds": 0, "overflows": 0,
              "specials": 0, "integer": 0, "prior": 0, "im2col": 0}
    failures = 0
    for job in read_jobs(sys.argv[1]):
        counts["jobs"] += 1
        try:
            check_job(job, counts)
        except Mismatch as problem:
            header = job["header"]
            print(f"job {counts['jobs']} (opcode {header['opcode']} fmt {header['fmt_a']}/{header['fmt_b']}/{header['fmt_d']} "
                  f"acc {header['acc']} {header['m']}x{header['n']}x{header['k']}): {problem}")
            failures += 1
    if counts["jobs"] == 0:
        print("no floating-point jobs in the vector file")
        return 1
    classified = counts["bounds"] + counts["overflows"] + counts["specials"] + counts["integer"]
    if failures == 0 and classified != counts["outputs"]:
        print(f"{counts['outputs'] - classified} outputs left without a bound or class check")
        failures += 1
    print(f"xcheck_fp: {counts['jobs']} jobs, {counts['outputs']} outputs, {counts['groups']} group sums, "
          f"{counts['roundings']} accumulator roundings, {counts['bounds']} finite results within the "
          f"error bound, {counts['overflows']} overflows and {counts['specials']} specials from the exact "
          f"classes, {counts['integer']} exact integer sums, {counts['prior']} prior C start values, "
          f"{counts['im2col']} convolution inputs, {failures} mismatched")
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
