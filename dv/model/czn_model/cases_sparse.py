"""Top-level 2:4 sparse GEMM cases on both builds."""

import functools

from . import desc, fp32, gemm, quant, sparse
from .formats import ELEMENT_TABLE, FMT_E2M1, FMT_E4M3, FMT_E5M2, FMT_INT8, FORMAT_NAMES, FORMATS, WIDTH
from .jobs import RING_CTRL, RING_ERROR, RING_HEAD, RING_STATUS, ring_reg

BUILDS = ("small", "large")

# rows, columns, K: N of 40 spans two 32-row metadata groups, and 45, 70 and 30 end inside a block
PAIR_SHAPES = [(16, 40, 96), (8, 16, 64), (12, 40, 45), (16, 9, 70), (5, 32, 30), (16, 16, 33)]
LARGE_PAIR_SHAPES = [(32, 40, 96), (24, 48, 64), (40, 40, 45), (32, 33, 70), (16, 64, 30), (48, 24, 33)]


def kind_codes(fmt, kind):
    return [code for code, item in enumerate(ELEMENT_TABLE[fmt]) if item.kind == kind]


def random_word(rng, repeats=False):
    """Metadata word with two distinct positions a group, in either order, or any word."""
    if repeats:
        return rng.getrandbits(32)
    word = 0
    for g in range(sparse.GROUPS):
        first, second = rng.sample(range(4), 2)
        word |= (first | second << 2) << (4 * g)
    return word


