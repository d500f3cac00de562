# Block dot products and GEMM against exact and float64 references
import random
from fractions import Fraction

import numpy as np
import pytest

from czn_model import fp32, formats
from czn_model.formats import FMT_E2M1, FMT_E4M3, FMT_E5M2, FMT_INT8, FORMATS, WIDTH
from czn_model.gemm import block_dot, gemm

import reference
from reference import block_value, fp32_fraction, round_fp32

U32 = Fraction(1, 1 << 24)


def random_codes(rng, fmt, count=32, finite=False):
    codes = []
    while len(codes) < count:
        code = rng.getrandbits(WIDTH[fmt])
        if finite and formats.element(fmt, code).kind != "finite":
            continue
        codes.append(code)
    return codes


def block_sum(fmt_a, fmt_b, a, b, xa, xb):
    """The model's exact sum S of one block, its exponent and its flags."""
    result = block_dot(fmt_a, fmt_b, a, b, xa, xb)
    return result.sum, result.exp, result.nan, result.inf, result.inf_neg


def edge_codes(rng, fmt, count):
    """Random codes with NaN and infinity codes rare, and some zero runs."""
    codes = random_codes(rng, fmt, count, finite=rng.random() < 0.7)
    for index in range(count):
        if rng.random() < 0.15:
            codes[index] = 0
    if rng.random() < 0.2:
        start = rng.randrange(count)
        codes[start:start + 32] = [0] * len(codes[start:start + 32])
    return codes


def edge_scales(rng, rows, blocks):
    kind = rng.randrange(4)
    low, high = [(120, 135), (0, 256), (0, 4), (250, 256)][kind]
    return [[rng.randrange(low, high) for _ in range(blocks)] for _ in range(rows)]


@pytest.mark.parametrize("fmt_a", FORMATS)
@pytest.mark.parametrize("fmt_b", FORMATS)
def test_block_sum_exact(fmt_a, fmt_b):
    rng = random.Random(fmt_a * 8 + fmt_b)
    for _ in range(100):
        a = random_codes(rng, fmt_a, finite=True)
        b = random_codes(rng, fmt_b, finite=True)
        for index in range(32):
            if rng.random() < 0.2:
                a[index] = 0
        xa, xb = rng.randrange(255), rng.randrange(255)
        total, exp, nan, inf, _ = block_sum(fmt_a, fmt_b, a, b, xa, xb)
        assert not (nan or inf)
        assert exp == formats.LSB_EXP[fmt_a] + formats.LSB_EXP[fmt_b] + xa + xb - 254
        assert Fraction(total) * Fraction(2) ** exp == block_value(fmt_a, fmt_b, a, b, xa, xb)


@pytest.mark.parametrize("fmt_a", FORMATS)
@pytest.mark.parametrize("fmt_b", FORMATS)
def test_gemm_against_exact_reference(fmt_a, fmt_b):
    """Whole GEMMs bit for bit against Fractions: K not a multiple of 32, zero blocks, NaN and
    infinity elements, NaN and extreme scales, random biases."""
    rng = random.Random(1000 + fmt_a * 8 + fmt_b)
    for _ in range(6):
        m_size, n_size, k = rng.randrange(1, 4), rng.randrange(1, 4), rng.randrange(1, 130)
        blocks = (k + 31) // 32
        width = 32 * blocks + rng.choice([0, 0, 5])
        a = [edge_codes(rng, fmt_a, width) for _ in range(m_size)]
        b = [edge_codes(rng, fmt_b, width) for _ in range(n_size)]
        a_scales, b_scales = edge_scales(rng, m_size, blocks), edge_scales(rng, n_size, blocks)
        bias = [rng.choice([0, 0x80000000, rng.getrandbits(32), fp32.float_to_bits(rng.uniform(-4, 4))])
                for _ in range(n_size)]
        expected = reference.gemm(fmt_a, fmt_b, a, b, a_scales, b_scales, k, bias)
        assert gemm(fmt_a, fmt_b, a, b, a_scales, b_scales, k, bias) == expected


def test_block_sum_widest():
    largest = [0x7B] * 32
    total, exp, *_ = block_sum(FMT_E5M2, FMT_E5M2, largest, largest, 127, 127)
    assert total == 32 * (57344 << 16) ** 2
    assert total < 1 << 69
    assert exp == -32
    negative, *_ = block_sum(FMT_E5M2, FMT_E5M2, largest, [0xFB] * 32, 127, 127)
    assert negative == -total


