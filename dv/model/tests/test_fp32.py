# FP32 accumulation and BF16 rounding against exact rational arithmetic
import random
from fractions import Fraction

import ml_dtypes
import numpy as np
import pytest

from czn_model import fp32
from czn_model.formats import FMT_E4M3, FMT_E5M2
from czn_model.formats import WIDTH
from czn_model.gemm import BlockSums, accumulate, gemm

import reference
from reference import fp32_fraction, round_fp32

ONE = 0x3F800000
MINUS_ONE = 0xBF800000
MAX_FINITE = 0x7F7FFFFF
MIN_SUBNORMAL = 0x00000001


def random_finite_bits(rng):
    kind = rng.random()
    if kind < 0.1:
        return rng.choice([0, 0x80000000])
    if kind < 0.3:
        return rng.getrandbits(23) | (rng.getrandbits(1) << 31)
    biased = rng.randrange(1, 255)
    return (rng.getrandbits(1) << 31) | (biased << 23) | rng.getrandbits(23)


def block(total, exp, nan=False, inf=False, inf_neg=False):
    return BlockSums.from_ints([total], [exp], [nan], [inf], [inf_neg])


def accumulate_one(acc_bits, result):
    return int(accumulate([acc_bits], result)[0])


def reference_accumulate(acc_bits, total, exp):
    total = fp32_fraction(acc_bits) + Fraction(total) * Fraction(2) ** exp
    if total == 0:
        return 0
    return round_fp32(total)


def test_accumulate_random_against_rational():
    rng = random.Random(1)
    for _ in range(20000):
        acc = random_finite_bits(rng)
        acc_exponent = ((acc >> 23) & 0xFF) - 150
        sum_bits = rng.choice([1, 4, 8, 24, 25, 40, 69])
        total = rng.getrandbits(sum_bits) * rng.choice([1, -1])
        # Place the block near the accumulator half of the time
        if rng.random() < 0.5:
            exp = acc_exponent + rng.randrange(-30, 30) - sum_bits // 2
        else:
            exp = rng.randrange(-320, 200)
        assert accumulate_one(acc, block(total, exp)) == reference_accumulate(acc, total, exp), (hex(acc), total, exp)


