"""Top-level cases of the large build, mostly the small build's generators at the large grid's shapes."""

import functools
import random

from . import cases_qch, cases_quant_rate, cases_vector, desc, fp32, quant
from .formats import FMT_E2M1, FMT_E4M3, FMT_INT8, FORMAT_NAMES, FORMATS
from .jobs import RING_CTRL, RING_ERROR, RING_STATUS, ring_reg
from .memory import RESP_DECERR, RESP_SLVERR

BUILD = "large"


# Other generators on the large build


def renamed(make, name):
    """A case of another generator, unchanged but for its name and build."""
    def builder(rng):
        case, checks = make(rng)
        case.name, case.build = name, BUILD
        return case, checks
    return builder


class LargeHelpers:
    """The generator module as the Q-Channel cases see it, with cases, arenas and GEMMs of the
    large build. A GEMM is twice as large in M and N, so it runs as long as on the small grid."""

    def __init__(self, helpers):
        self.helpers = helpers

    def __getattr__(self, name):
        return getattr(self.helpers, name)

    def Case(self, name, **fields):  # noqa: N802 (stands in for the class)
        return self.helpers.Case(f"{name}_{BUILD}", build=BUILD, **fields)

    def arenas(self, build=BUILD):
        return self.helpers.build_arenas(BUILD)

    def small_gemm(self, case, rng, dram, spm, scales, shape=(8, 8, 64), **formats):
        rows, cols, k = shape
        return self.helpers.small_gemm(case, rng, dram, spm, scales, shape=(2 * rows, 2 * cols, k), **formats)


# Both axes in one pass against two passes

QUANT_SOURCES = [
    # rows, columns, BF16 source, element format
    (96, 80, False, FMT_E4M3),
    (70, 100, True, FMT_E2M1),
    (64, 48, False, FMT_INT8),
]


def special_source(rng, rows, cols, bf16):
    """A random source with a zero tile, a NaN, an infinity and a value that rounds past the
    largest E4M3 element."""
    matrix = cases_quant_rate.random_source(rng, rows, cols, bf16)
    value = fp32.to_bf16 if bf16 else (lambda bits: bits)
    for m in range(32, min(64, rows)):
        for n in range(32, min(64, cols)):
            matrix[m][n] = 0
    matrix[rows - 3][3] = value(0x7FC00000)
    matrix[rows - 1][cols - 1] = value(0xFF800000)
    matrix[10][50 % cols] = value(fp32.float_to_bits(479.0))
    matrix[11][50 % cols] = value(fp32.float_to_bits(100.0))
    return matrix


