#!/usr/bin/env python3
"""Write the dot-product engine vectors, with expected results from the reference model.

Run from the repository root with PYTHONPATH=dv/model. Each beat is one block per engine
of a 4x4 grid: four A buses (rows), four B buses (columns) and the 16 expected results.
With --sparse the file holds 2:4 sparse beats, two compressed B blocks a bus with their
metadata words, mixed with dense and dual beats of the same pairs.
"""

import argparse
import os
import random

from czn_model import formats, sparse
from czn_model.formats import (
    FMT_E2M1,
    FMT_E2M3,
    FMT_E3M2,
    FMT_E4M3,
    FMT_E5M2,
    FMT_INT8,
    FORMATS,
    WIDTH,
    element,
)
from czn_model.gemm import BlockResult, block_dot

GRID = 4
BLOCK = formats.BLOCK_ELEMS
SUM_BITS = 70
EXP_BITS = 10
SCALE_NAN = formats.SCALE_NAN
RANDOM_BEATS = 4
DUAL_RANDOM_BEATS = 8


def codes_of_kind(fmt, kind):
    return [c for c in range(1 << WIDTH[fmt]) if element(fmt, c).kind == kind]


def negate(fmt, code):
    if fmt == FMT_INT8:
        return (-code) & 0xFF
    return code ^ (1 << (WIDTH[fmt] - 1))


def largest_code(fmt):
    finite = codes_of_kind(fmt, "finite")
    return max(finite, key=lambda c: element(fmt, c).steps)


def subnormal_codes(fmt):
    """Codes below the smallest normal (INT8 has none, so its small values stand in)."""
    if fmt == FMT_INT8:
        return [1, 2, 3, 0xFF, 0xFE]
    mant = formats.MANT_BITS[fmt]
    positive = list(range(1, 1 << mant))
    return positive + [negate(fmt, c) for c in positive]


class Block:
    """One operand block: 32 codes and its scale."""

    def __init__(self, fmt, codes, scale):
        self.fmt = fmt
        self.codes = list(codes)
        self.scale = scale


def pack(fmt, codes, rng, junk):
    """Bus bits of a block. Bits outside the elements get random junk when asked."""
    value = 0
    if fmt == FMT_E2M1:
        for i, c in enumerate(codes):
            value |= c << (4 * i)
        if junk:
            value |= rng.getrandbits(128) << 128
    else:
        for i, c in enumerate(codes):
            byte = c
            if WIDTH[fmt] == 6 and junk:
                byte |= rng.getrandbits(2) << 6
            value |= byte << (8 * i)
    return value


def random_scale(rng):
    choice = rng.random()
    if choice < 0.7:
        return rng.randint(110, 144)
    return rng.randint(0, 254)


def random_codes(fmt, rng, special_rate=0.0):
    finite = codes_of_kind(fmt, "finite")
    specials = codes_of_kind(fmt, "nan") + codes_of_kind(fmt, "inf")
    out = []
    for _ in range(BLOCK):
        if specials and rng.random() < special_rate:
            out.append(rng.choice(specials))
        else:
            out.append(rng.choice(finite))
    return out


def hex_signed(value, bits):
    return f"{value & ((1 << bits) - 1):0{(bits + 3) // 4}x}"