class SparseGemm:
    """One GEMM with a compressed B and its metadata in DRAM, the loads, and the store of C."""

    def __init__(self, helpers, fmt_a, fmt_b, a, kept, meta, a_scales, b_scales, k, bias=None, out_bf16=False,
                 meta_spare=0):
        self.helpers = helpers
        self.fmt_a, self.fmt_b = fmt_a, fmt_b
        self.a, self.kept, self.meta = a, kept, meta
        self.a_scales, self.b_scales = a_scales, b_scales
        self.k, self.bias, self.out_bf16 = k, bias, out_bf16
        self.m, self.n = len(a), len(kept)
        self.blocks = -(-k // 32)
        self.meta_stride = self.blocks + meta_spare

    def _rows(self, case, dram, spm, scales, fmt, rows, table):
        """Loads of element rows and their K-block-major scales."""
        h = self.helpers
        packed = [h.row_bytes(fmt, row) for row in rows]
        length = len(packed[0])
        stride = h.round_up(length, 32)
        dram_rows = dram.take(length * len(rows))
        case.load(dram_rows, b"".join(packed))
        spm_rows = spm.take(stride * len(rows), 32)
        loads = [h.dma_body(dram_addr=dram_rows, spm_addr=spm_rows, row_len=length, count1=len(rows),
                            dram_stride1=length, spm_stride1=stride)]
        scale_stride = h.round_up(len(rows), 32)
        dram_scales = dram.take(len(rows) * self.blocks)
        case.load(dram_scales, b"".join(bytes(row) for row in table))
        spm_scales = scales.take(scale_stride * self.blocks, 32)
        loads.append(h.dma_body(dram_addr=dram_scales, spm_addr=spm_scales, row_len=self.blocks, count1=len(rows),
                                dram_stride1=self.blocks, spm_stride1=scale_stride, transpose=1))
        return loads, (spm_rows, stride, spm_scales, scale_stride)

    def stage(self, case, dram, spm, scales, rng):
        """Preload DRAM; returns the load bodies, the GEMM body, the store body and the expected C."""
        h = self.helpers
        loads_a, place_a = self._rows(case, dram, spm, scales, self.fmt_a, self.a, self.a_scales)
        loads_b, place_b = self._rows(case, dram, spm, scales, self.fmt_b, self.kept, self.b_scales)

        # Metadata in DRAM as in the scratchpad, a region of meta_stride * 128 bytes per 32 rows.
        # Pad rows of the last group hold random words, which no output may see.
        groups = -(-self.n // 32)
        region = 128 * self.meta_stride
        image = bytearray()
        for group in range(groups):
            for kb in range(self.blocks):
                for row in range(32 * group, 32 * group + 32):
                    word = self.meta[row][kb] if row < self.n else rng.getrandbits(32)
                    image += word.to_bytes(4, "little")
        dram_meta = dram.take(len(image))
        case.load(dram_meta, bytes(image))
        spm_meta = spm.take(region * groups, 128)
        loads_meta = [h.dma_body(dram_addr=dram_meta, spm_addr=spm_meta, row_len=128 * self.blocks, count1=groups,
                                 dram_stride1=128 * self.blocks, spm_stride1=region)]

        body = {
            "fmt_a": self.fmt_a, "fmt_b": self.fmt_b, "m": self.m, "n": self.n, "k": self.k,
            "a_addr": place_a[0], "a_stride": place_a[1], "a_scale_addr": place_a[2], "a_scale_stride": place_a[3],
            "b_addr": place_b[0], "b_stride": place_b[1], "b_scale_addr": place_b[2], "b_scale_stride": place_b[3],
            "out_bf16": int(self.out_bf16), "sparse": 1, "meta_addr": spm_meta, "meta_stride": self.meta_stride,
        }
        loads = loads_a + loads_b + loads_meta
        if self.bias is not None:
            dram_bias = dram.take(4 * self.n)
            case.load(dram_bias, b"".join(v.to_bytes(4, "little") for v in self.bias))
            spm_bias = spm.take(4 * self.n, 32)
            loads.append(h.dma_body(dram_addr=dram_bias, spm_addr=spm_bias, row_len=4 * self.n))
            body.update(bias_en=1, bias_addr=spm_bias)

        size = 2 if self.out_bf16 else 4
        c_stride = h.round_up(size * self.n, 32)
        spm_c = spm.take(c_stride * self.m, 32)
        dram_c = dram.take(size * self.n * self.m)
        body.update(c_addr=spm_c, c_stride=c_stride)
        store = h.dma_body(dram_addr=dram_c, spm_addr=spm_c, row_len=size * self.n, count1=self.m,
                           dram_stride1=size * self.n, spm_stride1=c_stride)

        a = [[code & ((1 << WIDTH[self.fmt_a]) - 1) for code in row] for row in self.a]
        kept = [[code & ((1 << WIDTH[self.fmt_b]) - 1) for code in row] for row in self.kept]
        expected = sparse.gemm(self.fmt_a, self.fmt_b, a, kept, self.meta, self.a_scales, self.b_scales, self.k,
                               self.bias, self.out_bf16)
        checks = {dram_c + size * (m * self.n + n): value.to_bytes(size, "little")
                  for m, row in enumerate(expected) for n, value in enumerate(row)}
        return loads, body, store, checks


# Operands

def mask_past_k(helpers, rng, fmt, kept, meta, k):
    """Kept elements whose position is at or past K get codes that must be ignored."""
    for row, words in zip(kept, meta):
        for kb, word in enumerate(words):
            for e, position in enumerate(sparse.positions(word)):
                if 32 * kb + position >= k:
                    row[16 * kb + e] = helpers.pad_codes(rng, fmt, 1)[0]


def sparse_operands(helpers, rng, fmt_a, fmt_b, rows, cols, k, repeats=False):
    """Directed rows first, then random ones, for A dense and B compressed."""
    h = helpers
    blocks = -(-k // 32)
    a = h.directed_rows(rng, fmt_a, k, "a")[:rows]
    a += h.random_rows(rng, fmt_a, rows - len(a), k)
    kept = [row[:16 * blocks] for row in h.directed_rows(rng, fmt_b, 32 * blocks, "b")[:cols]]
    kept += [h.random_codes(rng, fmt_b, 16 * blocks) for _ in range(cols - len(kept))]
    meta = [[random_word(rng, repeats) for _ in range(blocks)] for _ in range(cols)]
    mask_past_k(h, rng, fmt_b, kept, meta, k)
    return a, kept, meta


def pipeline_one(rings, staged, load_ring, gemm_ring, store_ring, loaded, computed, irq=False):
    loads, body, store, _ = staged
    for load_body in loads:
        rings.add(load_ring, desc.OP_LOAD, load_body, signals=[(loaded, 1)])
    rings.add(gemm_ring, desc.OP_GEMM, body, waits=[(loaded, len(loads))], signals=[(computed, 1)])
    rings.add(store_ring, desc.OP_STORE, store, irq=irq, waits=[(computed, 1)])


def dense_job(helpers, rng, fmt_a, fmt_b, shape):
    h = helpers
    rows, cols, k = shape
    blocks = -(-k // 32)
    return h.Gemm(fmt_a, fmt_b, h.random_rows(rng, fmt_a, rows, k), h.random_rows(rng, fmt_b, cols, k),
                  h.random_scales(rng, rows, blocks), h.random_scales(rng, cols, blocks), k, h.random_bias(rng, cols),
                  out_bf16=rng.random() < 0.5)


# Cases

def sparse_pairs(helpers, fmt_a, rng, build="small"):
    """Sparse GEMMs of one A format against every B format, with bias and BF16 output in turn."""
    h = helpers
    case = h.Case(h.case_name(f"sparse_pairs_{FORMAT_NAMES[fmt_a]}", build), build=build,
                  backpressure=10 * (fmt_a % 3))
    dram, spm, scales = h.build_arenas(build)
    shapes = PAIR_SHAPES if build == "small" else LARGE_PAIR_SHAPES
    staged, checks = [], {}
    for index, fmt_b in enumerate(FORMATS):
        rows, cols, k = shapes[(index + fmt_a) % len(shapes)]
        mode = (index + fmt_a) % 4
        a, kept, meta = sparse_operands(h, rng, fmt_a, fmt_b, rows, cols, k)
        blocks = -(-k // 32)
        bias = h.random_bias(rng, cols) if mode >> 1 else None
        job = SparseGemm(h, fmt_a, fmt_b, a, kept, meta, h.random_scales(rng, rows, blocks),
                         h.random_scales(rng, cols, blocks), k, bias, out_bf16=bool(mode & 1), meta_spare=index % 2)
        staged.append(job.stage(case, dram, spm, scales, rng))
        checks.update(staged[-1][3])

    rings = h.Rings()
    load_ring, gemm_ring, store_ring = fmt_a % 4, (fmt_a + 1) % 4, (fmt_a + 2) % 4
    h.pipeline(rings, staged, load_ring, gemm_ring, store_ring)
    rings.start(case, order=[store_ring, gemm_ring, load_ring])
    case.irq("done")
    h.check_out(case, rings, sems=range(12))
    return case, checks


def special_operands(h, rng, rows, cols, k):
    """E5M2 by E5M2 with infinities in A at pruned and kept positions, NaN and infinities among the
    kept B elements, a NaN scale, a zero A row and repeated positions."""
    a, kept, meta = sparse_operands(h, rng, FMT_E5M2, FMT_E5M2, rows, cols, k, repeats=True)
    infs, nans = kind_codes(FMT_E5M2, "inf"), kind_codes(FMT_E5M2, "nan")
    blocks = -(-k // 32)
    for n in range(cols):
        meta[n][0] = random_word(rng) if n % 3 else meta[n][0]
    named = set(sparse.positions(meta[0][0]))
    pruned = [p for p in range(min(32, k)) if p not in named]
    a[1][pruned[0]] = infs[0]
    a[2][sorted(named)[0]] = infs[1]
    a[3] = [0] * len(a[3])
    kept[1][3] = nans[0]
    kept[2][5] = infs[0]
    a_scales = h.random_scales(rng, rows, blocks)
    b_scales = h.random_scales(rng, cols, blocks)
    a_scales[4][blocks - 1] = 0xFF
    b_scales[5][0] = 0xFF
    return a, kept, meta, a_scales, b_scales


def sparse_edges(helpers, rng, build="small"):
    """Special values, repeated positions, K not a multiple of 4 and N not a multiple of 32."""
    h = helpers
    case = h.Case(h.case_name("sparse_edges", build), build=build, backpressure=15)
    dram, spm, scales = h.build_arenas(build)
    wide = 1 if build == "small" else 2
    staged, checks = [], {}

    rows, cols, k = 8 * wide, 40, 70
    a, kept, meta, a_scales, b_scales = special_operands(h, rng, rows, cols, k)
    jobs = [SparseGemm(h, FMT_E5M2, FMT_E5M2, a, kept, meta, a_scales, b_scales, k, h.random_bias(rng, cols),
                       out_bf16=True)]
    for fmt_a, fmt_b, shape, bf16 in ((FMT_E4M3, FMT_E5M2, (6 * wide, 40, 103), False),
                                      (FMT_E2M1, FMT_E2M1, (8 * wide, 24 * wide, 7), True),
                                      (FMT_INT8, FMT_E2M1, (4 * wide, 17, 130), False),
                                      (FMT_E5M2, FMT_INT8, (9, 40, 29), True)):
        rows, cols, k = shape
        a, kept, meta = sparse_operands(h, rng, fmt_a, fmt_b, rows, cols, k, repeats=True)
        blocks = -(-k // 32)
        jobs.append(SparseGemm(h, fmt_a, fmt_b, a, kept, meta, h.random_scales(rng, rows, blocks),
                               h.random_scales(rng, cols, blocks), k, h.random_bias(rng, cols), out_bf16=bf16,
                               meta_spare=1))
    for job in jobs:
        staged.append(job.stage(case, dram, spm, scales, rng))
        checks.update(staged[-1][3])

    rings = h.Rings()
    h.pipeline(rings, staged, 0, 1, 2)
    rings.start(case, order=[2, 1, 0])
    case.irq("done")
    h.check_out(case, rings, sems=range(10))
    return case, checks


def sparse_mix(helpers, rng, build="small"):
    """Sparse, dense, sparse and dense GEMMs back to back on one ring, with no semaphore between them."""
    h = helpers
    case = h.Case(h.case_name("sparse_mix", build), build=build, backpressure=5)
    dram, spm, scales = h.build_arenas(build)
    wide = 1 if build == "small" else 2
    staged, checks = [], {}
    plan = [("sparse", FMT_E4M3, FMT_E5M2, (8 * wide, 40, 64)), ("dense", FMT_E4M3, FMT_E5M2, (8 * wide, 8 * wide, 64)),
            ("sparse", FMT_E2M1, FMT_E2M1, (8 * wide, 16 * wide, 45)), ("dense", FMT_E2M1, FMT_E2M1, (16, 16, 45)),
            ("sparse", FMT_INT8, FMT_INT8, (4 * wide, 24, 33))]
    for kind, fmt_a, fmt_b, shape in plan:
        if kind == "dense":
            staged.append(dense_job(h, rng, fmt_a, fmt_b, shape).stage(case, dram, spm, scales))
        else:
            rows, cols, k = shape
            a, kept, meta = sparse_operands(h, rng, fmt_a, fmt_b, rows, cols, k)
            blocks = -(-k // 32)
            job = SparseGemm(h, fmt_a, fmt_b, a, kept, meta, h.random_scales(rng, rows, blocks),
                             h.random_scales(rng, cols, blocks), k, h.random_bias(rng, cols),
                             out_bf16=rng.random() < 0.5)
            staged.append(job.stage(case, dram, spm, scales, rng))
        checks.update(staged[-1][3])

    # Every load signals semaphore 0, and only the first GEMM waits for them all
    rings = h.Rings()
    loads = sum(len(item[0]) for item in staged)
    for item in staged:
        for load_body in item[0]:
            rings.add(0, desc.OP_LOAD, load_body, signals=[(0, 1)])
    for index, (_, body, store, _) in enumerate(staged):
        waits = [(0, loads)] if index == 0 else []
        rings.add(1, desc.OP_GEMM, body, waits=waits, signals=[(1 + index, 1)])
        rings.add(2, desc.OP_STORE, store, irq=index == len(staged) - 1, waits=[(1 + index, 1)])
    rings.start(case, order=[2, 1, 0])
    case.irq("done")
    h.check_out(case, rings, sems=range(len(staged) + 1))
    return case, checks


def sparse_invalid(helpers, rng, build="small"):
    """A sparse GEMM whose metadata stride is one below the number of K blocks completes INVALID and
    leaves C as it was, while the same GEMM at the least legal stride runs on another ring."""
    h = helpers
    case = h.Case(h.case_name("sparse_invalid", build), build=build)
    dram, spm, scales = h.build_arenas(build)
    rows, cols, k = (8, 40, 100) if build == "small" else (16, 40, 100)
    a, kept, meta = sparse_operands(h, rng, FMT_E4M3, FMT_E4M3, rows, cols, k)
    blocks = -(-k // 32)
    job = SparseGemm(h, FMT_E4M3, FMT_E4M3, a, kept, meta, h.random_scales(rng, rows, blocks),
                     h.random_scales(rng, cols, blocks), k, h.random_bias(rng, cols))
    loads, body, store, checks = job.stage(case, dram, spm, scales, rng)

    # C of the invalid job is filled first, so its store shows that nothing was written
    c_bytes = body["c_stride"] * rows
    fill = dram.take(c_bytes)
    case.load(fill, bytes(rng.getrandbits(8) for _ in range(c_bytes)))
    spm_c = spm.take(c_bytes, 32)
    dram_c = dram.take(4 * cols * rows)
    loads = loads + [h.dma_body(dram_addr=fill, spm_addr=spm_c, row_len=c_bytes)]
    bad = dict(body, c_addr=spm_c, meta_stride=blocks - 1)
    bad_store = dict(store, spm_addr=spm_c, dram_addr=dram_c)

    rings = h.Rings()
    for load_body in loads:
        rings.add(0, desc.OP_LOAD, load_body, signals=[(0, 1), (1, 1)])
    rings.add(2, desc.OP_GEMM, body, waits=[(0, len(loads))], signals=[(2, 1)])
    rings.add(2, desc.OP_STORE, store, irq=True, waits=[(2, 1)])
    rings.add(1, desc.OP_GEMM, bad, waits=[(1, len(loads))], signals=[(3, 1)])
    rings.add(1, desc.OP_FENCE)
    rings.add(1, desc.OP_STORE, bad_store)
    rings.start(case, order=[1, 2, 0])
    case.poll(ring_reg(1, RING_STATUS), 0xFF01, 0x0101)
    case.read(ring_reg(1, RING_ERROR))
    case.read(ring_reg(1, RING_HEAD))
    case.write(ring_reg(1, RING_CTRL), 0x0102)
    h.check_out(case, rings, sems=range(4))
    return case, checks


def prune_source(rng, rows, cols):
    """FP32 weights with ties, signed zeros, a NaN and an infinity among random values."""
    pool = [0, 0x80000000, fp32.float_to_bits(1.5), fp32.float_to_bits(-1.5)]
    matrix = [[rng.choice(pool) if rng.random() < 0.25 else fp32.float_to_bits(rng.gauss(0, 3)) for _ in range(cols)]
              for _ in range(rows)]
    matrix[3][8:12] = [0x7FC00000, fp32.float_to_bits(1.0), 0x7F800000, fp32.float_to_bits(-2.0)]
    matrix[5][20:24] = [0x80000000, 0, 0x80000000, 0]
    return matrix


def sparse_prune_chain(helpers, rng, build="small"):
    """A pruning QUANT of a 40 x 70 weight along both axes feeds a sparse GEMM, and every output of
    both jobs is stored. C must equal the dense GEMM of the pruned weight's dense quantization."""
    h = helpers
    case = h.Case(h.case_name("sparse_prune_chain", build), build=build, latency=30)
    dram, spm, scales = h.build_arenas(build)
    cols, k = 40, 70
    rows = 8 if build == "small" else 16
    blocks = -(-k // 32)
    weights = prune_source(rng, cols, k)

    # Weight source and A operand
    raw = b"".join(v.to_bytes(4, "little") for row in weights for v in row)
    src_stride = h.round_up(4 * k, 64)
    dram_source = dram.take(len(raw))
    case.load(dram_source, raw)
    spm_source = spm.take(src_stride * cols, 64)
    a = h.random_rows(rng, FMT_E4M3, rows, k)
    a_scales = h.random_scales(rng, rows, blocks)
    dram_a = dram.take(96 * rows)
    case.load(dram_a, b"".join(bytes(row) for row in a))
    spm_a = spm.take(96 * rows, 32)
    dram_a_scales = dram.take(rows * blocks)
    case.load(dram_a_scales, b"".join(bytes(row) for row in a_scales))
    spm_a_scales = scales.take(32 * blocks, 32)
    loads = [h.dma_body(dram_addr=dram_source, spm_addr=spm_source, row_len=4 * k, count1=cols,
                        dram_stride1=4 * k, spm_stride1=src_stride),
             h.dma_body(dram_addr=dram_a, spm_addr=spm_a, row_len=96, count1=rows, dram_stride1=96, spm_stride1=96),
             h.dma_body(dram_addr=dram_a_scales, spm_addr=spm_a_scales, row_len=blocks, count1=rows,
                        dram_stride1=blocks, spm_stride1=32, transpose=1)]

    # Outputs of the pruning pass: compressed rows, metadata at the least legal stride, columns
    b_rows = spm.take(64 * cols, 32)
    b_scales = scales.take(64 * blocks, 32)
    meta = spm.take(2 * 128 * blocks, 128)
    b_cols = spm.take(64 * 96, 32)
    b_col_scales = scales.take(128 * 2, 32)
    quant_body = {"src_addr": spm_source, "src_stride": src_stride, "m": cols, "n": k, "fmt": FMT_E4M3,
             "row_addr": b_rows, "row_stride": 64, "row_scale_addr": b_scales, "row_scale_stride": 64,
             "col_addr": b_cols, "col_stride": 64, "col_scale_addr": b_col_scales, "col_scale_stride": 128,
             "row_en": 1, "col_en": 1, "prune": 1, "meta_addr": meta, "meta_stride": blocks}
    spm_c = spm.take(4 * cols * rows, 32)
    body = {"fmt_a": FMT_E4M3, "fmt_b": FMT_E4M3, "m": rows, "n": cols, "k": k,
            "a_addr": spm_a, "a_stride": 96, "a_scale_addr": spm_a_scales, "a_scale_stride": 32,
            "b_addr": b_rows, "b_stride": 64, "b_scale_addr": b_scales, "b_scale_stride": 64,
            "c_addr": spm_c, "c_stride": 4 * cols, "sparse": 1, "meta_addr": meta, "meta_stride": blocks}
    # Only the bytes the jobs write are stored
    stores, dram_c = [], None
    for spm_addr, length, count, stride in ((b_rows, 16 * blocks, cols, 64), (b_scales, 64, blocks, 64),
                                            (meta, 128 * blocks, 2, 128 * blocks), (b_cols, 64, k, 64),
                                            (b_col_scales, 96, 2, 128), (spm_c, 4 * cols, rows, 4 * cols)):
        dram_addr = dram.take(length * count)
        stores.append(h.dma_body(dram_addr=dram_addr, spm_addr=spm_addr, row_len=length, count1=count,
                                 dram_stride1=length, spm_stride1=stride))
        dram_c = dram_addr

    rings = h.Rings()
    for load in loads:
        rings.add(0, desc.OP_LOAD, load, signals=[(0, 1)])
    rings.add(1, desc.OP_QUANT, quant_body, waits=[(0, 3)], signals=[(1, 1)])
    rings.add(1, desc.OP_GEMM, body, waits=[(1, 1)], signals=[(2, 1)])
    rings.add(2, desc.OP_SYNC, waits=[(2, 1)])
    for store in stores:
        rings.add(2, desc.OP_STORE, store)
    rings.add(2, desc.OP_FENCE, irq=True)
    rings.start(case, order=[2, 1, 0])
    case.irq("done")
    h.check_out(case, rings, sems=range(3))

    # Dense path: prune, quantize the rows densely and run the dense GEMM
    padded = [sparse.prune(row + [0] * (32 * blocks - k)) for row in weights]
    padded += [[0] * (32 * blocks) for _ in range(64 - cols)]
    dense_scales, dense_codes = quant.quantize(padded, FMT_E4M3, "row")
    expected = gemm.gemm(FMT_E4M3, FMT_E4M3, a, dense_codes[:cols], a_scales, dense_scales[:cols], k)
    checks = {dram_c + 4 * (m * cols + n): value for m, row in enumerate(expected) for n, value in enumerate(row)}
    return case, checks


def builders(helpers):
    """(case name, builder) pairs of both builds; helpers is the generator module."""
    out = []
    for build in BUILDS:
        out += [(helpers.case_name(f"sparse_pairs_{FORMAT_NAMES[fmt]}", build),
                 functools.partial(sparse_pairs, helpers, fmt, build=build)) for fmt in FORMATS]
        out += [(helpers.case_name(make.__name__, build), functools.partial(make, helpers, build=build))
                for make in (sparse_edges, sparse_mix, sparse_invalid, sparse_prune_chain)]
    return out
