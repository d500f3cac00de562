#!/usr/bin/env python3
"""Writes the accumulator bench's tiles, block results and expected outputs."""

import argparse
import pathlib
import random
import sys

REPO = pathlib.Path(__file__).resolve().parents[2]
sys.path.insert(0, str(REPO / "dv" / "model"))

from czn_model import fp32  # noqa: E402
from czn_model.gemm import BlockResult, accumulate_block  # noqa: E402

BUILDS = {"small": 4, "large": 8}
SUM_W = 70
EXP_W = 10
REGION_LIMIT = 1 << 18

FP32_ONE = 0x3F800000
FP32_MAX = 0x7F7FFFFF
FP32_INF = 0x7F800000
FP32_NEG_INF = 0xFF800000
FP32_NEG_ZERO = 0x80000000


def block(s, e, nan=False, inf=False, inf_neg=False):
    if not -(1 << (SUM_W - 1)) <= s < (1 << (SUM_W - 1)) or not -512 <= e < 512:
        raise ValueError("block sum or exponent out of range: %d, %d" % (s, e))
    return (s, e, nan, inf, inf_neg)


def directed_cases():
    """(bias bits, blocks) pairs; a bias of 0 also stands for no bias."""
    top = (1 << 69) - 1
    cases = [
        # exact cancellation gives +0
        (0, [block(5, 3), block(-5, 3)]),
        (0x40400000, [block(-3, 0)]),
        (FP32_ONE, [block(-top, -69), block(-1, -69)]),
        # signed zeros
        (FP32_NEG_ZERO, [block(0, 0)]),
        (FP32_NEG_ZERO, [block(-1, -300)]),
        (FP32_NEG_ZERO, [block(1, -300)]),
        (0, [block(-1, -300)]),
        (FP32_NEG_ZERO, [block(-7, 2)]),
        (0, [block(-2, -1), block(2, -1)]),
        # overflow to infinity and just below it
        (0, [block(top, 200)]),
        (0, [block(-top, 200)]),
        (FP32_MAX, [block(1, 103)]),
        (FP32_MAX, [block(1, 102)]),
        (FP32_MAX, [block((1 << 40) - 1, 63)]),
        (FP32_MAX | 0x80000000, [block(-1, 103)]),
        (0, [block(1, 127), block(1, 127)]),
        # underflow to subnormals and zero
        (0, [block(1, -149)]),
        (0, [block(3, -151)]),
        (0, [block(1, -150)]),
        (0, [block(3, -150)]),
        (0, [block(5, -151)]),
        (0, [block(1, -200)]),
        (0, [block(-1, -200)]),
        (0, [block((1 << 23) - 1, -149), block(1, -149)]),
        (0x00000001, [block(-1, -150)]),
        (0x00000003, [block(-1, -150)]),
        (0x00800000, [block(-1, -149)]),
        (0x00800000, [block(-1, -150)]),
        # combined scales at the ends of the range
        (0, [block(top, -286)]),
        (FP32_ONE, [block(-1, -286)]),
        (FP32_ONE, [block(-top, -286)]),
        (0x00000001, [block(top, -286)]),
        (0x00000001, [block(-top, -286)]),
        (0, [block(1, 252)]),
        (0, [block(-1, 252)]),
        (0, [block(top, -512)]),
        (0, [block(1, 511)]),
        (0, [block(top, -190)]),
        (0, [block(-top, -190)]),
        (0, [block(-(1 << 69), -260)]),
        (0, [block(-(1 << 69), -200)]),
        # round to nearest even ties
        (FP32_ONE, [block(1, -24)]),
        (0x3F800001, [block(1, -24)]),
        (FP32_ONE, [block(-1, -25)]),
        (0, [block((1 << 24) + 1, -24)]),
        (0, [block((1 << 24) + 3, -24)]),
        (0, [block(((1 << 24) + 1) << 40, -64)]),
        (0, [block((((1 << 24) + 1) << 40) + 1, -64)]),
        (0, [block(-((((1 << 24) + 1) << 40) + 1), -64)]),
        (FP32_ONE, [block(1, -24), block(1, -24)]),
        # sticky bits at the edge of the alignment window, which break ties
        (FP32_ONE, [block((1 << 48) + 1, -72)]),
        (FP32_ONE, [block((1 << 48) + 1, -73)]),
        (FP32_ONE, [block(-((1 << 48) + 1), -72)]),
        (0x2A000000, [block((1 << 24) + 1, 6)]),
        (0x2A800000, [block((1 << 24) + 1, 6)]),
        (0xAA800000, [block((1 << 24) + 1, 6)]),
        (0x2A800000, [block(-((1 << 24) + 1), 6)]),
        # one block small against a large accumulator and the reverse
        (0x4B000000, [block(1, -1)]),
        (0x4B000001, [block(1, -1)]),
        (FP32_ONE, [block(top, 0)]),
        (FP32_ONE, [block(-top, 0)]),
        # block exponents on the edges of the alignment bounds
        (0x6C000000, [block((1 << 29) + 1, -68)]),
        (0x5E000000, [block(1, 60)]),
        # special flags
        (0, [block(0, 0, nan=True)]),
        (0, [block(0, 0, inf=True)]),
        (0, [block(0, 0, inf=True, inf_neg=True)]),
        (FP32_INF, [block(0, 0, inf=True, inf_neg=True)]),
        (FP32_NEG_INF, [block(0, 0, inf=True, inf_neg=True)]),
        (FP32_INF, [block(-top, 300)]),
        (FP32_INF, [block(5, 0)]),
        (0x7FA00001, [block(5, 0)]),
        (0xFFC12345, [block(0, 0, inf=True)]),
        (0, [block(3, 0, inf=True), block(1, 0)]),
        (0, [block(3, 0, inf=True), block(1, 0, inf=True, inf_neg=True)]),
        (0, [block(3, 0, nan=True), block(1, 0)]),
        (0, [block(top, 300), block(-top, 300)]),
        (0, [block(1, 0, nan=True, inf=True)]),
    ]
    return cases


