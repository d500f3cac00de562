"""Top-level cases of job boundaries under stalls: STOREs that change packing and transpose from
one job to the next, QUANT jobs that fill the quantizer's queue, and every engine queue full."""

import functools

from . import cases_prune, cases_quant_rate, desc, fp32, vpu_asm
from .formats import FMT_E2M1, FMT_E2M3, FMT_E3M2, FMT_E4M3, FMT_E5M2, FMT_INT8
from .jobs import REG_IRQ_ENABLE, REG_STATUS, RING_HEAD, RING_TAIL, ring_reg

AXI_BYTES = {"small": 32, "large": 64}
SPM_WORD = 32


def random_bytes(rng, count):
    return bytes(rng.getrandbits(8) for _ in range(count))


def lines(case, *text):
    """Host lines that the model cannot give, because they depend on timing."""
    case.ops.append(("call", lambda model: list(text)))


# STOREs that change packing, transpose and element size

MODES = ("plain", "fp6", "fp4", "t1", "t2", "t4")
STORE_LATENCY = (1, 200)
STORE_STALLS = (30, 8)
STORE_BACKPRESSURE = 20
SOURCE_BYTES = {"small": 0x6000, "large": 0x10000}
SOURCE_CHUNK = 0x1000
STORE_SEEDS = {"small": 5, "large": 6}
SECOND_RING_JOBS = 24
FENCE_EVERY = 12


def mode_order(rng):
    """A walk that takes every ordered pair of modes once, a mode followed by itself included."""
    left = {mode: list(MODES) for mode in MODES}
    for targets in left.values():
        rng.shuffle(targets)
    stack, walk = [rng.choice(MODES)], []
    while stack:
        mode = stack[-1]
        if left[mode]:
            stack.append(left[mode].pop())
        else:
            walk.append(stack.pop())
    return walk[::-1]


