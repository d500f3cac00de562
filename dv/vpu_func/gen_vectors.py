#!/usr/bin/env python3
"""Writes the function and reduction unit bench vectors, expected values from the reference model."""

import argparse
import pathlib
import random
import sys

HERE = pathlib.Path(__file__).resolve().parent
REPO = HERE.parents[1]
sys.path.insert(0, str(REPO / "dv" / "model"))

from czn_model import vpu, vpu_func  # noqa: E402

LANES = 32
STREAM = 64

# Record kinds and operations, as the bench decodes them
KIND_FUNC = 0
KIND_REDUCE = 1
FUNC_EXP2 = 0
FUNC_RCP = 1
FUNC_RSQRT = 2
REDUCE_SUM = 0
REDUCE_MAX = 1

# Phases in file order
PHASES = ("special", "random", "reduce", "stream_exp2", "stream_rcp", "stream_rsqrt",
          "stream_reduce", "reset", "reduce_gaps")
GAP_PAIRS = 48

SPECIALS = [
    0x00000000, 0x80000000, 0x00000001, 0x80000001, 0x007FFFFF, 0x807FFFFF, 0x00400000,
    0x00800000, 0x3F800000, 0xBF800000, 0x7F7FFFFF, 0xFF7FFFFF, 0x7F800000, 0xFF800000,
    0x7FC00000, 0xFFC00000, 0x7F800001, 0xFFBFFFFF, 0x7F000000, 0x7E800000, 0x7E800001,
    0x3F7FFFFF, 0x3FFFFFFF, 0x40000000, 0x40400000, 0x3DCCCCCD, 0x41200000, 0x00000002,
    0x33000000, 0xB3000000, 0x32FFFFFF, 0xB2FFFFFF,
]

EXP2_EDGES = [
    0x43170000, 0xC3170000, 0xC3170001, 0xC3168000, 0xC3160000, 0xC3150000, 0xC2FC0000,
    0xC2FE0000, 0xC2FF0000, 0xC3000000, 0xC3010000, 0x42FFFFFF, 0x43000000, 0x42FE0000,
    0x3F000000, 0xBF000000, 0xBFA66666, 0x3F400000, 0x3E800000, 0x33800000, 0xB3800000,
    0x34000000, 0xB4000000, 0x2F800000, 0x00000000, 0x80000000, 0x3C000000, 0xBC000000,
    0x42F00000, 0xC2F00000, 0x4B000000, 0xCB000000,
]

FUNCTIONS = {FUNC_EXP2: "exp2", FUNC_RCP: "rcp", FUNC_RSQRT: "rsqrt"}


def func_result(op, x):
    return getattr(vpu, FUNCTIONS[op])(x)


def reduce_result(op, lanes, count):
    return vpu.reduce_lanes(lanes, count, vpu.OP_VRSUM if op == REDUCE_SUM else vpu.OP_VRMAX)


def random_value(rng, op):
    """One input drawn from every class, weighted to the interesting ranges of op."""
    pick = rng.random()
    sign = rng.getrandbits(1) << 31
    if pick < 0.04:
        return sign
    if pick < 0.10:
        return sign | rng.randrange(1, 1 << 23)
    if pick < 0.13:
        return sign | 0x7F800000
    if pick < 0.16:
        return sign | 0x7F800000 | rng.randrange(1, 1 << 23)
    if op == FUNC_EXP2 and pick < 0.80:
        # Exponent fields 95 to 135 cover the whole computed range and both edges
        return sign | (rng.randrange(95, 136) << 23) | rng.getrandbits(23)
    if op == FUNC_RSQRT and pick < 0.6:
        sign = 0
    return sign | (rng.randrange(1, 255) << 23) | rng.getrandbits(23)


def random_lane(rng):
    """A reduction lane: mostly finite values of nearby size, sometimes a special one."""
    pick = rng.random()
    if pick < 0.02:
        return 0x7FC00000 | rng.getrandbits(22)
    if pick < 0.05:
        return rng.choice([0x7F800000, 0xFF800000])
    if pick < 0.10:
        return rng.choice([0x00000000, 0x80000000])
    if pick < 0.15:
        return (rng.getrandbits(1) << 31) | rng.randrange(1, 1 << 23)
    if pick < 0.20:
        return (rng.getrandbits(1) << 31) | (254 << 23) | rng.getrandbits(23)
    exponent = rng.randrange(120, 136)
    return (rng.getrandbits(1) << 31) | (exponent << 23) | rng.getrandbits(23)