def test_wide_sum_rounds_once():
    # 2^68 + 1 needs 69 bits: with an accumulator of -2^68 only the low bit is left
    big = [0x7B] + [0x01] + [0] * 30
    one = [0x7B] + [0x01] + [0] * 30
    total, exp, *_ = block_sum(FMT_E5M2, FMT_E5M2, big, one, 127, 127)
    assert total == (57344 << 16) ** 2 + 1
    bias = fp32.float_to_bits(-float((57344 << 16) ** 2) * 2.0**exp)
    assert gemm(FMT_E5M2, FMT_E5M2, [big], [one], [[127]], [[127]], 32, [bias])[0][0] == fp32.float_to_bits(2.0**exp)


def test_block_specials():
    zeros = [0] * 32
    ones = [0x38] * 32
    nan, pos_inf, neg_inf = fp32.FP32_QNAN, fp32.FP32_POS_INF, fp32.FP32_NEG_INF

    def with_code(base, code, index=5):
        out = list(base)
        out[index] = code
        return out

    def one(fmt_a, fmt_b, a, b, xa=127, xb=127):
        return gemm(fmt_a, fmt_b, [a], [b], [[xa]], [[xb]], 32)[0][0]

    # NaN element, either side
    assert one(FMT_E4M3, FMT_E4M3, with_code(ones, 0x7F), ones) == nan
    assert one(FMT_E4M3, FMT_E5M2, ones, with_code([0x3C] * 32, 0x7E)) == nan
    # A NaN element multiplied by zero is still NaN
    assert one(FMT_E4M3, FMT_E4M3, with_code(zeros, 0xFF), zeros) == nan

    # NaN scale, even with zero elements
    assert one(FMT_E4M3, FMT_E4M3, zeros, zeros, 0xFF, 127) == nan
    assert one(FMT_INT8, FMT_E2M1, zeros, zeros, 127, 0xFF) == nan

    # Infinity times zero, opposite infinities
    e5_ones = [0x3C] * 32
    assert one(FMT_E5M2, FMT_E5M2, with_code(e5_ones, 0x7C), with_code(e5_ones, 0x00)) == nan
    assert one(FMT_E5M2, FMT_E5M2, with_code(e5_ones, 0x7C), with_code(e5_ones, 0x80)) == nan
    opposite = with_code(with_code(e5_ones, 0x7C, 1), 0xFC, 2)
    assert one(FMT_E5M2, FMT_E5M2, opposite, e5_ones) == nan

    # Signed infinity
    assert one(FMT_E5M2, FMT_E5M2, with_code(e5_ones, 0x7C), with_code(e5_ones, 0xBC)) == neg_inf
    assert one(FMT_E5M2, FMT_E4M3, with_code(e5_ones, 0xFC), with_code(ones, 0xB8)) == pos_inf
    assert one(FMT_E5M2, FMT_E5M2, with_code(with_code(e5_ones, 0x7C, 1), 0x7C, 2), e5_ones) == pos_inf
    # Infinity in an all-zero B column is infinity times zero
    assert one(FMT_E5M2, FMT_E4M3, with_code(zeros, 0x7C), zeros) == nan

    # Exact zero sum is +0
    total, _, is_nan, is_inf, _ = block_sum(FMT_E4M3, FMT_E4M3, [0x38, 0xB8] + [0] * 30, [0x38, 0x38] + [0] * 30,
                                            127, 127)
    assert total == 0 and not is_nan and not is_inf
    assert one(FMT_E4M3, FMT_E4M3, [0x38, 0xB8] + [0] * 30, [0x38, 0x38] + [0] * 30) == 0


def test_gemm_masks_elements_past_k():
    rng = random.Random(4)
    m_size, n_size, k = 3, 2, 45
    a = [random_codes(rng, FMT_E4M3, 64, finite=True) for _ in range(m_size)]
    b = [random_codes(rng, FMT_E4M3, 64, finite=True) for _ in range(n_size)]
    a_scales = [[rng.randrange(120, 134) for _ in range(2)] for _ in range(m_size)]
    b_scales = [[rng.randrange(120, 134) for _ in range(2)] for _ in range(n_size)]
    clean_a = [row[:k] + [0] * (64 - k) for row in a]
    # NaN and infinity codes past K must not leak in
    dirty_a = [row[:k] + [0x7F] * (64 - k) for row in a]
    expected = gemm(FMT_E4M3, FMT_E4M3, clean_a, b, a_scales, b_scales, k)
    assert gemm(FMT_E4M3, FMT_E4M3, dirty_a, b, a_scales, b_scales, k) == expected
    for m in range(m_size):
        for n in range(n_size):
            acc = 0
            for block in range(2):
                lo, hi = 32 * block, min(32 * block + 32, k)
                value = block_value(FMT_E4M3, FMT_E4M3, a[m][lo:hi], b[n][lo:hi], a_scales[m][block], b_scales[n][block])
                total = fp32_fraction(acc) + value
                acc = round_fp32(total) if total else 0
            assert expected[m][n] == acc


