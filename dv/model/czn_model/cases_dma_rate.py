"""Top-level cases that time transposed LOAD and STORE jobs with the block's cycle counter."""

from . import desc
from .case import Case
from .jobs import (
    REG_IRQ_ENABLE,
    REG_IRQ_STATUS,
    REG_PERF_CTRL,
    REG_PERF_CYCLES_HI,
    REG_PERF_CYCLES_LO,
    RING_TAIL,
    ring_reg,
)

LATENCY = 80
BEAT_BYTES = 32
TARGET = 0.5
ROW_BYTES = 256
SHORT_ROWS, LONG_ROWS = 32, 128
ELEMENT_SIZES = (4, 2, 1)
TIMED_RING, CHECK_RING = 0, 1

# Allowance on top of the beats at the target rate: the descriptor fetch, the first read burst
# and the completion record each take one DRAM latency, and about 64 cycles of handshakes.
FIXED_CYCLES = 64
ALLOWANCE = 3 * LATENCY + FIXED_CYCLES
SUSTAINED_TOLERANCE = 0.02


class TransposeRateCase:
    """Timed jobs on one ring, each alone; untimed plain jobs on another bring the data in and out."""

    def __init__(self, helpers, name):
        self.helpers = helpers
        self.case = Case(name, latency=LATENCY)
        self.case.rates = []
        # The host waits for each timed job before the next, and the plain jobs run alone before
        # and after them, so two event orders besides the priority order are enough.
        self.case.schedules = 2
        self.rings = helpers.Rings()
        self.dram = helpers.Arena(helpers.DATA_AREA, 0x400000)
        self.spm = helpers.Arena(0, helpers.SPM_ELEMENTS["small"])
        self.windows = []
        self.before = 0

    def matrix(self, rng, rows):
        raw = bytes(rng.getrandbits(8) for _ in range(rows * ROW_BYTES))
        addr = self.dram.take(len(raw), 4096)
        self.case.load(addr, raw)
        return addr

    def plain(self, dram_addr, spm_addr, rows, store):
        body = self.helpers.dma_body(dram_addr=dram_addr, spm_addr=spm_addr, row_len=rows * ROW_BYTES)
        self.rings.add(CHECK_RING, desc.OP_STORE if store else desc.OP_LOAD, body)

    def timed(self, label, opcode, body, rows):
        self.rings.add(TIMED_RING, opcode, body, irq=True)
        self.windows.append((label, rows * ROW_BYTES // BEAT_BYTES))

    def run(self):
        """Plain loads, then every timed job alone between a counter clear and a counter read,
        then the plain stores that bring the loaded tiles back to DRAM."""
        case, rings, helpers = self.case, self.rings, self.helpers
        for ring in rings.used():
            helpers.post(case, rings.base(ring), rings.size_log2(ring), 0, rings.queues[ring])
        case.write(REG_IRQ_ENABLE, 0xFF)
        for ring in rings.used():
            helpers.configure_ring(case, ring, rings.base(ring), rings.size_log2(ring), rings.cq_base(ring))
        case.write(ring_reg(CHECK_RING, RING_TAIL), self.before)
        case.wait_idle()

        for index, (label, beats) in enumerate(self.windows, 1):
            case.write(REG_PERF_CTRL, 1)
            case.write(ring_reg(TIMED_RING, RING_TAIL), index)
            case.irq("done")
            case.ops.append(("call", lambda model: [f"RM {REG_PERF_CYCLES_LO:x} 0 0", f"RM {REG_PERF_CYCLES_HI:x} 0 0"]))
            case.write(REG_IRQ_STATUS, 0xFF)
            case.wait_idle()
            case.rates.append(f"span {label} {beats} {TARGET:.3f} {ALLOWANCE}")
        for label, _ in self.windows[1::2]:
            case.rates.append(f"sustained {label} {label}_short {label} {TARGET:.3f} {SUSTAINED_TOLERANCE:.3f}")

        case.write(ring_reg(CHECK_RING, RING_TAIL), len(rings.queues[CHECK_RING]))
        helpers.check_out(case, rings)
        return case, {}


def dma_transpose_rate(helpers, rng, load):
    """Transposed jobs of 32 and 128 rows of 256 bytes (64 FP32, 128 BF16 or 256 one-byte elements)
    at 80 cycles of DRAM latency, each element size in turn. A LOAD's tile is stored back to DRAM
    by a plain STORE, and a STORE's source is put in place by a plain LOAD, so the model checks
    every byte that a timed job moved."""
    run = TransposeRateCase(helpers, "dma_transpose_load" if load else "dma_transpose_store")
    dma_body = helpers.dma_body
    opcode = desc.OP_LOAD if load else desc.OP_STORE

    # A STORE reads one plain tile, the short job its first rows
    if not load:
        source_spm = run.spm.take(LONG_ROWS * ROW_BYTES, 32)
        run.plain(run.matrix(rng, LONG_ROWS), source_spm, LONG_ROWS, store=False)
        run.before = 1

    for size in ELEMENT_SIZES:
        elements = ROW_BYTES // size
        for label, rows in ((f"bytes{size}_short", SHORT_ROWS), (f"bytes{size}", LONG_ROWS)):
            # The transposed tile has a line of rows * size bytes for every source element column
            if load:
                source = run.matrix(rng, rows)
                target = run.spm.take(rows * ROW_BYTES, 32)
                body = dma_body(dram_addr=source, spm_addr=target, row_len=elements, count1=rows,
                                dram_stride1=ROW_BYTES, spm_stride1=rows * size, transpose=1,
                                elem_size_log2=size.bit_length() - 1)
                run.plain(run.dram.take(rows * ROW_BYTES, 4096), target, rows, store=True)
            else:
                target = run.dram.take(rows * ROW_BYTES, 4096)
                body = dma_body(dram_addr=target, spm_addr=source_spm, row_len=elements, count1=rows,
                                dram_stride1=rows * size, spm_stride1=ROW_BYTES, transpose=1,
                                elem_size_log2=size.bit_length() - 1)
            run.timed(label, opcode, body, rows)
    return run.run()


def builders(helpers):
    """(case name, builder) pairs; helpers is the generator module with the shared staging code."""
    return [("dma_transpose_load", lambda rng: dma_transpose_rate(helpers, rng, load=True)),
            ("dma_transpose_store", lambda rng: dma_transpose_rate(helpers, rng, load=False))]
