"""Top-level VECTOR cases on the order of the vector unit's own loads and stores to one row."""

from . import desc
from .case import Case
from .cases_vector import Rings, check_out, load_program, move, run
from .jobs import REG_PERF_CTRL, REG_PERF_CYCLES_HI, REG_PERF_CYCLES_LO, REG_STATUS

VECTOR_BYTES = 128
WORD_BYTES = 32
BANKS = {"small": 16, "large": 32}
STREAM_JOB_BYTES = {"small": 16 << 10, "large": 32 << 10}
STREAM_JOBS = 24
PASSES, PAIRS = 6, 4
ROWS = 2 * PAIRS
VECTOR_RING, LOAD_RING, STORE_RING = 0, 1, 2
SEM_PROGRAM, SEM_DATA, SEM_RUN, SEM_SOURCE = 0, 1, 2, 3
STATUS_STREAMS_BUSY = (1 << (4 + LOAD_RING)) | (1 << (4 + STORE_RING))

# Scratchpad areas of the runs and of the streams. On the large build they lie above the small
# build's element store.
LAYOUT = {
    "small": {"vector": 0x00000, "stream": 0x18000, "end": 0x3C000},
    "large": {"vector": 0x80000, "stream": 0xC0000, "end": 0x100000},
}
DRAM_REGION, DRAM_STREAM, DRAM_OUT, DRAM_STREAM_OUT = 0x100000, 0x180000, 0x200000, 0x300000

# Row strides of the runs, with the lane count of the second store of each pair. A stride of 32
# or -96 overlaps neighbouring rows, and a whole turn of the banks keeps every row on four banks.
PATTERNS = [(128, 27), (32, 32), (160, 9), ("turn", 1), (-96, 0)]

# Each pair stores two rows and loads them back (R8). The stores read registers that the loads
# from the source area have just written, so the row loads follow the stores closely.
STORE_LOAD = """
    SLI s8, 32
    LOOP s3, 11
    LOOP s4, 8
    VLD v0, s0, s8, 128
    VLD v1, s0, s8, 128
    VST v0, s1, s8, {stride}
    VST v1, s1, s7, {stride}
    VLD v2, s2, s8, {stride}
    VLD v3, s2, s8, {stride}
    VST v2, s5, s8, 128
    VST v3, s5, s8, 128
    SSUB s1, s1, s6
    SSUB s2, s2, s6
    END
"""

# Each pair loads two rows and stores new data over them (R13). The new data was loaded one pair
# earlier, so the stores are ready as soon as the row loads have issued.
LOAD_STORE = """
    SLI s8, 32
    VLD v8, s0, s8, 128
    VLD v9, s0, s8, 128
    LOOP s3, 11
    LOOP s4, 8
    VLD v0, s2, s8, {stride}
    VLD v1, s2, s8, {stride}
    VST v8, s1, s8, {stride}
    VST v9, s1, s7, {stride}
    VLD v8, s0, s8, 128
    VLD v9, s0, s8, 128
    VST v0, s5, s8, 128
    VST v1, s5, s8, 128
    SSUB s1, s1, s6
    SSUB s2, s2, s6
    END
"""


class Run:
    """Areas and parameters of one run: rows R walked by both the loads and the stores, source S
    and output O, each walked by 128 bytes."""

    def __init__(self, base, stride, lanes, store_first):
        self.stride, self.lanes, self.store_first = stride, lanes, store_first
        span = abs(stride) * (ROWS - 1) + VECTOR_BYTES
        self.first_row = base + (abs(stride) * (ROWS - 1) if stride < 0 else 0)
        self.source = base + _round_up(span, WORD_BYTES)
        source_rows = PASSES * ROWS + (0 if store_first else 2)
        self.output = self.source + VECTOR_BYTES * source_rows
        self.end = self.output + VECTOR_BYTES * PASSES * ROWS

    def params(self):
        span = (self.stride * ROWS) & 0xFFFFFFFF
        return [self.source, self.first_row, self.first_row, PASSES, PAIRS, self.output, span, self.lanes]

    def play(self, memory, offset):
        """The program done in order on a bytearray of the scratchpad from offset, as a check
        written apart from the model's vector unit."""
        def load(addr):
            return bytes(memory[addr - offset:addr - offset + VECTOR_BYTES])

        def store(addr, data, lanes):
            count = 4 * min(lanes, 32)
            memory[addr - offset:addr - offset + count] = data[:count]

        source = self.source
        output = self.output
        if not self.store_first:
            new = [load(source), load(source + VECTOR_BYTES)]
            source += 2 * VECTOR_BYTES
        for _ in range(PASSES):
            row = self.first_row
            for _ in range(PAIRS):
                if self.store_first:
                    new = [load(source), load(source + VECTOR_BYTES)]
                    source += 2 * VECTOR_BYTES
                    store(row, new[0], 32)
                    store(row + self.stride, new[1], self.lanes)
                    old = [load(row), load(row + self.stride)]
                else:
                    old = [load(row), load(row + self.stride)]
                    store(row, new[0], 32)
                    store(row + self.stride, new[1], self.lanes)
                    new = [load(source), load(source + VECTOR_BYTES)]
                    source += 2 * VECTOR_BYTES
                store(output, old[0], 32)
                store(output + VECTOR_BYTES, old[1], 32)
                output += 2 * VECTOR_BYTES
                row += 2 * self.stride


