"""2:4 structured sparsity: compressed B blocks, their metadata words, the sparse GEMM and pruning.

Functions other units use, with stable signatures:

    positions(word) -> [16 K positions within the block]
    meta_word(positions) -> word
    compress_block(codes, keep=None) -> (kept, word)
    decompress_block(kept, word) -> codes
    compress(rows, k, keep=None) -> (kept_rows, meta_rows)
    decompress(kept_rows, meta_rows, k) -> rows
    block_sums(fmt_a, fmt_b, a_codes, b_kept, b_meta, a_scales, b_scales, k) -> [gemm.BlockSums]
    sparse_block(fmt_a, fmt_b, a_codes, kept, word, xa, xb, k=32) -> gemm.BlockResult
    gemm(fmt_a, fmt_b, a_codes, b_kept, b_meta, a_scales, b_scales, k, bias_bits=None, out_bf16=False)
    prune_keep(values, n=None) -> [bool per element]
    prune(values, n=None) -> [FP32 bits]
    prune_matrix(matrix, n=None) -> [[FP32 bits]]

Codes are element codes as in formats. A kept row holds 16 codes a K block, a metadata row one
32-bit word a K block.
"""

import numpy as np

from . import fp32
from .formats import BLOCK_ELEMS, LSB_EXP, SCALE_BIAS, SCALE_NAN
from .gemm import STEPS, IS_NAN, IS_INF, IS_NEGATIVE, BlockSums, BlockResult, _limbs, accumulate

GROUP = 4
KEPT = BLOCK_ELEMS // 2
GROUPS = BLOCK_ELEMS // GROUP
META_ZERO_ROW = 0x44444444
META_STRIDE_UNIT = 128
# Two K blocks of a group share one aligned window, read with one request on the large build
META_ADDR_ALIGN = 2 * META_STRIDE_UNIT


