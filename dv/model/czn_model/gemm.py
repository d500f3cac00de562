"""Exact MX block dot products and the GEMM built from them, on whole tiles with NumPy."""

from dataclasses import dataclass

import numpy as np

from . import fp32
from .formats import BLOCK_ELEMS, ELEMENT_TABLE, FORMATS, LSB_EXP, SCALE_BIAS, SCALE_NAN

LIMB_BITS = 16
FP32_MAX = float(np.finfo(np.float32).max)
# Half an ulp of the largest FP32 value: the midpoint between it and infinity lies this far above
HALF_ULP_MAX = 2.0**103


def _element_tables():
    tables = {}
    for fmt in FORMATS:
        entries = ELEMENT_TABLE[fmt]
        tables[fmt] = (
            np.array([item.steps for item in entries], dtype=np.int64),
            np.array([item.kind == "nan" for item in entries]),
            np.array([item.kind == "inf" for item in entries]),
            np.array([item.negative for item in entries]),
        )
    return tables


STEPS, IS_NAN, IS_INF, IS_NEGATIVE = (
    {fmt: table[index] for fmt, table in _element_tables().items()} for index in range(4))


@dataclass
class BlockSums:
    """Block results of one K block for every output, each an exact sum S * 2^exp.

    S is held as exact float64 terms, S = sum(term * 2^shift), because it can need 70 bits.
    """

    terms: tuple
    exp: np.ndarray
    nan: np.ndarray
    inf: np.ndarray
    inf_neg: np.ndarray

    @classmethod
    def from_ints(cls, sums, exps, nan=None, inf=None, inf_neg=None):
        """Block results given as Python integers, split into 24-bit terms."""
        shape = (len(sums),)
        terms = []
        for shift in (48, 24, 0):
            part = [(abs(value) >> shift & 0xFFFFFF) * (1 if value >= 0 else -1) for value in sums]
            terms.append((np.array(part, dtype=np.float64), shift))
        assert all(abs(value) < 1 << 72 for value in sums)

        def flags(values):
            return np.zeros(shape, dtype=bool) if values is None else np.array(values, dtype=bool)

        return cls(tuple(terms), np.array(exps, dtype=np.int64), flags(nan), flags(inf), flags(inf_neg))


@dataclass(frozen=True)
class BlockResult:
    """One block result as Python integers, for the unit benches that take single blocks."""

    sum: int
    exp: int
    nan: bool = False
    inf: bool = False
    inf_neg: bool = False


def _codes(rows, fmt, k, blocks):
    """Element codes as rows x blocks x 32, with every element past K set to zero."""
    codes = np.zeros((len(rows), blocks * BLOCK_ELEMS), dtype=np.int64)
    for index, row in enumerate(rows):
        count = min(k, len(row))
        codes[index, :count] = row[:count]
    return codes.reshape(len(rows), blocks, BLOCK_ELEMS)


def _count(a, b):
    """Per block, the number of element positions where both 0/1 operands are set."""
    return np.matmul(np.ascontiguousarray(a, dtype=np.float64), np.ascontiguousarray(b, dtype=np.float64))


def _limbs(steps):
    """High limb and low limb in [0, 2^16), both exact in float64."""
    high = np.ascontiguousarray(steps >> LIMB_BITS, dtype=np.float64)
    return high, np.ascontiguousarray(steps & ((1 << LIMB_BITS) - 1), dtype=np.float64)


