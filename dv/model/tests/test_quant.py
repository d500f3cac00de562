# Quantization rules against an exhaustive nearest-value search
import bisect
import random
from fractions import Fraction

import pytest

from czn_model import formats, fp32
from czn_model.formats import EMAX, FMT_E2M1, FMT_E4M3, FMT_E5M2, FMT_INT8, FORMATS, WIDTH
from czn_model.quant import quantize, quantize_block

from reference import fp32_fraction

FLOAT_FORMATS = [f for f in FORMATS if f != FMT_INT8]


def finite_values(fmt):
    """(magnitude, code) of every non-negative finite code."""
    out = []
    for code in range(1 << (WIDTH[fmt] - 1)):
        value = formats.decode_exact(fmt, code)
        if value is not None:
            out.append((value, code))
    return out


TABLES = {fmt: sorted(finite_values(fmt)) for fmt in FLOAT_FORMATS}


def reference_element(value, fmt):
    """Nearest code by search, ties to the even code, saturated, sign of zero kept."""
    negative = value < 0
    magnitude = abs(value)
    if fmt == FMT_INT8:
        steps = min(round(magnitude * 64), 127)
        return (-steps if value < 0 else steps) & 0xFF
    table = TABLES[fmt]
    if magnitude >= table[-1][0]:
        code = table[-1][1]
    else:
        above = bisect.bisect_left(table, (magnitude, -1))
        candidates = table[max(above - 1, 0):above + 1]
        code = min(candidates, key=lambda item: (abs(item[0] - magnitude), item[1] & 1))[1]
    return code | (1 << (WIDTH[fmt] - 1)) if negative else code


def reference_block(words, fmt):
    values = []
    for w in words:
        if (w & 0x7F800000) == 0x7F800000:
            return 0xFF, [0] * 32
        values.append(fp32_fraction(w) if w & 0x7FFFFFFF else Fraction(0))
    amax = max(abs(v) for v in values)
    if amax == 0:
        x = -127
    else:
        floor_log2 = amax.numerator.bit_length() - amax.denominator.bit_length()
        if Fraction(2) ** floor_log2 > amax:
            floor_log2 -= 1
        x = min(max(floor_log2 - EMAX[fmt], -127), 127)
    codes = []
    for w, v in zip(words, values):
        code = reference_element(v * Fraction(2) ** -x, fmt)
        if w >> 31 and fmt != FMT_INT8 and v == 0:
            code |= 1 << (WIDTH[fmt] - 1)
        elif w >> 31 and fmt != FMT_INT8 and code == 0:
            code |= 1 << (WIDTH[fmt] - 1)
        codes.append(code)
    return x + 127, codes


def random_block(rng, spread):
    centre = rng.randrange(-140, 120)
    words = []
    for _ in range(32):
        kind = rng.random()
        if kind < 0.05:
            words.append(rng.choice([0, 0x80000000]))
            continue
        exponent = min(max(centre + rng.randrange(-spread, spread + 1), -149), 127)
        value = rng.uniform(1, 2) * 2.0**exponent * rng.choice([1, -1])
        words.append(fp32.float_to_bits(value))
    return words


@pytest.mark.parametrize("fmt", FORMATS)
def test_quantize_block_against_search(fmt):
    rng = random.Random(10 + fmt)
    for _ in range(400):
        words = random_block(rng, rng.choice([0, 2, 6, 30]))
        assert quantize_block(words, fmt) == reference_block(words, fmt)


@pytest.mark.parametrize("fmt", FORMATS)
def test_largest_element_in_top_binade(fmt):
    rng = random.Random(20 + fmt)
    checked = 0
    for _ in range(500):
        words = random_block(rng, rng.choice([0, 3, 10]))
        scale, codes = quantize_block(words, fmt)
        largest_word = max(words, key=lambda w: w & 0x7FFFFFFF)
        if largest_word & 0x7FFFFFFF == 0 or scale in (0, 254):
            continue
        index = words.index(largest_word)
        magnitude = abs(formats.decode_exact(fmt, codes[index]))
        top = Fraction(2) ** EMAX[fmt]
        assert top <= magnitude <= formats.largest(fmt)
        checked += 1
    assert checked > 300


