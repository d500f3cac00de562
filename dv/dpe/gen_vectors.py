#!/usr/bin/env python3
"""Write the dot-product engine vectors, with expected results from the reference model.

Run from the repository root with PYTHONPATH=dv/model. Each beat is one block per engine
of a 4x4 grid: four A buses (rows), four B buses (columns) and the 16 expected results.
"""

import argparse
import os
import random

from czn_model import formats
from czn_model.formats import (
    FMT_E2M1,
    FMT_E4M3,
    FMT_E5M2,
    FMT_INT8,
    FORMATS,
    WIDTH,
    element,
)
from czn_model.gemm import block_dot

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


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("--out", default="dv/tests/cases/dpe/vectors.hex")
    parser.add_argument("--seed", type=int, default=1)
    args = parser.parse_args()

    w = Writer(random.Random(args.seed))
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

    os.makedirs(os.path.dirname(args.out), exist_ok=True)
    with open(args.out, "w", encoding="ascii") as out:
        out.write("# generated by dv/dpe/gen_vectors.py\n")
        out.write(f"# {w.beats} beats of {GRID}x{GRID} blocks, seed {args.seed}\n")
        out.write("\n".join(w.lines) + "\n")
    print(f"{args.out}: {w.beats} beats, {len(w.pairs)} format pairs")


if __name__ == "__main__":
    main()