def test_accumulate_many_at_once():
    rng = random.Random(5)
    accs, totals, exps = [], [], []
    for _ in range(20000):
        acc = random_finite_bits(rng)
        sum_bits = rng.choice([1, 8, 25, 53, 54, 69])
        accs.append(acc)
        totals.append(rng.getrandbits(sum_bits) * rng.choice([1, -1]))
        exps.append(((acc >> 23) & 0xFF) - 150 + rng.randrange(-30, 30) - sum_bits // 2)
    out = accumulate(accs, BlockSums.from_ints(totals, exps))
    for acc, total, exp, bits in zip(accs, totals, exps, out.tolist()):
        assert bits == reference_accumulate(acc, total, exp), (hex(acc), total, exp)


def test_accumulate_block_random():
    rng = random.Random(2)
    for _ in range(300):
        fmt_a, fmt_b = rng.randrange(6), rng.randrange(6)
        a = [[rng.getrandbits(WIDTH[fmt_a]) for _ in range(32)]]
        b = [[rng.getrandbits(WIDTH[fmt_b]) for _ in range(32)]]
        scales = [[rng.randrange(100, 155)]], [[rng.randrange(100, 155)]]
        bias = [random_finite_bits(rng)]
        expected = reference.gemm(fmt_a, fmt_b, a, b, *scales, 32, bias)
        assert gemm(fmt_a, fmt_b, a, b, *scales, 32, bias) == expected


def test_overflow_to_infinity():
    half_ulp = block(1, 103)
    assert accumulate_one(MAX_FINITE, half_ulp) == 0x7F800000
    assert accumulate_one(MAX_FINITE | 0x80000000, block(-1, 103)) == 0xFF800000
    below_half = block((1 << 40) - 1, 103 - 40)
    assert accumulate_one(MAX_FINITE, below_half) == MAX_FINITE


def one_block(fmt_a, fmt_b, a, b, xa, xb, bias=0):
    return gemm(fmt_a, fmt_b, [a], [b], [[xa]], [[xb]], 32, [bias])[0][0]


def test_combined_scale_plus_254():
    ones = [0x38] * 32
    smallest = [0x01] + [0] * 31
    # 32 * 2^254 overflows
    assert one_block(FMT_E4M3, FMT_E4M3, ones, ones, 254, 254) == 0x7F800000
    assert one_block(FMT_E4M3, FMT_E4M3, smallest, [0x81] + [0] * 31, 254, 254, ONE) == 0xFF800000
    assert one_block(FMT_E4M3, FMT_E4M3, [0] * 32, ones, 254, 254, ONE) == ONE


def test_combined_scale_minus_254():
    largest = [0x7E] * 32
    assert one_block(FMT_E4M3, FMT_E4M3, largest, largest, 0, 0) == 0
    assert one_block(FMT_E4M3, FMT_E4M3, largest, [0xFE] * 32, 0, 0) == 0x80000000
    assert one_block(FMT_E4M3, FMT_E4M3, largest, [0xFE] * 32, 0, 0, MIN_SUBNORMAL) == MIN_SUBNORMAL
    assert one_block(FMT_E4M3, FMT_E4M3, largest, largest, 0, 0, ONE) == ONE


def test_subnormal_results():
    # 2^-150 is a tie between +0 and the smallest subnormal, so it goes to +0
    assert accumulate_one(0, block(1, -150)) == 0
    assert accumulate_one(0, block(3, -151)) == MIN_SUBNORMAL
    assert accumulate_one(0, block(3, -150)) == 2
    assert accumulate_one(0, block(0x7FFFFF, -149)) == 0x007FFFFF
    assert accumulate_one(0x007FFFFF, block(1, -149)) == 0x00800000
    assert accumulate_one(0x00800000, block(-1, -149)) == 0x007FFFFF
    # E5M2 subnormals with the smallest scales give 2^-268
    tiny = [0x01] + [0] * 31
    assert one_block(FMT_E5M2, FMT_E5M2, tiny, tiny, 9, 9) == 0
    assert one_block(FMT_E5M2, FMT_E5M2, tiny, [0x81] + [0] * 31, 9, 9) == 0x80000000


def test_cancellation_gives_positive_zero():
    assert accumulate_one(ONE, block(-1, 0)) == 0
    assert accumulate_one(MINUS_ONE, block(1, 0)) == 0
    assert accumulate_one(0x80000000, block(0, -20)) == 0
    assert accumulate_one(0, block(0, 5)) == 0
    assert accumulate_one(MINUS_ONE, block(0, 5)) == MINUS_ONE
    assert accumulate_one(0x80000000, block(-1, -300)) == 0x80000000


def test_special_values():
    pos_inf = block(0, 0, inf=True)
    neg_inf = block(0, 0, inf=True, inf_neg=True)
    nan = block(0, 0, nan=True)
    assert accumulate_one(ONE, pos_inf) == 0x7F800000
    assert accumulate_one(ONE, neg_inf) == 0xFF800000
    assert accumulate_one(0x7F800000, block(-5, 100)) == 0x7F800000
    assert accumulate_one(0xFF800000, neg_inf) == 0xFF800000
    assert accumulate_one(0x7F800000, neg_inf) == fp32.FP32_QNAN
    assert accumulate_one(0xFF800000, pos_inf) == fp32.FP32_QNAN
    assert accumulate_one(ONE, nan) == fp32.FP32_QNAN
    assert accumulate_one(0xFFC00001, block(1, 0)) == fp32.FP32_QNAN
    assert accumulate_one(0x7F800001, pos_inf) == fp32.FP32_QNAN


def test_to_bf16_against_ml_dtypes():
    rng = random.Random(3)
    patterns = [rng.getrandbits(32) for _ in range(50000)]
    patterns += [0x3F808000, 0x3F818000, 0x7F7FFFFF, 0x007F8000, 0x00008000, 0x80018000]
    for bits in patterns:
        if fp32.is_nan(bits):
            assert fp32.to_bf16(bits) == fp32.BF16_QNAN
            continue
        value = np.array([bits], dtype=np.uint32).view(np.float32)
        with np.errstate(over="ignore"):
            expected = int(value.astype(ml_dtypes.bfloat16).view(np.uint16)[0])
        assert fp32.to_bf16(bits) == expected, hex(bits)


def test_to_bf16_ties():
    assert fp32.to_bf16(0x3F808000) == 0x3F80
    assert fp32.to_bf16(0x3F818000) == 0x3F82
    assert fp32.to_bf16(0x7F7FFFFF) == 0x7F80
    assert fp32.to_bf16(0xFF800000) == 0xFF80


@pytest.mark.parametrize("value", [0.0, -0.0, 1.5, -3.25, 2.0**-149, 3.4e38])
def test_float_round_trip(value):
    bits = fp32.float_to_bits(value)
    assert fp32.bits_to_float(bits) == np.float32(value)
    if value != 0:
        assert fp32.to_fraction(bits) == Fraction(float(np.float32(value)))