def test_saturation_of_block_maximum():
    # 1.96 * 2^8 rounds past 448 in E4M3 and must saturate
    words = [fp32.float_to_bits(1.96 * 2**8)] + [0] * 31
    scale, codes = quantize_block(words, FMT_E4M3)
    assert scale == 127 and codes[0] == 0x7E
    scale, codes = quantize_block([fp32.float_to_bits(-1.999)] + [0] * 31, FMT_INT8)
    assert scale == 127 and codes[0] == (-127) & 0xFF
    scale, codes = quantize_block([fp32.float_to_bits(7.9)] + [0] * 31, FMT_E2M1)
    assert scale == 127 and codes[0] == 0x7
    scale, codes = quantize_block([fp32.float_to_bits(1.99 * 2**15)], FMT_E5M2)
    assert scale == 127 and codes[0] == 0x7B


def test_zero_nan_and_infinity_blocks():
    assert quantize_block([0] * 32, FMT_E4M3) == (0, [0] * 32)
    assert quantize_block([0x80000000] * 32, FMT_E4M3) == (0, [0x80] * 32)
    assert quantize_block([0x80000000] * 32, FMT_INT8) == (0, [0] * 32)
    for special in (0x7FC00000, 0x7F800000, 0xFF800000, 0xFF800001):
        words = [fp32.float_to_bits(1.0)] * 31 + [special]
        assert quantize_block(words, FMT_E5M2) == (0xFF, [0] * 32)


def test_sign_of_zero_kept():
    words = [fp32.float_to_bits(v) for v in (256.0, -0.0, -1e-9, 1e-9)] + [0] * 28
    scale, codes = quantize_block(words, FMT_E2M1)
    assert scale == 127 + 6
    assert codes[1:4] == [0x8, 0x8, 0x0]


def test_subnormal_inputs_and_clamp():
    # amax 2^-130 wants X = -138, clamped to -127, so elements land below the top binade
    words = [0x00080000, 0x80000001] + [0] * 30
    scale, codes = quantize_block(words, FMT_E4M3)
    assert scale == 0
    assert formats.decode_exact(FMT_E4M3, codes[0]) == Fraction(2) ** (-130 + 127)
    assert codes[1] == 0x80
    scale, codes = quantize_block([0x007FFFFF] + [0] * 31, FMT_E5M2)
    assert scale == 0 and formats.decode_exact(FMT_E5M2, codes[0]) == Fraction(2)


def test_bf16_source():
    words = [fp32.to_bf16(fp32.float_to_bits(v)) for v in (3.0, -1.5, 0.25)]
    assert quantize_block(words, FMT_E4M3, src_bf16=True) == quantize_block(
        [fp32.float_to_bits(v) for v in (3.0, -1.5, 0.25)], FMT_E4M3
    )


def random_matrix(rng, rows, cols):
    return [[fp32.float_to_bits(rng.gauss(0, 1) * 2.0 ** rng.randrange(-4, 5)) for _ in range(cols)] for _ in range(rows)]


@pytest.mark.parametrize("fmt", FORMATS)
def test_both_axes_equal_separate_passes(fmt):
    rng = random.Random(30 + fmt)
    rows, cols = 45, 70
    matrix = random_matrix(rng, rows, cols)
    transposed = [list(column) for column in zip(*matrix)]
    row_scales, row_codes = quantize(matrix, fmt, "row")
    col_scales, col_codes = quantize(matrix, fmt, "col")
    assert (col_scales, col_codes) == quantize(transposed, fmt, "row")
    assert len(row_codes) == rows and all(len(r) == 96 for r in row_codes)
    assert len(col_codes) == cols and all(len(c) == 64 for c in col_codes)
    for m in range(rows):
        for block in range(3):
            chunk = matrix[m][32 * block:32 * block + 32]
            assert (row_scales[m][block], row_codes[m][32 * block:32 * block + 32]) == quantize_block(chunk, fmt)


def test_quantize_then_transpose_differs():
    rng = random.Random(40)
    matrix = random_matrix(rng, 32, 32)
    _, row_codes = quantize(matrix, FMT_E4M3, "row")
    _, col_codes = quantize(matrix, FMT_E4M3, "col")
    assert [list(c) for c in zip(*row_codes)] != col_codes