class StoreJobs:
    """STORE bodies of each mode. Every job writes a DRAM region of its own that holds random
    bytes first, so the bytes a job must leave alone are compared as well."""

    def __init__(self, helpers, case, rng, build, dram, source):
        self.helpers, self.case, self.rng = helpers, case, rng
        self.beat = AXI_BYTES[build]
        self.source_bytes = SOURCE_BYTES[build]
        self.dram = dram
        self.source = source

    def target(self, extent, across_page=False):
        """DRAM address for rows that span extent bytes, at a random byte offset or just below a
        4 KiB boundary."""
        rng = self.rng
        if across_page:
            region, size = self.dram.take(extent + 8192, 4096), extent + 8192
            addr = region + 4096 - rng.randrange(1, min(extent, 4095) + 1)
        else:
            region, size = self.dram.take(extent + 128), extent + 128
            addr = region + rng.randrange(64)
        self.case.load(region, random_bytes(rng, size))
        return addr

    def spm_row(self, span, align=1):
        return self.source + self.rng.randrange(0, self.source_bytes - span + 1, align)

    def plain(self, tiny):
        rng = self.rng
        if tiny:
            row_len, counts = rng.randrange(1, 9), (1, 1, 1)
        elif rng.random() < 0.3:
            row_len, counts = rng.randrange(1, self.beat + 9), (rng.randrange(1, 4), 2, 2)
        else:
            row_len, counts = rng.randrange(1, 3 * self.beat + 8), (rng.randrange(1, 5), 1, 1)
        dram_strides = [row_len + rng.randrange(40)]
        dram_strides.append(dram_strides[0] * counts[0] + rng.randrange(40))
        dram_strides.append(dram_strides[1] * counts[1] + rng.randrange(40))
        spm_strides = [rng.randrange(200) for _ in range(3)]
        spm_span = row_len + sum(s * (c - 1) for s, c in zip(spm_strides, counts))
        extent = row_len + sum(s * (c - 1) for s, c in zip(dram_strides, counts))
        return self.helpers.dma_body(
            dram_addr=self.target(extent), spm_addr=self.spm_row(spm_span), row_len=row_len,
            count1=counts[0], count2=counts[1], count3=counts[2],
            dram_stride1=dram_strides[0], dram_stride2=dram_strides[1], dram_stride3=dram_strides[2],
            spm_stride1=spm_strides[0], spm_stride2=spm_strides[1], spm_stride3=spm_strides[2])

    def packed(self, pack, tiny):
        """FP6 (pack 1) or FP4 (pack 2) rows. A packed STORE starts each row on a byte."""
        rng = self.rng
        bits, align = (6, 32) if pack == 1 else (4, 16)
        row_len = rng.randrange(1, 6) if tiny else rng.randrange(self.beat // 2, 5 * self.beat)
        rows = 1 if tiny else rng.randrange(1, 5)
        spm_bytes = row_len if pack == 1 else -(-row_len // 2)
        spm_stride = self.helpers.round_up(spm_bytes, align) + align * rng.randrange(3)
        dram_bytes = -(-row_len * bits // 8)
        dram_stride = dram_bytes + rng.randrange(24)
        return self.helpers.dma_body(
            dram_addr=self.target(dram_stride * (rows - 1) + dram_bytes),
            spm_addr=self.spm_row(spm_stride * (rows - 1) + spm_bytes, align), pack=pack,
            row_len=row_len, count1=rows, dram_stride1=dram_stride, spm_stride1=spm_stride)

    def transposed(self, size, tiny):
        """Rows of elements of size bytes. The DMA cuts a transposed STORE into tiles of 4E rows by
        E elements, with E elements to an AXI word, so most shapes leave partial tiles on both
        edges."""
        rng = self.rng
        per_word = self.beat // size
        if tiny:
            rows, elements = rng.randrange(1, 4), rng.randrange(1, 4)
        else:
            rows = rng.choice([4 * per_word - 1, 4 * per_word + 5, rng.randrange(5, 5 * per_word)])
            elements = rng.choice([per_word - 1, per_word + 3, rng.randrange(2, per_word + 8)])
        spm_stride = elements * size + rng.randrange(24)
        dram_stride = rows * size + rng.randrange(24)
        extent = dram_stride * (elements - 1) + rows * size
        return self.helpers.dma_body(
            dram_addr=self.target(extent, across_page=not tiny and rng.random() < 0.4),
            spm_addr=self.spm_row(spm_stride * (rows - 1) + elements * size), row_len=elements, count1=rows,
            dram_stride1=dram_stride, spm_stride1=spm_stride, transpose=1, elem_size_log2=size.bit_length() - 1)

    def job(self, mode, tiny):
        if mode == "plain":
            return self.plain(tiny)
        if mode in ("fp6", "fp4"):
            return self.packed(1 if mode == "fp6" else 2, tiny)
        return self.transposed(int(mode[1]), tiny)


def store_pack_switch(helpers, build, rng):
    """STOREs back to back that change packing (none, FP6, FP4), transpose and element size from
    one job to the next: every ordered pair of modes once on ring 1 and a random run on ring 2.
    Half of them are a few bytes long, so a job ends while the last words of the one before are
    still on their way out. AWREADY and WREADY stall in runs of up to 8 cycles, every burst draws
    its latency from 1 to 200 cycles, and ring 3 loads and stores plain blocks meanwhile."""
    case = helpers.Case(helpers.case_name("store_pack_switch", build), build=build, latency=STORE_LATENCY[1],
                        backpressure=STORE_BACKPRESSURE, timeout=1_000_000)
    case.meta_lines = [f"seed {STORE_SEEDS[build]}", f"random_latency {STORE_LATENCY[0]} {STORE_LATENCY[1]}",
                       f"stalls {STORE_STALLS[0]} {STORE_STALLS[1]}"]
    dram, spm, _ = helpers.build_arenas(build)
    rings = helpers.Rings()

    # Ring 0 fills the source area, then its FENCE releases rings 1 and 2
    source_bytes = SOURCE_BYTES[build]
    source = spm.take(source_bytes, SPM_WORD)
    dram_source = dram.take(source_bytes)
    case.load(dram_source, random_bytes(rng, source_bytes))
    for offset in range(0, source_bytes, SOURCE_CHUNK):
        rings.add(0, desc.OP_LOAD, helpers.dma_body(dram_addr=dram_source + offset, spm_addr=source + offset,
                                                    row_len=SOURCE_CHUNK))
    rings.add(0, desc.OP_FENCE, signals=[(0, 1), (1, 1)])

    # Ring 1 walks every pair of modes and ring 2 takes random ones. Ring 1's FENCEs let ring 2's
    # jobs in between.
    jobs = StoreJobs(helpers, case, rng, build, dram, source)
    rings.add(1, desc.OP_SYNC, waits=[(0, 1)])
    for index, mode in enumerate(mode_order(rng)):
        rings.add(1, desc.OP_STORE, jobs.job(mode, tiny=rng.random() < 0.5))
        if index % FENCE_EVERY == FENCE_EVERY - 1:
            rings.add(1, desc.OP_FENCE)
    rings.add(1, desc.OP_FENCE, irq=True)
    rings.add(2, desc.OP_SYNC, waits=[(1, 1)])
    for _ in range(SECOND_RING_JOBS):
        rings.add(2, desc.OP_STORE, jobs.job(rng.choice(MODES), tiny=rng.random() < 0.5))
    rings.add(2, desc.OP_FENCE, irq=True)

    # Ring 3 moves plain blocks through a scratchpad area of its own
    block = 64 * AXI_BYTES[build]
    staging = spm.take(2 * block, SPM_WORD)
    for step in range(4):
        dram_in = dram.take(block)
        case.load(dram_in, random_bytes(rng, block))
        buffer = staging + block * (step % 2)
        rings.add(3, desc.OP_LOAD, helpers.dma_body(dram_addr=dram_in, spm_addr=buffer, row_len=block))
        rings.add(3, desc.OP_FENCE)
        rings.add(3, desc.OP_STORE, helpers.dma_body(dram_addr=dram.take(block + 64) + 1 + step, spm_addr=buffer,
                                                     row_len=block))
        rings.add(3, desc.OP_FENCE)

    rings.start(case, order=[1, 2, 3, 0])
    helpers.check_out(case, rings, sems=(0, 1))
    return case, {}


# QUANT jobs that fill the quantizer's queue

# Sources: rows, columns, BF16
QUANT_SOURCES = [(64, 96, False), (72, 64, True), (40, 48, False)]

# Jobs: source, rows, columns, format, outputs (r rows, c columns, none), pruned
RING1_QUANTS = [
    (0, 64, 96, FMT_E4M3, "rc", False),
    (0, 32, 32, FMT_E4M3, "none", False),
    (1, 1, 1, FMT_E2M1, "r", False),
    (1, 72, 64, FMT_E5M2, "c", False),
    (0, 32, 32, FMT_INT8, "rc", False),
    (2, 40, 48, FMT_E2M1, "none", False),
    (1, 33, 64, FMT_E2M3, "r", False),
    (2, 40, 48, FMT_E3M2, "rc", False),
    (1, 3, 5, FMT_E2M1, "rc", False),
    (0, 1, 40, FMT_E4M3, "c", False),
    (1, 32, 64, FMT_E4M3, "rc", True),
    (0, 64, 96, FMT_E2M1, "rc", False),
]
RING2_QUANTS = [
    (2, 8, 48, FMT_E5M2, "rc", False),
    (0, 1, 1, FMT_INT8, "none", False),
    (1, 72, 64, FMT_E4M3, "r", False),
    (2, 40, 9, FMT_E2M1, "c", False),
    (0, 33, 96, FMT_E3M2, "rc", False),
    (1, 2, 2, FMT_E2M3, "rc", False),
    (2, 17, 48, FMT_INT8, "r", True),
    (1, 72, 1, FMT_E5M2, "rc", False),
]
SYNC_FLOOD = 48
QUANT_LATENCY = (1, 100)
QUANT_STALLS = (20, 6)
RECORD_DELAY = 300
QUANT_SEEDS = {"small": 7, "large": 8}


def quant_queue_full(helpers, build, rng):
    """QUANT jobs back to back on ring 1, large ones beside some that end at once (no output, a
    single element), and more on ring 2 between SYNCs, so the quantizer's queue fills from two
    rings. Ring 3 completes a flood of SYNCs meanwhile, and the write response of every
    completion record comes 300 cycles late, so completions queue up and the quantizer's wait
    while its next jobs finish. Every output is stored to DRAM at the end."""
    case = helpers.Case(helpers.case_name("quant_queue_full", build), build=build, latency=QUANT_LATENCY[1],
                        timeout=1_000_000)
    cq_first = helpers.Rings.cq_base(0)
    cq_last = helpers.Rings.cq_base(3) + helpers.CQ_AREA_STEP - 1
    case.meta_lines = [f"seed {QUANT_SEEDS[build]}", f"random_latency {QUANT_LATENCY[0]} {QUANT_LATENCY[1]}",
                       f"stalls {QUANT_STALLS[0]} {QUANT_STALLS[1]}",
                       f"write_delay {cq_first:x} {cq_last:x} {RECORD_DELAY}"]
    # No job writes what another reads, so a few event orders are enough
    case.schedules = 8
    dram, spm, scales = helpers.build_arenas(build)
    rings = helpers.Rings()

    # Sources, loaded by ring 0, whose FENCE and SYNC release rings 1 to 3
    sources = []
    for rows, cols, bf16 in QUANT_SOURCES:
        size = 2 if bf16 else 4
        matrix = cases_quant_rate.random_source(rng, rows, cols, bf16)
        raw = b"".join(value.to_bytes(size, "little") for row in matrix for value in row)
        dram_source = dram.take(len(raw))
        case.load(dram_source, raw)
        stride = helpers.round_up(cols * size, 64)
        spm_source = spm.take(stride * rows, 64)
        rings.add(0, desc.OP_LOAD, helpers.dma_body(dram_addr=dram_source, spm_addr=spm_source, row_len=cols * size,
                                                    count1=rows, dram_stride1=cols * size, spm_stride1=stride))
        sources.append({"src_addr": spm_source, "src_stride": stride, "src_bf16": int(bf16)})
    rings.add(0, desc.OP_FENCE, signals=[(0, 1), (1, 1)])
    rings.add(0, desc.OP_SYNC, signals=[(3, 1)])

    stores = []
    blocks = cases_prune.blocks

    def quant_body(source, rows, cols, fmt, outputs, pruned):
        body = dict(sources[source], m=rows, n=cols, fmt=fmt, row_en=int("r" in outputs),
                    col_en=int("c" in outputs), prune=int(pruned))
        line_bytes = 16 if fmt == FMT_E2M1 else SPM_WORD
        if body["row_en"]:
            block_bytes = (8 if fmt == FMT_E2M1 else cases_prune.KEPT) if pruned else line_bytes
            body["row_stride"] = helpers.round_up(blocks(cols) * block_bytes, SPM_WORD)
            body["row_addr"] = spm.take(body["row_stride"] * rows, SPM_WORD)
            body["row_scale_stride"] = helpers.round_up(rows, SPM_WORD)
            body["row_scale_addr"] = scales.take(body["row_scale_stride"] * blocks(cols), SPM_WORD)
            if pruned:
                body["meta_stride"] = cases_prune.even_stride(cols)
                body["meta_addr"] = spm.take(body["meta_stride"] * cases_prune.META_UNIT * blocks(rows),
                                             cases_prune.META_ALIGN)
        if body["col_en"]:
            body["col_stride"] = helpers.round_up(blocks(rows) * line_bytes, SPM_WORD)
            body["col_addr"] = spm.take(body["col_stride"] * cols, SPM_WORD)
            body["col_scale_stride"] = helpers.round_up(cols, SPM_WORD)
            body["col_scale_addr"] = scales.take(body["col_scale_stride"] * blocks(rows), SPM_WORD)
        written = cases_prune.prune_written(body) if pruned else cases_quant_rate.written(body)
        for spm_addr, length, count, spm_stride in written:
            stores.append(helpers.dma_body(dram_addr=dram.take(length * count), spm_addr=spm_addr, row_len=length,
                                           count1=count, dram_stride1=length, spm_stride1=spm_stride))
        return body

    rings.add(1, desc.OP_SYNC, waits=[(0, 1)])
    for job in RING1_QUANTS:
        rings.add(1, desc.OP_QUANT, quant_body(*job), signals=[(2, 1)])
    rings.add(2, desc.OP_SYNC, waits=[(1, 1)])
    for job in RING2_QUANTS:
        rings.add(2, desc.OP_QUANT, quant_body(*job), signals=[(2, 1)])
        rings.add(2, desc.OP_SYNC)

    # Ring 3: the SYNC flood, then the stores once every QUANT has completed
    rings.add(3, desc.OP_SYNC, waits=[(3, 1)])
    for _ in range(SYNC_FLOOD):
        rings.add(3, desc.OP_SYNC)
    rings.add(3, desc.OP_SYNC, waits=[(2, len(RING1_QUANTS) + len(RING2_QUANTS))])
    for body in stores:
        rings.add(3, desc.OP_STORE, body)
    rings.add(3, desc.OP_FENCE, irq=True)

    rings.start(case, order=[3, 2, 1, 0])
    case.irq("done")
    helpers.check_out(case, rings, sems=range(4))
    return case, {}


# Every engine queue full at once

# The first job of each engine in phase 2 is long, and its least duration follows from the
# specifications: the grid's MACs a cycle for a GEMM, one R or W beat a cycle for a LOAD or
# STORE, one 64-byte request a cycle on the quantizer's read port, one vector instruction a
# cycle. The host reads the ring heads and STATUS well inside those durations.
GRID_MACS = {"small": 512, "large": 2048}
GEMM_SHAPE = {"small": (32, 2048), "large": (64, 2048)}
LOAD_BYTES = {"small": 48 << 10, "large": 96 << 10}
QUANT_FIRST = (128, 160)
VECTOR_TRIPS = (128, 32)
QUEUE_JOBS = 8
ENGINE_LATENCY = 40
ENGINE_BACKPRESSURE = 10
HEAD_WAIT = 300
HOST_STEP = 64
DURATION_MARGIN = 1.5
# STATUS: no ring halted, every ring busy, all five engines busy, not idle
STATUS_ALL_BUSY = 0x1FF0
STATUS_MASK = 0x11FFF

LONG_PROGRAM = """
    SLI s8, 32
    VLD v0, s0, s8, 0
    VLD v1, s1, s8, 0
    VLD v2, s2, s8, 0
    VADD v3, v2, v1
    LOOP s3, 3
    LOOP s4, 2
    VFMA v2, v2, v0, v1
    VFMA v3, v3, v0, v2
    VST v2, s5, s8, 128
    VST v3, s5, s8, 128
    END
"""


def program_length(trips):
    """Instructions that a run of LONG_PROGRAM issues."""
    outer, inner = trips
    return 5 + outer * (1 + 2 * inner) + 3


def head_window(least, most):
    """Smallest power of two that holds the head counts from least to most taken."""
    size = 1
    while size < most - least + 1:
        size *= 2
    return size


def head_read(ring, first, window):
    """A read of RING_HEAD that passes on any count from first to first + window - 1."""
    if first % window:
        raise ValueError(f"ring {ring}: {first} is not on a window of {window}")
    return f"RM {ring_reg(ring, RING_HEAD):x} {first:x} {0xFFFF & ~(window - 1):x}"


def engine_queues_full(helpers, build, rng):
    """One long job on each of the five engines and seven short ones behind it, so every engine
    queue fills and each ring waits on one. While the long jobs run, the host checks that each
    ring has taken at least the two jobs that its engine's queue must accept (four on the ring
    that feeds two engines), and that STATUS shows all five engines busy. The specification
    does not say how many jobs an engine takes from its queue while it works, so the most a ring
    may have taken is every job it holds. The short jobs finish close together once the long
    ones end, and every output is stored to DRAM at the end."""
    case = helpers.Case(helpers.case_name("engine_queues_full", build), build=build, latency=ENGINE_LATENCY,
                        backpressure=ENGINE_BACKPRESSURE, timeout=1_000_000)
    case.schedules = 4
    dram, spm, scales = helpers.build_arenas(build)
    rings = helpers.Rings()
    load_ring, gemm_ring, quant_ring, mixed_ring = 0, 1, 2, 3
    outputs = []

    def output(length, align=SPM_WORD):
        addr = spm.take(length, align)
        outputs.append((addr, length))
        return addr

    def preload(payload, spm_addr=None, align=SPM_WORD):
        """DRAM bytes and the phase 1 LOAD that brings them in; returns the scratchpad address."""
        spm_addr = spm.take(len(payload), align) if spm_addr is None else spm_addr
        dram_addr = dram.take(len(payload))
        case.load(dram_addr, payload)
        rings.add(load_ring, desc.OP_LOAD, helpers.dma_body(dram_addr=dram_addr, spm_addr=spm_addr,
                                                            row_len=len(payload)), signals=[(0, 1)])
        return spm_addr

    # E4M3 rows that are both A and B of the GEMMs, with their scales. The STOREs read them too.
    rows, k = GEMM_SHAPE[build]
    blocks = k // 32
    operand = preload(b"".join(bytes(helpers.random_codes(rng, FMT_E4M3, k)) for _ in range(rows)))
    scale_stride = helpers.round_up(rows, SPM_WORD)
    operand_scales = preload(bytes(rng.randrange(122, 133) for _ in range(scale_stride * blocks)),
                             spm_addr=scales.take(scale_stride * blocks, SPM_WORD))

    # FP32 source of the QUANT jobs
    quant_rows, quant_cols = QUANT_FIRST
    quant_stride = 4 * quant_cols
    quant_source = preload(b"".join(value.to_bytes(4, "little") for row in
                                    cases_quant_rate.random_source(rng, quant_rows, quant_cols, False)
                                    for value in row), align=64)

    # Vector program, and for each run 32 factors below one, 32 offsets and 32 start values
    words = vpu_asm.assemble(LONG_PROGRAM)
    program = preload(vpu_asm.to_bytes(words + [0] * (-len(words) % 4)))
    lanes = []
    for _ in range(QUEUE_JOBS):
        lanes += [rng.uniform(-0.9, 0.9) for _ in range(32)] + [rng.uniform(-4.0, 4.0) for _ in range(64)]
    vector_in = preload(b"".join(fp32.float_to_bits(value).to_bytes(4, "little") for value in lanes))
    loads = len(rings.queues[load_ring])
    rings.add(gemm_ring, desc.OP_VECTOR, {"load": 1, "pm_addr": 0, "count": len(words), "ucode_addr": program},
              waits=[(0, loads)])

    # Each ring must take at least the jobs that fill the queues of its engines, two for each
    # engine, and may take every one of its jobs. SYNCs pad phase 1 so that the counts in between
    # share one mask.
    engines_of = {load_ring: 1, gemm_ring: 1, quant_ring: 1, mixed_ring: 2}
    windows = {}
    for ring, engines in engines_of.items():
        least, most = 2 * engines, QUEUE_JOBS * engines
        windows[ring] = (least, head_window(least, most))
        while (len(rings.queues[ring]) + least) % windows[ring][1]:
            rings.add(ring, desc.OP_SYNC)
    base = [len(queue) for queue in rings.queues]

    # GEMMs: the long one over all the rows, then short ones on the first rows
    operands = {"fmt_a": FMT_E4M3, "fmt_b": FMT_E4M3, "a_addr": operand, "a_stride": k,
                "a_scale_addr": operand_scales, "a_scale_stride": scale_stride, "b_addr": operand, "b_stride": k,
                "b_scale_addr": operand_scales, "b_scale_stride": scale_stride}
    rings.add(gemm_ring, desc.OP_GEMM, dict(operands, m=rows, n=rows, k=k, out_bf16=1,
                                            c_addr=output(rows * rows * 2), c_stride=rows * 2))
    for index in range(1, QUEUE_JOBS):
        rings.add(gemm_ring, desc.OP_GEMM, dict(operands, m=8, n=8, k=32 * index + 1,
                                                c_addr=output(8 * 8 * 4), c_stride=8 * 4))

    # QUANT jobs along rows: the long one over the whole source, then short ones
    line = SPM_WORD * -(-quant_cols // 32)
    formats = (FMT_E4M3, FMT_E5M2, FMT_E2M3, FMT_INT8, FMT_E3M2)
    for index in range(QUEUE_JOBS):
        fmt = formats[index % len(formats)]
        count = quant_rows if index == 0 else index + 1
        scale_stride_q = helpers.round_up(count, SPM_WORD)
        scale_bytes = scale_stride_q * -(-quant_cols // 32)
        scale_addr = scales.take(scale_bytes, SPM_WORD)
        outputs.append((scale_addr, scale_bytes))
        rings.add(quant_ring, desc.OP_QUANT, {
            "src_addr": quant_source, "src_stride": quant_stride, "m": count, "n": quant_cols, "fmt": fmt,
            "row_en": 1, "row_addr": output(line * count), "row_stride": line,
            "row_scale_addr": scale_addr, "row_scale_stride": scale_stride_q})

    # Ring 3 alternates VECTOR runs and STOREs of the operand rows, the long one of each first
    vector_out = output(2 * 128 * QUEUE_JOBS)
    store_bytes = rows * k
    for index in range(QUEUE_JOBS):
        trips = VECTOR_TRIPS if index == 0 else (index, index + 1)
        inputs = vector_in + 3 * 128 * index
        params = [inputs, inputs + 128, inputs + 256, trips[0], trips[1], vector_out + 256 * index]
        rings.add(mixed_ring, desc.OP_VECTOR, dict({"load": 0, "pm_addr": 0},
                                                   **{f"param{i}": p for i, p in enumerate(params)}))
        length = store_bytes if index == 0 else 96 * index + 5
        rings.add(mixed_ring, desc.OP_STORE, helpers.dma_body(dram_addr=dram.take(length + 64) + index,
                                                               spm_addr=operand + 7 * index, row_len=length))

    # LOADs: the long one, then short ones, each into an area of its own
    for index in range(QUEUE_JOBS):
        length = LOAD_BYTES[build] if index == 0 else 64 * index + 3
        dram_addr = dram.take(length)
        case.load(dram_addr, random_bytes(rng, length))
        rings.add(load_ring, desc.OP_LOAD, helpers.dma_body(dram_addr=dram_addr, spm_addr=output(length, 1),
                                                            row_len=length))
    phase2 = [len(queue) for queue in rings.queues]

    # Phase 3 stores every output
    for spm_addr, length in outputs:
        rings.add(mixed_ring, desc.OP_STORE, helpers.dma_body(dram_addr=dram.take(length), spm_addr=spm_addr,
                                                               row_len=length))
    rings.add(mixed_ring, desc.OP_FENCE, irq=True)

    # Rings in the order the host starts them, with the engines they fill
    order = [(gemm_ring, ("gemm",)), (mixed_ring, ("vector", "store")), (quant_ring, ("quant",)),
             (load_ring, ("load",))]
    axi = AXI_BYTES[build]
    shortest = {"gemm": rows * rows * k // GRID_MACS[build], "vector": program_length(VECTOR_TRIPS),
                "store": store_bytes // axi, "load": LOAD_BYTES[build] // axi,
                "quant": quant_rows * quant_stride // 64}
    for position, (_, engines) in enumerate(order):
        elapsed = (len(order) - position) * (HEAD_WAIT + HOST_STEP) + HOST_STEP
        for engine in engines:
            if shortest[engine] < DURATION_MARGIN * elapsed:
                raise ValueError(f"{case.name}: the long {engine} job may end before the host has looked")

    # Phase 1: operands, source, program
    for ring in rings.used():
        helpers.post(case, rings.base(ring), rings.size_log2(ring), 0, rings.queues[ring])
    case.write(REG_IRQ_ENABLE, 0xFF)
    for ring in rings.used():
        helpers.configure_ring(case, ring, rings.base(ring), rings.size_log2(ring), rings.cq_base(ring))
    for ring in rings.used():
        case.write(ring_reg(ring, RING_TAIL), base[ring])
    case.wait_idle()

    # Phase 2, one ring at a time. The mixed ring takes a VECTOR and a STORE for each entry.
    for ring, engines in order:
        case.write(ring_reg(ring, RING_TAIL), phase2[ring])
        case.wait(HEAD_WAIT)
        least, window = windows[ring]
        lines(case, head_read(ring, base[ring] + least, window))
    lines(case, f"RM {REG_STATUS:x} {STATUS_ALL_BUSY:x} {STATUS_MASK:x}")
    case.wait_idle()

    # Phase 3
    case.write(ring_reg(mixed_ring, RING_TAIL), len(rings.queues[mixed_ring]))
    case.irq("done")
    helpers.check_out(case, rings, sems=(0,))
    return case, {}


def builders(helpers):
    """(case name, builder) pairs of both builds; helpers is the generator module."""
    out = []
    for name, make in (("store_pack_switch", store_pack_switch), ("quant_queue_full", quant_queue_full),
                       ("engine_queues_full", engine_queues_full)):
        for build in ("small", "large"):
            out.append((helpers.case_name(name, build), functools.partial(make, helpers, build)))
    return out