def bf16_cases():
    """Accumulator values that exercise the BF16 rounding on write-back."""
    values = [0x3F808000, 0x3F818000, 0x3F808001, 0x3F80FFFF, 0x7F7FFFFF, 0xFF7FFFFF,
              0x7F7F7FFF, 0x007F8000, 0x00008000, 0x80018000, 0xBF808000]
    return [(v, [block(0, 0)]) for v in values]


def random_fp32(rng):
    kind = rng.random()
    if kind < 0.03:
        return rng.choice([FP32_INF, FP32_NEG_INF, 0x7FC00000, FP32_NEG_ZERO, 0])
    if kind < 0.08:
        return rng.getrandbits(32) & 0x807FFFFF
    exp_field = rng.randint(100, 154)
    return (rng.getrandbits(1) << 31) | (exp_field << 23) | rng.getrandbits(23)


def random_block(rng):
    width = rng.randint(0, SUM_W - 1)
    magnitude = rng.getrandbits(width) if width else 0
    value = -magnitude if rng.getrandbits(1) else magnitude
    roll = rng.random()
    if roll < 0.01:
        return block(value, 0, nan=True)
    if roll < 0.02:
        return block(value, 0, inf=True, inf_neg=bool(rng.getrandbits(1)))
    if roll < 0.08:
        exp = rng.randint(-(1 << (EXP_W - 1)), (1 << (EXP_W - 1)) - 1)
    else:
        exp = rng.randint(-40, 5) - width // 2
    return block(value, exp)


class Tile:
    def __init__(self, grid, rows, cols, blocks, dual, out_bf16, bias_en, sparse=False):
        if dual and sparse:
            raise ValueError("a tile is never both dual and sparse")
        self.grid = grid
        self.rows = rows
        self.cols = cols
        self.blocks = blocks
        self.dual = dual
        self.sparse = sparse
        self.out_bf16 = out_bf16
        self.bias_en = bias_en
        self.int8 = False
        self.slow = False
        self.fast = False
        self.aligned = False
        self.own_job = False
        self.job_tag = 0
        self.job_last = False
        self.c_addr = 0
        self.c_stride = 0
        self.bias = [0] * 32
        all_rows = 4 * grid if dual else 2 * grid
        all_cols = 4 * grid if sparse else 2 * grid
        self.data = [[None] * all_cols for _ in range(all_rows)]

    def fill_random(self, rng):
        for row in self.data:
            for col in range(len(row)):
                if row[col] is None:
                    row[col] = [random_block(rng) for _ in range(self.blocks)]

    def expected(self, row, col):
        acc = self.bias[col] if self.bias_en else 0
        for s, e, nan, inf, inf_neg in self.data[row][col]:
            acc = accumulate_block(acc, BlockResult(s, e, nan, inf, inf_neg))
        return fp32.to_bf16(acc) if self.out_bf16 else acc


