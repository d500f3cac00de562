"""Sparse MXFP8 utilization cases on the large build."""

from . import desc, sparse
from .cases_sparse import random_word
from .formats import FMT_E4M3
from .jobs import REG_PERF_CTRL, RING_TAIL, ring_reg

TILE = 128
SPARSE_GRID_MACS = 4096


def shape_name(prefix, size):
    shape = "512" if tuple(size) == (512, 512, 512) else "{}x{}x{}".format(*size)
    return f"{prefix}_{shape}"


class SparseB:
    """A compressed MXFP8 B with random metadata, laid out in chunks of 128 rows.

    Each chunk holds its compressed rows and then the metadata of its four 32-row groups, in DRAM
    and in the scratchpad alike, so one load brings in everything a GEMM job needs of B.
    """

    def __init__(self, helpers, rng, cols, k):
        self.cols, self.k = cols, k
        self.blocks = k // 32
        self.kept = [helpers.random_codes(rng, FMT_E4M3, sparse.KEPT * self.blocks) for _ in range(cols)]
        self.meta = [[random_word(rng) for _ in range(self.blocks)] for _ in range(cols)]

        self.meta_stride = self.blocks
        self.row_bytes = sparse.KEPT * self.blocks
        self.meta_offset = TILE * self.row_bytes
        self.chunk_bytes = self.meta_offset + (TILE // 32) * sparse.META_STRIDE_UNIT * self.meta_stride

    def image(self):
        data = bytearray()
        for chunk in range(self.cols // TILE):
            rows = range(TILE * chunk, TILE * chunk + TILE)
            data += b"".join(bytes(self.kept[n]) for n in rows)
            for group in range(TILE // 32):
                for kb in range(self.blocks):
                    data += b"".join(self.meta[n][kb].to_bytes(4, "little") for n in rows[32 * group:32 * group + 32])
        return bytes(data)

    def fields(self, base, chunk):
        start = base + self.chunk_bytes * chunk
        return {"b_addr": start, "b_stride": self.row_bytes, "sparse": 1, "meta_addr": start + self.meta_offset,
                "meta_stride": self.meta_stride}

    def expected(self, a, a_scales, b_scales):
        return sparse.gemm(FMT_E4M3, FMT_E4M3, a, self.kept, self.meta, a_scales, b_scales, self.k)


def util_sparse_mxfp8(helpers, size, rng):
    """The DRAM utilization case of gen_cases with B 2:4 sparse: loads, 128 x 128 GEMM jobs and
    C stores overlap, A and the compressed B stay resident and two C buffers alternate."""
    h = helpers
    rows, cols, k = size
    blocks = k // 32
    case = h.Case(shape_name("util_sparse_mxfp8", size), build="large", latency=80, timeout=2_000_000)
    case.schedules = 2
    dram, spm, _ = h.arenas("large")
    a = [h.random_codes(rng, FMT_E4M3, k) for _ in range(rows)]
    b = SparseB(h, rng, cols, k)
    a_scales, b_scales = h.random_scales(rng, rows, blocks, 122, 132), h.random_scales(rng, cols, blocks, 122, 132)

    # Operands, scales K-block-major as in the dense case
    a_chunk = TILE * k
    dram_a, dram_b = dram.take(rows * k, 4096), dram.take(b.chunk_bytes * (cols // TILE), 4096)
    case.load(dram_a, b"".join(bytes(row) for row in a))
    case.load(dram_b, b.image())
    dram_scales = dram.take((rows + cols) * blocks, 4096)
    case.load(dram_scales, b"".join(bytes(a_scales[m][kb] for m in range(rows)) + bytes(b_scales[n][kb] for n in range(cols))
                                    for kb in range(blocks)))
    spm_a = spm.take(rows * k, 32)
    spm_b = spm.take(b.chunk_bytes * (cols // TILE), sparse.META_ADDR_ALIGN)
    spm_c = [spm.take(TILE * TILE * 4, 32) for _ in range(2)]
    dram_c = dram.take(rows * cols * 4, 4096)

    # Semaphores as in the dense case: S0 to S3 A chunks, S4 to S7 B chunks, S8 the scales, S9 and
    # S10 a finished C buffer, S11 and S12 a free one
    chunks_m, chunks_n = rows // TILE, cols // TILE
    rings = h.Rings()
    rings.add(0, desc.OP_LOAD, h.dma_body(dram_addr=dram_scales, spm_addr=h.SPM_SCALES, row_len=rows + cols,
                                          count1=blocks, dram_stride1=rows + cols, spm_stride1=rows + cols),
              signals=[(8, 1)])
    order = [("a", 0), ("b", 0)] + [("b", j) for j in range(1, chunks_n)] + [("a", i) for i in range(1, chunks_m)]
    for operand, index in order:
        if operand == "a":
            body = h.dma_body(dram_addr=dram_a + a_chunk * index, spm_addr=spm_a + a_chunk * index, row_len=a_chunk)
            rings.add(0, desc.OP_LOAD, body, signals=[(index, chunks_n)])
        else:
            body = h.dma_body(dram_addr=dram_b + b.chunk_bytes * index, spm_addr=spm_b + b.chunk_bytes * index,
                              row_len=b.chunk_bytes)
            rings.add(0, desc.OP_LOAD, body, signals=[(4 + index, chunks_m)])
    rings.add(1, desc.OP_SYNC, waits=[(8, 1)])

    # GEMM jobs and C stores
    tile = 0
    for i in range(chunks_m):
        for j in range(chunks_n):
            buffer = tile % 2
            if tile >= 2:
                rings.add(1, desc.OP_SYNC, waits=[(11 + buffer, 1)])
            body = {"fmt_a": FMT_E4M3, "fmt_b": FMT_E4M3, "m": TILE, "n": TILE, "k": k,
                    "a_addr": spm_a + a_chunk * i, "a_stride": k,
                    "a_scale_addr": h.SPM_SCALES + TILE * i, "a_scale_stride": rows + cols,
                    "b_scale_addr": h.SPM_SCALES + rows + TILE * j, "b_scale_stride": rows + cols,
                    "c_addr": spm_c[buffer], "c_stride": TILE * 4}
            body.update(b.fields(spm_b, j))
            rings.add(1, desc.OP_GEMM, body, waits=[(i, 1), (4 + j, 1)], signals=[(9 + buffer, 1)])
            store = h.dma_body(dram_addr=dram_c + 4 * (i * TILE * cols + j * TILE), spm_addr=spm_c[buffer],
                               row_len=TILE * 4, count1=TILE, dram_stride1=4 * cols, spm_stride1=TILE * 4)
            rings.add(2, desc.OP_STORE, store, waits=[(9 + buffer, 1)], signals=[(11 + buffer, 1)])
            tile += 1

    rings.start(case, order=[2, 1])
    case.write(REG_PERF_CTRL, 1)
    case.write(ring_reg(0, RING_TAIL), len(rings.queues[0]))
    case.wait_idle()
    log_position = len(case.ops)
    h.check_out(case, rings, sems=range(13))

    expected = b.expected(a, a_scales, b_scales)
    checks = {dram_c + 4 * (m * cols + n): value.to_bytes(4, "little")
              for m, row in enumerate(expected) for n, value in enumerate(row)}
    return case, checks, log_position