class Writer:
    def __init__(self, rng):
        self.rng = rng
        self.lines = []
        self.beats = 0
        self.pairs = set()
        self.sparse_pairs = set()

    def beat(self, fmt_a, fmt_b, rows, cols, dual=False, dual_rows=None, junk=False):
        """rows, cols: GRID Blocks each; dual_rows: the upper A blocks of the dual mode."""
        self.beats += 1
        self.pairs.add((fmt_a, fmt_b))
        self.lines.append(f"beat {fmt_a} {fmt_b} {int(dual)}")
        for i in range(GRID):
            data = pack(fmt_a, rows[i].codes, self.rng, junk and not dual)
            scale1 = self.rng.getrandbits(8)
            if dual:
                data |= pack(FMT_E2M1, dual_rows[i].codes, self.rng, False) << 128
                scale1 = dual_rows[i].scale
            self.lines.append(f"a {scale1:02x} {rows[i].scale:02x} {data:064x}")
        for j in range(GRID):
            data = pack(fmt_b, cols[j].codes, self.rng, junk)
            self.lines.append(f"b {self.rng.getrandbits(8):02x} {cols[j].scale:02x} {data:064x}")
        for i in range(GRID):
            for j in range(GRID):
                r0 = block_dot(fmt_a, fmt_b, rows[i].codes, cols[j].codes, rows[i].scale,
                               cols[j].scale)
                if dual:
                    r1 = block_dot(FMT_E2M1, FMT_E2M1, dual_rows[i].codes, cols[j].codes,
                                   dual_rows[i].scale, cols[j].scale)
                else:
                    r1 = None
                fields = [
                    "r",
                    str(int(dual)),
                ] + result_fields(r0) + result_fields(r1)
                self.lines.append(" ".join(fields))


    def sparse_beat(self, fmt_a, fmt_b, rows, halves, junk=False):
        """halves: GRID pairs of SparseBlocks, pipe 0 then pipe 1 of each B bus."""
        self.beats += 1
        self.sparse_pairs.add((fmt_a, fmt_b))
        self.lines.append(f"beat {fmt_a} {fmt_b} 0 1")
        for i in range(GRID):
            data = pack(fmt_a, rows[i].codes, self.rng, junk)
            self.lines.append(f"a {self.rng.getrandbits(8):02x} {rows[i].scale:02x} {data:064x}")
        for j in range(GRID):
            low, high = halves[j]
            data = pack_kept(fmt_b, low.kept, self.rng, junk) | pack_kept(fmt_b, high.kept, self.rng, junk) << 128
            self.lines.append(f"b {high.scale:02x} {low.scale:02x} {data:064x}")
        for j in range(GRID):
            low, high = halves[j]
            self.lines.append(f"m {meta_word(high.positions):08x} {meta_word(low.positions):08x}")
        for i in range(GRID):
            for j in range(GRID):
                results = [sparse_expected(fmt_a, fmt_b, rows[i], half) for half in halves[j]]
                self.lines.append(" ".join(["r", "1"] + result_fields(results[0]) + result_fields(results[1])))


def result_fields(result):
    if result is None:
        return ["0", "0", "0", "000", hex_signed(0, SUM_BITS)]
    return [
        str(int(result.nan)),
        str(int(result.inf)),
        str(int(result.inf_neg)),
        hex_signed(result.exp, EXP_BITS),
        hex_signed(result.sum, SUM_BITS),
    ]


def blocks(fmt, make_codes, scales):
    return [Block(fmt, make_codes(index), scales[index]) for index in range(GRID)]


def random_pair(w, fa, fb, beats, special_rate=0.0, junk=False):
    rng = w.rng
    for _ in range(beats):
        rows = blocks(fa, lambda _: random_codes(fa, rng, special_rate),
                      [random_scale(rng) for _ in range(GRID)])
        cols = blocks(fb, lambda _: random_codes(fb, rng, special_rate),
                      [random_scale(rng) for _ in range(GRID)])
        w.beat(fa, fb, rows, cols, junk=junk)


