"""Exact FP32 accumulation, rounding and BF16 conversion on integers."""

import struct
from fractions import Fraction

import numpy as np

FP32_QNAN = 0x7FC00000
BF16_QNAN = 0x7FC0
FP32_POS_INF = 0x7F800000
FP32_NEG_INF = 0xFF800000
FP32_MIN_EXP = -149
FP32_MANT_BITS = 23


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


def round_to_fp32(integer, exponent):
    """Round integer * 2^exponent to FP32, nearest even, with subnormals and overflow to infinity."""
    if integer == 0:
        return 0
    sign = 0x80000000 if integer < 0 else 0
    magnitude = abs(integer)
    top = exponent + magnitude.bit_length() - 1
    lsb = max(top - FP32_MANT_BITS, FP32_MIN_EXP)

    # Align to the target LSB
    if lsb <= exponent:
        significand = magnitude << (exponent - lsb)
    else:
        shift = lsb - exponent
        significand = magnitude >> shift
        rest = magnitude & ((1 << shift) - 1)
        half = 1 << (shift - 1)
        if rest > half or (rest == half and significand & 1):
            significand += 1
        if significand == 1 << (FP32_MANT_BITS + 1):
            significand >>= 1
            lsb += 1

    # Pack
    if significand < 1 << FP32_MANT_BITS:
        return sign | significand
    biased = lsb + 150
    if biased >= 0xFF:
        return sign | FP32_POS_INF
    return sign | (biased << FP32_MANT_BITS) | (significand & 0x7FFFFF)


def accumulate(acc_bits, result):
    """FP32 bits of round(acc + S * 2^E) for one block result."""
    if is_nan(acc_bits) or result.nan:
        return FP32_QNAN
    if is_inf(acc_bits):
        if result.inf and result.inf_neg != is_negative(acc_bits):
            return FP32_QNAN
        return acc_bits
    if result.inf:
        return FP32_NEG_INF if result.inf_neg else FP32_POS_INF

    acc_integer, acc_exponent = decompose(acc_bits)
    if result.sum == 0:
        # A zero block sum is +0, and -0 + +0 is +0 under nearest rounding
        return 0 if acc_integer == 0 else acc_bits

    exponent = min(acc_exponent, result.exp)
    total = (acc_integer << (acc_exponent - exponent)) + (result.sum << (result.exp - exponent))
    return round_to_fp32(total, exponent)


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
