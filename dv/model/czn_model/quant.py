"""MX quantization of FP32 or BF16 blocks along rows or columns."""

from . import fp32
from .formats import (
    BLOCK_ELEMS,
    EMAX,
    FMT_INT8,
    LSB_EXP,
    MANT_BITS,
    SCALE_BIAS,
    SCALE_NAN,
    check_format,
    encode_float,
    encode_int8,
    largest,
)

X_MIN = -127
X_MAX = 127


def _round_half_even(integer, shift):
    """integer / 2^shift rounded to nearest even, for shift >= 0."""
    if shift <= 0:
        return integer << -shift
    quotient = integer >> shift
    rest = integer & ((1 << shift) - 1)
    half = 1 << (shift - 1)
    if rest > half or (rest == half and quotient & 1):
        quotient += 1
    return quotient


def shared_exponent(amax_integer, amax_exponent, fmt):
    """X = floor(log2(amax)) - emax, clamped, for amax = integer * 2^exponent > 0."""
    top = amax_exponent + amax_integer.bit_length() - 1
    return min(max(top - EMAX[fmt], X_MIN), X_MAX)


def quantize_element(bits, x, fmt):
    """Code of one FP32 value scaled by 2^-x, nearest even, saturated, sign of zero kept."""
    integer, exponent = fp32.decompose(bits)
    negative = fp32.is_negative(bits)
    magnitude = abs(integer)
    exponent -= x
    lsb = LSB_EXP[fmt]
    limit_steps = int(largest(fmt) * (1 << -lsb))

    if fmt == FMT_INT8:
        steps = _round_half_even(magnitude, lsb - exponent) if magnitude else 0
        steps = min(steps, limit_steps)
        return encode_int8(-steps if negative else steps)

    # Keep mantissa bits of the value's own binade, or the subnormal step below the normals
    if magnitude:
        top = exponent + magnitude.bit_length() - 1
        quantum = max(top - MANT_BITS[fmt], lsb)
        scaled = _round_half_even(magnitude, quantum - exponent) << (quantum - lsb)
    else:
        scaled = 0
    return encode_float(fmt, min(scaled, limit_steps), negative)


def quantize_block(values, fmt, src_bf16=False):
    """Scale byte and element codes of one block of up to 32 FP32 (or BF16) bit patterns."""
    check_format(fmt)
    if len(values) > BLOCK_ELEMS:
        raise ValueError("a block holds at most 32 elements")
    words = [fp32.bf16_to_fp32(v) if src_bf16 else v & 0xFFFFFFFF for v in values]
    words += [0] * (BLOCK_ELEMS - len(words))

    if any((w & 0x7F800000) == 0x7F800000 for w in words):
        return SCALE_NAN, [0] * BLOCK_ELEMS

    # Magnitudes of finite FP32 values order like their bit patterns
    amax_bits = max(w & 0x7FFFFFFF for w in words)
    if amax_bits == 0:
        x = X_MIN
    else:
        x = shared_exponent(*fp32.decompose(amax_bits), fmt)
    return x + SCALE_BIAS, [quantize_element(w, x, fmt) for w in words]


def quantize(matrix, fmt, axis, src_bf16=False):
    """Quantize an M x N matrix of bit patterns along rows ("row") or columns ("col").

    Rows give codes[M][Npad] and scales[M][N/32 blocks]. Columns give the transposed layout,
    codes[N][Mpad] and scales[N][M/32 blocks]. Pad elements are zero.
    """
    rows = len(matrix)
    cols = len(matrix[0]) if rows else 0
    if axis == "row":
        lines = [list(row) for row in matrix]
    elif axis == "col":
        lines = [[matrix[m][n] for m in range(rows)] for n in range(cols)]
    else:
        raise ValueError(f"unknown axis {axis!r}")

    codes = []
    scales = []
    for line in lines:
        line_codes = []
        line_scales = []
        for start in range(0, len(line), BLOCK_ELEMS):
            scale, block = quantize_block(line[start:start + BLOCK_ELEMS], fmt, src_bf16)
            line_scales.append(scale)
            line_codes.extend(block)
        codes.append(line_codes)
        scales.append(line_scales)
    return scales, codes