def directed_pair(w, fa, fb):
    rng = w.rng
    scales = [random_scale(rng) for _ in range(GRID)]

    # All-zero blocks, including negative zero where the format has one
    def zeros(fmt, index):
        return [negate(fmt, 0) if (fmt != FMT_INT8 and index % 2) else 0] * BLOCK

    w.beat(fa, fb, blocks(fa, lambda i: zeros(fa, i), scales),
           blocks(fb, lambda i: zeros(fb, i), scales[::-1]))

    # Largest magnitudes, all one sign or mixed, against the extreme scales
    def largest(fmt, index):
        code = largest_code(fmt)
        if index == 0:
            return [code] * BLOCK
        if index == 1:
            return [negate(fmt, code)] * BLOCK
        if fmt == FMT_INT8 and index == 2:
            return [0x80] * BLOCK
        return [rng.choice([code, negate(fmt, code)]) for _ in range(BLOCK)]

    w.beat(fa, fb, blocks(fa, lambda i: largest(fa, i), [254, 254, 0, 127]),
           blocks(fb, lambda i: largest(fb, i), [254, 0, 254, 127]))

    # Smallest magnitudes and subnormals
    def small(fmt, index):
        subs = subnormal_codes(fmt)
        if index == 0:
            return [1] * BLOCK
        return [rng.choice(subs + [0]) for _ in range(BLOCK)]

    w.beat(fa, fb, blocks(fa, lambda i: small(fa, i), [0, 127, 200, 54]),
           blocks(fb, lambda i: small(fb, i), [0, 127, 3, 254]))

    # NaN scales and the combined scale limits
    w.beat(fa, fb, blocks(fa, lambda _: random_codes(fa, rng), [0, 254, SCALE_NAN, 127]),
           blocks(fb, lambda _: random_codes(fb, rng), [0, 254, 127, SCALE_NAN]))

    # Cancellation to exact zero: A repeats each element in pairs, B negates the second
    def paired_a(_):
        codes = random_codes(fa, rng)
        return [codes[2 * (e // 2)] for e in range(BLOCK)]

    def paired_b(_):
        codes = [c if not (fb == FMT_INT8 and c == 0x80) else 0x7F for c in random_codes(fb, rng)]
        return [codes[e] if e % 2 == 0 else negate(fb, codes[e - 1]) for e in range(BLOCK)]

    w.beat(fa, fb, blocks(fa, paired_a, scales), blocks(fb, paired_b, scales))

    # Special elements where a format has them
    if codes_of_kind(fa, "nan") or codes_of_kind(fb, "nan"):
        special_beats(w, fa, fb)


def special_beats(w, fa, fb):
    """NaN and infinity elements, infinity times zero and opposite infinities."""
    rng = w.rng

    def inf_code(fmt, negative):
        codes = codes_of_kind(fmt, "inf")
        if not codes:
            return None
        return [c for c in codes if element(fmt, c).negative == negative][0]

    def nan_code(fmt):
        codes = codes_of_kind(fmt, "nan")
        return rng.choice(codes) if codes else None

    def nonzero(fmt):
        return rng.choice([c for c in codes_of_kind(fmt, "finite") if element(fmt, c).steps != 0])

    def variant(fmt, index):
        codes = [nonzero(fmt) for _ in range(BLOCK)]
        place = rng.randrange(BLOCK)
        pos = inf_code(fmt, False)
        neg = inf_code(fmt, True)
        nan = nan_code(fmt)
        if index == 0 and nan is not None:
            codes[place] = nan
        elif index == 1 and pos is not None:
            codes[place] = pos
        elif index == 2 and neg is not None:
            codes[place] = neg
            codes[(place + 5) % BLOCK] = neg
        elif index == 3:
            # Zeros where the other side may hold an infinity
            codes[3] = 0
            codes[place] = 0
        return codes

    rows = blocks(fa, lambda i: variant(fa, i), [random_scale(rng) for _ in range(GRID)])
    cols = blocks(fb, lambda i: variant(fb, i), [random_scale(rng) for _ in range(GRID)])
    w.beat(fa, fb, rows, cols)

    # Infinity against zero at one place, and opposite infinities
    for fmt_inf, fmt_other, inf_on_a in ((fa, fb, True), (fb, fa, False)):
        pos = inf_code(fmt_inf, False)
        neg = inf_code(fmt_inf, True)
        if pos is None:
            continue
        place = rng.randrange(BLOCK)
        inf_blocks = []
        for index in range(GRID):
            codes = [nonzero(fmt_inf) for _ in range(BLOCK)]
            if index == 0:
                codes[place] = pos
            elif index == 1:
                codes[place] = neg
            elif index == 2:
                codes[place] = pos
                codes[(place + 1) % BLOCK] = neg
            else:
                codes[place] = pos
                codes[(place + 1) % BLOCK] = pos
            inf_blocks.append(codes)
        other_blocks = []
        for index in range(GRID):
            codes = [nonzero(fmt_other) for _ in range(BLOCK)]
            if index == 0:
                codes[place] = 0
            elif index == 1:
                codes[place] = negate(fmt_other, codes[place])
            elif index == 2 and inf_code(fmt_other, True) is not None:
                codes[place] = inf_code(fmt_other, True)
            other_blocks.append(codes)
        inf_side = [Block(fmt_inf, c, random_scale(rng)) for c in inf_blocks]
        other_side = [Block(fmt_other, c, random_scale(rng)) for c in other_blocks]
        if inf_on_a:
            w.beat(fa, fb, inf_side, other_side)
        else:
            w.beat(fa, fb, other_side, inf_side)


def int8_special_beats(w, fa, fb):
    """MXINT8 against a format with special values, with the specials far apart in the block,
    so that they fall into different MXINT8 phases whichever elements a phase takes."""
    rng = w.rng
    other, int8_on_a = (fb, True) if fa == FMT_INT8 else (fa, False)
    nan = codes_of_kind(other, "nan")
    infs = codes_of_kind(other, "inf")
    pos = [c for c in infs if not element(other, c).negative]
    neg = [c for c in infs if element(other, c).negative]

    def finite(fmt):
        return rng.choice([c for c in codes_of_kind(fmt, "finite") if element(fmt, c).steps != 0])

    special_blocks = []
    int8_blocks = []
    for index in range(GRID):
        codes = [finite(other) for _ in range(BLOCK)]
        ints = [finite(FMT_INT8) for _ in range(BLOCK)]
        if index == 0 and pos and neg:
            codes[0], codes[16], codes[31] = pos[0], neg[0], pos[0]
        elif index == 1 and pos:
            codes[0] = pos[0]
            ints[0] = 0
        elif index == 2 and nan:
            codes[0] = nan[0]
        elif index == 3 and neg:
            codes[24] = neg[0]
            codes[7] = neg[0]
        special_blocks.append(Block(other, codes, random_scale(rng)))
        int8_blocks.append(Block(FMT_INT8, ints, random_scale(rng)))
    if int8_on_a:
        w.beat(fa, fb, int8_blocks, special_blocks)
    else:
        w.beat(fa, fb, special_blocks, int8_blocks)


def dual_beats(w):
    """E2M1 by E2M1 in the dual mode, with a distinct scale on every row."""
    rng = w.rng
    fmt = FMT_E2M1
    for beat in range(DUAL_RANDOM_BEATS):
        scales0 = [random_scale(rng) for _ in range(GRID)]
        scales1 = [(s + 1 + rng.randrange(60)) % 255 for s in scales0]
        if beat == 0:
            scales0, scales1 = [127, 127, 0, 254], [130, 0, 254, SCALE_NAN]
        rows = blocks(fmt, lambda _: random_codes(fmt, rng), scales0)
        upper = blocks(fmt, lambda _: random_codes(fmt, rng), scales1)
        cols = blocks(fmt, lambda _: random_codes(fmt, rng),
                      [random_scale(rng) for _ in range(GRID)])
        if beat == 1:
            cols[3].scale = SCALE_NAN
        w.beat(fmt, fmt, rows, cols, dual=True, dual_rows=upper)

    # Largest and zero blocks in both halves
    largest = largest_code(fmt)
    rows = [Block(fmt, [largest] * BLOCK, 254), Block(fmt, [0] * BLOCK, 1),
            Block(fmt, [negate(fmt, largest)] * BLOCK, 127), Block(fmt, [1] * BLOCK, 0)]
    upper = [Block(fmt, [negate(fmt, largest)] * BLOCK, 0), Block(fmt, [largest] * BLOCK, 254),
             Block(fmt, [0] * BLOCK, 127), Block(fmt, [9] * BLOCK, 200)]
    cols = [Block(fmt, [largest] * BLOCK, 254), Block(fmt, [negate(fmt, largest)] * BLOCK, 0),
            Block(fmt, [1] * BLOCK, 127), Block(fmt, [0] * BLOCK, 127)]
    w.beat(fmt, fmt, rows, cols, dual=True, dual_rows=upper)


# 2:4 sparse beats

KEPT = BLOCK // 2
SPARSE_RANDOM_BEATS = 3
# Elements of a partial last block, as opf leaves them after masking past K
PARTIAL_K = (13, 30, 1, 17, 6, 31, 2, 19, 27, 5, 22, 9)
PARTIAL_K_ALIGNED = (4, 12, 20, 28, 8, 24)


class SparseBlock:
    """One compressed B block: 16 kept codes, the position of each in its group, and the scale."""

    def __init__(self, fmt, kept, positions, scale):
        self.fmt = fmt
        self.kept = list(kept)
        self.positions = list(positions)
        self.scale = scale

    def k_position(self, e):
        return 4 * (e // 2) + self.positions[e]


def meta_word(positions):
    word = 0
    for e, position in enumerate(positions):
        word |= position << (2 * e)
    return word


def pack_kept(fmt, kept, rng, junk):
    """One half of a sparse B bus: kept bytes, or kept nibbles in its low 64 bits."""
    value = 0
    if fmt == FMT_E2M1:
        for e, code in enumerate(kept):
            value |= code << (4 * e)
        if junk:
            value |= rng.getrandbits(64) << 64
    else:
        for e, code in enumerate(kept):
            byte = code
            if WIDTH[fmt] == 6 and junk:
                byte |= rng.getrandbits(2) << 6
            value |= byte << (8 * e)
    return value


def kept_pairs_dot(fmt_a, fmt_b, row, block):
    """Our own sparse block: the dense block of the 16 (named A, kept B) pairs padded with zero
    pairs, then NaN for a NaN or an infinity in A at a position that no kept element names."""
    a_codes = [row.codes[block.k_position(e)] for e in range(KEPT)] + [0] * KEPT
    b_codes = block.kept + [0] * KEPT
    result = block_dot(fmt_a, fmt_b, a_codes, b_codes, row.scale, block.scale)
    named = {block.k_position(e) for e in range(KEPT)}
    pruned_special = any(element(fmt_a, row.codes[p]).kind != "finite" for p in range(BLOCK) if p not in named)
    if pruned_special and not result.nan:
        return BlockResult(0, result.exp, nan=True)
    return result


def sparse_expected(fmt_a, fmt_b, row, block):
    """The reference model's block, which must agree with our own."""
    result = sparse.sparse_block(fmt_a, fmt_b, row.codes, block.kept, meta_word(block.positions), row.scale,
                                 block.scale)
    if result != kept_pairs_dot(fmt_a, fmt_b, row, block):
        raise SystemExit(f"sparse block models disagree: {fmt_a} x {fmt_b}, meta {meta_word(block.positions):08x}")
    return result


def random_positions(rng, kind):
    """Positions of the 16 kept elements: two distinct in increasing order as the quantizer
    writes them, any two values (repeats and either order), or one position twice a group."""
    positions = []
    for _ in range(KEPT // 2):
        if kind == "pruned":
            positions += sorted(rng.sample(range(4), 2))
        elif kind == "repeated":
            positions += [rng.randrange(4)] * 2
        else:
            positions += [rng.randrange(4), rng.randrange(4)]
    return positions


def sparse_halves(fmt, make_kept, make_positions, scales):
    return [tuple(SparseBlock(fmt, make_kept(2 * j + h), make_positions(2 * j + h), scales[2 * j + h])
                  for h in range(2)) for j in range(GRID)]


def random_sparse(w, fa, fb, kind, special_rate=0.0, junk=False):
    rng = w.rng
    rows = blocks(fa, lambda _: random_codes(fa, rng, special_rate), [random_scale(rng) for _ in range(GRID)])
    halves = sparse_halves(fb, lambda _: random_codes(fb, rng, special_rate)[:KEPT],
                           lambda index: random_positions(rng, "repeated" if kind == "mixed" and index % 3 == 0
                                                          else "any" if kind == "mixed" else kind),
                           [random_scale(rng) for _ in range(2 * GRID)])
    w.sparse_beat(fa, fb, rows, halves, junk=junk)


def masked_sparse(w, fa, fb, count):
    """A last block of count elements: A past K is zero, and so is a kept element whose position
    lies past K, whatever the metadata says."""
    rng = w.rng
    rows = blocks(fa, lambda _: random_codes(fa, rng), [random_scale(rng) for _ in range(GRID)])
    for row in rows:
        row.codes = [c if p < count else 0 for p, c in enumerate(row.codes)]
    halves = sparse_halves(fb, lambda _: random_codes(fb, rng)[:KEPT], lambda _: random_positions(rng, "any"),
                           [random_scale(rng) for _ in range(2 * GRID)])
    unmasked = [[list(half.kept) for half in pair] for pair in halves]
    for pair in halves:
        for half in pair:
            half.kept = [c if half.k_position(e) < count else 0 for e, c in enumerate(half.kept)]

    # The model masks by K itself, and must give the same result from the unmasked kept elements
    for row in rows:
        for pair, originals in zip(halves, unmasked):
            for half, kept in zip(pair, originals):
                if (sparse.sparse_block(fa, fb, row.codes, kept, meta_word(half.positions), row.scale, half.scale, k=count)
                        != sparse_expected(fa, fb, row, half)):
                    raise SystemExit(f"masking past K disagrees with the model: {fa} x {fb}, K {count}")
    w.sparse_beat(fa, fb, rows, halves)


def directed_sparse(w, fa, fb):
    rng = w.rng

    def zeros(fmt, index):
        return [negate(fmt, 0) if (fmt != FMT_INT8 and index % 2) else 0] * BLOCK

    # Zero blocks on either side, negative zeros included
    rows = blocks(fa, lambda i: zeros(fa, i) if i in (0, 2) else random_codes(fa, rng),
                  [random_scale(rng) for _ in range(GRID)])
    halves = sparse_halves(fb, lambda i: zeros(fb, i)[:KEPT] if i in (0, 3, 6, 7) else random_codes(fb, rng)[:KEPT],
                           lambda _: random_positions(rng, "any"), [random_scale(rng) for _ in range(2 * GRID)])
    w.sparse_beat(fa, fb, rows, halves)

    # Largest magnitudes against the extreme scales
    def largest(fmt, index):
        code = largest_code(fmt)
        if index % 4 == 0:
            return [code] * BLOCK
        if index % 4 == 1:
            return [negate(fmt, code)] * BLOCK
        if fmt == FMT_INT8 and index % 4 == 2:
            return [0x80] * BLOCK
        return [rng.choice([code, negate(fmt, code)]) for _ in range(BLOCK)]

    rows = blocks(fa, lambda i: largest(fa, i), [254, 254, 0, 127])
    halves = sparse_halves(fb, lambda i: largest(fb, i)[:KEPT], lambda i: random_positions(rng, "repeated" if i % 2 else "pruned"),
                           [254, 0, 254, 127, 254, 254, 0, 1])
    w.sparse_beat(fa, fb, rows, halves)

    # NaN scales on A, on either half of a B bus, and the combined scale limits
    rows = blocks(fa, lambda _: random_codes(fa, rng), [0, 254, SCALE_NAN, 127])
    halves = sparse_halves(fb, lambda _: random_codes(fb, rng)[:KEPT], lambda _: random_positions(rng, "pruned"),
                           [0, 254, SCALE_NAN, 127, 254, 0, 127, SCALE_NAN])
    w.sparse_beat(fa, fb, rows, halves)

    # Exact cancellation: both kept elements of a group name one A element and have opposite signs
    def cancelling(_):
        codes = [c if not (fb == FMT_INT8 and c == 0x80) else 0x7F for c in random_codes(fb, rng)[:KEPT]]
        return [codes[e] if e % 2 == 0 else negate(fb, codes[e - 1]) for e in range(KEPT)]

    rows = blocks(fa, lambda _: random_codes(fa, rng), [random_scale(rng) for _ in range(GRID)])
    halves = sparse_halves(fb, cancelling, lambda _: random_positions(rng, "repeated"),
                           [random_scale(rng) for _ in range(2 * GRID)])
    w.sparse_beat(fa, fb, rows, halves)

    if codes_of_kind(fa, "nan") or codes_of_kind(fb, "nan"):
        sparse_special_beat(w, fa, fb)


def sparse_special_beat(w, fa, fb):
    """NaN and infinities at kept and pruned positions. Position 1 of group g0 (P) and position 2 of
    group g1 (Q) carry the A specials, and every half names or skips them in its own way."""
    rng = w.rng
    g0, g1 = rng.sample(range(KEPT // 2), 2)
    p_pos, q_pos = 4 * g0 + 1, 4 * g1 + 2

    def special(fmt, kind, negative=False):
        codes = [c for c in codes_of_kind(fmt, kind) if element(fmt, c).negative == negative]
        return codes[0] if codes else None

    def nonzero(fmt, negative=None):
        return rng.choice([c for c in codes_of_kind(fmt, "finite") if element(fmt, c).steps != 0
                           and (negative is None or element(fmt, c).negative == negative)])

    a_inf, a_neg_inf, a_nan = special(fa, "inf"), special(fa, "inf", True), special(fa, "nan")
    rows = []
    for index in range(GRID):
        codes = [nonzero(fa) for _ in range(BLOCK)]
        if index == 0:
            codes[p_pos] = a_inf if a_inf is not None else a_nan if a_nan is not None else codes[p_pos]
        elif index == 1 and a_nan is not None:
            codes[p_pos] = a_nan
        elif index == 2 and a_inf is not None:
            codes[p_pos], codes[q_pos] = a_neg_inf, a_inf
        elif index == 3:
            codes[p_pos] = 0
        rows.append(Block(fa, codes, random_scale(rng)))

    b_inf, b_neg_inf, b_nan = special(fb, "inf"), special(fb, "inf", True), special(fb, "nan")
    halves = []
    for index in range(2 * GRID):
        kept = [nonzero(fb) for _ in range(KEPT)]
        positions = random_positions(rng, "pruned")
        if index == 0:
            positions[2 * g0:2 * g0 + 2] = [1, 3]
        elif index == 1:
            positions[2 * g0:2 * g0 + 2] = [0, 2]
        elif index == 2:
            positions[2 * g0:2 * g0 + 2] = [1, 2]
            kept[2 * g0] = 0
        elif index == 3:
            positions[2 * g0:2 * g0 + 2] = [1, 1]
            kept[2 * g0] = nonzero(fb, negative=False)
            kept[2 * g0 + 1] = nonzero(fb, negative=False)
        elif index == 4:
            kept[5] = b_inf if b_inf is not None else b_nan if b_nan is not None else kept[5]
        elif index == 5 and b_nan is not None:
            kept[9] = b_nan
        elif index == 6:
            positions[2 * g0:2 * g0 + 2] = [1, 3]
            positions[2 * g1:2 * g1 + 2] = [2, 3]
        elif index == 7:
            positions[2 * g0:2 * g0 + 2] = [1, 2]
            if b_neg_inf is not None:
                kept[2 * g0] = b_neg_inf
        halves.append(SparseBlock(fb, kept, positions, random_scale(rng)))
    w.sparse_beat(fa, fb, rows, [(halves[2 * j], halves[2 * j + 1]) for j in range(GRID)])


def sparse_pair(w, fa, fb, index):
    """Every sparse beat of one pair, then a dense and a sparse beat so that the grid sees a
    sparse block straight after a dense one and the other way round."""
    random_sparse(w, fa, fb, "pruned")
    random_sparse(w, fa, fb, "mixed")
    random_sparse(w, fa, fb, "any", junk=True)
    if fa in (FMT_E4M3, FMT_E5M2) or fb in (FMT_E4M3, FMT_E5M2):
        random_sparse(w, fa, fb, "mixed", special_rate=0.03)
    directed_sparse(w, fa, fb)
    masked_sparse(w, fa, fb, PARTIAL_K[index % len(PARTIAL_K)])
    masked_sparse(w, fa, fb, PARTIAL_K_ALIGNED[index % len(PARTIAL_K_ALIGNED)])
    random_pair(w, fa, fb, 1)
    random_sparse(w, fa, fb, "mixed")
    random_pair(w, fa, fb, 1)


def sparse_vectors(w):
    for index, (fa, fb) in enumerate((fa, fb) for fa in FORMATS for fb in FORMATS):
        sparse_pair(w, fa, fb, index)

    # E2M1 by E2M1 runs sparse with dual off, so the dual mode and the sparse mode share pipe 1
    # from one cycle to the next
    fmt = FMT_E2M1
    for _ in range(2):
        rows = blocks(fmt, lambda _: random_codes(fmt, w.rng), [random_scale(w.rng) for _ in range(GRID)])
        upper = blocks(fmt, lambda _: random_codes(fmt, w.rng), [random_scale(w.rng) for _ in range(GRID)])
        cols = blocks(fmt, lambda _: random_codes(fmt, w.rng), [random_scale(w.rng) for _ in range(GRID)])
        w.beat(fmt, fmt, rows, cols, dual=True, dual_rows=upper)
        random_sparse(w, fmt, fmt, "mixed")

    # MXINT8 sparse beside a full-rate sparse pair, both orders
    for fa, fb in ((FMT_INT8, FMT_E4M3), (FMT_E5M2, FMT_E2M3), (FMT_INT8, FMT_INT8), (FMT_E2M1, FMT_E3M2)):
        random_sparse(w, fa, fb, "mixed")


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("--out", help="vector file (default dv/tests/cases/dpe/vectors.hex, "
                        "or vectors_sparse.hex with --sparse)")
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--sparse", action="store_true", help="write the 2:4 sparse vectors")
    args = parser.parse_args()
    out_path = args.out or f"dv/tests/cases/dpe/vectors{'_sparse' if args.sparse else ''}.hex"

    w = Writer(random.Random(args.seed))
    if args.sparse:
        sparse_vectors(w)
        if len(w.sparse_pairs) != len(FORMATS) ** 2:
            raise SystemExit(f"only {len(w.sparse_pairs)} sparse format pairs written")
    else:
        for fa in FORMATS:
            for fb in FORMATS:
                random_pair(w, fa, fb, RANDOM_BEATS)
                random_pair(w, fa, fb, 1, junk=True)
                directed_pair(w, fa, fb)
                if fa in (FMT_E4M3, FMT_E5M2) or fb in (FMT_E4M3, FMT_E5M2):
                    random_pair(w, fa, fb, 1, special_rate=0.02)
                    if FMT_INT8 in (fa, fb):
                        int8_special_beats(w, fa, fb)
        dual_beats(w)
        if len(w.pairs) != len(FORMATS) ** 2:
            raise SystemExit(f"only {len(w.pairs)} format pairs written")

    os.makedirs(os.path.dirname(out_path), exist_ok=True)
    with open(out_path, "w", encoding="ascii") as out:
        out.write("# generated by dv/dpe/gen_vectors.py" + (" --sparse" if args.sparse else "") + "\n")
        out.write(f"# {w.beats} beats of {GRID}x{GRID} blocks, seed {args.seed}\n")
        out.write("\n".join(w.lines) + "\n")
    print(f"{out_path}: {w.beats} beats, {len(w.pairs | w.sparse_pairs)} format pairs")


if __name__ == "__main__":
    main()