def block_sums(fmt_a, fmt_b, a_codes, b_codes, a_scales, b_scales, k):
    """Every block result of C = A B^T, one BlockSums per K block.

    A is M x K and B is N x K. Element steps are below 2^32, so we split them into 16-bit limbs:
    each limb product sum over a block is below 2^38 and is exact in a float64 matrix product,
    whatever order the library adds in.
    """
    blocks = -(-k // BLOCK_ELEMS)
    a = _codes(a_codes, fmt_a, k, blocks).transpose(1, 0, 2)
    b = _codes(b_codes, fmt_b, k, blocks).transpose(1, 2, 0)
    a_steps, b_steps = STEPS[fmt_a][a], STEPS[fmt_b][b]

    # Exact sums in three terms
    a_high, a_low = _limbs(a_steps)
    b_high, b_low = _limbs(b_steps)
    terms = ((np.matmul(a_high, b_high), 2 * LIMB_BITS),
             (np.matmul(a_high, b_low) + np.matmul(a_low, b_high), LIMB_BITS),
             (np.matmul(a_low, b_low), 0))

    # Combined scale
    xa = np.array(a_scales, dtype=np.int64).reshape(len(a_codes), -1)[:, :blocks].T
    xb = np.array(b_scales, dtype=np.int64).reshape(len(b_codes), -1)[:, :blocks].T
    exp = (LSB_EXP[fmt_a] + LSB_EXP[fmt_b] + xa[:, :, None] + xb[:, None, :] - 2 * SCALE_BIAS)

    # NaN elements and scales
    nan = IS_NAN[fmt_a][a].any(axis=2)[:, :, None] | IS_NAN[fmt_b][b].any(axis=1)[:, None, :]
    nan |= (xa == SCALE_NAN)[:, :, None] | (xb == SCALE_NAN)[:, None, :]

    # Infinite products: infinity times zero, and the sign of each infinite product
    inf = np.zeros_like(nan)
    inf_neg = np.zeros_like(nan)
    a_inf, b_inf = IS_INF[fmt_a][a], IS_INF[fmt_b][b]
    if a_inf.any() or b_inf.any():
        a_zero, b_zero = (a_steps == 0) & ~a_inf, (b_steps == 0) & ~b_inf
        nan |= (_count(a_inf, b_zero) + _count(a_zero, b_inf)) > 0
        a_neg, b_neg = IS_NEGATIVE[fmt_a][a], IS_NEGATIVE[fmt_b][b]
        a_any, b_any = ~a_zero, ~b_zero
        a_finite, b_finite = a_any & ~a_inf, b_any & ~b_inf
        positive = (_count(a_any & ~a_neg, b_any & ~b_neg) + _count(a_any & a_neg, b_any & b_neg)
                    - _count(a_finite & ~a_neg, b_finite & ~b_neg) - _count(a_finite & a_neg, b_finite & b_neg))
        negative = (_count(a_any & ~a_neg, b_any & b_neg) + _count(a_any & a_neg, b_any & ~b_neg)
                    - _count(a_finite & ~a_neg, b_finite & b_neg) - _count(a_finite & a_neg, b_finite & ~b_neg))
        nan |= (positive > 0) & (negative > 0)
        inf = (positive > 0) | (negative > 0)
        inf_neg = negative > 0

    return [BlockSums(tuple((term[block], shift) for term, shift in terms), exp[block], nan[block],
                      inf[block] & ~nan[block], inf_neg[block]) for block in range(blocks)]


def block_dot(fmt_a, fmt_b, a_codes, b_codes, xa, xb):
    """Exact sum of one block of 32 element products, with both scales in the exponent."""
    if len(a_codes) != BLOCK_ELEMS or len(b_codes) != BLOCK_ELEMS:
        raise ValueError("a block holds exactly 32 elements")
    sums = block_sums(fmt_a, fmt_b, [a_codes], [b_codes], [[xa]], [[xb]], BLOCK_ELEMS)[0]
    exp = int(sums.exp[0, 0])
    if sums.nan[0, 0]:
        return BlockResult(0, exp, nan=True)
    if sums.inf[0, 0]:
        return BlockResult(0, exp, inf=True, inf_neg=bool(sums.inf_neg[0, 0]))
    return BlockResult(sum(int(term[0, 0]) << shift for term, shift in sums.terms), exp)


def _two_sum(a, b):
    total = a + b
    b_part = total - a
    return total, (a - (total - b_part)) + (b - b_part)


def _grow(expansion, value):
    """Add one float64 to a nonoverlapping expansion (smallest component first), exactly."""
    out = []
    carry = value
    for component in expansion:
        carry, error = _two_sum(carry, component)
        out.append(error)
    out.append(carry)
    return out


def _sign(expansion):
    """Sign of the exact sum: that of the largest nonzero component, which is the last."""
    sign = np.zeros(expansion[0].shape)
    for component in expansion:
        sign = np.where(component != 0, np.sign(component), sign)
    return sign


def _round(expansion):
    """Nearest-even FP32 value of an exact sum, as float64.

    A first guess comes from the float64 sum. We then compare the exact sum with the midpoints
    to the neighbours of the guess and step until it lies between them, so the result rests on
    exact sign tests only.
    """
    approx = np.zeros(expansion[0].shape)
    for component in expansion:
        approx = approx + component
    guess = np.clip(approx, -FP32_MAX, FP32_MAX).astype(np.float32)
    done = np.zeros(guess.shape, dtype=bool)
    for _ in range(8):
        up = np.nextafter(guess, np.float32(np.inf))
        down = np.nextafter(guess, np.float32(-np.inf))
        wide = guess.astype(np.float64)
        upper = np.where(np.isinf(up), wide + HALF_ULP_MAX, (wide + up.astype(np.float64)) / 2)
        lower = np.where(np.isinf(down), wide - HALF_ULP_MAX, (wide + down.astype(np.float64)) / 2)
        odd = (guess.view(np.uint32) & 1) == 1
        above = _sign(_grow(expansion, -upper))
        below = _sign(_grow(expansion, -lower))
        step_up = ~done & ((above > 0) | ((above == 0) & odd))
        step_down = ~done & ((below < 0) | ((below == 0) & odd))
        if not (step_up.any() or step_down.any()):
            return guess.astype(np.float64)
        guess = np.where(step_up, up, np.where(step_down, down, guess))
        done |= np.isinf(guess)
    raise AssertionError("FP32 rounding did not settle")


def accumulate(acc_bits, sums):
    """FP32 bits of round(acc + S * 2^E) for every output, one rounding per block result."""
    acc_bits = np.asarray(acc_bits, dtype=np.uint32)
    with np.errstate(over="ignore", invalid="ignore"):
        acc = acc_bits.view(np.float32).astype(np.float64)
        acc_nan, acc_inf = np.isnan(acc), np.isinf(acc)
        finite = np.where(acc_nan | acc_inf, 0.0, acc)

        # Exact sum as an expansion, then its nearest FP32 value
        expansion = [finite]
        for term, shift in sums.terms:
            expansion = _grow(expansion, np.ldexp(term, (sums.exp + shift).astype(np.int32)))
        total_sign = _sign(expansion)
        value = _round(expansion)
    bits = value.astype(np.float32).view(np.uint32)

    # An exact zero sum is +0, a negative sum that rounds to zero is -0
    bits = np.where(value == 0, np.where(total_sign < 0, np.uint32(0x80000000), np.uint32(0)), bits)

    # Infinities and NaN
    block_inf_bits = np.where(sums.inf_neg, np.uint32(fp32.FP32_NEG_INF), np.uint32(fp32.FP32_POS_INF))
    bits = np.where(sums.inf, block_inf_bits, bits)
    acc_neg = (acc_bits >> 31) == 1
    opposite = sums.inf & (sums.inf_neg != acc_neg)
    bits = np.where(acc_inf, np.where(opposite, np.uint32(fp32.FP32_QNAN), acc_bits), bits)
    bits = np.where(acc_nan | sums.nan, np.uint32(fp32.FP32_QNAN), bits)
    return bits.astype(np.uint32)


def gemm(fmt_a, fmt_b, a_codes, b_codes, a_scales, b_scales, k, bias_bits=None, out_bf16=False):
    """C[m][n] as FP32 (or BF16) bits. B is given N x K, the transpose of the usual operand."""
    if k < 1:
        raise ValueError("K must be at least 1")
    rows, cols = len(a_codes), len(b_codes)
    if rows == 0 or cols == 0:
        return [[] for _ in range(rows)]
    bias = np.zeros(cols, dtype=np.uint32) if bias_bits is None else np.array(bias_bits, dtype=np.uint32)
    acc = np.broadcast_to(bias, (rows, cols)).copy()
    for sums in block_sums(fmt_a, fmt_b, a_codes, b_codes, a_scales, b_scales, k):
        acc = accumulate(acc, sums)
    out = acc.tolist()
    if out_bf16:
        out = [[fp32.to_bf16(value) for value in row] for row in out]
    return out


def accumulate_block(acc_bits, result):
    """FP32 bits of round(acc + S * 2^E) for one BlockResult."""
    sums = BlockSums.from_ints([result.sum], [result.exp], [result.nan], [result.inf], [result.inf_neg])
    return int(accumulate([acc_bits], sums)[0])