def directed_tiles(grid, cases, out_bf16, rng, sparse=False):
    columns_per_tile = 4 * grid if sparse else 2 * grid
    rows_per_column = 2 * grid
    by_length = {}
    for bias, blocks in cases:
        by_length.setdefault(len(blocks), {}).setdefault(bias, []).append(blocks)
    tiles = []
    for length in sorted(by_length):
        columns = []
        for bias, sequences in by_length[length].items():
            for start in range(0, len(sequences), rows_per_column):
                columns.append((bias, sequences[start:start + rows_per_column]))
        for start in range(0, len(columns), columns_per_tile):
            group = columns[start:start + columns_per_tile]
            rows = max(len(sequences) for _, sequences in group)
            tile = Tile(grid, rows, len(group), length, False, out_bf16, True, sparse)
            for col, (bias, sequences) in enumerate(group):
                tile.bias[col] = bias
                for row, blocks in enumerate(sequences):
                    tile.data[row][col] = blocks
            tile.fill_random(rng)
            tiles.append(tile)
    return tiles


def random_tile(grid, rng):
    dual = rng.random() < 0.25
    rows_max = 4 * grid if dual else 2 * grid
    rows = rows_max if rng.random() < 0.5 else rng.randint(1, rows_max)
    cols = 2 * grid if rng.random() < 0.5 else rng.randint(1, 2 * grid)
    blocks = rng.choice([1, 1, 2, 3, 4, 6])
    tile = Tile(grid, rows, cols, blocks, dual, rng.random() < 0.4, rng.random() < 0.6)
    tile.bias = [random_fp32(rng) for _ in range(16)]
    tile.int8 = rng.random() < 0.2
    tile.fill_random(rng)
    return tile


def small_k_tiles(grid, rng):
    """A run of one-block tiles written back under a slow scratchpad."""
    tiles = []
    for index in range(6):
        tile = Tile(grid, 2 * grid, 2 * grid, 1, index == 3, index % 2 == 1, index % 3 == 0)
        if tile.dual:
            tile.rows = 4 * grid
        tile.bias = [random_fp32(rng) for _ in range(16)]
        tile.slow = True
        tile.fill_random(rng)
        tiles.append(tile)
    return tiles


def single_row_jobs(grid, rng):
    """One-row tiles, each a job of its own, so that dones come close together."""
    tiles = []
    for _ in range(6):
        tile = Tile(grid, 1, rng.randint(1, 2 * grid), 1, False, rng.random() < 0.5, True)
        tile.bias = [random_fp32(rng) for _ in range(16)]
        tile.own_job = True
        tile.fill_random(rng)
        tiles.append(tile)
    return tiles


def random_bias(rng, tile):
    """Bias for all 32 columns. A dense tile's words past 2G must be ignored."""
    tile.bias = [random_fp32(rng) for _ in range(32)]


def mixed_mode_tiles(grid, rng):
    """Sparse tiles between dense and dual ones, full and partial, so that a
    sparse tile follows a dense one at once and the other way round."""
    modes = ["sparse", "dense", "sparse", "sparse", "dual", "sparse", "dense", "dense",
             "sparse", "dual", "sparse"]
    tiles = []
    for mode in modes:
        sparse = mode == "sparse"
        dual = mode == "dual"
        rows_max = 4 * grid if dual else 2 * grid
        cols_max = 4 * grid if sparse else 2 * grid
        rows = rows_max if rng.random() < 0.5 else rng.randint(1, rows_max)
        cols = cols_max if rng.random() < 0.4 else rng.randint(1, cols_max)
        blocks = rng.choice([1, 1, 2, 3, 5])
        tile = Tile(grid, rows, cols, blocks, dual, rng.random() < 0.4, rng.random() < 0.7,
                    sparse)
        random_bias(rng, tile)
        tile.int8 = rng.random() < 0.2
        tile.fill_random(rng)
        tiles.append(tile)
    return tiles


def sparse_partial_tiles(grid, rng):
    """Sparse tiles that end inside pipe 0's columns, just past them, and one row short."""
    shapes = [(2 * grid, 2 * grid - 1), (2 * grid, 2 * grid + 1), (2 * grid - 1, 4 * grid),
              (1, 4 * grid), (3, 2 * grid), (2 * grid, 4 * grid - 1)]
    tiles = []
    for index, (rows, cols) in enumerate(shapes):
        tile = Tile(grid, rows, cols, 2, False, index % 2 == 1, True, True)
        random_bias(rng, tile)
        tile.fill_random(rng)
        tiles.append(tile)
    return tiles