def _blocks(count):
    return -(-count // BLOCK_ELEMS)


# Metadata words

def positions(word):
    """K position within the block of each of the 16 kept elements."""
    return [GROUP * (e // 2) + ((word >> (2 * e)) & 3) for e in range(KEPT)]


def meta_word(block_positions):
    """Metadata word of 16 kept K positions within a block, two per group in group order."""
    if len(block_positions) != KEPT:
        raise ValueError("a compressed block holds 16 kept elements")
    word = 0
    for e, position in enumerate(block_positions):
        if position // GROUP != e // 2:
            raise ValueError(f"kept element {e} names position {position} outside its group")
        word |= (position % GROUP) << (2 * e)
    return word


def has_repeats(word):
    """True when some group names one position twice."""
    return any((word >> (4 * g)) & 3 == (word >> (4 * g + 2)) & 3 for g in range(GROUPS))


# Compression

def compress_block(codes, keep=None):
    """Kept codes and metadata word of one dense block of 32 codes.

    Without keep, the elements whose code is not 0 are kept and a group with fewer than two fills
    up with its lowest free positions, so a zero group keeps positions 0 and 1. With keep (32
    flags, exactly two set a group) those positions are kept whatever their codes.
    """
    codes = list(codes) + [0] * (BLOCK_ELEMS - len(codes))
    if len(codes) != BLOCK_ELEMS:
        raise ValueError("a block holds at most 32 elements")
    kept, chosen = [], []
    for g in range(GROUPS):
        group = range(GROUP * g, GROUP * g + GROUP)
        if keep is None:
            picked = [p for p in group if codes[p] != 0]
            if len(picked) > 2:
                raise ValueError(f"group {g} has {len(picked)} nonzero elements")
            picked += [p for p in group if p not in picked][:2 - len(picked)]
        else:
            picked = [p for p in group if keep[p]]
            if len(picked) != 2:
                raise ValueError(f"group {g} keeps {len(picked)} elements")
        picked.sort()
        chosen += picked
        kept += [codes[p] for p in picked]
    return kept, meta_word(chosen)


def decompress_block(kept, word):
    """Dense block of 32 codes, pruned positions 0. Repeated positions have no dense form."""
    if len(kept) != KEPT:
        raise ValueError("a compressed block holds 16 kept elements")
    if has_repeats(word):
        raise ValueError(f"metadata {word:#010x} repeats a position")
    codes = [0] * BLOCK_ELEMS
    for code, position in zip(kept, positions(word)):
        codes[position] = code
    return codes


def compress(rows, k, keep=None):
    """Kept rows (16 codes a block) and metadata rows of dense rows of K codes."""
    blocks = _blocks(k)
    kept_rows, meta_rows = [], []
    for index, row in enumerate(rows):
        row = list(row[:k]) + [0] * (blocks * BLOCK_ELEMS - min(k, len(row)))
        kept_row, meta_row = [], []
        for kb in range(blocks):
            span = slice(BLOCK_ELEMS * kb, BLOCK_ELEMS * (kb + 1))
            kept, word = compress_block(row[span], None if keep is None else keep[index][span])
            kept_row += kept
            meta_row.append(word)
        kept_rows.append(kept_row)
        meta_rows.append(meta_row)
    return kept_rows, meta_rows


def decompress(kept_rows, meta_rows, k):
    """Dense rows of K codes."""
    rows = []
    for kept_row, meta_row in zip(kept_rows, meta_rows):
        row = []
        for kb in range(_blocks(k)):
            row += decompress_block(kept_row[KEPT * kb:KEPT * (kb + 1)], meta_row[kb])
        rows.append(row[:k])
    return rows


# Sparse block results

def _kept_positions(b_meta, rows, blocks):
    """Absolute K position of every kept element, rows x blocks x 16."""
    words = np.zeros((rows, blocks), dtype=np.int64)
    for n, meta_row in enumerate(b_meta):
        words[n, :] = meta_row[:blocks]
    e = np.arange(KEPT)
    within = GROUP * (e // 2) + ((words[:, :, None] >> (2 * e)) & 3)
    return within + BLOCK_ELEMS * np.arange(blocks)[None, :, None]


def block_sums(fmt_a, fmt_b, a_codes, b_kept, b_meta, a_scales, b_scales, k):
    """Every block result of C = A B^T with B sparse, one gemm.BlockSums per K block.

    We scatter the kept elements back onto their positions as per-position totals and counts,
    which stays linear when a group names one position twice, and then evaluate the rule with
    matrix products as the dense model does. A is M x K codes, b_kept N x 16 codes a block.
    """
    blocks = _blocks(k)
    rows, cols = len(a_codes), len(b_kept)
    width = blocks * BLOCK_ELEMS

    # A, zero past K
    a = np.zeros((rows, width), dtype=np.int64)
    for m, row in enumerate(a_codes):
        count = min(k, len(row))
        a[m, :count] = row[:count]

    # Kept B elements, masked by position past K
    kept = np.zeros((cols, blocks * KEPT), dtype=np.int64)
    for n, row in enumerate(b_kept):
        count = min(blocks * KEPT, len(row))
        kept[n, :count] = row[:count]
    kept = kept.reshape(cols, blocks, KEPT)
    where = _kept_positions(b_meta, cols, blocks)
    kept = np.where(where < k, kept, 0)

    # Per-position totals and counts of the kept elements
    steps = STEPS[fmt_b][kept]
    b_inf, b_nan, b_neg = IS_INF[fmt_b][kept], IS_NAN[fmt_b][kept], IS_NEGATIVE[fmt_b][kept]
    b_zero = (steps == 0) & ~b_inf & ~b_nan
    column = np.broadcast_to(np.arange(cols)[:, None, None], where.shape)

    def scatter(values):
        out = np.zeros((cols, width), dtype=np.int64)
        np.add.at(out, (column, where), values.astype(np.int64))
        return out

    weight = scatter(steps)
    named = scatter(np.ones_like(steps))
    zero_or_pruned = scatter(b_zero) + (named == 0)
    b_inf_count = scatter(b_inf)
    b_nan_any = scatter(b_nan).reshape(cols, blocks, BLOCK_ELEMS).any(axis=2)
    b_pos_any, b_neg_any = scatter(~b_zero & ~b_nan & ~b_neg), scatter(~b_zero & ~b_nan & b_neg)
    b_pos_finite, b_neg_finite = (scatter(~b_zero & ~b_nan & ~b_inf & ~b_neg),
                                  scatter(~b_zero & ~b_nan & ~b_inf & b_neg))

    def per_block(matrix):
        return matrix.reshape(matrix.shape[0], blocks, BLOCK_ELEMS).transpose(1, 0, 2)

    def count(a_set, b_counts):
        return np.matmul(per_block(a_set).astype(np.float64),
                         per_block(b_counts).transpose(0, 2, 1).astype(np.float64))

    # Exact sums in three terms
    a_steps = STEPS[fmt_a][a]
    a_high, a_low = (per_block(limb) for limb in _limbs(a_steps))
    w_high, w_low = (per_block(limb).transpose(0, 2, 1) for limb in _limbs(weight))
    terms = ((np.matmul(a_high, w_high), 32), (np.matmul(a_high, w_low) + np.matmul(a_low, w_high), 16),
             (np.matmul(a_low, w_low), 0))

    # Combined scale
    xa = np.array(a_scales, dtype=np.int64).reshape(rows, -1)[:, :blocks].T
    xb = np.array(b_scales, dtype=np.int64).reshape(cols, -1)[:, :blocks].T
    exp = LSB_EXP[fmt_a] + LSB_EXP[fmt_b] + xa[:, :, None] + xb[:, None, :] - 2 * SCALE_BIAS

    # NaN elements and scales, infinity times zero, pruned positions included
    a_inf, a_nan, a_neg = IS_INF[fmt_a][a], IS_NAN[fmt_a][a], IS_NEGATIVE[fmt_a][a]
    a_zero = (a_steps == 0) & ~a_inf & ~a_nan
    nan = per_block(a_nan).any(axis=2)[:, :, None] | b_nan_any.T[:, None, :]
    nan |= (xa == SCALE_NAN)[:, :, None] | (xb == SCALE_NAN)[:, None, :]
    nan |= (count(a_inf, zero_or_pruned) + count(a_zero, b_inf_count)) > 0

    # Signs of the infinite products
    a_pos_any, a_neg_any = ~a_zero & ~a_nan & ~a_neg, ~a_zero & ~a_nan & a_neg
    a_pos_finite, a_neg_finite = a_pos_any & ~a_inf, a_neg_any & ~a_inf
    positive = (count(a_pos_any, b_pos_any) + count(a_neg_any, b_neg_any)
                - count(a_pos_finite, b_pos_finite) - count(a_neg_finite, b_neg_finite))
    negative = (count(a_pos_any, b_neg_any) + count(a_neg_any, b_pos_any)
                - count(a_pos_finite, b_neg_finite) - count(a_neg_finite, b_pos_finite))
    nan |= (positive > 0) & (negative > 0)
    inf = ((positive > 0) | (negative > 0)) & ~nan

    return [BlockSums(tuple((term[block], shift) for term, shift in terms), exp[block], nan[block],
                      inf[block], negative[block] > 0) for block in range(blocks)]


def sparse_block(fmt_a, fmt_b, a_codes, kept, word, xa, xb, k=BLOCK_ELEMS):
    """Exact value of one sparse block, 32 A codes against 16 kept codes; positions >= k masked."""
    if len(a_codes) != BLOCK_ELEMS or len(kept) != KEPT:
        raise ValueError("a sparse block takes 32 A codes and 16 kept codes")
    sums = block_sums(fmt_a, fmt_b, [a_codes], [kept], [[word]], [[xa]], [[xb]], k)[0]
    exp = int(sums.exp[0, 0])
    if sums.nan[0, 0]:
        return BlockResult(0, exp, nan=True)
    if sums.inf[0, 0]:
        return BlockResult(0, exp, inf=True, inf_neg=bool(sums.inf_neg[0, 0]))
    return BlockResult(sum(int(term[0, 0]) << shift for term, shift in sums.terms), exp)


def gemm(fmt_a, fmt_b, a_codes, b_kept, b_meta, a_scales, b_scales, k, bias_bits=None, out_bf16=False):
    """C[m][n] as FP32 (or BF16) bits with B given N x K compressed."""
    if k < 1:
        raise ValueError("K must be at least 1")
    rows, cols = len(a_codes), len(b_kept)
    if rows == 0 or cols == 0:
        return [[] for _ in range(rows)]
    bias = np.zeros(cols, dtype=np.uint32) if bias_bits is None else np.array(bias_bits, dtype=np.uint32)
    acc = np.broadcast_to(bias, (rows, cols)).copy()
    for sums in block_sums(fmt_a, fmt_b, a_codes, b_kept, b_meta, a_scales, b_scales, k):
        acc = accumulate(acc, sums)
    out = acc.tolist()
    if out_bf16:
        out = [[fp32.to_bf16(value) for value in row] for row in out]
    return out


# Pruning

def _rank_key(bits):
    """Magnitude order of FP32 bits, every NaN equal and above infinity."""
    magnitude = bits & 0x7FFFFFFF
    return 0x7F800001 if magnitude > 0x7F800000 else magnitude


def prune_keep(values, n=None):
    """Kept flags of a row of FP32 bits, padded with +0 to whole groups (and past n if given).

    Each group of four keeps its two largest magnitudes, and of equal magnitudes the lower
    position wins, -0 and +0 being equal.
    """
    values = list(values) if n is None else list(values[:n])
    values += [0] * (-len(values) % GROUP)
    keep = []
    for start in range(0, len(values), GROUP):
        keys = [_rank_key(v) for v in values[start:start + GROUP]]
        for i, key in enumerate(keys):
            above = sum(1 for j, other in enumerate(keys) if other > key or (other == key and j < i))
            keep.append(above < 2)
    return keep


def prune(values, n=None):
    """Pruned row of FP32 bits, the dropped elements +0, padded to whole groups."""
    keep = prune_keep(values, n)
    padded = list(values[:len(keep)]) + [0] * (len(keep) - len(values[:len(keep)]))
    return [(v & 0xFFFFFFFF) if kept else 0 for v, kept in zip(padded, keep)]


def prune_matrix(matrix, n=None):
    """Every row of an M x N matrix of FP32 bits pruned, keeping its length."""
    out = []
    for row in matrix:
        length = len(row) if n is None else n
        out.append(prune(row, length)[:len(row)] + [0] * max(0, len(row) - length))
    return out
