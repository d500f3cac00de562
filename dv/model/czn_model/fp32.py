"""FP32 bit patterns, their exact values and BF16 conversion."""

import struct
from fractions import Fraction

import numpy as np

FP32_QNAN = 0x7FC00000
BF16_QNAN = 0x7FC0
FP32_POS_INF = 0x7F800000
FP32_NEG_INF = 0xFF800000
FP32_MIN_EXP = -149


def is_nan(bits):
    return (bits & 0x7F800000) == 0x7F800000 and (bits & 0x007FFFFF) != 0


def is_inf(bits):
    return (bits & 0x7FFFFFFF) == 0x7F800000


def is_negative(bits):
    return bool(bits >> 31)


def bits_to_float(bits):
    return struct.unpack("<f", struct.pack("<I", bits & 0xFFFFFFFF))[0]


def float_to_bits(value):
    """FP32 bits of a Python float, rounded to nearest even."""
    with np.errstate(over="ignore"):
        return int(np.array([value], dtype=np.float32).view(np.uint32)[0])


def decompose(bits):
    """Finite FP32 value as (signed integer, exponent) with value = integer * 2^exponent."""
    if (bits & 0x7F800000) == 0x7F800000:
        raise ValueError("not a finite FP32 value")
    biased = (bits >> 23) & 0xFF
    mant = bits & 0x7FFFFF
    if biased == 0:
        magnitude, exponent = mant, FP32_MIN_EXP
    else:
        magnitude, exponent = mant | 0x800000, biased - 150
    return (-magnitude if is_negative(bits) else magnitude), exponent


def to_fraction(bits):
    integer, exponent = decompose(bits)
    return integer * Fraction(2) ** exponent


def to_bf16(bits):
    """BF16 bits of an FP32 value, nearest even, NaN to the canonical quiet NaN."""
    if is_nan(bits):
        return BF16_QNAN
    upper = bits >> 16
    lower = bits & 0xFFFF
    if lower > 0x8000 or (lower == 0x8000 and upper & 1):
        upper += 1
    return upper & 0xFFFF


def bf16_to_fp32(bits):
    return (bits & 0xFFFF) << 16