def sparse_special_tiles(grid, rng):
    """NaN and infinity flags on the second pipe only, against pipe 0's finite sums."""
    tiles = []
    for out_bf16 in (False, True):
        tile = Tile(grid, 2 * grid, 4 * grid, 2, False, out_bf16, True, True)
        random_bias(rng, tile)
        for row in range(2 * grid):
            for col in range(4 * grid):
                if col < 2 * grid:
                    tile.data[row][col] = [block(rng.randint(-1000, 1000), -4) for _ in range(2)]
                    continue
                kind = (row + col) % 5
                if kind == 0:
                    tile.data[row][col] = [block(1, 0, nan=True), block(3, 0)]
                elif kind == 1:
                    tile.data[row][col] = [block(0, 0, inf=True), block(5, 2)]
                elif kind == 2:
                    tile.data[row][col] = [block(0, 0, inf=True, inf_neg=True),
                                           block(0, 0, inf=True)]
                elif kind == 3:
                    tile.data[row][col] = [block(7, 1), block(0, 0, inf=True, inf_neg=True)]
                else:
                    tile.data[row][col] = [block(-9, 0), block(2, 0, nan=True, inf=True)]
        tile.bias[2 * grid] = FP32_INF
        tile.bias[2 * grid + 1] = 0x7FC00000
        tiles.append(tile)
    return tiles


def sparse_small_k_tiles(grid, rng):
    """One-block sparse and dense tiles in turn under a slow scratchpad."""
    tiles = []
    for index in range(6):
        sparse = index % 2 == 0
        tile = Tile(grid, 2 * grid, 4 * grid if sparse else 2 * grid, 1, False, index % 3 == 1,
                    index != 4, sparse)
        random_bias(rng, tile)
        tile.slow = True
        tile.fill_random(rng)
        tiles.append(tile)
    return tiles


def sparse_single_row_jobs(grid, rng):
    """One-row sparse tiles, each a job of its own."""
    tiles = []
    for _ in range(4):
        tile = Tile(grid, 1, rng.randint(2 * grid - 2, 4 * grid), 1, False, rng.random() < 0.5,
                    True, True)
        random_bias(rng, tile)
        tile.own_job = True
        tile.fill_random(rng)
        tiles.append(tile)
    return tiles


def turnaround_tiles(grid, rng):
    """Full tiles written back at one request per cycle, each started on an idle
    accumulator, for the write-back turnaround: dense, sparse, sparse in BF16,
    and sparse with rows that straddle one more request."""
    tiles = []
    for sparse, out_bf16, aligned in ((False, False, True), (True, False, True),
                                      (True, True, True), (True, False, False)):
        tile = Tile(grid, 2 * grid, 4 * grid if sparse else 2 * grid, 1, False, out_bf16, True,
                    sparse)
        random_bias(rng, tile)
        tile.fast = True
        tile.aligned = aligned
        tile.own_job = True
        tile.fill_random(rng)
        tiles.append(tile)
    return tiles


def sparse_tiles(grid, rng):
    tiles = []
    tiles += directed_tiles(grid, directed_cases(), False, rng, sparse=True)
    tiles += directed_tiles(grid, directed_cases() + bf16_cases(), True, rng, sparse=True)
    tiles += sparse_special_tiles(grid, rng)
    tiles += mixed_mode_tiles(grid, rng)
    tiles += sparse_partial_tiles(grid, rng)
    tiles += sparse_small_k_tiles(grid, rng)
    tiles += sparse_single_row_jobs(grid, rng)
    tiles += turnaround_tiles(grid, rng)
    return tiles


