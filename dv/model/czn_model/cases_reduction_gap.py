"""Top-level VECTOR cases of two independent reductions issued a set number of cycles apart."""

import numpy as np

from . import desc
from .case import Case
from .cases_vector import (
    DRAM_IN,
    DRAM_OUT,
    VECTOR_BYTES,
    Rings,
    check_out,
    f32_bits,
    lane_bytes,
    load_program,
    move,
    run,
    words_at,
)

LANES = 32
OPS = ["VRSUM", "VRMAX"]
ORDERS = [(first, second) for first in OPS for second in OPS]
GAPS = [None] + list(range(8, 17))
COUNTS = {"s8": 32, "s9": 17, "s10": 5, "s11": 40}
AREAS = {"small": (0x00000, 0x10000), "large": (0x80000, 0xC0000)}

NOTES = [
    "Each pair holds two independent reductions. A VADD of both sources issues once both loads have",
    "written them, and the first reduction issues in the next cycle. Every NOP then issues in a cycle",
    "of its own, so n NOPs put the second reduction n + 1 cycles after the first. A pair without NOPs",
    "is held by the reduction unit until the eighth cycle.",
]


class Pair:
    """One reduction pair with its sources, lane counts and expected results."""

    def __init__(self, first, second, gap, sources, counts):
        self.first, self.second, self.gap = first, second, gap
        self.sources, self.counts = sources, counts

    def assembly(self, index, registers):
        source_first, source_second, result_first, result_second = registers
        count_first, count_second = self.counts
        lines = [
            f"VLD {source_second}, s0, s8, 128",
            f"VLD {source_first}, s0, s8, 128",
            f"VADD v15, {source_first}, {source_second}",
            f"{self.first} {result_first}, {source_first}, {count_first}",
        ]
        lines += ["NOP"] * (0 if self.gap is None else self.gap - 1)
        lines += [
            f"{self.second} {result_second}, {source_second}, {count_second}",
            f"VST {result_first}, s5, s8, 128",
            f"VST {result_second}, s5, s8, 128",
        ]
        label = "no NOP" if self.gap is None else f"gap {self.gap}"
        return [f"; pair {index}: {self.first} then {self.second}, {label}"] + lines

    def results(self):
        return [reduce_tree(lanes, COUNTS[count], op)
                for lanes, count, op in zip(self.sources, self.counts, (self.first, self.second))]


def reduce_tree(lanes, count, op):
    """The five-level tree in NumPy float32, apart from the model's vector unit. The data holds
    no NaN and no zero, so NumPy's maximum agrees with VMAX."""
    identity = np.float32(-0.0) if op == "VRSUM" else np.float32(-np.inf)
    x = np.array([np.uint32(lane).view(np.float32) if i < count else identity for i, lane in enumerate(lanes)],
                 dtype=np.float32)
    width = LANES // 2
    while width:
        x = x[:width] + x[width:2 * width] if op == "VRSUM" else np.maximum(x[:width], x[width:2 * width])
        width //= 2
    return int(x.view(np.uint32)[0])


def random_lanes(rng, scale):
    lanes = []
    while len(lanes) < LANES:
        value = rng.gauss(0.0, scale)
        if value:
            lanes.append(f32_bits(value))
    return lanes


def make_pairs(rng):
    """Every order of sum and maximum at every gap. The sum-then-maximum pairs 9 and 10 cycles apart
    reduce vectors of 1.0 and of 2.0."""
    pairs = []
    names = list(COUNTS)
    for order_index, (first, second) in enumerate(ORDERS):
        for gap_index, gap in enumerate(GAPS):
            if (first, second) == ("VRSUM", "VRMAX") and gap in (9, 10):
                sources = [[f32_bits(1.0)] * LANES, [f32_bits(2.0)] * LANES]
                counts = ("s8", "s8")
            else:
                sources = [random_lanes(rng, rng.choice([0.5, 8.0, 300.0])) for _ in range(2)]
                counts = (names[(gap_index + order_index) % 4], names[(gap_index + 2 * order_index + 1) % 4])
            pairs.append(Pair(first, second, gap, sources, counts))
    return pairs


def program(pairs):
    lines = [f"SLI {name}, {value}" for name, value in COUNTS.items()]
    for index, pair in enumerate(pairs):
        registers = ("v0", "v1", "v4", "v5") if index % 2 == 0 else ("v2", "v3", "v6", "v7")
        lines += pair.assembly(index, registers)
    lines.append("END")
    return "\n".join(lines) + "\n"


def reduction_gaps(rng, build="small"):
    """Pairs of VRSUM and VRMAX in all four orders, issued 8 to 16 cycles apart and back to back,
    with independent sources and destinations. Both results of every pair are stored."""
    name = "vector_reduction_gaps" if build == "small" else f"vector_reduction_gaps_{build}"
    case = Case(name, build=build, latency=20)
    case.notes = NOTES
    spm_in, spm_out = AREAS[build]
    pairs = make_pairs(rng)
    data = [lane for pair in pairs for lane in pair.sources[1] + pair.sources[0]]
    case.load(DRAM_IN, lane_bytes(data))
    out_bytes = 2 * VECTOR_BYTES * len(pairs)

    rings = Rings()
    load_program(case, rings, 0, program(pairs), signal=0)
    rings.add(0, desc.OP_LOAD, move(DRAM_IN, spm_in, 4 * len(data)), signals=[(1, 1)])
    run(rings, 0, [spm_in, 0, 0, 0, 0, spm_out], waits=[(1, 1)], signals=[(2, 1)])
    rings.add(0, desc.OP_STORE, move(DRAM_OUT, spm_out, out_bytes), irq=True, waits=[(2, 1)])
    rings.start(case)
    case.irq("done")
    check_out(case, rings, sems=range(3))

    checks = {}
    for index, pair in enumerate(pairs):
        for slot, result in enumerate(pair.results()):
            checks.update(words_at(DRAM_OUT + VECTOR_BYTES * (2 * index + slot), [result] * LANES))
    return case, checks


def builders():
    return [("vector_reduction_gaps", reduction_gaps),
            ("vector_reduction_gaps_large", lambda rng: reduction_gaps(rng, build="large"))]
