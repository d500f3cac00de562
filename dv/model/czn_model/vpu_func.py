"""Function unit of the vector unit: table, quadratic and rounding, on NumPy arrays of FP32 bits."""

from decimal import ROUND_FLOOR, Decimal, localcontext
from fractions import Fraction
from math import isqrt

import numpy as np

ROWS = 512
RCP_BASE = 0
RSQRT_BASE = 128
EXP2_BASE = 384
INTERVALS = 128
NODES = (Fraction(1, 16), Fraction(1, 2), Fraction(15, 16))
NODE_BITS = 64
COEFF_BITS = 30

QNAN = 0x7FC00000
POS_INF = 0x7F800000
ONE = 0x3F800000
SIGN = 0x80000000
EXP2_LOW = -151
EXP2_HIGH = 128
EXP2_ONE_BELOW = 2.0 ** -25
G_BITS = 31


# Table

def _node_rcp(i, u):
    return Fraction(INTERVALS, INTERVALS + i + u) * 2 ** NODE_BITS // 1


def _node_rsqrt(d, i, u):
    # floor(2^64 / sqrt(z)) is the integer square root of floor(2^128 / z)
    z = Fraction(2 ** d * (INTERVALS + i + u), INTERVALS)
    return isqrt(Fraction(2 ** (2 * NODE_BITS)) / z // 1)


def _node_exp2(i, u):
    with localcontext() as context:
        context.prec = 90
        exponent = (Decimal(i) + Decimal(u.numerator) / Decimal(u.denominator)) / INTERVALS
        value = (exponent * Decimal(2).ln()).exp() * (Decimal(2) ** NODE_BITS)
        floor = int(value.to_integral_value(rounding=ROUND_FLOOR))
        # 2^r is irrational here, so it never sits on an integer; keep well clear of one
        assert Decimal(1) / 10 ** 40 < value - floor < 1 - Decimal(1) / 10 ** 40
        return floor


def _quadratic(values):
    """Coefficients, scaled by 2^30 and rounded, of the quadratic through the three nodes."""
    (u0, u1, u2), (v0, v1, v2) = NODES, [Fraction(v, 2 ** NODE_BITS) for v in values]
    a2 = ((v2 - v1) / (u2 - u1) - (v1 - v0) / (u1 - u0)) / (u2 - u0)
    a1 = (v1 - v0) / (u1 - u0) - a2 * (u0 + u1)
    a0 = v0 - a1 * u0 - a2 * u0 * u0
    return tuple(int((a * 2 ** COEFF_BITS + Fraction(1, 2)) // 1) for a in (a0, a1, a2))


def _row(address):
    if address < RSQRT_BASE:
        values = [_node_rcp(address, u) for u in NODES]
    elif address < EXP2_BASE:
        d, i = divmod(address - RSQRT_BASE, INTERVALS)
        values = [_node_rsqrt(d, i, u) for u in NODES]
    else:
        values = [_node_exp2(address - EXP2_BASE, u) for u in NODES]
    return _quadratic(values)


TABLE = np.array([_row(address) for address in range(ROWS)], dtype=np.int64)


# Evaluation

def evaluate(address, t, k):
    """Y * 2^(k - 30) rounded once to FP32 bits, for arrays of table address, T and scale k."""
    c0, c1, c2 = (TABLE[address, j] for j in range(3))
    p1 = (c1 * t) >> 24
    s = t >> 8
    q = (s * s) >> 16
    p2 = (c2 * q) >> 16
    y = c0 + p1 + p2

    # Y * 2^(k - 30) is exact in float64, so the cast to float32 is the only rounding
    with np.errstate(over="ignore"):
        value = np.ldexp(y.astype(np.float64), (k - COEFF_BITS).astype(np.int64)).astype(np.float32)
    return value.view(np.uint32).astype(np.int64)


def _fields(bits):
    """(sign, E, f, kind) of FP32 bit arrays, subnormals normalized; kind 0 zero, 1 finite,
    2 infinity, 3 NaN."""
    bits = bits.astype(np.int64)
    sign = bits >> 31
    biased = (bits >> 23) & 0xFF
    field = bits & 0x7FFFFF
    lz = 23 - np.frexp(field.astype(np.float64))[1]
    subnormal = biased == 0
    # A subnormal is field * 2^-149, whose leading one is at 2^(-127 - lz)
    exponent = np.where(subnormal, -127 - lz, biased - 127)
    fraction = np.where(subnormal, (field << (lz + 1)) & 0x7FFFFF, field)
    kind = np.where(biased == 0xFF, np.where(field != 0, 3, 2), np.where((biased == 0) & (field == 0), 0, 1))
    return sign, exponent, fraction, kind


CHUNK = 1 << 15


def _chunked(function):
    """Runs an array function in pieces that stay in cache."""
    def run(bits):
        bits = np.asarray(bits)
        if bits.size <= CHUNK:
            return function(bits)
        return np.concatenate([function(bits[i:i + CHUNK]) for i in range(0, bits.size, CHUNK)])
    run.__name__ = function.__name__
    run.__doc__ = function.__doc__
    return run


@_chunked
def rcp_array(bits):
    sign, exponent, fraction, kind = _fields(np.asarray(bits))
    finite = kind == 1
    address = np.where(finite, RCP_BASE + (fraction >> 16), 0)
    result = evaluate(address, (fraction & 0xFFFF) << 8, -exponent) | (sign << 31)
    result = np.where(kind == 0, (sign << 31) | POS_INF, result)
    result = np.where(kind == 2, sign << 31, result)
    return np.where(kind == 3, QNAN, result).astype(np.uint32)


@_chunked
def rsqrt_array(bits):
    sign, exponent, fraction, kind = _fields(np.asarray(bits))
    odd = exponent & 1
    address = np.where(kind == 1, RSQRT_BASE + INTERVALS * odd + (fraction >> 16), 0)
    result = evaluate(address, (fraction & 0xFFFF) << 8, -((exponent - odd) >> 1))
    result = np.where(kind == 0, (sign << 31) | POS_INF, result)
    result = np.where(kind == 2, 0, result)
    return np.where((kind == 3) | ((sign == 1) & (kind != 0)), QNAN, result).astype(np.uint32)


@_chunked
def exp2_array(bits):
    bits = np.asarray(bits)
    _, _, _, kind = _fields(bits)
    with np.errstate(invalid="ignore"):
        x = bits.astype(np.uint32).view(np.float32).astype(np.float64)
        in_range = (kind != 3) & (x >= EXP2_LOW) & (x < EXP2_HIGH) & (np.abs(x) >= EXP2_ONE_BELOW)
        # floor(x * 2^31) holds n in its upper bits and G in its lower 31
        scaled = np.floor(np.where(in_range, x, 0.0) * 2.0 ** G_BITS).astype(np.int64)
    n = scaled >> G_BITS
    g = scaled & ((1 << G_BITS) - 1)
    result = evaluate(EXP2_BASE + (g >> 24), g & 0xFFFFFF, n)
    with np.errstate(invalid="ignore"):
        result = np.where(np.abs(x) < EXP2_ONE_BELOW, ONE, result)
        result = np.where(x < EXP2_LOW, 0, result)
        result = np.where(x >= EXP2_HIGH, POS_INF, result)
    return np.where(kind == 3, QNAN, result).astype(np.uint32)