def test_gemm_bias_order_and_bf16():
    a = [[0x38] * 32 + [0x38] * 32]
    b = [[0x38] * 32 + [0x38] * 32]
    # 2^24 then +32 then +32: each block rounds on its own
    bias = [fp32.float_to_bits(2.0**24)]
    out = gemm(FMT_E4M3, FMT_E4M3, a, b, [[127, 127]], [[127, 127]], 64, bias)
    assert fp32.bits_to_float(out[0][0]) == 2.0**24 + 64
    small = [[0x01] + [0] * 63]
    bias = [fp32.float_to_bits(2.0**24)]
    out = gemm(FMT_E4M3, FMT_E4M3, small, small, [[127 + 18, 127 + 18]], [[127, 127]], 64, bias)
    assert fp32.bits_to_float(out[0][0]) == 2.0**24
    out = gemm(FMT_E4M3, FMT_E4M3, a, b, [[127, 127]], [[127, 127]], 64, [fp32.float_to_bits(-0.0)], out_bf16=True)
    assert out[0][0] == 0x4280
    assert gemm(FMT_E4M3, FMT_E4M3, [[0] * 32], [[0] * 32], [[127]], [[127]], 32, [0x80000000])[0][0] == 0


def random_scales(rng, rows, blocks, low=115, high=140):
    return [[rng.randrange(low, high) for _ in range(blocks)] for _ in range(rows)]


@pytest.mark.parametrize("fmt_a,fmt_b", [(0, 0), (0, 1), (1, 1), (2, 3), (4, 4), (5, 5), (5, 0), (3, 4)])
def test_gemm_error_bound(fmt_a, fmt_b):
    """Each output differs from the exact sum by at most gamma_n * sum|terms| + n * 2^-150.

    The n = blocks + 1 terms are the bias and every block value, u = 2^-24 and
    gamma_n = n*u / (1 - n*u). The 2^-150 term covers the absolute error of a subnormal result.
    The NumPy float64 product sum is checked too, with its own gamma_(K+1) in u = 2^-53 added.
    """
    rng = random.Random(100 + 8 * fmt_a + fmt_b)
    for _ in range(6):
        m_size, n_size = rng.randrange(1, 5), rng.randrange(1, 5)
        k = rng.randrange(1, 200)
        blocks = (k + 31) // 32
        padded = 32 * blocks
        a = [random_codes(rng, fmt_a, padded, finite=True) for _ in range(m_size)]
        b = [random_codes(rng, fmt_b, padded, finite=True) for _ in range(n_size)]
        a_scales = random_scales(rng, m_size, blocks)
        b_scales = random_scales(rng, n_size, blocks)
        bias = [fp32.float_to_bits(rng.uniform(-100, 100)) for _ in range(n_size)]
        out = gemm(fmt_a, fmt_b, a, b, a_scales, b_scales, k, bias)

        for m in range(m_size):
            a_values = np.array([formats.decode(fmt_a, c) for c in a[m][:k]], dtype=np.float64)
            a_values *= np.array([2.0 ** (a_scales[m][i // 32] - 127) for i in range(k)])
            for n in range(n_size):
                b_values = np.array([formats.decode(fmt_b, c) for c in b[n][:k]], dtype=np.float64)
                b_values *= np.array([2.0 ** (b_scales[n][i // 32] - 127) for i in range(k)])

                terms = [fp32_fraction(bias[n])]
                for block in range(blocks):
                    lo, hi = 32 * block, min(32 * block + 32, k)
                    terms.append(block_value(fmt_a, fmt_b, a[m][lo:hi], b[n][lo:hi], a_scales[m][block], b_scales[n][block]))
                count = len(terms)
                gamma = count * U32 / (1 - count * U32)
                bound = gamma * sum(abs(t) for t in terms) + count * Fraction(2) ** -150
                model = fp32_fraction(out[m][n])
                assert abs(model - sum(terms)) <= bound

                products = np.abs(a_values * b_values)
                u64 = Fraction(1, 1 << 53)
                gamma64 = (k + 1) * u64 / (1 - (k + 1) * u64)
                numpy_sum = float(np.dot(a_values, b_values)) + float(fp32.bits_to_float(bias[n]))
                numpy_bound = bound + gamma64 * (Fraction(float(products.sum())) * 2 + abs(terms[0]))
                assert abs(model - Fraction(numpy_sum)) <= numpy_bound
