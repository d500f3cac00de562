"""Top-level QUANT cases that time the quantizer with the block's cycle counter."""

from . import desc, fp32
from .case import Case
from .formats import FMT_E2M1, FMT_E2M3, FMT_E3M2, FMT_E4M3, FMT_E5M2, FMT_INT8
from .jobs import (
    REG_IRQ_ENABLE,
    REG_IRQ_STATUS,
    REG_PERF_CTRL,
    REG_PERF_CYCLES_HI,
    REG_PERF_CYCLES_LO,
    RING_TAIL,
    ring_reg,
)

SPM_SCALES = 0x100000
SPM_WORD = 32
TURN = 16 * SPM_WORD
PAIR_BYTES = 64
TILE = 32
LATENCY = 30
LOAD_RING, QUANT_RING, STORE_RING = 0, 1, 3

# Allowance for the start and end of a job, on top of its source pairs at the target rate: the
# descriptor fetch and the completion record each take one DRAM latency and about 32 cycles of
# handshakes, and the first and last tile each cost up to one tile time.
FIXED_CYCLES = 64
SUSTAINED_TOLERANCE = 0.02


def blocks(count):
    return -(-count // TILE)


def source_pairs(body):
    size = 2 if body["src_bf16"] else 4
    return body["m"] * body["n"] * size // PAIR_BYTES


def allowance(body, rate):
    size = 2 if body["src_bf16"] else 4
    tile_cycles = round(TILE * TILE * size / PAIR_BYTES / rate)
    return 2 * LATENCY + 2 * tile_cycles + FIXED_CYCLES


def written(body):
    """(spm address, bytes per line, lines, spm stride) of every byte a QUANT writes."""
    rows, cols = body["m"], body["n"]
    element_bytes = 16 if body["fmt"] == FMT_E2M1 else SPM_WORD
    out = []
    if body["row_en"]:
        out.append((body["row_addr"], blocks(cols) * element_bytes, rows, body["row_stride"]))
        out.append((body["row_scale_addr"], blocks(rows) * TILE, blocks(cols), body["row_scale_stride"]))
    if body["col_en"]:
        out.append((body["col_addr"], blocks(rows) * element_bytes, cols, body["col_stride"]))
        out.append((body["col_scale_addr"], blocks(cols) * TILE, blocks(rows), body["col_scale_stride"]))
    return out


def random_source(rng, rows, cols, bf16):
    """FP32 or BF16 bit patterns, each row block with its own magnitude."""
    matrix = []
    for _ in range(rows):
        row = []
        for start in range(0, cols, TILE):
            scale = 2.0 ** rng.randrange(-12, 13)
            row += [fp32.float_to_bits(rng.uniform(-1.0, 1.0) * scale) for _ in range(min(TILE, cols - start))]
        matrix.append([fp32.to_bf16(bits) for bits in row] if bf16 else row)
    return matrix


class RateCase:
    """Sources loaded once, then timed QUANT jobs, each stored to DRAM after its window."""

    def __init__(self, helpers, name):
        self.helpers = helpers
        self.case = Case(name, latency=LATENCY)
        self.case.rates = []
        # The host waits for each job before the next, and the only LOAD that runs beside a QUANT
        # writes bytes that no other job touches, so two event orders besides the priority order
        # are enough.
        self.case.schedules = 2
        self.rings = helpers.Rings()
        self.dram = helpers.Arena(helpers.DATA_AREA, 0x400000)
        self.sources = 0
        self.loads = 0
        self.quants = 0
        self.stores = 0

    def source(self, rng, rows, cols, bf16, spm_addr, stride=None):
        """Load a random source; returns the QUANT fields that name it."""
        size = 2 if bf16 else 4
        stride = stride or cols * size
        matrix = random_source(rng, rows, cols, bf16)
        raw = b"".join(value.to_bytes(size, "little") for row in matrix for value in row)
        dram_addr = self.dram.take(len(raw))
        self.case.load(dram_addr, raw)
        self.load(self.helpers.dma_body(dram_addr=dram_addr, spm_addr=spm_addr, row_len=cols * size, count1=rows,
                                        dram_stride1=cols * size, spm_stride1=stride))
        self.sources += 1
        return {"src_addr": spm_addr, "src_stride": stride, "src_bf16": int(bf16), "n": cols}

    def load(self, body):
        self.rings.add(LOAD_RING, desc.OP_LOAD, body)

    def quant(self, **fields):
        body = {"row_en": 0, "col_en": 0}
        body.update(fields)
        self.rings.add(QUANT_RING, desc.OP_QUANT, body, irq=True)
        for spm_addr, length, count, spm_stride in written(body):
            dram_addr = self.dram.take(length * count)
            self.rings.add(STORE_RING, desc.OP_STORE, self.helpers.dma_body(
                dram_addr=dram_addr, spm_addr=spm_addr, row_len=length, count1=count, dram_stride1=length,
                spm_stride1=spm_stride))
        return body

    def start(self):
        """Descriptors in DRAM, rings configured, the sources loaded."""
        case = self.case
        for ring in self.rings.used():
            self.helpers.post(case, self.rings.base(ring), self.rings.size_log2(ring), 0, self.rings.queues[ring])
        case.write(REG_IRQ_ENABLE, 0xFF)
        for ring in self.rings.used():
            self.helpers.configure_ring(case, ring, self.rings.base(ring), self.rings.size_log2(ring),
                                        self.rings.cq_base(ring))
        self.loads = self.sources
        case.write(ring_reg(LOAD_RING, RING_TAIL), self.loads)
        case.wait_idle()

    def timed(self, body, beside_load=False):
        """Clear the counter, release one QUANT (and a LOAD beside it), read the counter at its
        interrupt, then store what it wrote."""
        case = self.case
        case.write(REG_PERF_CTRL, 1)
        if beside_load:
            self.loads += 1
            case.write(ring_reg(LOAD_RING, RING_TAIL), self.loads)
        self.quants += 1
        case.write(ring_reg(QUANT_RING, RING_TAIL), self.quants)
        case.irq("done")
        case.ops.append(("call", lambda model: [f"RM {REG_PERF_CYCLES_LO:x} 0 0", f"RM {REG_PERF_CYCLES_HI:x} 0 0"]))
        case.write(REG_IRQ_STATUS, 0xFF)
        self.stores += len(written(body))
        case.write(ring_reg(STORE_RING, RING_TAIL), self.stores)
        case.wait_idle()

    def span(self, label, body, rate):
        self.case.rates.append(f"span {label} {source_pairs(body)} {rate:.3f} {allowance(body, rate)}")

    def report(self, label, body):
        self.case.rates.append(f"report {label} {source_pairs(body)}")

    def sustained(self, label, short, long, rate):
        self.case.rates.append(f"sustained {label} {short} {long} {rate:.3f} {SUSTAINED_TOLERANCE:.3f}")

    def finish(self):
        self.helpers.check_out(self.case, self.rings)
        return self.case, {}


def dense(spm, scales, source, rows, fmt):
    """Output fields of a dense layout: lines packed one after another."""
    cols = source["n"]
    return dict(
        source, fmt=fmt,
        row_addr=spm.take(rows * cols, SPM_WORD), row_stride=cols,
        row_scale_addr=scales.take(blocks(cols) * rows, SPM_WORD), row_scale_stride=rows,
        col_addr=spm.take(cols * rows, SPM_WORD), col_stride=rows,
        col_scale_addr=scales.take(blocks(rows) * cols, SPM_WORD), col_scale_stride=cols)


def apart(run, rng, rows, cols, fmt, base, scales, bf16=True):
    """A source on banks 0 to 7 and the outputs on banks 8 to 15. Source rows are 256 bytes at
    a stride of one turn of the 16 banks, and the output lines sit in the upper half of the same
    turns: row lines from bank 8 and column lines from bank 12. The blocks of one tile then land on
    one bank of each write port."""
    element_bytes = 16 if fmt == FMT_E2M1 else SPM_WORD
    assert cols * (2 if bf16 else 4) == TURN // 2 and base % TURN == 0
    assert blocks(cols) * element_bytes <= TURN // 4 and blocks(rows) * element_bytes <= TURN // 4
    source = run.source(rng, rows, cols, bf16, base, stride=TURN)
    return dict(
        source, fmt=fmt, row_en=1, col_en=1,
        row_addr=base + 8 * SPM_WORD, row_stride=TURN,
        row_scale_addr=scales.take(blocks(cols) * rows, SPM_WORD), row_scale_stride=rows,
        col_addr=base + 12 * SPM_WORD, col_stride=TURN,
        col_scale_addr=scales.take(blocks(rows) * cols, SPM_WORD), col_scale_stride=cols)


def shared(run, rng, rows, cols, fmt, base, outputs, scales):
    """A BF16 source on banks 0 to 7 as in apart, with the output lines on the same banks in
    another area: row lines from bank 0 and column lines from bank 4 of each turn there. Every
    block write then meets the source reads on its bank."""
    element_bytes = 16 if fmt == FMT_E2M1 else SPM_WORD
    assert cols * 2 == TURN // 2 and base % TURN == 0 and outputs % TURN == 0
    assert blocks(cols) * element_bytes <= 4 * SPM_WORD and blocks(rows) * element_bytes <= 4 * SPM_WORD
    source = run.source(rng, rows, cols, True, base, stride=TURN)
    return dict(
        source, fmt=fmt, row_en=1, col_en=1,
        row_addr=outputs, row_stride=TURN,
        row_scale_addr=scales.take(blocks(cols) * rows, SPM_WORD), row_scale_stride=rows,
        col_addr=outputs + 4 * SPM_WORD, col_stride=TURN,
        col_scale_addr=scales.take(blocks(rows) * cols, SPM_WORD), col_scale_stride=cols)


def scale_arena(helpers):
    return helpers.Arena(SPM_SCALES, SPM_SCALES + helpers.SPM_SCALE_BYTES["small"])


def quant_rate_fp32(helpers, rng):
    """FP32 to E4M3 in a dense layout: both axes at one tile row and at the full size, then rows
    alone and columns alone. Each reads one source pair a cycle."""
    rows, cols = 128, 256
    run = RateCase(helpers, "quant_rate_fp32")
    spm, scales = helpers.Arena(0, helpers.SPM_ELEMENTS["small"]), scale_arena(helpers)
    source = run.source(rng, rows, cols, False, spm.take(rows * cols * 4, PAIR_BYTES))
    outputs = dense(spm, scales, source, rows, FMT_E4M3)
    jobs = [run.quant(m=TILE, row_en=1, col_en=1, **outputs), run.quant(m=rows, row_en=1, col_en=1, **outputs),
            run.quant(m=rows, row_en=1, **outputs), run.quant(m=rows, col_en=1, **outputs)]
    run.start()
    for body in jobs:
        run.timed(body)
    for label, body in zip(("both_short", "both", "rows", "columns"), jobs):
        run.span(label, body, 1.0)
    run.sustained("both", "both_short", "both", 1.0)
    return run.finish()


def quant_rate_bf16(helpers, rng):
    """BF16 to E5M2 in a dense layout as in quant_rate_fp32, then both axes with the source and the
    outputs on separate banks."""
    rows, cols = 192, 256
    run = RateCase(helpers, "quant_rate_bf16")
    spm, scales = helpers.Arena(0, helpers.SPM_ELEMENTS["small"]), scale_arena(helpers)
    source = run.source(rng, rows, cols, True, spm.take(rows * cols * 2, PAIR_BYTES))
    outputs = dense(spm, scales, source, rows, FMT_E5M2)
    separate = apart(run, rng, 128, 128, FMT_E5M2, spm.take(128 * TURN, TURN), scales)
    jobs = [run.quant(m=TILE, row_en=1, col_en=1, **outputs), run.quant(m=rows, row_en=1, col_en=1, **outputs),
            run.quant(m=rows, row_en=1, **outputs), run.quant(m=rows, col_en=1, **outputs),
            run.quant(m=TILE, **separate), run.quant(m=128, **separate)]
    run.start()
    for body in jobs:
        run.timed(body)
    for label, body in zip(("both_short", "both", "rows", "columns", "apart_short", "apart"), jobs):
        run.span(label, body, 1.0)
    run.sustained("both", "both_short", "both", 1.0)
    run.sustained("apart", "apart_short", "apart", 1.0)
    return run.finish()


def quant_rate_e2m1(helpers, rng):
    """BF16 to E2M1 on both axes, with the source and the outputs on separate banks. Each block is
    a half word and holds its bank two cycles, so a tile of 32 source pairs takes 64 cycles."""
    rows, cols = 192, 128
    run = RateCase(helpers, "quant_rate_e2m1")
    separate = apart(run, rng, rows, cols, FMT_E2M1, 0x00000, scale_arena(helpers))
    jobs = [run.quant(m=TILE, **separate), run.quant(m=rows, **separate)]
    run.start()
    for body in jobs:
        run.timed(body)
    run.span("both_short", jobs[0], 0.5)
    run.span("both", jobs[1], 0.5)
    run.sustained("both", "both_short", "both", 0.5)
    return run.finish()


def quant_rate_dma(helpers, rng):
    """The FP32 job of quant_rate_fp32 on both axes, alone and then beside a 64 KiB LOAD into the
    last quarter of the element store. The second figure is reported, not judged, because the
    specification gives no rate for a quantizer that shares its banks."""
    rows, cols = 128, 256
    run = RateCase(helpers, "quant_rate_dma")
    spm, scales = helpers.Arena(0, helpers.SPM_ELEMENTS["small"]), scale_arena(helpers)
    source = run.source(rng, rows, cols, False, spm.take(rows * cols * 4, PAIR_BYTES))
    outputs = dense(spm, scales, source, rows, FMT_E4M3)
    load_bytes = 0x10000
    spm_filler = spm.take(load_bytes, SPM_WORD)
    dram_filler = run.dram.take(load_bytes)
    run.case.load(dram_filler, bytes(rng.getrandbits(8) for _ in range(load_bytes)))
    run.load(helpers.dma_body(dram_addr=dram_filler, spm_addr=spm_filler, row_len=load_bytes))
    alone = run.quant(m=rows, row_en=1, col_en=1, **outputs)
    beside = run.quant(m=rows, row_en=1, col_en=1, **outputs)
    # The loaded bytes go back to DRAM, so the LOAD is checked too
    run.rings.add(STORE_RING, desc.OP_STORE, helpers.dma_body(
        dram_addr=run.dram.take(load_bytes), spm_addr=spm_filler, row_len=load_bytes))
    run.start()
    run.timed(alone)
    run.timed(beside, beside_load=True)
    run.stores += 1
    run.case.write(ring_reg(STORE_RING, RING_TAIL), run.stores)
    run.case.wait_idle()
    run.span("alone", alone, 1.0)
    run.report("beside_load", beside)
    return run.finish()


def timed_pairs(run, label, short, full, rate):
    """Time a 32-row job and the full job of one layout, and judge both and their difference."""
    jobs = [run.quant(m=TILE, **short), run.quant(**full)]
    return [(f"{label}_short", jobs[0], rate), (label, jobs[1], rate)]


def run_windows(run, windows):
    run.start()
    for _, body, _ in windows:
        run.timed(body)
    for label, body, rate in windows:
        run.span(label, body, rate)
    for label, _, rate in windows[1::2]:
        run.sustained(label, f"{label}_short", label, rate)
    return run.finish()


def quant_rate_fp6(helpers, rng):
    """BF16 to E2M3 on both axes with the source and the outputs on separate banks, then FP32 to
    E3M2 on both axes in a dense layout. Six-bit elements take a byte each in the scratchpad, so
    every block is a whole word and both jobs read one source pair a cycle."""
    run = RateCase(helpers, "quant_rate_fp6")
    spm, scales = helpers.Arena(0, helpers.SPM_ELEMENTS["small"]), scale_arena(helpers)
    separate = apart(run, rng, 128, 128, FMT_E2M3, spm.take(128 * TURN, TURN), scales)
    rows, cols = 128, 128
    source = run.source(rng, rows, cols, False, spm.take(rows * cols * 4, PAIR_BYTES))
    outputs = dense(spm, scales, source, rows, FMT_E3M2)
    windows = timed_pairs(run, "e2m3_apart", separate, dict(separate, m=128), 1.0)
    windows += timed_pairs(run, "e3m2_dense", dict(outputs, row_en=1, col_en=1),
                           dict(outputs, m=rows, row_en=1, col_en=1), 1.0)
    return run_windows(run, windows)


def quant_rate_int8(helpers, rng):
    """MXINT8 on both axes from BF16 with the source and the outputs on separate banks, and from
    FP32 in a dense layout. Both read one source pair a cycle."""
    run = RateCase(helpers, "quant_rate_int8")
    spm, scales = helpers.Arena(0, helpers.SPM_ELEMENTS["small"]), scale_arena(helpers)
    separate = apart(run, rng, 128, 128, FMT_INT8, spm.take(128 * TURN, TURN), scales)
    rows, cols = 128, 128
    source = run.source(rng, rows, cols, False, spm.take(rows * cols * 4, PAIR_BYTES))
    outputs = dense(spm, scales, source, rows, FMT_INT8)
    windows = timed_pairs(run, "bf16_apart", separate, dict(separate, m=128), 1.0)
    windows += timed_pairs(run, "fp32_dense", dict(outputs, row_en=1, col_en=1),
                           dict(outputs, m=rows, row_en=1, col_en=1), 1.0)
    return run_windows(run, windows)


def quant_rate_e2m1_fp32(helpers, rng):
    """FP32 to E2M1 on both axes with the source and the outputs on separate banks. A tile takes
    64 cycles of reads and 64 cycles of half-word writes on each port, so the job reads one
    source pair a cycle."""
    run = RateCase(helpers, "quant_rate_e2m1_fp32")
    separate = apart(run, rng, 192, 64, FMT_E2M1, 0x00000, scale_arena(helpers), bf16=False)
    return run_windows(run, timed_pairs(run, "both", separate, dict(separate, m=192), 1.0))


def quant_rate_e2m1_shared(helpers, rng):
    """BF16 to E2M1 on both axes with the output lines on the banks that the source is read from.
    The writes need 64 cycles a tile on each port and the reads 32, so the target stays half a
    source pair a cycle if the spare read cycles absorb the conflicts."""
    run = RateCase(helpers, "quant_rate_e2m1_shared")
    spm, scales = helpers.Arena(0, helpers.SPM_ELEMENTS["small"]), scale_arena(helpers)
    base, outputs = spm.take(192 * TURN, TURN), spm.take(192 * TURN, TURN)
    lines = shared(run, rng, 192, 128, FMT_E2M1, base, outputs, scales)
    return run_windows(run, timed_pairs(run, "both", lines, dict(lines, m=192), 0.5))


def builders(helpers):
    """(case name, builder) pairs; helpers is the generator module with the shared staging code."""
    cases = [("quant_rate_fp32", quant_rate_fp32), ("quant_rate_bf16", quant_rate_bf16),
             ("quant_rate_e2m1", quant_rate_e2m1), ("quant_rate_dma", quant_rate_dma),
             ("quant_rate_fp6", quant_rate_fp6), ("quant_rate_int8", quant_rate_int8),
             ("quant_rate_e2m1_fp32", quant_rate_e2m1_fp32), ("quant_rate_e2m1_shared", quant_rate_e2m1_shared)]
    return [(name, lambda rng, make=make: make(helpers, rng)) for name, make in cases]
