"""Lane arithmetic of the vector unit, written from doc/vector_unit.rst with exact fractions."""

from fractions import Fraction

FP32_QNAN = 0x7FC00000
BF16_QNAN = 0x7FC0
FP32_ONE = 0x3F800000
FP32_NEG_ZERO = 0x80000000
FP32_POS_INF = 0x7F800000
EXP2_SHIFTER = 0x4B400000

# Horner coefficients of 2^f on [-1/2, 1/2], highest degree first
EXP2_COEFFS = [
    0x3920FDDE,
    0x3AAF9F2A,
    0x3C1D96A6,
    0x3D635774,
    0x3E75FDEE,
    0x3F317218,
]


def is_nan(bits):
    return (bits & 0x7F800000) == 0x7F800000 and (bits & 0x007FFFFF) != 0


def is_inf(bits):
    return (bits & 0x7FFFFFFF) == 0x7F800000


def is_zero(bits):
    return (bits & 0x7FFFFFFF) == 0


def sign_of(bits):
    return bits >> 31


def to_fraction(bits):
    """Finite FP32 value as an exact fraction."""
    exponent = (bits >> 23) & 0xFF
    fraction = bits & 0x7FFFFF
    if exponent == 0:
        value = Fraction(fraction, 1 << 149)
    else:
        value = Fraction(fraction | 0x800000) * Fraction(2) ** (exponent - 150)
    return -value if sign_of(bits) else value


def round_value(value, sign, precision=24):
    """Round a non-zero exact value to FP32 (precision 24) or BF16 (8), RNE, to FP32 bits."""
    magnitude = abs(value)
    # find e with 2^e <= magnitude < 2^(e+1)
    e = magnitude.numerator.bit_length() - magnitude.denominator.bit_length()
    if Fraction(2) ** e > magnitude:
        e -= 1
    elif Fraction(2) ** (e + 1) <= magnitude:
        e += 1
    lsb = max(e, -126) - (precision - 1)
    scaled = magnitude / Fraction(2) ** lsb
    integer = scaled.numerator // scaled.denominator
    rest = scaled - integer
    if rest > Fraction(1, 2) or (rest == Fraction(1, 2) and integer & 1):
        integer += 1
    if integer == 0:
        return sign << 31
    result = Fraction(integer) * Fraction(2) ** lsb
    if result >= Fraction(2) ** 128:
        return (sign << 31) | FP32_POS_INF
    return encode_exact(result, sign)


def encode_exact(magnitude, sign):
    """FP32 bits of an exactly representable non-zero magnitude."""
    e = magnitude.numerator.bit_length() - magnitude.denominator.bit_length()
    if Fraction(2) ** e > magnitude:
        e -= 1
    elif Fraction(2) ** (e + 1) <= magnitude:
        e += 1
    if e < -126:
        fraction = magnitude * Fraction(2) ** 149
        assert fraction.denominator == 1
        return (sign << 31) | fraction.numerator
    significand = magnitude * Fraction(2) ** (23 - e)
    assert significand.denominator == 1
    return (sign << 31) | ((e + 127) << 23) | (significand.numerator - (1 << 23))


def fma(a, b, c, scale=0, precision=24):
    """round((a * b + c) * 2^scale) with one rounding, as the lane pipeline does."""
    if is_nan(a) or is_nan(b) or is_nan(c):
        return FP32_QNAN
    product_sign = sign_of(a) ^ sign_of(b)
    product_inf = is_inf(a) or is_inf(b)
    if product_inf and (is_zero(a) or is_zero(b)):
        return FP32_QNAN
    if product_inf and is_inf(c) and product_sign != sign_of(c):
        return FP32_QNAN
    if product_inf:
        return (product_sign << 31) | FP32_POS_INF
    if is_inf(c):
        return c
    total = to_fraction(a) * to_fraction(b) + to_fraction(c)
    if total == 0:
        product_zero = is_zero(a) or is_zero(b)
        if product_zero and is_zero(c):
            return (product_sign & sign_of(c)) << 31
        return 0
    return round_value(total * Fraction(2) ** scale, 1 if total < 0 else 0, precision)