def _round_up(value, align):
    return -(-value // align) * align


def vector_order(rng, store_first, build="small"):
    """Vector programs that store rows and load them back (store_first) or load rows and then
    store other data over them, at five row strides, while a ring of LOADs streams into every
    bank of the element store and a ring of STOREs streams out of it. Each run walks its rows
    six times with new data."""
    name = "vector_store_load" if store_first else "vector_load_store"
    case = Case(name if build == "small" else f"{name}_{build}", build=build, latency=20)
    # The streams touch no byte of ring 0's jobs, and those are chained by semaphores, so two
    # event orders besides the priority order are enough. The streams' byte moves in the job
    # model would make the default count take minutes.
    case.schedules = 2
    layout = LAYOUT[build]
    source = STORE_LOAD if store_first else LOAD_STORE

    # Areas of the runs, one after the other, filled with random bytes
    runs, base = [], layout["vector"]
    for stride, lanes in PATTERNS:
        stride = WORD_BYTES * BANKS[build] if stride == "turn" else stride
        runs.append(Run(base, stride, lanes, store_first))
        base = _round_up(runs[-1].end, 1024)
    region = base - layout["vector"]
    if layout["vector"] + region > layout["stream"]:
        raise ValueError("vector areas overlap the stream")
    initial = bytes(rng.getrandbits(8) for _ in range(region))
    case.load(DRAM_REGION, initial)

    # Ring 0: programs, the region, the runs and the region back to DRAM
    rings = Rings()
    for index, run_area in enumerate(runs):
        load_program(case, rings, VECTOR_RING, source.format(stride=run_area.stride), signal=SEM_PROGRAM,
                     dram_addr=0x40000 + 0x400 * index, spm_addr=0x3C000 + 0x400 * index, pm_addr=64 * index)
    rings.add(VECTOR_RING, desc.OP_LOAD, move(DRAM_REGION, layout["vector"], region), signals=[(SEM_DATA, 3)])
    for index, run_area in enumerate(runs):
        waits = [(SEM_DATA, 1)] if index == 0 else []
        run(rings, VECTOR_RING, run_area.params(), pm_addr=64 * index, waits=waits, signals=[(SEM_RUN, 1)],
            irq=index == len(runs) - 1)
    rings.add(VECTOR_RING, desc.OP_STORE, move(DRAM_OUT, layout["vector"], region), waits=[(SEM_RUN, len(runs))])

    # Rings 1 and 2 start with the first run and stream one DRAM block into the stream area and
    # one block of it out to DRAM until well after the last run. The store's source is the last
    # slot of the area, filled once first.
    job_bytes = STREAM_JOB_BYTES[build]
    case.load(DRAM_STREAM, bytes(rng.getrandbits(8) for _ in range(job_bytes)))
    slots = (layout["end"] - layout["stream"]) // job_bytes - 1
    store_source = layout["stream"] + job_bytes * slots
    rings.add(STORE_RING, desc.OP_LOAD, move(DRAM_STREAM, store_source, job_bytes), waits=[(SEM_DATA, 1)],
              signals=[(SEM_SOURCE, 1)])
    for index in range(STREAM_JOBS):
        first = index == 0
        target = layout["stream"] + job_bytes * (index % slots)
        rings.add(LOAD_RING, desc.OP_LOAD, move(DRAM_STREAM, target, job_bytes), waits=[(SEM_DATA, 1)] if first else [])
        rings.add(STORE_RING, desc.OP_STORE, move(DRAM_STREAM_OUT, store_source, job_bytes),
                  waits=[(SEM_SOURCE, 1)] if first else [])
    case.write(REG_PERF_CTRL, 1)
    rings.start(case)

    # Both streams' rings must still be busy when the last run has completed. The model has no
    # timing, so the bench's check of that is written here. The cycle count up to then is only
    # reported, with the row loads and stores of the runs.
    case.irq("done")
    case.ops.append(("call", lambda model: [f"RM {REG_PERF_CYCLES_LO:x} 0 0", f"RM {REG_PERF_CYCLES_HI:x} 0 0",
                                            f"RM {REG_STATUS:x} {STATUS_STREAMS_BUSY:x} {STATUS_STREAMS_BUSY:x}"]))
    case.rates = [f"report vector_runs {len(runs) * PASSES * ROWS * 2}"]
    check_out(case, rings, sems=range(4))

    # Expected region from the programs done in order
    memory = bytearray(initial)
    for run_area in runs:
        run_area.play(memory, layout["vector"])
    return case, {DRAM_OUT + offset: bytes(memory[offset:offset + 4]) for offset in range(0, region, 4)}


def builders():
    """(case name, builder) of both builds."""
    out = []
    for build in ("small", "large"):
        suffix = "" if build == "small" else f"_{build}"
        out.append((f"vector_store_load{suffix}", lambda rng, build=build: vector_order(rng, True, build)))
        out.append((f"vector_load_store{suffix}", lambda rng, build=build: vector_order(rng, False, build)))
    return out
