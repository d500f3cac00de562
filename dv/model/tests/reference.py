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