def func_record(rng, op, lanes):
    return (KIND_FUNC, op, rng.randrange(16), 0, lanes, [func_result(op, x) for x in lanes])


def reduce_record(rng, op, lanes, count):
    result = reduce_result(op, lanes, count)
    return (KIND_REDUCE, op, rng.randrange(16), count, lanes, [result] * LANES)


def special_records(rng):
    records = []
    for op in (FUNC_EXP2, FUNC_RCP, FUNC_RSQRT):
        records.append(func_record(rng, op, SPECIALS))
    records.append(func_record(rng, FUNC_EXP2, EXP2_EDGES))
    return records


def random_records(rng, count):
    records = []
    for _ in range(count):
        op = rng.choice((FUNC_EXP2, FUNC_RCP, FUNC_RSQRT))
        records.append(func_record(rng, op, [random_value(rng, op) for _ in range(LANES)]))
    return records


def reduce_records(rng, count):
    records = []
    directed_counts = [0, 1, 2, 4, 5, 16, 17, 31, 32, 33, 0xFFFFFFFF, 0x80000000]
    for index in range(count):
        op = rng.choice((REDUCE_SUM, REDUCE_MAX))
        lanes = [random_lane(rng) for _ in range(LANES)]
        if index % 4 == 0:
            # Cancelling pairs give exact zeros of both signs
            for i in range(16):
                lanes[i + 16] = lanes[i] ^ 0x80000000
        if index < len(directed_counts):
            lane_count = directed_counts[index]
        else:
            lane_count = rng.choice([rng.randrange(33), rng.getrandbits(32)])
        records.append(reduce_record(rng, op, lanes, lane_count))
    return records


def stream_records(rng, op):
    return [func_record(rng, op, [random_value(rng, op) for _ in range(LANES)])
            for _ in range(STREAM)]


def stream_reduce_records(rng):
    return [reduce_record(rng, rng.choice((REDUCE_SUM, REDUCE_MAX)),
                          [random_lane(rng) for _ in range(LANES)], rng.randrange(40))
            for _ in range(STREAM)]


def finite_lane(rng):
    return (rng.getrandbits(1) << 31) | (rng.randrange(120, 136) << 23) | rng.getrandbits(23)


def gap_records(rng):
    """Pairs of reductions over finite lanes in all four orders of VRSUM and VRMAX. The bench
    offers the second of pair p p + 1 cycles after it takes the first."""
    records = []
    for pair in range(GAP_PAIRS):
        for op, count in ((pair % 2, LANES), ((pair // 2) % 2, rng.randrange(17, LANES + 1))):
            records.append(reduce_record(rng, op, [finite_lane(rng) for _ in range(LANES)], count))
    return records


def reset_records(rng):
    # Played around a reset: the first records are cut short, the last two follow it
    records = random_records(rng, 4) + reduce_records(rng, 3)
    records += random_records(rng, 1) + reduce_records(rng, 1)
    return records


def write(path, phases):
    words = [len(phases)] + [len(records) for records in phases]
    for records in phases:
        for (kind, op, rd, count, lanes, expected) in records:
            words.append((kind << 8) | (op << 4) | rd)
            words.append(count)
            words += lanes
            words += expected
    header = "// Generated by dv/vpu_func/gen_vectors.py from the reference model\n"
    path.write_text(header + "".join("%08X\n" % word for word in words))


def write_table(path):
    """The model's coefficient table, one row a line: C0, C1 and C2 as 32-bit words."""
    lines = ["// Generated by dv/vpu_func/gen_vectors.py from the reference model's table"]
    for c0, c1, c2 in vpu_func.TABLE.tolist():
        lines.append("%08X%08X%08X" % (c0 & 0xFFFFFFFF, c1 & 0xFFFFFFFF, c2 & 0xFFFFFFFF))
    path.write_text("\n".join(lines) + "\n")


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--out", type=pathlib.Path, default=HERE / "vectors.hex")
    args = parser.parse_args()
    rng = random.Random(args.seed)
    phases = [
        special_records(rng),
        random_records(rng, 96),
        reduce_records(rng, 64),
        stream_records(rng, FUNC_EXP2),
        stream_records(rng, FUNC_RCP),
        stream_records(rng, FUNC_RSQRT),
        stream_reduce_records(rng),
        reset_records(rng),
        gap_records(rng),
    ]
    assert len(phases) == len(PHASES)
    write(args.out, phases)
    write_table(HERE / "table.hex")


if __name__ == "__main__":
    main()
