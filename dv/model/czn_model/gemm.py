"""Exact MX block dot products and the GEMM built from them."""

from dataclasses import dataclass

from . import fp32
from .formats import BLOCK_ELEMS, LSB_EXP, SCALE_BIAS, SCALE_NAN, element

SUM_BITS = 70


@dataclass(frozen=True)
class BlockResult:
    sum: int
    exp: int
    nan: bool = False
    inf: bool = False
    inf_neg: bool = False


def block_dot(fmt_a, fmt_b, a_codes, b_codes, xa, xb):
    """Exact sum of 32 element products with both scales folded into the exponent."""
    if len(a_codes) != BLOCK_ELEMS or len(b_codes) != BLOCK_ELEMS:
        raise ValueError("a block holds exactly 32 elements")
    exp = LSB_EXP[fmt_a] + LSB_EXP[fmt_b] + (xa - SCALE_BIAS) + (xb - SCALE_BIAS)

    total = 0
    nan = xa == SCALE_NAN or xb == SCALE_NAN
    inf_pos = False
    inf_neg = False
    for code_a, code_b in zip(a_codes, b_codes):
        a = element(fmt_a, code_a)
        b = element(fmt_b, code_b)
        if a.kind == "nan" or b.kind == "nan":
            nan = True
        elif a.kind == "inf" or b.kind == "inf":
            # Infinity times zero has no value
            if (a.kind == "finite" and a.steps == 0) or (b.kind == "finite" and b.steps == 0):
                nan = True
            elif a.negative != b.negative:
                inf_neg = True
            else:
                inf_pos = True
        else:
            total += a.steps * b.steps

    if nan or (inf_pos and inf_neg):
        return BlockResult(0, exp, nan=True)
    if inf_pos or inf_neg:
        return BlockResult(0, exp, inf=True, inf_neg=inf_neg)
    assert -(1 << (SUM_BITS - 1)) <= total < (1 << (SUM_BITS - 1))
    return BlockResult(total, exp)


def _masked_block(codes, block, k):
    start = block * BLOCK_ELEMS
    out = []
    for index in range(start, start + BLOCK_ELEMS):
        out.append(codes[index] if index < k and index < len(codes) else 0)
    return out


def dot(fmt_a, fmt_b, a_row, b_row, a_scales, b_scales, k, bias_bits=0):
    """FP32 bits of one output: bias, then one rounding per K block in order."""
    acc = bias_bits
    for block in range((k + BLOCK_ELEMS - 1) // BLOCK_ELEMS):
        result = block_dot(
            fmt_a,
            fmt_b,
            _masked_block(a_row, block, k),
            _masked_block(b_row, block, k),
            a_scales[block],
            b_scales[block],
        )
        acc = fp32.accumulate(acc, result)
    return acc


def gemm(fmt_a, fmt_b, a_codes, b_codes, a_scales, b_scales, k, bias_bits=None, out_bf16=False):
    """C[m][n] as FP32 (or BF16) bits. B is given N x K, the transpose of the usual operand."""
    if k < 1:
        raise ValueError("K must be at least 1")
    out = []
    for m, a_row in enumerate(a_codes):
        row = []
        for n, b_row in enumerate(b_codes):
            bias = 0 if bias_bits is None else bias_bits[n]
            value = dot(fmt_a, fmt_b, a_row, b_row, a_scales[m], b_scales[n], k, bias)
            row.append(fp32.to_bf16(value) if out_bf16 else value)
        out.append(row)
    return out