def axis_bytes(helpers, matrix, fmt, axis, bf16):
    """DRAM bytes of one axis as the stores of cases_quant_rate.written() lay them out: element
    lines, then scale words, each line K-block-major."""
    rows = -(-len(matrix) // 32) * 32
    cols = -(-len(matrix[0]) // 32) * 32
    padded = [list(row) + [0] * (cols - len(row)) for row in matrix]
    padded += [[0] * cols for _ in range(rows - len(matrix))]
    scales, codes = quant.quantize(padded, fmt, axis, src_bf16=bf16)
    lines = len(matrix) if axis == "row" else len(matrix[0])
    elements = b"".join(helpers.row_bytes(fmt, codes[line]) for line in range(lines))
    scale_words = b"".join(bytes(scales[line][block] for line in range(len(scales)))
                           for block in range(len(scales[0])))
    return elements, scale_words


def quant_axes(helpers, rng):
    """QUANT jobs that write both axes in one pass, and the same sources quantized along rows and
    along columns in two separate jobs. Every output is stored, and each axis of the single pass
    must equal its separate pass byte for byte."""
    case = helpers.Case("quant_axes_large", build=BUILD, latency=40, backpressure=10)
    # Semaphores chain the loads, the QUANT jobs and the stores, so few event orders are needed
    case.schedules = 4
    dram, spm, scales = helpers.build_arenas(BUILD)
    rings = helpers.Rings()
    checks, stores = {}, []
    quants = 0
    for rows, cols, bf16, fmt in QUANT_SOURCES:
        size = 2 if bf16 else 4
        matrix = special_source(rng, rows, cols, bf16)
        raw = b"".join(value.to_bytes(size, "little") for row in matrix for value in row)
        dram_source = dram.take(len(raw))
        case.load(dram_source, raw)
        stride = helpers.round_up(cols * size, 64)
        spm_source = spm.take(stride * rows, 64)
        rings.add(0, desc.OP_LOAD, helpers.dma_body(dram_addr=dram_source, spm_addr=spm_source, row_len=cols * size,
                                                    count1=rows, dram_stride1=cols * size, spm_stride1=stride),
                  signals=[(0, 1)])
        expected = {axis: axis_bytes(helpers, matrix, fmt, axis, bf16) for axis in ("row", "col")}

        for row_en, col_en in ((1, 1), (1, 0), (0, 1)):
            body = {"src_addr": spm_source, "src_stride": stride, "src_bf16": int(bf16), "m": rows, "n": cols,
                    "fmt": fmt, "row_en": row_en, "col_en": col_en}
            line_bytes = 16 if fmt == FMT_E2M1 else 32
            for axis, enabled, lines, across in (("row", row_en, rows, cols), ("col", col_en, cols, rows)):
                if enabled:
                    element_stride = helpers.round_up(-(-across // 32) * line_bytes, 32)
                    body[f"{axis}_addr"] = spm.take(element_stride * lines, 32)
                    body[f"{axis}_stride"] = element_stride
                    body[f"{axis}_scale_stride"] = helpers.round_up(lines, 32)
                    body[f"{axis}_scale_addr"] = scales.take(body[f"{axis}_scale_stride"] * -(-across // 32), 32)
            rings.add(1, desc.OP_QUANT, body, waits=[(0, len(QUANT_SOURCES))] if quants == 0 else (),
                      signals=[(1, 1)])
            quants += 1

            # Stores in the order written() gives: elements, then scales, of rows, then columns
            outputs = [part for axis, enabled in (("row", row_en), ("col", col_en)) if enabled
                       for part in expected[axis]]
            for (spm_addr, length, count, spm_stride), payload in zip(cases_quant_rate.written(body), outputs):
                assert len(payload) == length * count
                dram_addr = dram.take(length * count)
                stores.append(helpers.dma_body(dram_addr=dram_addr, spm_addr=spm_addr, row_len=length, count1=count,
                                               dram_stride1=length, spm_stride1=spm_stride))
                checks[dram_addr] = payload

    rings.add(2, desc.OP_SYNC, waits=[(1, quants)])
    for body in stores:
        rings.add(2, desc.OP_STORE, body)
    rings.add(2, desc.OP_FENCE, irq=True)
    rings.start(case, order=[2, 1, 0])
    case.irq("done")
    helpers.check_out(case, rings, sems=range(2))
    return case, checks


# Random job graphs with injected errors

GRAPH_SLOTS = 6
GRAPH_RESULTS = 4
GRAPH_INPUTS = 6
GRAPH_OUTPUTS = 6
GRAPH_JOBS = 48
SLOT_ROWS = 32
SLOT_BYTES = 128
SLOT_BLOCKS = 4
RESULT_BYTES = 128
BUFFER_BYTES = SLOT_ROWS * SLOT_BYTES
FAULT_READ = 0x800000
FAULT_WRITE = 0x810000
MAX_FAULTS = 5

# DRAM buffers that fail: a whole input under DECERR, the last 256 bytes of another under SLVERR,
# a whole output under SLVERR and 128 bytes in the middle of another under DECERR
FAULT_RANGES = [
    (FAULT_READ, FAULT_READ + BUFFER_BYTES - 1, RESP_DECERR, "R"),
    (FAULT_READ + 0x1F00, FAULT_READ + 0x1FFF, RESP_SLVERR, "R"),
    (FAULT_WRITE, FAULT_WRITE + BUFFER_BYTES - 1, RESP_SLVERR, "W"),
    (FAULT_WRITE + 0x1800, FAULT_WRITE + 0x187F, RESP_DECERR, "W"),
]
FAULT_INPUTS = [FAULT_READ, FAULT_READ + 0x1000]
FAULT_OUTPUTS = [FAULT_WRITE, FAULT_WRITE + 0x1000]


def meets_fault(body, direction):
    """Whether a one- or two-dimensional DMA job touches an error range of its direction."""
    for row in range(body["count1"]):
        start = body["dram_addr"] + row * body.get("dram_stride1", 0)
        end = start + body["row_len"] - 1
        if any(lo <= end and start <= hi for lo, hi, _, ranges in FAULT_RANGES if direction in ranges):
            return True
    return False


def graph_faults(helpers, seed, backpressure, rng):
    """A random graph of loads, GEMMs up to 32 x 32, stores, SYNCs and FENCEs over the four
    rings, under DRAM backpressure, in which some loads and stores meet SLVERR or DECERR. A
    FENCE behind each failing job keeps its ring from dispatching past it, and the host resumes
    the failed rings in the order in which the graph placed the failures, which never waits on a
    ring that is still halted."""
    rng = random.Random(rng.randrange(1 << 30) + seed)
    case = helpers.Case(f"graph_faults_large_{seed}", build=BUILD, latency=40, backpressure=backpressure)
    dram, spm, scale_arena = helpers.build_arenas(BUILD)
    for lo, hi, resp, direction in FAULT_RANGES:
        case.fault(lo, hi, resp, direction)

    # Operand slots of 32 rows by 128 bytes with four scale words, FP32 results of 32 x 32, DRAM
    # inputs and outputs of the same size
    slots = [(spm.take(BUFFER_BYTES, 32), scale_arena.take(32 * SLOT_BLOCKS, 32)) for _ in range(GRAPH_SLOTS)]
    results = [spm.take(SLOT_ROWS * RESULT_BYTES, 32) for _ in range(GRAPH_RESULTS)]
    inputs = []
    for _ in range(GRAPH_INPUTS):
        fmt = rng.choice(FORMATS)
        rows = [helpers.row_bytes(fmt, row) for row in helpers.random_rows(rng, fmt, SLOT_ROWS, 128)]
        addr = dram.take(BUFFER_BYTES)
        case.load(addr, b"".join(row + bytes(SLOT_BYTES - len(row)) for row in rows))
        inputs.append(addr)
    for addr in FAULT_INPUTS:
        case.load(addr, bytes(rng.getrandbits(8) for _ in range(BUFFER_BYTES)))
    scale_tables = []
    for _ in range(GRAPH_INPUTS):
        addr = dram.take(SLOT_ROWS * SLOT_BLOCKS)
        case.load(addr, bytes(rng.randrange(116, 139) for _ in range(SLOT_ROWS * SLOT_BLOCKS)))
        scale_tables.append(addr)
    outputs = []
    for _ in range(GRAPH_OUTPUTS):
        addr = dram.take(BUFFER_BYTES)
        case.load(addr, bytes(rng.getrandbits(8) for _ in range(BUFFER_BYTES)))
        outputs.append(addr)

    rings = helpers.Rings()
    graph = helpers.Graph(rings)
    ready = set()
    # Bytes of each result row that some GEMM has written, since unwritten scratchpad is not defined
    written_bytes = [[0] * SLOT_ROWS for _ in range(GRAPH_RESULTS)]
    faults = []

    def failing():
        return len(faults) < MAX_FAULTS and rng.random() < 0.2

    for _ in range(GRAPH_JOBS):
        ring = rng.randrange(4)
        kind = rng.choices(["load", "scale", "gemm", "store", "sync"], [3, 2, 4, 3, 1])[0]
        loaded = [s for s in range(GRAPH_SLOTS) if ("elem", s) in ready and ("scale", s) in ready]
        if kind == "gemm" and not loaded:
            kind = "load"
        if kind == "store" and not ready:
            kind = "load"

        fault = False
        if kind == "load":
            slot = rng.randrange(GRAPH_SLOTS)
            reads = []
            if failing():
                addr, fault = rng.choice(FAULT_INPUTS), True
            else:
                source = rng.choice([("in", i) for i in range(GRAPH_INPUTS)] + [("out", i) for i in range(GRAPH_OUTPUTS)])
                addr = inputs[source[1]] if source[0] == "in" else outputs[source[1]]
                reads = [] if source[0] == "in" else [source]
            body = helpers.dma_body(dram_addr=addr, spm_addr=slots[slot][0], row_len=SLOT_BYTES, count1=SLOT_ROWS,
                                    dram_stride1=SLOT_BYTES, spm_stride1=SLOT_BYTES)
            graph.add(ring, desc.OP_LOAD, body, reads=reads, writes=[("elem", slot)])
            ready.add(("elem", slot))
        elif kind == "scale":
            slot = rng.randrange(GRAPH_SLOTS)
            body = helpers.dma_body(dram_addr=rng.choice(scale_tables), spm_addr=slots[slot][1], row_len=SLOT_BLOCKS,
                                    count1=SLOT_ROWS, dram_stride1=SLOT_BLOCKS, spm_stride1=32, transpose=1)
            graph.add(ring, desc.OP_LOAD, body, writes=[("scale", slot)])
            ready.add(("scale", slot))
        elif kind == "gemm":
            a_slot, b_slot = rng.choice(loaded), rng.choice(loaded)
            target = rng.randrange(GRAPH_RESULTS)
            rows, cols = (rng.choice([32, 16, 24, rng.randrange(1, 33)]) for _ in range(2))
            out_bf16 = rng.randrange(2)
            body = {"fmt_a": rng.choice(FORMATS), "fmt_b": rng.choice(FORMATS), "m": rows, "n": cols,
                    "k": rng.choice([128, 97, 32, 1, rng.randrange(1, 129)]),
                    "a_addr": slots[a_slot][0], "a_stride": SLOT_BYTES, "a_scale_addr": slots[a_slot][1],
                    "a_scale_stride": 32, "b_addr": slots[b_slot][0], "b_stride": SLOT_BYTES,
                    "b_scale_addr": slots[b_slot][1], "b_scale_stride": 32,
                    "c_addr": results[target], "c_stride": RESULT_BYTES, "out_bf16": out_bf16}
            reads = [("elem", a_slot), ("scale", a_slot), ("elem", b_slot), ("scale", b_slot)]
            biases = [r for r in range(GRAPH_RESULTS) if r != target and written_bytes[r][0] >= 4 * cols]
            if biases and rng.random() < 0.4:
                bias = rng.choice(biases)
                body.update(bias_en=1, bias_addr=results[bias])
                reads.append(("result", bias))
            graph.add(ring, desc.OP_GEMM, body, reads=reads, writes=[("result", target)])
            ready.add(("result", target))
            width = cols * (2 if out_bf16 else 4)
            for row in range(rows):
                written_bytes[target][row] = max(written_bytes[target][row], width)
        elif kind == "store":
            source = rng.choice(sorted(ready))
            if failing():
                target, address, fault = ("fail", 0), rng.choice(FAULT_OUTPUTS), True
            else:
                target = ("out", rng.randrange(GRAPH_OUTPUTS))
                address = outputs[target[1]]
            if source[0] == "result":
                defined = written_bytes[source[1]]
                rows = next((r for r in range(SLOT_ROWS) if defined[r] == 0), SLOT_ROWS)
                width = min(defined[:rows])
                body = helpers.dma_body(dram_addr=address, spm_addr=results[source[1]], row_len=width, count1=rows,
                                        dram_stride1=RESULT_BYTES, spm_stride1=RESULT_BYTES)
            elif source[0] == "elem":
                body = helpers.dma_body(dram_addr=address, spm_addr=slots[source[1]][0], row_len=BUFFER_BYTES)
            else:
                body = helpers.dma_body(dram_addr=address + BUFFER_BYTES - 32 * SLOT_BLOCKS,
                                        spm_addr=slots[source[1]][1], row_len=32 * SLOT_BLOCKS)
            # A store into the output with a small error range may miss it and succeed
            fault = fault and meets_fault(body, "W")
            graph.add(ring, desc.OP_STORE, body, reads=[source], writes=[target])
        else:
            other = rng.choice([r for r in range(4) if r != ring])
            graph.spare_pair(rng, ring, other)
        if fault:
            faults.append(ring)
            graph._fence(ring)
        elif rng.random() < 0.1:
            graph._fence(ring)

    # A last FENCE on every ring raises the done interrupt
    for ring in rings.used():
        rings.add(ring, desc.OP_FENCE, irq=True)
    order = rings.used()
    rng.shuffle(order)
    rings.start(case, order=order)

    # Each failure halts its ring, which the host resumes with the ring's error count
    counts = [0] * 4
    for ring in faults:
        counts[ring] += 1
        case.poll(ring_reg(ring, RING_STATUS), 0xFF01, (counts[ring] << 8) | 1)
        case.read(ring_reg(ring, RING_ERROR))
        case.write(ring_reg(ring, RING_CTRL), (counts[ring] << 8) | 2)
    helpers.check_out(case, rings, sems=range(16))
    return case, {}


GRAPH_SEEDS = [(1, 30), (2, 50), (3, 75)]


def builders(helpers):
    """(case name, builder) pairs; helpers is the generator module with the shared staging code."""
    large = LargeHelpers(helpers)
    out = [(f"gemm_pairs_{FORMAT_NAMES[fmt]}_large", functools.partial(helpers.gemm_pairs, fmt, build=BUILD))
           for fmt in FORMATS]
    out.append(("gemm_edges_large", functools.partial(helpers.gemm_edges, build=BUILD)))
    out.append(("quant_axes_large", functools.partial(quant_axes, helpers)))
    out += [(f"graph_faults_large_{seed}", functools.partial(graph_faults, helpers, seed, backpressure))
            for seed, backpressure in GRAPH_SEEDS]
    out += [(f"{name}_large", renamed(make, f"{name}_large")) for name, make in cases_vector.builders()
            if name in ("vector_fp32", "vector_bf16", "vector_functions", "vector_reductions", "vector_reset")]
    out += [(f"{name}_large", make) for name, make in cases_qch.builders(large)]
    out += [(f"{name}_large", renamed(make, f"{name}_large")) for name, make in fault_cases(helpers)]
    return out


def fault_cases(helpers):
    """The small build's directed fault cases, numbered as the generator numbers them. faults_3 is
    left out, because its completion-queue error range covers half a 64-byte beat, so on the large
    build it also fails the records before the one it is placed for."""
    makes = {1: helpers.faults_job_errors, 2: helpers.faults_stranded, 4: helpers.faults_fetch,
             5: helpers.faults_cq_full, 6: helpers.faults_semaphores}
    return [("ring_dma_faults", helpers.dma_faults)] + [(f"faults_{n}", make) for n, make in makes.items()]
