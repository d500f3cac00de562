# 2:4 sparse GEMM and pruning quantizer against dense and exact references
import itertools
import random

import pytest

import reference
from czn_model import engines, fp32, sparse
from czn_model.formats import ELEMENT_TABLE, FMT_E2M1, FMT_E4M3, FMT_E5M2, FMT_INT8, FORMATS, WIDTH
from czn_model.gemm import gemm
from czn_model.memory import Scratchpad
from czn_model.quant import quantize

PAIRS = list(itertools.product(FORMATS, FORMATS))
K_VALUES = (1, 3, 30, 45, 64, 70, 97)


def codes_of_kind(fmt, kind):
    return [code for code, item in enumerate(ELEMENT_TABLE[fmt]) if item.kind == kind]


def zero_codes(fmt):
    return [code for code, item in enumerate(ELEMENT_TABLE[fmt]) if item.kind == "finite" and item.steps == 0]


def random_code(rng, fmt, special=0.0):
    """A code, NaN or infinity with probability special where the format has them, else finite."""
    if rng.random() < special:
        options = codes_of_kind(fmt, "nan") + codes_of_kind(fmt, "inf")
        if options:
            return rng.choice(options)
    if rng.random() < 0.1:
        return rng.choice(zero_codes(fmt))
    while True:
        code = rng.getrandbits(WIDTH[fmt])
        if ELEMENT_TABLE[fmt][code].kind == "finite":
            return code


def random_word(rng, distinct=True):
    word = 0
    for g in range(sparse.GROUPS):
        pair = rng.sample(range(4), 2) if distinct else [rng.randrange(4), rng.randrange(4)]
        if distinct and rng.random() < 0.7:
            pair.sort()
        word |= (pair[0] | pair[1] << 2) << (4 * g)
    return word


