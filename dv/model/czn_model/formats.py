"""MX element formats and the E8M0 scale."""

import math
from dataclasses import dataclass
from fractions import Fraction

import ml_dtypes
import numpy as np

FMT_E4M3 = 0
FMT_E5M2 = 1
FMT_E2M3 = 2
FMT_E3M2 = 3
FMT_E2M1 = 4
FMT_INT8 = 5

FORMATS = (FMT_E4M3, FMT_E5M2, FMT_E2M3, FMT_E3M2, FMT_E2M1, FMT_INT8)

FORMAT_NAMES = {
    FMT_E4M3: "e4m3",
    FMT_E5M2: "e5m2",
    FMT_E2M3: "e2m3",
    FMT_E3M2: "e3m2",
    FMT_E2M1: "e2m1",
    FMT_INT8: "int8",
}

ML_DTYPES = {
    FMT_E4M3: ml_dtypes.float8_e4m3fn,
    FMT_E5M2: ml_dtypes.float8_e5m2,
    FMT_E2M3: ml_dtypes.float6_e2m3fn,
    FMT_E3M2: ml_dtypes.float6_e3m2fn,
    FMT_E2M1: ml_dtypes.float4_e2m1fn,
}

WIDTH = {
    FMT_E4M3: 8,
    FMT_E5M2: 8,
    FMT_E2M3: 6,
    FMT_E3M2: 6,
    FMT_E2M1: 4,
    FMT_INT8: 8,
}

# Exponent of the smallest step of each format (subnormal LSB, 2^-6 for MXINT8)
LSB_EXP = {
    FMT_E4M3: -9,
    FMT_E5M2: -16,
    FMT_E2M3: -3,
    FMT_E3M2: -4,
    FMT_E2M1: -1,
    FMT_INT8: -6,
}

# Exponent of the largest normal, used by the quantizer
EMAX = {
    FMT_E4M3: 8,
    FMT_E5M2: 15,
    FMT_E2M3: 2,
    FMT_E3M2: 4,
    FMT_E2M1: 2,
    FMT_INT8: 0,
}

MANT_BITS = {
    FMT_E4M3: 3,
    FMT_E5M2: 2,
    FMT_E2M3: 3,
    FMT_E3M2: 2,
    FMT_E2M1: 1,
}

BLOCK_ELEMS = 32
INT8_LSB = Fraction(1, 64)
SCALE_NAN = 0xFF
SCALE_BIAS = 127


def check_format(fmt):
    if fmt not in WIDTH:
        raise ValueError(f"unknown element format {fmt}")


def _check_code(fmt, code):
    check_format(fmt)
    if not 0 <= code < (1 << WIDTH[fmt]):
        raise ValueError(f"code {code:#x} out of range for {FORMAT_NAMES[fmt]}")


def decode(fmt, code):
    """Value of one element code: a float, exact for every finite code, or NaN or +-inf."""
    _check_code(fmt, code)
    if fmt == FMT_INT8:
        signed = code - 256 if code & 0x80 else code
        return float(signed * INT8_LSB)
    return float(np.array([code], dtype=np.uint8).view(ML_DTYPES[fmt])[0])


def decode_exact(fmt, code):
    """Fraction value of a finite code; None for NaN or infinity."""
    value = decode(fmt, code)
    if math.isnan(value) or math.isinf(value):
        return None
    return Fraction(value)


@dataclass(frozen=True)
class Element:
    kind: str
    steps: int
    negative: bool


def _build_element_table(fmt):
    table = []
    for code in range(1 << WIDTH[fmt]):
        value = decode(fmt, code)
        negative = bool(code >> (WIDTH[fmt] - 1))
        if math.isnan(value):
            table.append(Element("nan", 0, negative))
        elif math.isinf(value):
            table.append(Element("inf", 0, value < 0))
        else:
            steps = Fraction(value) / Fraction(2) ** LSB_EXP[fmt]
            assert steps.denominator == 1
            table.append(Element("finite", int(steps), negative))
    return tuple(table)


ELEMENT_TABLE = {fmt: _build_element_table(fmt) for fmt in FORMATS}


def element(fmt, code):
    """Decoded element: kind (finite, inf, nan), signed value in LSB_EXP steps, sign bit."""
    _check_code(fmt, code)
    return ELEMENT_TABLE[fmt][code]


def largest(fmt):
    """Largest finite magnitude as a Fraction."""
    if fmt == FMT_INT8:
        return 127 * INT8_LSB
    check_format(fmt)
    return Fraction(float(ml_dtypes.finfo(ML_DTYPES[fmt]).max))


def scale_value(x):
    """Value of an E8M0 scale byte: 2^(x-127) as a Fraction, or NaN for 0xFF."""
    if not 0 <= x <= 0xFF:
        raise ValueError(f"scale byte {x:#x} out of range")
    if x == SCALE_NAN:
        return float("nan")
    return Fraction(2) ** (x - SCALE_BIAS)


def _build_encode_table(fmt):
    table = {}
    for code in range(1 << WIDTH[fmt]):
        item = ELEMENT_TABLE[fmt][code]
        if item.kind == "finite" and item.steps >= 0 and not item.negative:
            table.setdefault(item.steps, code)
    return table


_ENCODE = {fmt: _build_encode_table(fmt) for fmt in FORMATS if fmt != FMT_INT8}


def encode_float(fmt, magnitude_steps, negative):
    """Code of a representable magnitude given in LSB_EXP steps, with its sign bit."""
    code = _ENCODE[fmt][magnitude_steps]
    if negative:
        code |= 1 << (WIDTH[fmt] - 1)
    return code


def encode_int8(value):
    if not -128 <= value <= 127:
        raise ValueError(f"int8 value {value} out of range")
    return value & 0xFF
