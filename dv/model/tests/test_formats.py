# Element format decoding against ml-dtypes and the field layout
import math
from fractions import Fraction

import ml_dtypes
import numpy as np
import pytest

from czn_model import formats
from czn_model.formats import FMT_E2M1, FMT_E2M3, FMT_E3M2, FMT_E4M3, FMT_E5M2, FMT_INT8

FLOAT_FORMATS = (FMT_E4M3, FMT_E5M2, FMT_E2M3, FMT_E3M2, FMT_E2M1)

# exponent bits, mantissa bits, bias, has infinities, NaN codes (sign bit clear)
FIELDS = {
    FMT_E4M3: (4, 3, 7, False, {0x7F}),
    FMT_E5M2: (5, 2, 15, True, {0x7D, 0x7E, 0x7F}),
    FMT_E2M3: (2, 3, 1, False, set()),
    FMT_E3M2: (3, 2, 3, False, set()),
    FMT_E2M1: (2, 1, 1, False, set()),
}


def field_decode(fmt, code):
    ebits, mbits, bias, has_inf, nan_codes = FIELDS[fmt]
    width = 1 + ebits + mbits
    sign = -1 if code >> (width - 1) else 1
    magnitude_code = code & ((1 << (width - 1)) - 1)
    if magnitude_code in nan_codes:
        return math.nan
    exponent = magnitude_code >> mbits
    mantissa = magnitude_code & ((1 << mbits) - 1)
    if has_inf and exponent == (1 << ebits) - 1 and mantissa == 0:
        return sign * math.inf
    if exponent == 0:
        value = Fraction(mantissa, 1 << mbits) * Fraction(2) ** (1 - bias)
    else:
        value = (1 + Fraction(mantissa, 1 << mbits)) * Fraction(2) ** (exponent - bias)
    return math.copysign(float(value), sign)


def same(x, y):
    if math.isnan(x) or math.isnan(y):
        return math.isnan(x) and math.isnan(y)
    return x == y and math.copysign(1, x) == math.copysign(1, y)


@pytest.mark.parametrize("fmt", FLOAT_FORMATS)
def test_decode_every_code(fmt):
    dtype = formats.ML_DTYPES[fmt]
    width = formats.WIDTH[fmt]
    for code in range(1 << width):
        expected = float(np.array([code], dtype=np.uint8).view(dtype)[0])
        assert same(formats.decode(fmt, code), expected), hex(code)
        assert same(field_decode(fmt, code), expected), hex(code)


@pytest.mark.parametrize("fmt", FLOAT_FORMATS)
def test_element_table_matches_decode(fmt):
    for code in range(1 << formats.WIDTH[fmt]):
        value = formats.decode(fmt, code)
        item = formats.element(fmt, code)
        if math.isnan(value):
            assert item.kind == "nan"
        elif math.isinf(value):
            assert item.kind == "inf" and item.negative == (value < 0)
        else:
            assert item.kind == "finite"
            assert Fraction(item.steps) * Fraction(2) ** formats.LSB_EXP[fmt] == Fraction(value)


@pytest.mark.parametrize("fmt", FLOAT_FORMATS)
def test_format_constants(fmt):
    info = ml_dtypes.finfo(formats.ML_DTYPES[fmt])
    assert Fraction(float(info.smallest_subnormal)) == Fraction(2) ** formats.LSB_EXP[fmt]
    assert math.frexp(float(info.max))[1] - 1 == formats.EMAX[fmt]
    assert formats.largest(fmt) == Fraction(float(info.max))


def test_int8_decode():
    for code in range(256):
        signed = code - 256 if code >= 128 else code
        assert formats.decode(FMT_INT8, code) == signed / 64
        assert formats.element(FMT_INT8, code).steps == signed
    assert formats.LSB_EXP[FMT_INT8] == -6
    assert formats.largest(FMT_INT8) == Fraction(127, 64)


def test_scale_every_code():
    values = np.arange(256, dtype=np.uint8).view(ml_dtypes.float8_e8m0fnu).astype(np.float64)
    for code in range(255):
        assert formats.scale_value(code) == Fraction(float(values[code]))
        assert formats.scale_value(code) == Fraction(2) ** (code - 127)
    assert math.isnan(formats.scale_value(0xFF)) and math.isnan(values[0xFF])


@pytest.mark.parametrize("fmt", formats.FORMATS)
def test_codes_out_of_range_rejected(fmt):
    with pytest.raises(ValueError):
        formats.decode(fmt, 1 << formats.WIDTH[fmt])
    with pytest.raises(ValueError):
        formats.decode(fmt, -1)


def test_format_codes_match_package():
    assert (FMT_E4M3, FMT_E5M2, FMT_E2M3, FMT_E3M2, FMT_E2M1, FMT_INT8) == (0, 1, 2, 3, 4, 5)
