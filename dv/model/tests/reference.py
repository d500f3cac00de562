# Independent exact references shared by the tests
from fractions import Fraction

import numpy as np

from czn_model import formats

FP32_MAX = Fraction(2) ** 128 - Fraction(2) ** 104
OVERFLOW_EDGE = Fraction(2) ** 128 - Fraction(2) ** 103


def fp32_fraction(bits):
    return Fraction(float(np.array([bits], dtype=np.uint32).view(np.float32)[0]))


def round_fp32(value):
    """Nearest FP32 bits of a nonzero rational, ties to even, by comparing the neighbours."""
    value = Fraction(value)
    sign = 0x80000000 if value < 0 else 0
    magnitude = abs(value)
    if magnitude >= OVERFLOW_EDGE:
        return sign | 0x7F800000
    guess = np.float32(float(magnitude))
    candidates = {int(np.array([guess], dtype=np.float32).view(np.uint32)[0])}
    for direction in (np.float32(0), np.float32(np.inf)):
        neighbour = np.nextafter(guess, direction, dtype=np.float32)
        candidates.add(int(np.array([neighbour], dtype=np.float32).view(np.uint32)[0]))
    candidates = {c for c in candidates if c < 0x7F800000}
    best = min(candidates, key=lambda c: (abs(fp32_fraction(c) - magnitude), c & 1))
    return sign | best


def element_value(fmt, code):
    return formats.decode_exact(fmt, code)


def block_value(fmt_a, fmt_b, a_codes, b_codes, xa, xb):
    """Exact block value as a Fraction, or None when any input is not finite."""
    if xa == 0xFF or xb == 0xFF:
        return None
    total = Fraction(0)
    for code_a, code_b in zip(a_codes, b_codes):
        a = element_value(fmt_a, code_a)
        b = element_value(fmt_b, code_b)
        if a is None or b is None:
            return None
        total += a * b
    return total * formats.scale_value(xa) * formats.scale_value(xb)


def block_result(fmt_a, fmt_b, a_codes, b_codes, xa, xb):
    """Exact block value as a Fraction, or "nan", "+inf" or "-inf", from the specification's rules."""
    if xa == 0xFF or xb == 0xFF:
        return "nan"
    infinities = set()
    for code_a, code_b in zip(a_codes, b_codes):
        a, b = formats.decode(fmt_a, code_a), formats.decode(fmt_b, code_b)
        if np.isnan(a) or np.isnan(b):
            return "nan"
        if np.isinf(a) or np.isinf(b):
            if a == 0 or b == 0:
                return "nan"
            infinities.add("+inf" if (a < 0) == (b < 0) else "-inf")
    if len(infinities) == 2:
        return "nan"
    if infinities:
        return infinities.pop()
    return block_value(fmt_a, fmt_b, a_codes, b_codes, xa, xb)


def accumulate(acc_bits, value):
    """FP32 bits of acc + one block result, rounded once."""
    nan, pos_inf, neg_inf = 0x7FC00000, 0x7F800000, 0xFF800000
    acc_value = float(np.array([acc_bits], dtype=np.uint32).view(np.float32)[0])
    if np.isnan(acc_value) or value == "nan":
        return nan
    if np.isinf(acc_value):
        if value in ("+inf", "-inf") and (value == "-inf") != (acc_value < 0):
            return nan
        return acc_bits
    if value == "+inf":
        return pos_inf
    if value == "-inf":
        return neg_inf
    total = fp32_fraction(acc_bits) + value
    return round_fp32(total) if total else 0


def gemm(fmt_a, fmt_b, a_codes, b_codes, a_scales, b_scales, k, bias_bits=None):
    """FP32 bits of C = A B^T: bias, then each K block in order, elements past K taken as zero."""
    blocks = (k + 31) // 32
    out = []
    for m, a_row in enumerate(a_codes):
        row = []
        for n, b_row in enumerate(b_codes):
            acc = 0 if bias_bits is None else bias_bits[n]
            for block in range(blocks):
                lo, hi = 32 * block, min(32 * block + 32, k)
                value = block_result(fmt_a, fmt_b, a_row[lo:hi], b_row[lo:hi], a_scales[m][block], b_scales[n][block])
                acc = accumulate(acc, value)
            row.append(acc)
        out.append(row)
    return out