def to_bf16(bits):
    """FP32 bits to BF16 bits with RNE; NaN becomes the canonical BF16 NaN."""
    if is_nan(bits):
        return BF16_QNAN
    if is_zero(bits) or is_inf(bits):
        return bits >> 16
    rounded = round_value(to_fraction(bits), sign_of(bits), 8)
    return rounded >> 16


def bf16_op(a16, b16, c16, op):
    """BF16 add, sub, mul and fma: exact result rounded once to BF16."""
    a, b, c = a16 << 16, b16 << 16, c16 << 16
    if op == "add":
        result = fma(a, FP32_ONE, b, 0, 8)
    elif op == "sub":
        result = fma(a, FP32_ONE, b ^ 0x80000000, 0, 8)
    elif op == "mul":
        result = fma(a, b, FP32_NEG_ZERO, 0, 8)
    else:
        result = fma(a, b, c, 0, 8)
    if is_nan(result):
        return BF16_QNAN
    return result >> 16


# Seed tables
def recip_seed(index):
    return ((1 << 18) // (257 + 2 * index) + 1) >> 1


def isqrt(n):
    root = int(n ** 0.5)
    while root * root > n:
        root -= 1
    while (root + 1) * (root + 1) <= n:
        root += 1
    return root


def rsqrt_seed(index):
    odd = index >> 6
    j = index & 63
    numerator = (1 << 26) if odd else (1 << 27)
    return (isqrt(numerator // (129 + 2 * j)) + 1) >> 1


def seed_bits(seed):
    """FP32 bits of seed * 2^-9 for a seed in [256, 511]."""
    return (126 << 23) | ((seed & 0xFF) << 15)


def normalize(bits):
    """(fraction, exponent) of a finite non-zero value: |x| = 1.fraction * 2^exponent."""
    exponent = (bits >> 23) & 0xFF
    fraction = bits & 0x7FFFFF
    if exponent:
        return fraction, exponent - 127
    shift = 24 - fraction.bit_length()
    return (fraction << shift) & 0x7FFFFF, -126 - shift


def neg(bits):
    return bits ^ 0x80000000


def recip(x):
    if is_nan(x):
        return FP32_QNAN
    if is_zero(x):
        return (x & 0x80000000) | FP32_POS_INF
    if is_inf(x):
        return x & 0x80000000
    fraction, exponent = normalize(x)
    a = (127 << 23) | fraction
    y0 = seed_bits(recip_seed(fraction >> 16))
    e0 = fma(neg(a), y0, FP32_ONE)
    y1 = fma(y0, e0, y0)
    e1 = fma(neg(a), y1, FP32_ONE)
    result = fma(y1, e1, y1, -exponent)
    return result | (x & 0x80000000)


def rsqrt(x):
    if is_nan(x):
        return FP32_QNAN
    if is_zero(x):
        return (x & 0x80000000) | FP32_POS_INF
    if sign_of(x):
        return FP32_QNAN
    if is_inf(x):
        return 0
    fraction, exponent = normalize(x)
    odd = exponent & 1
    a = ((127 + odd) << 23) | fraction
    half_exponent = (exponent - odd) // 2
    y0 = seed_bits(rsqrt_seed((odd << 6) | (fraction >> 17)))
    t0 = fma(y0, y0, FP32_NEG_ZERO)
    h0 = fma(neg(a), t0, FP32_ONE, -1)
    y1 = fma(y0, h0, y0)
    t1 = fma(y1, y1, FP32_NEG_ZERO)
    h1 = fma(neg(a), t1, FP32_ONE, -1)
    return fma(y1, h1, y1, -half_exponent)


def exp2(x):
    if is_nan(x):
        return FP32_QNAN
    if is_inf(x):
        return 0 if sign_of(x) else FP32_POS_INF
    value = to_fraction(x)
    if value >= 128:
        return FP32_POS_INF
    if value < -151:
        return 0
    shifted = fma(x, FP32_ONE, EXP2_SHIFTER)
    n = (shifted & 0x7FFFFF) - (1 << 22)
    n_bits = fma(shifted, FP32_ONE, neg(EXP2_SHIFTER))
    f = fma(neg(n_bits), FP32_ONE, x)
    p = EXP2_COEFFS[0]
    for coeff in EXP2_COEFFS[1:]:
        p = fma(p, f, coeff)
    return fma(p, f, FP32_ONE, n)