def place(tiles, rng):
    """Gives every tile its own scratchpad region and groups tiles into jobs."""
    base = rng.randrange(0, 4096, 4)
    for tile in tiles:
        esize = 2 if tile.out_bf16 else 4
        row_bytes = tile.cols * esize
        stride_kind = rng.random()
        if tile.aligned:
            stride = 64 * tile.grid
        elif stride_kind < 0.3:
            stride = row_bytes
        elif stride_kind < 0.6:
            stride = 64 * tile.grid
        else:
            stride = row_bytes + esize * rng.randint(0, 80)
        tile.c_stride = stride
        if tile.aligned:
            # whole scratchpad requests on both builds
            tile.c_addr = (base + 63) // 64 * 64
        elif tile.fast:
            # every row starts 4 bytes into a request
            tile.c_addr = (base + 63) // 64 * 64 + 4
        else:
            tile.c_addr = base + esize * rng.randint(0, 40)
        base = tile.c_addr + stride * tile.rows + esize * rng.randint(1, 20)
    if base >= REGION_LIMIT:
        raise SystemExit("tiles do not fit below %#x" % REGION_LIMIT)
    index = 0
    job_tag = 0
    while index < len(tiles):
        count = 1 if tiles[index].own_job else rng.randint(1, 4)
        job = tiles[index:index + count]
        if any(tile.own_job for tile in job[1:]):
            job = job[:next(n for n, tile in enumerate(job) if tile.own_job)]
            count = len(job)
        job_tag = (job_tag + rng.randint(1, 5)) % 64
        for tile in job:
            tile.job_tag = job_tag
        job[-1].job_last = True
        index += count


def write(path, build, grid, tiles, seed):
    lines = ["# generated by dv/acc/gen_vectors.py",
             "# build %s, seed %d, %d tiles" % (build, seed, len(tiles)),
             "# 1 tile: job_tag job_last c_addr c_stride rows cols out_bf16 dual bias_en"
             " blocks int8 slow sparse fast",
             "# 2 bias: column bits",
             "# 3 result: block slot engine_row engine_col pipe nan inf inf_neg sum exp",
             "# 4 expected: row col bits"]
    for tile in tiles:
        lines.append("1 %x %x %x %x %x %x %x %x %x %x %x %x %x %x" % (
            tile.job_tag, tile.job_last, tile.c_addr, tile.c_stride, tile.rows, tile.cols,
            tile.out_bf16, tile.dual, tile.bias_en, tile.blocks, tile.int8, tile.slow,
            tile.sparse, tile.fast))
        for col in range(4 * grid if tile.sparse else 2 * grid):
            lines.append("2 %x %08x" % (col, tile.bias[col]))
        pipes = 2 if tile.dual or tile.sparse else 1
        for k in range(tile.blocks):
            for slot in range(4):
                tm, tn = slot // 2, slot % 2
                for i in range(grid):
                    for j in range(grid):
                        for pipe in range(pipes):
                            # pipe 1 is row 2i+tm+2G of a dual tile, or column
                            # 2j+tn+2G of a sparse one
                            row = 2 * i + tm + (0 if tile.sparse else pipe * 2 * grid)
                            col = 2 * j + tn + (pipe * 2 * grid if tile.sparse else 0)
                            s, e, nan, inf, inf_neg = tile.data[row][col][k]
                            lines.append("3 %x %x %x %x %x %x %x %x %018x %03x" % (
                                k, slot, i, j, pipe, nan, inf, inf_neg,
                                s & ((1 << SUM_W) - 1), e & ((1 << EXP_W) - 1)))
        for row in range(tile.rows):
            for col in range(tile.cols):
                lines.append("4 %x %x %x" % (row, col, tile.expected(row, col)))
    path.write_text("\n".join(lines) + "\n")


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--out", default=str(REPO / "dv" / "tests" / "cases" / "acc"))
    parser.add_argument("--seed", type=int, default=2026)
    args = parser.parse_args()
    out = pathlib.Path(args.out)
    out.mkdir(parents=True, exist_ok=True)
    for build, grid in BUILDS.items():
        rng = random.Random("%d-%s" % (args.seed, build))
        tiles = []
        tiles += directed_tiles(grid, directed_cases(), False, rng)
        tiles += directed_tiles(grid, directed_cases() + bf16_cases(), True, rng)
        tiles += small_k_tiles(grid, rng)
        random_tiles = [random_tile(grid, rng) for _ in range(20 if build == "small" else 10)]
        random_tiles[0].int8 = True
        random_tiles[1].int8 = True
        tiles += random_tiles
        tiles += small_k_tiles(grid, rng)
        tiles += single_row_jobs(grid, rng)
        # Sparse tiles draw from their own stream, so the dense tiles above stay as they were
        tiles += sparse_tiles(grid, random.Random("%d-%s-sparse" % (args.seed, build)))
        place(tiles, rng)
        write(out / ("acc_%s.hex" % build), build, grid, tiles, args.seed)


if __name__ == "__main__":
    main()