def random_operands(rng, fmt_a, fmt_b, rows, cols, k, special, distinct=True):
    blocks = -(-k // 32)
    a = [[random_code(rng, fmt_a, special) for _ in range(32 * blocks)] for _ in range(rows)]
    kept = [[random_code(rng, fmt_b, special) for _ in range(16 * blocks)] for _ in range(cols)]
    meta = [[random_word(rng, distinct) for _ in range(blocks)] for _ in range(cols)]
    a_scales = [[rng.choice((120, 127, 127, 133)) for _ in range(blocks)] for _ in range(rows)]
    b_scales = [[rng.choice((118, 127, 127, 135)) for _ in range(blocks)] for _ in range(cols)]
    return a, kept, meta, a_scales, b_scales


def directed_blocks(fmt_a, fmt_b, k):
    """A and compressed B rows that place infinities and NaN on kept and pruned positions."""
    blocks = -(-k // 32)
    one_a = next(c for c, item in enumerate(ELEMENT_TABLE[fmt_a]) if item.kind == "finite" and item.steps > 0)
    one_b = next(c for c, item in enumerate(ELEMENT_TABLE[fmt_b]) if item.kind == "finite" and item.steps > 0)
    a_infs = codes_of_kind(fmt_a, "inf")
    b_specials = codes_of_kind(fmt_b, "inf") + codes_of_kind(fmt_b, "nan")
    word = 0x44444444  # positions 0 and 1 of every group
    a = [[one_a] * (32 * blocks) for _ in range(4)]
    if a_infs:
        a[0][2] = a_infs[0]                   # pruned position
        a[1][0] = a_infs[-1]                  # kept position against a nonzero element
        a[2][4] = a_infs[0]                   # kept position against a kept zero
        a[2][5] = a_infs[-1]
    a[3] = [0] * (32 * blocks)                # zero block
    kept = [[one_b] * (16 * blocks) for _ in range(4)]
    kept[1][2] = 0                            # kept zero in group 1
    if b_specials:
        kept[2][0] = b_specials[0]
        kept[3][1] = b_specials[-1]
    meta = [[word] * blocks for _ in range(4)]
    return a, kept, meta


def sparse_reference(fmt_a, fmt_b, a, kept, meta, a_scales, b_scales, k, bias=None):
    """FP32 bits of the sparse GEMM by the rule itself, with exact fractions."""
    blocks = -(-k // 32)
    out = []
    for m, a_row in enumerate(a):
        row = []
        for n, kept_row in enumerate(kept):
            acc = 0 if bias is None else bias[n]
            for kb in range(blocks):
                a_block = [a_row[32 * kb + i] if 32 * kb + i < k else 0 for i in range(32)]
                where = sparse.positions(meta[n][kb])
                left, right = [], []
                for e, position in enumerate(where):
                    left.append(a_block[position])
                    right.append(kept_row[16 * kb + e] if 32 * kb + position < k else 0)
                for position in set(range(32)) - set(where):
                    left.append(a_block[position])
                    right.append(0)
                value = reference.block_result(fmt_a, fmt_b, left, right, a_scales[m][kb], b_scales[n][kb])
                acc = reference.accumulate(acc, value)
            row.append(acc)
        out.append(row)
    return out


# Sparse GEMM equals the dense GEMM of the decompressed weights

@pytest.mark.parametrize("fmt_a,fmt_b", PAIRS)
def test_sparse_equals_dense(fmt_a, fmt_b):
    rng = random.Random(100 * fmt_a + fmt_b)
    for index, k in enumerate(K_VALUES):
        special = (0.0, 0.01, 0.05)[index % 3]
        a, kept, meta, a_scales, b_scales = random_operands(rng, fmt_a, fmt_b, 6, 7, k, special)
        if index == 2:
            a_scales[1][0] = 0xFF
            b_scales[3][-1] = 0xFF
        bias = [fp32.float_to_bits(rng.uniform(-4, 4)) for _ in range(7)]
        dense = sparse.decompress(kept, meta, k)
        for bf16 in (False, True):
            expected = gemm(fmt_a, fmt_b, a, dense, a_scales, b_scales, k, bias, bf16)
            assert sparse.gemm(fmt_a, fmt_b, a, kept, meta, a_scales, b_scales, k, bias, bf16) == expected


@pytest.mark.parametrize("fmt_a,fmt_b", PAIRS)
def test_sparse_directed_specials(fmt_a, fmt_b):
    for k in (32, 45, 66):
        a, kept, meta = directed_blocks(fmt_a, fmt_b, k)
        blocks = len(meta[0])
        a_scales, b_scales = [[127] * blocks for _ in a], [[127] * blocks for _ in kept]
        dense = sparse.decompress(kept, meta, k)
        got = sparse.gemm(fmt_a, fmt_b, a, kept, meta, a_scales, b_scales, k)
        assert got == gemm(fmt_a, fmt_b, a, dense, a_scales, b_scales, k)
        assert got == sparse_reference(fmt_a, fmt_b, a, kept, meta, a_scales, b_scales, k)


@pytest.mark.parametrize("fmt_b", FORMATS)
@pytest.mark.parametrize("a_inf", codes_of_kind(FMT_E5M2, "inf"))
def test_infinity_at_pruned_position(fmt_b, a_inf):
    fmt_a = FMT_E5M2
    a = [[0x00] * 32]
    a[0][3] = a_inf
    kept = [[0] * 16]
    one = next(c for c, item in enumerate(ELEMENT_TABLE[fmt_b]) if item.steps > 0)
    kept[0][0] = one
    result = sparse.gemm(fmt_a, fmt_b, a, kept, [[0x44444444]], [[127]], [[127]], 32)
    assert result == [[fp32.FP32_QNAN]]

    # The same infinity named by a kept nonzero element gives that infinity
    word = 0x44444444 | (3 << 2)
    result = sparse.gemm(fmt_a, fmt_b, a, kept[:1], [[word]], [[127]], [[127]], 32)
    assert result == [[fp32.FP32_QNAN]]  # kept element 1 is +0 against the infinity
    kept[0][1] = one
    result = sparse.gemm(fmt_a, fmt_b, a, kept, [[word]], [[127]], [[127]], 32)
    negative = ELEMENT_TABLE[fmt_a][a_inf].negative
    assert result == [[fp32.FP32_NEG_INF if negative else fp32.FP32_POS_INF]]


# Any metadata value, repeated positions included, against the rule in fractions

@pytest.mark.parametrize("fmt_a,fmt_b", PAIRS[::5] + [(FMT_E4M3, FMT_E5M2), (FMT_E2M1, FMT_E2M1)])
def test_repeated_positions(fmt_a, fmt_b):
    rng = random.Random(7 + fmt_a * 6 + fmt_b)
    for k, special in ((32, 0.0), (45, 0.0), (70, 0.03), (13, 0.05)):
        a, kept, meta, a_scales, b_scales = random_operands(rng, fmt_a, fmt_b, 3, 4, k, special, distinct=False)
        meta[0][0] = 0xFFFFFFFF
        meta[1][0] = 0x00000000
        bias = [fp32.float_to_bits(rng.uniform(-1, 1)) for _ in range(4)]
        expected = sparse_reference(fmt_a, fmt_b, a, kept, meta, a_scales, b_scales, k, bias)
        assert sparse.gemm(fmt_a, fmt_b, a, kept, meta, a_scales, b_scales, k, bias) == expected


def test_repeated_position_doubles_product():
    one = 0x38  # 1.0 in E4M3
    a = [[one] * 32]
    kept = [[one] * 16]
    block = sparse.sparse_block(FMT_E4M3, FMT_E4M3, a[0], kept[0], 0x00000000, 127, 127)
    assert block.sum * 2.0 ** block.exp == 16.0
    assert sparse.sparse_block(FMT_E4M3, FMT_E4M3, a[0], kept[0], 0x44444444, 127, 127).sum == block.sum


def test_kept_element_past_k_is_masked():
    one, nan = 0x38, 0x7F
    a = [[one] * 32]
    kept = [[one] * 16]
    kept[0][15] = nan  # group 7, position 3 under 0xC0000000 high bits
    word = 0x44444444 | (3 << 30)
    assert sparse.positions(word)[15] == 31
    assert sparse.gemm(FMT_E4M3, FMT_E4M3, a, kept, [[word]], [[127]], [[127]], 31) == [[fp32.float_to_bits(15.0)]]
    assert sparse.gemm(FMT_E4M3, FMT_E4M3, a, kept, [[word]], [[127]], [[127]], 32) == [[fp32.FP32_QNAN]]


# Compression

@pytest.mark.parametrize("fmt", FORMATS)
def test_compress_round_trip(fmt):
    rng = random.Random(fmt)
    for _ in range(50):
        blocks = rng.randint(1, 3)
        word_row = [random_word(rng) for _ in range(blocks)]
        # Kept positions in increasing order with nonzero codes have exactly one compressed form
        word_row = [sparse.meta_word(sorted(sparse.positions(w))) for w in word_row]
        kept = [rng.randrange(1, 1 << WIDTH[fmt]) for _ in range(16 * blocks)]
        dense = sparse.decompress([kept], [word_row], 32 * blocks)
        assert sparse.compress(dense, 32 * blocks) == ([kept], [word_row])


def test_decompress_of_compress():
    rng = random.Random(3)
    for _ in range(100):
        block = []
        for _ in range(8):
            group = [0] * 4
            for position in rng.sample(range(4), rng.randint(0, 2)):
                group[position] = rng.randrange(1, 256)
            block += group
        kept, word = sparse.compress_block(block)
        assert sparse.decompress_block(kept, word) == block


def test_compress_edges():
    assert sparse.compress_block([0] * 32) == ([0] * 16, sparse.META_ZERO_ROW)
    with pytest.raises(ValueError):
        sparse.compress_block([1, 1, 1, 0] + [0] * 28)
    with pytest.raises(ValueError):
        sparse.decompress_block([0] * 16, 0x00000005)
    assert sparse.has_repeats(0x00000005) and not sparse.has_repeats(sparse.META_ZERO_ROW)
    # Group 0 keeps positions 1 and 3
    kept, word = sparse.compress_block([0, 7, 0, 9] + [0] * 28)
    assert word & 0xF == 0b1101 and kept[:2] == [7, 9]


# Pruning

NAN, POS_INF, NEG_INF, NEG_ZERO = 0x7FC00001, 0x7F800000, 0xFF800000, 0x80000000


def bits(value):
    return fp32.float_to_bits(value)


@pytest.mark.parametrize("values,keep", [
    ([bits(1), bits(2), bits(3), bits(4)], [0, 0, 1, 1]),
    ([bits(2)] * 4, [1, 1, 0, 0]),
    ([bits(-2), bits(2), bits(1), bits(-2)], [1, 1, 0, 0]),
    ([NEG_ZERO, 0, 0, NEG_ZERO], [1, 1, 0, 0]),
    ([0, NEG_ZERO, bits(5), 0], [1, 0, 1, 0]),
    ([POS_INF, NAN, bits(1), NEG_INF], [1, 1, 0, 0]),
    ([bits(1), NEG_INF, POS_INF, NAN], [0, 1, 0, 1]),
    ([NAN, 0xFFC00000, NAN, bits(3)], [1, 1, 0, 0]),
    ([bits(1e-45), 0, NEG_ZERO, bits(-1e-45)], [1, 0, 0, 1]),
])
def test_prune_rule(values, keep):
    assert sparse.prune_keep(values) == [bool(flag) for flag in keep]
    assert sparse.prune(values) == [v if flag else 0 for v, flag in zip(values, keep)]


def test_prune_pads_past_n():
    row = [bits(1), bits(2), bits(3), bits(4), NEG_ZERO, bits(-1), bits(9), bits(9)]
    # Past n = 6 the group holds -0, -1 and two pad +0: -1 and -0 are kept
    assert sparse.prune(row, 6) == [0, 0, bits(3), bits(4), NEG_ZERO, bits(-1), 0, 0]
    assert sparse.prune_keep([bits(1)], 1) == [True, True, False, False]


def test_prune_random_against_sort():
    rng = random.Random(5)
    pool = [0, NEG_ZERO, POS_INF, NEG_INF, NAN, bits(1), bits(-1), bits(2)]
    for _ in range(500):
        group = [rng.choice(pool) if rng.random() < 0.6 else rng.getrandbits(32) for _ in range(4)]

        def rank(position):
            value = fp32.bits_to_float(group[position])
            magnitude = float("inf") if value != value else abs(value)
            return (-magnitude, -(value != value), position)
        kept = sorted(range(4), key=rank)[:2]
        assert sparse.prune_keep(group) == [p in kept for p in range(4)]


# Descriptor checks

def gemm_body(**fields):
    body = {"fmt_a": FMT_E4M3, "fmt_b": FMT_E4M3, "m": 2, "n": 40, "k": 65, "a_addr": 0, "a_stride": 96,
            "b_addr": 0x1000, "b_stride": 64, "a_scale_addr": 0x100000, "a_scale_stride": 32,
            "b_scale_addr": 0x100100, "b_scale_stride": 64, "c_addr": 0x8000, "c_stride": 160, "bias_en": 0,
            "bias_addr": 0, "out_bf16": 0, "sparse": 1, "meta_addr": 0x4000, "meta_stride": 3}
    body.update(fields)
    return body


def quant_body(**fields):
    body = {"m": 3, "n": 70, "fmt": FMT_E4M3, "src_addr": 0, "src_stride": 320, "src_bf16": 0, "row_en": 1,
            "col_en": 0, "row_addr": 0x4000, "row_stride": 64, "row_scale_addr": 0x100000, "row_scale_stride": 32,
            "col_addr": 0x6000, "col_stride": 32, "col_scale_addr": 0x100400, "col_scale_stride": 32,
            "prune": 1, "meta_addr": 0x8000, "meta_stride": 3}
    body.update(fields)
    return body


@pytest.mark.parametrize("fields", [
    {"meta_addr": 0x4040}, {"meta_addr": 0x4020}, {"meta_addr": 0x4004}, {"meta_addr": 0x104000},
    {"meta_stride": 2}, {"meta_stride": 0}, {"k": 97, "meta_stride": 3},
])
def test_gemm_meta_invalid(fields):
    spm = Scratchpad("small")
    spm.write(0x8000, b"\xAA" * 16)
    status, reads, writes = engines.run_gemm(spm, gemm_body(**fields))
    assert (status, reads, writes) == (engines.STATUS_INVALID, set(), set())
    assert spm.read(0x8000, 16) == b"\xAA" * 16


@pytest.mark.parametrize("fields", [{}, {"meta_stride": 4}, {"sparse": 0, "meta_addr": 0x104001, "meta_stride": 0}])
def test_gemm_meta_valid(fields):
    status, _, writes = engines.run_gemm(Scratchpad("small"), gemm_body(**fields))
    assert status == engines.STATUS_OK and writes


def test_gemm_sparse_keeps_dense_rules():
    assert engines.run_gemm(Scratchpad("small"), gemm_body(b_stride=48))[0] == engines.STATUS_INVALID
    assert engines.run_gemm(Scratchpad("small"), gemm_body(b_addr=0x1010))[0] == engines.STATUS_INVALID


@pytest.mark.parametrize("fields", [
    {"meta_addr": 0x8040}, {"meta_addr": 0x108000}, {"meta_stride": 2}, {"n": 100, "meta_stride": 3},
    {"col_en": 1, "meta_stride": 1},
])
def test_quant_meta_invalid(fields):
    status, reads, writes = engines.run_quant(Scratchpad("small"), quant_body(**fields))
    assert (status, reads, writes) == (engines.STATUS_INVALID, set(), set())


@pytest.mark.parametrize("fields", [
    {}, {"row_en": 0, "col_en": 1, "meta_addr": 0x108001, "meta_stride": 0},
    {"prune": 0, "meta_addr": 0x8001, "meta_stride": 0},
])
def test_quant_meta_valid(fields):
    assert engines.run_quant(Scratchpad("small"), quant_body(**fields))[0] == engines.STATUS_OK


# Jobs on the scratchpad image

def place_sparse_b(spm, fmt, kept, meta, body):
    for n, row in enumerate(kept):
        base = body["b_addr"] + n * body["b_stride"]
        if fmt == FMT_E2M1:
            spm.write(base, bytes(row[j] | row[j + 1] << 4 for j in range(0, len(row), 2)))
        else:
            spm.write(base, bytes(row))
        for kb, word in enumerate(meta[n]):
            addr = body["meta_addr"] + (n // 32) * body["meta_stride"] * 128 + 128 * kb + 4 * (n % 32)
            spm.write(addr, word.to_bytes(4, "little"))


@pytest.mark.parametrize("fmt_b", [FMT_E4M3, FMT_E2M1])
def test_sparse_gemm_job(fmt_b):
    rng = random.Random(fmt_b)
    rows, cols, k = 3, 40, 70
    spm = Scratchpad("small")
    a, kept, meta, a_scales, b_scales = random_operands(rng, FMT_E5M2, fmt_b, rows, cols, k, 0.0, distinct=False)
    body = gemm_body(fmt_a=FMT_E5M2, fmt_b=fmt_b, m=rows, n=cols, k=k, meta_stride=4, out_bf16=1, c_stride=80,
                     bias_en=1, bias_addr=0x9000)
    for m in range(rows):
        spm.write(body["a_addr"] + m * body["a_stride"], bytes(a[m]))
    place_sparse_b(spm, fmt_b, kept, meta, body)
    for kb in range(3):
        spm.write(0x100000 + 32 * kb, bytes(a_scales[m][kb] for m in range(rows)))
        spm.write(0x100100 + 64 * kb, bytes(b_scales[n][kb] for n in range(cols)))
    bias = [fp32.float_to_bits(rng.uniform(-2, 2)) for _ in range(cols)]
    spm.write(0x9000, b"".join(v.to_bytes(4, "little") for v in bias))
    status, _, writes = engines.run_gemm(spm, body)
    assert status == engines.STATUS_OK and len(writes) == 2 * rows * cols
    expected = sparse_reference(FMT_E5M2, fmt_b, a, kept, meta, a_scales, b_scales, k, bias)
    for m in range(rows):
        for n in range(cols):
            got = int.from_bytes(spm.read(0x8000 + 80 * m + 2 * n, 2), "little")
            assert got == fp32.to_bf16(expected[m][n])


def source_tile(rng, rows, cols):
    pool = [0, NEG_ZERO, bits(1.5), bits(-1.5)]
    return [[rng.choice(pool) if rng.random() < 0.3 else bits(rng.gauss(0, 4)) for _ in range(cols)]
            for _ in range(rows)]


def write_source(spm, tile, body):
    for m, row in enumerate(tile):
        spm.write(body["src_addr"] + m * body["src_stride"], b"".join(v.to_bytes(4, "little") for v in row))


@pytest.mark.parametrize("fmt", [FMT_E4M3, FMT_E2M1, FMT_INT8])
def test_pruning_quant_rows(fmt):
    rng = random.Random(fmt + 40)
    rows, cols = 37, 70
    tile = source_tile(rng, rows, cols)
    tile[2][8:12] = [NAN, bits(1), bits(2), bits(3)]
    body = quant_body(m=rows, n=cols, fmt=fmt, src_stride=320, row_stride=64, row_scale_stride=64, meta_stride=4)
    spm = Scratchpad("small")
    write_source(spm, tile, body)
    assert engines.run_quant(spm, body)[0] == engines.STATUS_OK

    # Dense quantization of the pruned tile, independently padded
    pruned = [sparse.prune(row + [0] * 26) for row in tile] + [[0] * 96 for _ in range(64 - rows)]
    scales, codes = quantize(pruned, fmt, "row")
    half = 8 if fmt == FMT_E2M1 else 16
    for m in range(64):
        words = [int.from_bytes(spm.read(0x8000 + (m // 32) * 512 + 128 * kb + 4 * (m % 32), 4), "little")
                 for kb in range(3)]
        if m >= rows:
            assert words == [sparse.META_ZERO_ROW] * 3
            continue
        raw = spm.read(0x4000 + 64 * m, 3 * half)
        if fmt == FMT_E2M1:
            kept = [raw[j // 2] >> (4 * (j % 2)) & 0xF for j in range(48)]
        else:
            kept = list(raw)
        keep = sparse.prune_keep(tile[m] + [0] * 26)
        assert [p for p in range(96) if keep[p]] == [32 * kb + p for kb in range(3) for p in sparse.positions(words[kb])]
        assert sparse.decompress([kept], [words], 96)[0] == codes[m]
        assert [spm.read_byte(0x100000 + 64 * kb + m) for kb in range(3)] == scales[m]


def test_pruning_quant_both_axes_equals_two_passes():
    rng = random.Random(77)
    rows, cols = 40, 44
    tile = source_tile(rng, rows, cols)
    both = quant_body(m=rows, n=cols, fmt=FMT_E4M3, src_stride=192, col_en=1, col_stride=64, col_scale_stride=64,
                      meta_stride=2)
    spm_both, spm_rows, spm_cols = Scratchpad("small"), Scratchpad("small"), Scratchpad("small")
    for spm in (spm_both, spm_rows, spm_cols):
        write_source(spm, tile, both)
    engines.run_quant(spm_both, both)
    _, _, row_writes = engines.run_quant(spm_rows, dict(both, col_en=0))
    _, _, col_writes = engines.run_quant(spm_cols, dict(both, row_en=0, meta_addr=0x8001, meta_stride=0))
    assert row_writes and col_writes and not row_writes & col_writes
    for addr in row_writes:
        assert spm_both.read_byte(addr) == spm_rows.read_byte(addr)
    for addr in col_writes:
        assert spm_both.read_byte(addr) == spm_cols.read_byte(addr)

    # The column output is the dense quantization of the pruned tile
    pruned = [sparse.prune(row + [0] * 20) for row in tile] + [[0] * 64 for _ in range(24)]
    scales, codes = quantize(pruned, FMT_E4M3, "col")
    for n in range(cols):
        assert list(spm_cols.read(0x6000 + 64 * n, 64)) == codes[n]


def test_prune_then_sparse_gemm_matches_dense():
    """A pruning QUANT feeding a sparse GEMM at N = 40 over three K blocks gives the dense GEMM of
    the pruned weights."""
    rng = random.Random(12)
    cols, k, rows = 40, 70, 5
    weights = source_tile(rng, cols, k)
    spm = Scratchpad("small")
    quant = quant_body(m=cols, n=k, fmt=FMT_E4M3, src_stride=320, row_addr=0x10000, row_stride=64,
                       row_scale_addr=0x100200, row_scale_stride=64, meta_addr=0x14000, meta_stride=3)
    write_source(spm, weights, quant)
    assert engines.run_quant(spm, quant)[0] == engines.STATUS_OK
    a = [[random_code(rng, FMT_E5M2) for _ in range(96)] for _ in range(rows)]
    a_scales = [[rng.randrange(120, 134) for _ in range(3)] for _ in range(rows)]
    for m in range(rows):
        spm.write(0x18000 + 96 * m, bytes(a[m]))
    for kb in range(3):
        spm.write(0x100400 + 32 * kb, bytes(a_scales[m][kb] for m in range(rows)))
    body = gemm_body(fmt_a=FMT_E5M2, m=rows, n=cols, k=k, a_addr=0x18000, a_stride=96, a_scale_addr=0x100400,
                     b_addr=0x10000, b_stride=64, b_scale_addr=0x100200, b_scale_stride=64, meta_addr=0x14000,
                     meta_stride=3, c_addr=0x1C000, c_stride=160)
    assert engines.run_gemm(spm, body)[0] == engines.STATUS_OK

    pruned = [sparse.prune(row + [0] * 26) for row in weights] + [[0] * 96 for _ in range(24)]
    b_scales, b_codes = quantize(pruned, FMT_E4M3, "row")
    expected = reference.gemm(FMT_E5M2, FMT_E4M3, a, b_codes[:cols], a_scales, b_scales[:cols], k)
    for m in range(rows):
        for n in range(cols):
            assert int.from_bytes(spm.read(0x1C000 + 160 * m + 4 * n, 4), "little") == expected[m][n]
