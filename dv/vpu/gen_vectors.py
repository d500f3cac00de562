#!/usr/bin/env python3
"""Writes the vector unit bench's cases: programs, scratchpad images, jobs and expected results.

Expected results come from the reference model (dv/model/czn_model). FP32 add, multiply and
fused multiply-add lanes are also checked against softfloatpy here, and every transcendental
result against NumPy float64 within 2 ulp.
"""

import argparse
import math
import pathlib
import random
import struct
import sys

import ml_dtypes
import numpy as np
import softfloatpy as sf

HERE = pathlib.Path(__file__).resolve().parent
REPO = HERE.parents[1]
sys.path.insert(0, str(REPO / "dv" / "model"))

from czn_model import vpu, vpu_asm  # noqa: E402
from czn_model.memory import Scratchpad  # noqa: E402

PROGRAM_BASE = 0x38000
DATA_A = 0x10000
DATA_B = 0x18000
DATA_C = 0x20000
DATA_OUT = 0x28000
MAX_ULP = 2.0
WORD_BYTES = 32
WORD_MASK = (1 << 256) - 1

CORNERS = [
    0x00000000, 0x80000000, 0x3F800000, 0xBF800000, 0x00000001, 0x80000001, 0x007FFFFF,
    0x00800000, 0x80800000, 0x7F7FFFFF, 0xFF7FFFFF, 0x7F800000, 0xFF800000, 0x7FC00000,
    0x7F800001, 0xFFC00001, 0x3FC00000, 0x3F800001, 0x33800000, 0x33800001, 0x34000000,
    0x4B800000, 0x3EFFFFFF, 0x00400000, 0x3F000000, 0x7F000000, 0x0C000000, 0x33FFFFFF,
]


def f32_value(bits):
    return struct.unpack(">f", struct.pack(">I", bits))[0]


def f32_bits(value):
    return struct.unpack(">I", struct.pack(">f", value))[0]


def is_zero(bits):
    return vpu.unpack(bits)[0] == vpu.ZERO


def join_lanes(lanes):
    value = 0
    for i, lane in enumerate(lanes):
        value |= (lane & vpu.MASK32) << (32 * i)
    return value


def split_lanes(data):
    return [int.from_bytes(data[4 * i:4 * i + 4], "little") for i in range(len(data) // 4)]


# SoftFloat, the independent reference of the FP32 lane operations

def _sf32(bits):
    return sf.Float32.from_bytes(bits.to_bytes(4, "big"))


def _sf_bits(value):
    bits = int.from_bytes(value.to_bytes(), "big")
    return vpu.FP32_QNAN if vpu.is_nan(bits) else bits


SOFTFLOAT = {
    "VADD": lambda a, b: _sf_bits(sf.f32_add(_sf32(a), _sf32(b))),
    "VSUB": lambda a, b: _sf_bits(sf.f32_sub(_sf32(a), _sf32(b))),
    "VMUL": lambda a, b: _sf_bits(sf.f32_mul(_sf32(a), _sf32(b))),
    "VFMA": lambda a, b, c: _sf_bits(sf.f32_mul_add(_sf32(a), _sf32(b), _sf32(c))),
}


class Case:
    """One bench case: grant rates, head holds, scratchpad image, jobs, and what the model
    expects."""

    def __init__(self, name, read_grant=70, write_grant=70, build="small", read_hold=0,
                 write_hold=0):
        self.name = name
        self.read_grant = read_grant
        self.write_grant = write_grant
        self.read_hold = read_hold
        self.write_hold = write_hold
        self.unit = vpu.Vpu(build)
        self.spm = Scratchpad(build)
        self.initial = {}
        self.jobs = []
        self.written = set()
        self.dont_care = set()
        self.before = {}
        self.after = {}

    def check_fresh(self, waddr, value):
        # the bench writes a case's whole image before its first job
        assert waddr not in self.written, hex(waddr)
        assert self.initial.get(waddr, value) == value, hex(waddr)

    def put_word(self, waddr, value):
        self.check_fresh(waddr, value)
        self.initial[waddr] = value
        self.spm.write(WORD_BYTES * waddr, value.to_bytes(WORD_BYTES, "little"))

    def put_vector(self, address, lanes):
        data = join_lanes(lanes)
        for w in range(4):
            self.put_word((address >> 5) + w, (data >> (256 * w)) & WORD_MASK)

    def put_words(self, address, words64):
        for index in range(0, len(words64), 4):
            value = 0
            for i, word in enumerate(words64[index:index + 4]):
                value |= word << (64 * i)
            self.put_word((address >> 5) + index // 4, value)

    def read_lanes(self, address, count=32):
        return split_lanes(self.spm.read(address, 4 * count))

    def job(self, body):
        status, _, writes = self.unit.job(self.spm, body)
        self.written.update(addr // WORD_BYTES for addr in writes)
        return status

    def load_program(self, text, pm_addr=0, ucode_addr=PROGRAM_BASE, count=None):
        words = vpu_asm.assemble(text)
        self.put_words(ucode_addr, words + [0] * (-len(words) % 4))
        count = len(words) if count is None else count
        status = self.job({"load": 1, "pm_addr": pm_addr, "count": count, "ucode_addr": ucode_addr})
        self.jobs.append((1, pm_addr, count, ucode_addr, [0] * 8, status))
        return status

    def measure(self, label, results=None, target=None):
        """The bench times the next job from the cycle it is taken to its first write request,
        and checks results per cycle against the target when one is given."""
        if target is None:
            self.before[len(self.jobs)] = "P %s" % label
        else:
            self.before[len(self.jobs)] = "T %s %d %.3f" % (label, results, target)

    def steady_rate(self, label, results, target, first, second):
        """Results per cycle of the difference between two measured jobs, after the last job."""
        self.after.setdefault(len(self.jobs) - 1, []).append(
            "S %s %d %.3f %s %s" % (label, results, target, first, second))

    def run(self, pm_addr=0, params=()):
        params = list(params) + [0] * (8 - len(params))
        body = {"load": 0, "pm_addr": pm_addr, "count": 0, "ucode_addr": 0}
        body.update({f"param{i}": p for i, p in enumerate(params)})
        status = self.job(body)
        self.jobs.append((0, pm_addr, 0, 0, params, status))
        return status

    def run_reset(self, pm_addr, params, cycles, scratch_address, scratch_bytes):
        """A run cut short by a reset; it may leave anything in its scratch region."""
        params = list(params) + [0] * (8 - len(params))
        self.jobs.append(("reset", cycles, pm_addr, params))
        self.unit.reset()
        for waddr in range(scratch_address >> 5, (scratch_address + scratch_bytes) >> 5):
            self.dont_care.add(waddr)

    def expected_word(self, waddr):
        return int.from_bytes(self.spm.read(WORD_BYTES * waddr, WORD_BYTES), "little")

    def lines(self):
        out = ["C %s %d %d" % (self.name, self.read_grant, self.write_grant)]
        if self.read_hold or self.write_hold:
            out[0] += " %d %d" % (self.read_hold, self.write_hold)
        for waddr in sorted(self.initial):
            out.append("M %04x %064x" % (waddr, self.initial[waddr]))
        for index, job in enumerate(self.jobs):
            out += self.after.get(index - 1, [])
            if index in self.before:
                out.append(self.before[index])
            if job[0] == "reset":
                _, cycles, pm_addr, params = job
                out.append("R %d" % cycles)
                out.append("J 0 %03x 0000 000000 %s 00" % (pm_addr, " ".join(
                    "%08x" % p for p in params)))
                continue
            load, pm_addr, count, ucode_addr, params, status = job
            out.append("J %d %03x %04x %06x %s %02x" % (
                load, pm_addr, count, ucode_addr, " ".join("%08x" % p for p in params), status))
        out += self.after.get(len(self.jobs) - 1, [])
        for waddr in sorted(self.dont_care):
            out.append("D %04x" % waddr)
        for waddr in sorted((self.written | set(self.initial)) - self.dont_care):
            out.append("E %04x %064x" % (waddr, self.expected_word(waddr)))
        out.append("Z")
        return out


def stream_program(op, operands):
    """Applies op to vectors streamed from DATA_A, DATA_B and DATA_C, s3 vectors long."""
    loads = ["VLD%s v%d, s%d, s4, 128" % (op[1], i, i) for i in range(operands)]
    regs = ", ".join("v%d" % i for i in range(operands))
    body = loads + ["%s%s v8, %s" % (op[0], op[1], regs), "VST%s v8, s5, s4, 128" % op[1]]
    return "\n".join(["LOOP s3, %d" % len(body)] + body + ["END"])


def stream_case(name, op, operands, vectors, bf16=False, grants=(70, 70)):
    case = Case(name, *grants)
    for v, lanes in enumerate(vectors):
        for k in range(operands):
            case.put_vector([DATA_A, DATA_B, DATA_C][k] + 128 * v, lanes[k])
    suffix = ".BF16" if bf16 else ""
    case.load_program(stream_program((op, suffix), operands))
    status = case.run(0, [DATA_A, DATA_B, DATA_C, len(vectors), 64, DATA_OUT])
    assert status == vpu.STATUS_OK

    # The model's FP32 lanes agree with SoftFloat
    if not bf16 and op in SOFTFLOAT:
        for v, lanes in enumerate(vectors):
            got = case.read_lanes(DATA_OUT + 128 * v)
            for i, operand_set in enumerate(zip(*lanes)):
                expected = SOFTFLOAT[op](*operand_set)
                assert got[i] == expected, (op, [hex(x) for x in operand_set], hex(got[i]), hex(expected))
    return case


def random_fp32(rng):
    choice = rng.random()
    if choice < 0.15:
        return rng.choice(CORNERS)
    if choice < 0.3:
        return rng.getrandbits(32)
    exponent = rng.choice([0, 1, 2, 3, 100, 126, 127, 128, 129, 150, 200, 252, 253, 254])
    if choice < 0.6:
        exponent = rng.randint(110, 145)
    return (rng.getrandbits(1) << 31) | (exponent << 23) | rng.getrandbits(23)


def lanes_of(values):
    values = list(values)
    while len(values) % 32:
        values.append(0)
    return [values[i:i + 32] for i in range(0, len(values), 32)]


def fp32_directed(rng):
    cases = []
    pairs = [(a, b) for a in CORNERS for b in CORNERS]
    # ties, cancellation and exact zeros
    pairs += [(0x3F800000, 0x33800000), (0x3F800001, 0x33800000), (0x3F800000, 0x33800001),
              (0x3F800000, 0xBF800000), (0x80000000, 0x80000000), (0x00000001, 0x80000001),
              (0x7F7FFFFF, 0x7F7FFFFF), (0x7F7FFFFF, 0x73800000), (0x7F7FFFFF, 0x73000000),
              (0x00800000, 0x80000001), (0x00FFFFFF, 0x80800000)]
    for op in ("VADD", "VSUB", "VMUL"):
        a_lanes = lanes_of([p[0] for p in pairs])
        b_lanes = lanes_of([p[1] for p in pairs])
        vectors = [(a, b) for a, b in zip(a_lanes, b_lanes)]
        cases.append(stream_case("fp32_directed_%s" % op.lower(), op, 2, vectors))
    triples = []
    for _ in range(32 * 24):
        a, b = rng.choice(CORNERS), rng.choice(CORNERS)
        c = rng.choice(CORNERS)
        triples.append((a, b, c))
    # products cancelled by their rounded value leave the rounding error
    for _ in range(32 * 8):
        a = random_fp32(rng)
        b = random_fp32(rng)
        product = SOFTFLOAT["VMUL"](a, b)
        if vpu.unpack(product)[0] not in (vpu.NAN, vpu.INF):
            triples.append((a, b, product ^ 0x80000000))
            triples.append((a, b, product ^ 0x80000000 ^ rng.choice([1, 2, 0x400000])))
    vectors = [tuple(lanes_of([t[k] for t in triples])[v] for k in range(3))
               for v in range(len(lanes_of(triples)))]
    cases.append(stream_case("fp32_directed_vfma", "VFMA", 3, vectors))
    return cases


def fp32_random(rng, vectors):
    cases = []
    for op, operands in (("VADD", 2), ("VSUB", 2), ("VMUL", 2), ("VFMA", 3)):
        data = []
        for _ in range(vectors):
            data.append(tuple([random_fp32(rng) for _ in range(32)] for _ in range(operands)))
        cases.append(stream_case("fp32_random_%s" % op.lower(), op, operands, data,
                                 grants=(50, 50)))
    return cases


def random_bf16(rng):
    return random_fp32(rng) >> 16


def bf16_cases(rng, vectors):
    cases = []
    corners = [c >> 16 for c in CORNERS] + [0x3F80, 0x3B80, 0x3B81, 0x3F81, 0x0001, 0x8001,
                                              0x7F7F, 0x0080, 0x3C00]
    for op, operands in (("VADD", 2), ("VSUB", 2), ("VMUL", 2), ("VFMA", 3)):
        data = []
        for v in range(vectors):
            vector = []
            for _ in range(operands):
                halves = [rng.choice(corners) if v < 2 else random_bf16(rng) for _ in range(64)]
                vector.append([halves[2 * i] | (halves[2 * i + 1] << 16) for i in range(32)])
            data.append(tuple(vector))
        cases.append(stream_case("bf16_%s" % op.lower(), op, operands, data, bf16=True))
    return cases


def simple_ops_case(rng):
    case = Case("minmax_compare_select")
    values = CORNERS + [random_fp32(rng) for _ in range(36)]
    a = [rng.choice(values) for _ in range(32 * 4)]
    b = [rng.choice(values) if rng.random() < 0.7 else a[i] for i in range(32 * 4)]
    for i in range(0, 32 * 4, 7):
        b[i] = a[i] ^ 0x80000000 if is_zero(a[i]) else b[i]
    for v in range(4):
        case.put_vector(DATA_A + 128 * v, a[32 * v:32 * v + 32])
        case.put_vector(DATA_B + 128 * v, b[32 * v:32 * v + 32])
    program = """
        SLI s6, 32
        LOOP s3, 12
        VLD v0, s0, s6, 128
        VLD v1, s1, s6, 128
        VMIN v2, v0, v1
        VMAX v3, v0, v1
        VCMPLT v4, v0, v1
        VCMPLE v5, v0, v1
        VCMPEQ v6, v0, v1
        VSEL v7, v0, v1, v4
        VST v2, s5, s6, 128
        VST v3, s5, s6, 128
        VST v4, s5, s6, 128
        VST v7, s5, s6, 128
        VST v6, s5, s6, 128
        VBCS v9, s7
        VBCI v10, 0xC0490FDB
        VST v9, s5, s6, 128
        VST v10, s5, s6, 128
        END
    """
    case.load_program(program)
    case.run(0, [DATA_A, DATA_B, 0, 4, 0, DATA_OUT, 0, 0x12345678])
    return case


def convert_case(rng):
    case = Case("convert")
    values = CORNERS + [0x3F808000, 0x3F818000, 0x3F808001, 0x7F7FFFFF, 0x7F7F8000,
                        0x007F8000, 0x00008000, 0x00018000, 0xFF7FC000]
    lanes = [rng.choice(values) if rng.random() < 0.5 else random_fp32(rng) for _ in range(64)]
    case.put_vector(DATA_A, lanes[:32])
    case.put_vector(DATA_A + 128, lanes[32:])
    halves = [random_bf16(rng) for _ in range(64)]
    halves[:8] = [0x7F81, 0xFFC0, 0x0001, 0x8000, 0x7F80, 0x3F80, 0xFF81, 0x0080]
    case.put_vector(DATA_B, [halves[2 * i] | (halves[2 * i + 1] << 16) for i in range(32)])
    program = """
        SLI s6, 64
        VLD v0, s0, s6, 128
        VLD v1, s0, s6, 128
        VCVTBF v2, v0
        VCVTBF v3, v1
        VST v2, s5, s6, 128
        VST v3, s5, s6, 128
        VLD v4, s1, s6, 0
        VCVTF v5, v4, 0
        VCVTF v6, v4, 1
        VST v5, s5, s6, 128
        VST v6, s5, s6, 128
        END
    """
    case.load_program(program)
    case.run(0, [DATA_A, DATA_B, 0, 0, 0, DATA_OUT])
    return case


# ml-dtypes, the independent reference of the BF16 conversions

def _canonical32(bits):
    return vpu.FP32_QNAN if vpu.is_nan(bits) else bits


def ml_from_bf16(half):
    value = np.array([half], dtype=np.uint16).view(ml_dtypes.bfloat16).astype(np.float32)
    return _canonical32(int(value.view(np.uint32)[0]))


def ml_to_bf16(bits):
    if vpu.is_nan(bits):
        return vpu.BF16_QNAN
    value = np.array([bits], dtype=np.uint32).view(np.float32).astype(ml_dtypes.bfloat16)
    return int(value.view(np.uint16)[0])


BF16_CLASSES = [
    0x0000, 0x8000,                                          # zeros
    0x0001, 0x8001, 0x0040, 0x007F, 0x807F,                  # subnormals
    0x0080, 0x8080, 0x0100, 0x3F80, 0xBF80, 0x3F81, 0x4049,  # normals
    0x7F7F, 0xFF7F,
    0x7F80, 0xFF80,                                          # infinities
    0x7FC0, 0xFFC0, 0x7F81, 0xFF81, 0x7FFF, 0xFFFF,          # NaNs
]

# FP32 values whose BF16 rounding is a tie, just off a tie, or overflows
FP32_ROUNDING = [
    0x3F808000, 0x3F818000, 0xBF818000, 0x3F808001, 0x3F807FFF, 0x00008000, 0x00018000,
    0x80018000, 0x007FFFFF, 0x00000001, 0x80000001, 0x7F7F8000, 0xFF7F8000, 0x7F7FFFFF,
    0x7F7F7FFF, 0x7F7F7FFF ^ 0x80000000, 0x00000000, 0x80000000, 0x3F800000, 0x40490FDB,
    0xC0490FDB, 0x00800000, 0x7F800000, 0xFF800000, 0x7FC00000, 0x7F800001, 0xFF800001,
    0xFFFFFFFF, 0x33800000, 0x01018000, 0x477FFFFF, 0xC77F8000,
]


def convert_classes_case():
    """VCVTF over every input class with imm 0 to 3, after VCVTBF rounding in both of its forms,
    and the illegal form with b set, which faults and leaves its register alone."""
    case = Case("convert_classes", 60, 60)
    halves = BF16_CLASSES + BF16_CLASSES[::-1][:8]
    halves = halves + halves[5:] + halves[:5]
    case.put_vector(DATA_A, join_bf16_lanes(halves))
    case.put_vector(DATA_A + 128, FP32_ROUNDING)
    case.put_vector(DATA_A + 256, FP32_ROUNDING[16:] + FP32_ROUNDING[:16])
    program = """
        SLI s6, 64
        VLD v0, s0, s6, 128
        VLD v1, s0, s6, 128
        VLD v2, s0, s6, 128
        VCVTF v3, v0, 0
        VCVTF v4, v0, 1
        VCVTF v5, v0, 2
        VCVTF v6, v0, 3
        VCVTBF v7, v1
        VCVTBF.BF16 v8, v1, v2
        VCVTF v9, v7, 0
        VCVTF v10, v7, 1
        VCVTF v11, v8, 0
        VCVTF v12, v8, 1
        VCVTF v13, v0, 1
        VCVTF v13, v13, 0
        VST v3, s5, s6, 128
        VST v4, s5, s6, 128
        VST v5, s5, s6, 128
        VST v6, s5, s6, 128
        VST v7, s5, s6, 128
        VST v8, s5, s6, 128
        VST v9, s5, s6, 128
        VST v10, s5, s6, 128
        VST v11, s5, s6, 128
        VST v12, s5, s6, 128
        VST v13, s5, s6, 128
        END
    """
    case.load_program(program)
    assert case.run(0, [DATA_A, 0, 0, 0, 0, DATA_OUT]) == vpu.STATUS_OK

    # The model's conversions agree with ml-dtypes
    out = [case.read_lanes(DATA_OUT + 128 * k) for k in range(11)]
    for imm, lanes in enumerate(out[:4]):
        base = 32 * (imm & 1)
        assert lanes == [ml_from_bf16(halves[base + i]) for i in range(32)], imm
    narrow = [ml_to_bf16(bits) for bits in FP32_ROUNDING]
    second = [ml_to_bf16(bits) for bits in FP32_ROUNDING[16:] + FP32_ROUNDING[:16]]
    assert out[4] == join_bf16_lanes(narrow + [0] * 32)
    assert out[5] == join_bf16_lanes(narrow + second)
    assert out[6] == [ml_from_bf16(h) for h in narrow]
    assert out[7] == [0] * 32
    assert out[8] == [ml_from_bf16(h) for h in narrow]
    assert out[9] == [ml_from_bf16(h) for h in second]
    widened = [ml_from_bf16(halves[32 + i]) for i in range(32)]
    widened_halves = [h for lane in widened for h in (lane & 0xFFFF, lane >> 16)]
    assert out[10] == [ml_from_bf16(widened_halves[i]) for i in range(32)]

    # With b set the instruction is illegal. The conversion before it completes, and neither
    # its destination nor the store behind it changes.
    dump = "SLI s6, 32\nVST v14, s5, s6, 128\nVST v15, s5, s6, 128\nVST v0, s5, s6, 128\nEND"
    case.load_program(dump, pm_addr=128, ucode_addr=PROGRAM_BASE + 0x800)
    for index, (imm, rd) in enumerate(((0, 14), (1, 14), (1, 0), (2, 15))):
        illegal = """
            SLI s6, 32
            VBCI v14, 0x5A5A5A5A
            VBCI v15, 0xA5A5A5A5
            VCVTF v15, v0, %d
            .word 0x%016x
            VST v14, s5, s6, 128
            END
        """ % (1 - (imm & 1), vpu.encode(vpu.OP_VCVTF, rd=rd, ra=0, imm=imm, bf16=True))
        pm_addr = 32 + 16 * index
        case.load_program(illegal, pm_addr=pm_addr, ucode_addr=PROGRAM_BASE + 0x400 * (index + 3))
        output = DATA_OUT + 0x800 + 0x200 * index
        case.put_vector(output, [0xDEADBEEF] * 32)
        assert case.run(pm_addr, [0, 0, 0, 0, 0, output]) == vpu.STATUS_VPU_FAULT, (imm, rd)
        assert case.read_lanes(output) == [0xDEADBEEF] * 32
        assert case.run(128, [0, 0, 0, 0, 0, output + 0x80]) == vpu.STATUS_OK
        assert case.read_lanes(output + 0x80) == [0x5A5A5A5A] * 32
        base = 32 * (1 - (imm & 1))
        assert case.read_lanes(output + 0x100) == [ml_from_bf16(halves[base + i]) for i in range(32)]
        assert case.read_lanes(output + 0x180) == join_bf16_lanes(halves)
    return case


def join_bf16_lanes(halves):
    return [halves[2 * i] | (halves[2 * i + 1] << 16) for i in range(len(halves) // 2)]


BF16_CORNERS = [0x0000, 0x8000, 0x0001, 0x8001, 0x007F, 0x0080, 0x8080, 0x3F80, 0xBF80, 0x3F81,
                0x7F7F, 0xFF7F, 0x7F80, 0xFF80, 0x7FC0, 0x7F81, 0xFFC1, 0x4049]


def bf16_forms_case(rng, vectors=6):
    """Min, max, compares, select and broadcasts on 64 BF16 lanes, and the two-source conversion."""
    case = Case("bf16_forms")
    for v in range(vectors):
        a = [rng.choice(BF16_CORNERS) if rng.random() < 0.4 else random_bf16(rng) for _ in range(64)]
        b = []
        for x in a:
            choice = rng.random()
            b.append(x if choice < 0.15 else x ^ 0x8000 if choice < 0.3 else
                     rng.choice(BF16_CORNERS) if choice < 0.5 else random_bf16(rng))
        case.put_vector(DATA_A + 128 * v, [a[2 * i] | (a[2 * i + 1] << 16) for i in range(32)])
        case.put_vector(DATA_B + 128 * v, [b[2 * i] | (b[2 * i + 1] << 16) for i in range(32)])
        case.put_vector(DATA_C + 128 * v, [rng.choice(CORNERS) if rng.random() < 0.4 else random_fp32(rng)
                                           for _ in range(32)])
    program = """
        SLI s6, 64
        VBCS.BF16 v10, s7
        VBCI.BF16 v11, 0x5A5AC0A0
        VST.BF16 v10, s5, s6, 128
        VST.BF16 v11, s5, s6, 128
        LOOP s3, 19
        VLD.BF16 v0, s0, s6, 128
        VLD.BF16 v1, s1, s6, 128
        VLD v2, s2, s6, 128
        VMIN.BF16 v3, v0, v1
        VMAX.BF16 v4, v0, v1
        VCMPLT.BF16 v5, v0, v1
        VCMPLE.BF16 v6, v0, v1
        VCMPEQ.BF16 v7, v0, v1
        VSEL.BF16 v8, v0, v1, v5
        VCVTBF.BF16 v9, v2, v0
        VST.BF16 v3, s5, s6, 128
        VST.BF16 v4, s5, s6, 128
        VST.BF16 v5, s5, s6, 128
        VST.BF16 v6, s5, s6, 128
        VST.BF16 v7, s5, s6, 128
        VST.BF16 v8, s5, s6, 128
        VST.BF16 v9, s5, s6, 128
        VCVTBF v12, v2, v0
        VST.BF16 v12, s5, s6, 128
        END
    """
    case.load_program(program)
    assert case.run(0, [DATA_A, DATA_B, DATA_C, vectors, 0, DATA_OUT, 0, 0x89AB3F81]) == vpu.STATUS_OK
    return case


def ulp_error(result, exact):
    """Distance of an FP32 result from an exact float64 value in FP32 ulps at that value."""
    value = f32_value(result)
    if math.isinf(exact) or math.isinf(value):
        return 0.0 if value == exact else float("inf")
    magnitude = abs(exact)
    exponent = max(math.floor(math.log2(magnitude)), -126) if magnitude else -126
    return abs(value - exact) / 2.0 ** (exponent - 23)


def exact_function(name, bits):
    x = np.float64(f32_value(bits))
    with np.errstate(over="ignore", divide="ignore", invalid="ignore"):
        if name == "VEXP2":
            exact = np.exp2(x)
        elif name == "VRCP":
            exact = np.float64(1.0) / x
        else:
            exact = np.float64(1.0) / np.sqrt(x)
    if abs(exact) >= 2.0 ** 128 * (1 - 2.0 ** -25):
        exact = math.copysign(math.inf, exact)
    return float(exact)


def transcendental_inputs(name, rng, count):
    specials = [0x00000000, 0x80000000, 0x7F800000, 0xFF800000, 0x7FC00000, 0xFFC00001,
                0x00000001, 0x007FFFFF, 0x00400000, 0x80000001, 0x3F800000, 0xBF800000,
                0x7F7FFFFF, 0xFF7FFFFF, 0x40400000, 0x3F7FFFFF]
    if name == "VEXP2":
        specials += [f32_bits(v) for v in (127.99, 128.0, -126.0, -149.0, -149.5, -150.0,
                                           -150.25, -151.0, -151.01, 0.5, -0.5, 1.5, 2.5,
                                           -0.49999997, 100.3, -100.7)]
    values = list(specials)
    if name == "VRCP":
        # reciprocals of the top binades come out subnormal
        values += [(rng.getrandbits(1) << 31) | (rng.choice([253, 254]) << 23) |
                   rng.getrandbits(23) for _ in range(32)]
    while len(values) < count:
        if name == "VEXP2":
            values.append(f32_bits(rng.uniform(-155.0, 130.0)) if rng.random() < 0.7 else
                          f32_bits(rng.uniform(-2.0, 2.0)))
        elif name == "VRSQRT":
            values.append(rng.getrandbits(31) & 0x7F7FFFFF if rng.random() < 0.9 else
                          rng.getrandbits(23))
        else:
            values.append((rng.getrandbits(1) << 31) | (rng.getrandbits(31) & 0x7F7FFFFF))
    return values[:count]


def transcendental_cases(rng, vectors):
    cases = []
    for name in ("VEXP2", "VRCP", "VRSQRT"):
        values = transcendental_inputs(name, rng, 32 * vectors)
        worst = 0.0
        for x in values:
            result = {"VEXP2": vpu.exp2, "VRCP": vpu.rcp, "VRSQRT": vpu.rsqrt}[name](x)
            if vpu.is_nan(x) or (name == "VRSQRT" and x >> 31 and not is_zero(x)):
                assert result == vpu.FP32_QNAN, (name, hex(x), hex(result))
                continue
            error = ulp_error(result, exact_function(name, x))
            if error > MAX_ULP:
                raise SystemExit("%s(%08x) = %08x is %.2f ulp from float64" % (
                    name, x, result, error))
            worst = max(worst, error)
        print("%s: %d inputs, worst %.3f ulp against NumPy float64" % (name, len(values), worst))
        vectors_data = [(lanes,) for lanes in lanes_of(values)]
        cases.append(stream_case("transcendental_%s" % name.lower(), name, 1, vectors_data))
    return cases


def reduction_case(rng):
    case = Case("reductions")
    vectors = []
    for v in range(8):
        if v == 0:
            lanes = [f32_bits(-float(i + 1)) for i in range(32)]
        elif v == 1:
            lanes = [0x80000000] * 32
        elif v == 2:
            lanes = [0x3F800000, 0x4B800000, 0xCB800000] + [0x33800000] * 29
        elif v == 3:
            lanes = [random_fp32(rng) for _ in range(32)]
            lanes[5] = 0x7FC00000
        else:
            lanes = [f32_bits(rng.uniform(-100, 100)) for _ in range(32)]
        vectors.append(lanes)
        case.put_vector(DATA_A + 128 * v, lanes)
    counts = [32, 32, 32, 4, 1, 0, 17, 40]
    case.put_vector(DATA_B, counts + [0] * 24)
    program = """
        SLI s6, 32
        LOOP s3, 6
        VLD v0, s0, s6, 128
        VRSUM v1, v0, s7
        VRMAX v2, v0, s7
        VST v1, s5, s6, 128
        VST v2, s5, s6, 128
        SADDI s7, s7, -3
        END
    """
    case.load_program(program)
    case.run(0, [DATA_A, 0, 0, 8, 0, DATA_OUT, 0, 32])
    program2 = """
        SLI s6, 32
        SLI s8, 5
        VLD v0, s0, s6, 0
        VRSUM v1, v0, s8
        VRMAX v2, v0, s8
        VST v1, s5, s6, 128
        VST v2, s5, s6, 128
        SLI s8, 0
        VRSUM v3, v0, s8
        VRMAX v4, v0, s8
        VST v3, s5, s6, 128
        VST v4, s5, s6, 128
        END
    """
    case.load_program(program2, pm_addr=64, ucode_addr=PROGRAM_BASE + 0x800)
    case.run(64, [DATA_A + 128 * 3, 0, 0, 0, 0, DATA_OUT + 0x800])
    return case


def reduction_gap_case(rng):
    """Pairs of independent reductions with 0 to 16 NOPs between them, so that the second one
    reaches issue 1 to 17 cycles after the first is taken. Every pair's stores wait for both
    results, so the next pair starts with the reduction unit empty."""
    case = Case("reduction_gaps", 100, 100)
    for v in range(4):
        case.put_vector(DATA_A + 128 * v, [f32_bits(rng.uniform(-50.0, 50.0)) for _ in range(32)])

    # Two sums of ones then maxima of twos, 9 and 10 cycles apart
    broadcast = ["SLI s12, 32", "VBCI v1, 0x3F800000", "VBCI v2, 0x40000000"]
    for nops in (8, 9):
        broadcast += ["NOP"] * 4 + ["VRSUM v3, v1, s12"] + ["NOP"] * nops + [
            "VRMAX v4, v2, s12", "VST v3, s5, s12, 128", "VST v4, s5, s12, 128"]
    case.load_program("\n".join(broadcast + ["END"]))
    assert case.run(0, [0, 0, 0, 0, 0, DATA_OUT]) == vpu.STATUS_OK
    for k in range(4):
        expected = 0x42000000 if k % 2 == 0 else 0x40000000
        assert case.read_lanes(DATA_OUT + 128 * k) == [expected] * 32, k

    # Every gap up to 17 cycles, over all four orders of VRSUM and VRMAX
    ops = ("VRSUM", "VRMAX")
    sweep = ["SLI s6, 32", "SLI s7, 27"] + ["VLD v%d, s0, s6, 128" % v for v in range(4)]
    sweep += ["NOP"] * 4
    for nops in range(17):
        first = 4 + 2 * (nops % 6)
        second = first + 1
        sweep.append("%s v%d, v%d, s6" % (ops[nops % 2], first, nops % 4))
        sweep += ["NOP"] * nops
        sweep.append("%s v%d, v%d, s%d" % (ops[(nops // 2) % 2], second, (nops + 1) % 4,
                                            6 + nops % 2))
        sweep += ["VST v%d, s5, s6, 128" % first, "VST v%d, s5, s6, 128" % second]
    case.load_program("\n".join(sweep + ["END"]), pm_addr=64, ucode_addr=PROGRAM_BASE + 0x800)
    assert case.run(64, [DATA_A, 0, 0, 0, 0, DATA_OUT + 0x400]) == vpu.STATUS_OK
    return case


def loop_case():
    case = Case("loops")
    # nested loops with a shared end, a zero-trip inner loop and scalar arithmetic; every
    # iteration stores its counters so the trip counts are visible in memory
    program = """
        SLI s6, 32
        SLI s8, 0
        LOOP s0, 7
        SADDI s8, s8, 1
        LOOP s1, 4
        SADDI s9, s9, 1
        SADD s10, s8, s9
        VBCS v0, s10
        VST v0, s5, s6, 128
        LOOP s2, 2
        SADDI s11, s11, 1
        SSHLI s12, s11, 3
        VBCS v1, s11
        VBCS v2, s12
        VST v1, s5, s6, 128
        VST v2, s5, s6, 128
        SLI s13, 0
        LOOP s13, 1
        SADDI s14, s14, 1
        VBCS v3, s14
        VST v3, s5, s6, 128
        SSHRI s15, s12, 2
        VBCS v4, s15
        VST v4, s5, s6, 128
        SSUB s15, s8, s9
        VBCS v5, s15
        VST v5, s5, s6, 128
        END
    """
    case.load_program(program)
    case.run(0, [3, 2, 4, 0, 0, DATA_OUT])
    # a zero-trip inner loop that ends where the outer one does
    program2 = """
        SLI s6, 32
        LOOP s0, 3
        SADDI s8, s8, 1
        LOOP s1, 1
        SADDI s9, s9, 1
        VBCS v0, s8
        VBCS v1, s9
        VST v0, s5, s6, 128
        VST v1, s5, s6, 128
        END
    """
    case.load_program(program2, pm_addr=128, ucode_addr=PROGRAM_BASE + 0x1000)
    case.run(128, [5, 0, 0, 0, 0, DATA_OUT + 0x1000])
    # both loops end at the same instruction, and the inner one runs
    program3 = """
        SLI s6, 32
        LOOP s0, 4
        SADDI s8, s8, 1
        VBCS v0, s8
        LOOP s1, 1
        SADDI s9, s9, 1
        VBCS v1, s9
        VST v0, s5, s6, 128
        VST v1, s5, s6, 128
        END
    """
    case.load_program(program3, pm_addr=256, ucode_addr=PROGRAM_BASE + 0x2000)
    case.run(256, [3, 4, 0, 0, 0, DATA_OUT + 0x2000])
    return case


def loop_entry_case():
    """LOOPs entered in each way the fetch stage has: a body that begins with another LOOP, one
    that begins with END, and a LOOP read behind functions that hold issue, so that fetch has
    no room for the body's first instruction when the LOOP arrives."""
    case = Case("loop_entries")
    program = """
        SLI s6, 32
        LOOP s0, 6
        LOOP s1, 2
        SADDI s8, s8, 1
        SADDI s9, s9, 2
        VBCS v0, s8
        VBCS v1, s9
        VST v0, s5, s6, 128
        VST v1, s5, s6, 128
        VBCI v3, 0x3F000000
        VEXP2 v4, v3
        VEXP2 v5, v3
        VEXP2 v6, v3
        VEXP2 v7, v3
        LOOP s2, 2
        VADD v8, v4, v5
        VST v8, s5, s6, 128
        VST v6, s5, s6, 128
        VST v7, s5, s6, 128
        LOOP s3, 2
        END
        NOP
    """
    case.load_program(program)
    assert case.run(0, [3, 2, 2, 1, 0, DATA_OUT]) == vpu.STATUS_OK
    return case


def loop_at_body_end_case():
    """A LOOP as the last instruction of an enclosing body breaks the loop rules even in the
    enclosing loop's last trip, when fetch has already closed that loop behind the LOOP."""
    case = Case("loop_at_body_end")
    # the outer body ends with a LOOP whose own body reaches past it
    program = """
        SLI s6, 32
        LOOP s0, 3
        SADDI s8, s8, 1
        VBCS v0, s8
        LOOP s1, 2
        VST v0, s5, s6, 128
        VST v0, s5, s6, 128
        END
    """
    case.load_program(program)
    assert case.run(0, [1, 2, 0, 0, 0, DATA_OUT]) == vpu.STATUS_VPU_FAULT
    # a third LOOP at the end of the inner body, with both loops on their last trip
    program2 = """
        SLI s6, 32
        LOOP s0, 5
        SADDI s8, s8, 1
        LOOP s1, 2
        VBCS v0, s8
        LOOP s2, 1
        VST v0, s5, s6, 128
        VST v0, s5, s6, 128
        END
    """
    case.load_program(program2, pm_addr=64, ucode_addr=PROGRAM_BASE + 0x1000)
    assert case.run(64, [1, 1, 2, 0, 0, DATA_OUT + 0x1000]) == vpu.STATUS_VPU_FAULT
    # the same programs with the enclosing loops on a trip that turns round fault as well
    case.run(0, [2, 2, 0, 0, 0, DATA_OUT + 0x2000])
    case.run(64, [1, 2, 2, 0, 0, DATA_OUT + 0x3000])
    return case


def random_loop_program(rng):
    """A short program of loops nested up to two deep with counts of 0 to 3, bodies of one to
    three items, any of which may be a nested loop, counts often written just before their LOOP,
    and functions and stores that hold issue, so that LOOPs arrive at every queue level."""
    plain = [
        ["SADDI s8, s8, 1"],
        ["SADDI s8, s8, 3", "VBCS v0, s8", "VST v0, s5, s6, 128"],
        ["VBCS v1, s9", "VST v1, s5, s6, 128"],
        ["VEXP2 v4, v3"],
        ["VEXP2 v5, v3", "VEXP2 v6, v3"],
        ["SADDI s9, s9, 1"],
        ["NOP"],
    ]

    def block(depth, items):
        lines = []
        for _ in range(items):
            if depth < 2 and rng.random() < 0.45:
                count_reg = rng.randrange(4)
                if rng.random() < 0.5:
                    lines.append("SLI s%d, %d" % (count_reg, rng.choice([0, 1, 1, 2, 3])))
                body = block(depth + 1, rng.randint(1, 3))
                lines.append("LOOP s%d, %d" % (count_reg, len(body)))
                lines += body
            else:
                lines += rng.choice(plain)
        return lines

    lines = ["SLI s6, 32", "VBCI v3, 0x3F000000"] + block(0, rng.randint(2, 5)) + ["END"]
    return "\n".join(lines)


def random_loop_case(rng, programs=24):
    """Random loop programs, each checked by the model, run one after another with program loads
    over the same program memory entries."""
    case = Case("loops_random", 60, 35)
    done = 0
    while done < programs:
        text = random_loop_program(rng)
        if text.count("\n") >= 120:
            continue
        pm_addr = 128 * (done % 3)
        ucode = PROGRAM_BASE + 0x400 * done
        out = DATA_OUT + 0x800 * done
        params = [rng.choice([0, 1, 2, 3]) for _ in range(4)] + [0, out]
        trial = Case("trial")
        trial.load_program(text, pm_addr=pm_addr, ucode_addr=ucode)
        trial.run(pm_addr, params)
        if any(w >= (out + 0x800) // WORD_BYTES for w in trial.written):
            continue
        case.load_program(text, pm_addr=pm_addr, ucode_addr=ucode)
        case.run(pm_addr, params)
        done += 1
    return case


def unaligned_case(rng):
    case = Case("unaligned_tails", 60, 60)
    for v in range(6):
        case.put_vector(DATA_A + 128 * v, [random_fp32(rng) for _ in range(32)])
    for v in range(6):
        case.put_vector(DATA_OUT + 128 * v, [0xDEADBEEF] * 32)
    # 32-byte steps through memory with assorted tail counts, FP32 and BF16 lanes
    program = """
        SLI s6, 32
        LOOP s3, 8
        VLD v0, s0, s7, 32
        VLD.BF16 v1, s1, s7, 96
        VADD v2, v0, v0
        VST v2, s5, s6, 160
        VST.BF16 v1, s4, s7, 64
        SADDI s7, s7, 7
        NOP
        NOP
        END
    """
    case.load_program(program)
    case.run(0, [DATA_A + 32, DATA_A + 64, 0, 9, DATA_OUT + 0x800 + 96, DATA_OUT + 32, 0, 3])
    return case


def r8_case(rng):
    # the write port is granted rarely, so a load that did not wait for the earlier store of
    # the same words would read the old data
    case = Case("store_then_load", 100, 8)
    for v in range(4):
        case.put_vector(DATA_A + 128 * v, [random_fp32(rng) for _ in range(32)])
        case.put_vector(DATA_OUT + 128 * v, [0x11111111 * (v + 1)] * 32)
    program = """
        SLI s6, 32
        LOOP s3, 8
        VLD v0, s0, s6, 128
        VMUL v1, v0, v0
        VST v1, s5, s6, 0
        VLD v2, s5, s6, 32
        VADD v3, v2, v2
        VST v3, s5, s6, 0
        VLD v4, s5, s6, 96
        VST v4, s1, s6, 128
        END
    """
    case.load_program(program)
    case.run(0, [DATA_A, DATA_B, 0, 4, 0, DATA_OUT])
    return case


def war_case(rng):
    # the read port is granted rarely, so a store that did not wait for the earlier load of
    # the same words would change what the load returns
    case = Case("load_then_store", 8, 100)
    for v in range(4):
        case.put_vector(DATA_A + 128 * v, [random_fp32(rng) for _ in range(32)])
    program = """
        SLI s6, 32
        VBCI v1, 0x5555AAAA
        LOOP s3, 4
        VLD v0, s0, s6, 0
        VST v1, s0, s6, 128
        VADD v2, v0, v0
        VST v2, s5, s6, 128
        END
    """
    case.load_program(program)
    case.run(0, [DATA_A, 0, 0, 4, 0, DATA_OUT])
    return case


HELD_BASE = 0x4000
HOLD_CYCLES = 30


def store_then_load_held_case(rng):
    # every write waits HOLD_CYCLES at the head of its queue, as behind a DMA turn, while reads
    # are granted at once, so a strided load of the words just stored, with no register in
    # common, would return the old data if it did not wait for the store's grant
    case = Case("store_then_load_write_held", 100, 100, write_hold=HOLD_CYCLES)
    for v in range(4):
        case.put_vector(DATA_A + 128 * v, [random_fp32(rng) for _ in range(32)])
    for v in range(6):
        case.put_vector(HELD_BASE + 128 * v, [0x22222222 * (v + 1)] * 32)
    program = """
        SLI s6, 32
        LOOP s3, 4
        VLD v0, s0, s6, 128
        VST v0, s5, s6, 0
        VLD v2, s5, s6, 128
        VST v2, s1, s6, 128
        END
    """
    case.load_program(program)
    assert case.run(0, [DATA_A, DATA_OUT, 0, 2, 0, HELD_BASE]) == vpu.STATUS_OK
    # the second job's vectors are not aligned to 128 bytes, so each access takes two requests
    assert case.run(0, [DATA_A + 256, DATA_OUT + 0x400, 0, 2, 0, HELD_BASE + 0x160]) == \
        vpu.STATUS_OK
    return case


def load_then_store_held_case(rng):
    # every read waits HOLD_CYCLES at the head of its queue while writes are granted at once,
    # so a store over the words of an earlier load, with no register in common, would change
    # what the load returns if it did not wait for the load's grant
    case = Case("load_then_store_read_held", 100, 100, read_hold=HOLD_CYCLES)
    for v in range(6):
        case.put_vector(HELD_BASE + 128 * v, [random_fp32(rng) for _ in range(32)])
    program = """
        SLI s6, 32
        VBCI v1, 0x5555AAAA
        LOOP s3, 3
        VLD v2, s0, s6, 0
        VST v1, s0, s6, 128
        VST v2, s5, s6, 128
        END
    """
    case.load_program(program)
    assert case.run(0, [HELD_BASE, 0, 0, 2, 0, DATA_OUT]) == vpu.STATUS_OK
    assert case.run(0, [HELD_BASE + 0x120, 0, 0, 2, 0, DATA_OUT + 0x400]) == vpu.STATUS_OK
    return case


def fault_cases():
    cases = []
    illegal = Case("fault_illegal")
    illegal.put_vector(DATA_A, [0x3F800000 + i for i in range(32)])
    program = """
        SLI s6, 32
        VLD v0, s0, s6, 0
        VADD v1, v0, v0
        VST v1, s5, s6, 128
        .word 0x00000000000000FF
        VST v0, s5, s6, 128
        END
    """
    illegal.load_program(program)
    assert illegal.run(0, [DATA_A, 0, 0, 0, 0, DATA_OUT]) == vpu.STATUS_VPU_FAULT
    # the unit keeps working after a fault
    illegal.load_program("SLI s6, 32\nVBCI v2, 0x40490FDB\nVST v2, s5, s6, 0\nEND",
                         pm_addr=16, ucode_addr=PROGRAM_BASE + 0x400)
    assert illegal.run(16, [0, 0, 0, 0, 0, DATA_OUT + 0x400]) == vpu.STATUS_OK
    cases.append(illegal)

    faults = Case("fault_address")
    faults.put_vector(DATA_A, [0x40000000] * 32)
    programs = [
        ("out_of_range", "SLI s6, 32\nVLD v0, s0, s6, 0\nVST v0, s5, s6, 0\nSLI s1, 0x3FFA0\n"
         "VLD v1, s1, s6, 0\nVST v0, s5, s6, 0\nEND"),
        ("misaligned", "SLI s6, 32\nVBCI v0, 1\nVST v0, s5, s6, 0x20\nSADDI s5, s5, 16\n"
         "VST v0, s5, s6, 0\nEND"),
        ("bf16_exp2", "VBCI v0, 1\n.word 0x%016x\nEND" % vpu.encode(vpu.OP_VEXP2, rd=1, bf16=True)),
        ("bf16_rsum", "VBCI v0, 1\n.word 0x%016x\nEND" % vpu.encode(vpu.OP_VRSUM, rd=1, bf16=True)),
        ("loop_depth", "SLI s1, 2\nLOOP s1, 3\nLOOP s1, 2\nLOOP s1, 1\nNOP\nEND"),
        ("loop_past_outer", "SLI s1, 2\nLOOP s1, 2\nNOP\nLOOP s1, 2\nNOP\nNOP\nEND"),
        ("loop_zero_length", "SLI s1, 2\nLOOP s1, 0\nEND"),
        ("high_address", "SLI s6, 32\nSLI s1, 0x100000\nVLD v1, s1, s6, 0\nEND"),
    ]
    pm = 0
    for index, (label, text) in enumerate(programs):
        ucode = PROGRAM_BASE + 0x400 * index
        faults.load_program(text, pm_addr=pm, ucode_addr=ucode)
        status = faults.run(pm, [DATA_A, 0, 0, 0, 0, DATA_OUT + 0x200 * index])
        assert status == vpu.STATUS_VPU_FAULT, label
        pm += 16
    # running off the end of the program memory
    faults.load_program("\n".join(["NOP"] * 8), pm_addr=1016, ucode_addr=PROGRAM_BASE + 0x3000)
    assert faults.run(1016) == vpu.STATUS_VPU_FAULT
    cases.append(faults)

    invalid = Case("program_load_invalid")
    text = "END"
    for pm_addr, count, ucode in ((2, 1, PROGRAM_BASE), (0, 0, PROGRAM_BASE),
                                  (1020, 8, PROGRAM_BASE), (0, 1, PROGRAM_BASE + 16),
                                  (0, 8, 0x3FFF0 - 0x10), (0, 4, 0x100000)):
        status = invalid.load_program(text, pm_addr=pm_addr, ucode_addr=ucode, count=count)
        assert status == vpu.STATUS_INVALID, (pm_addr, count, ucode)
    # a partial last word fills the rest of the program memory word from the scratchpad
    invalid.load_program("SLI s6, 32\nVBCI v0, 7\nVST v0, s5, s6, 0\nEND\n"
                         "VBCI v0, 9\nVST v0, s5, s6, 0\nEND", pm_addr=32, count=3,
                         ucode_addr=PROGRAM_BASE + 0x400)
    assert invalid.run(32, [0, 0, 0, 0, 0, DATA_OUT]) == vpu.STATUS_OK
    cases.append(invalid)
    return cases


def reset_case(rng):
    # a reset in the middle of a run, then a program load in the first cycle after it; the
    # program memory and registers are not kept across the reset, so everything is reloaded
    case = Case("reset_mid_run", 60, 60)
    for v in range(4):
        case.put_vector(DATA_A + 128 * v, [random_fp32(rng) for _ in range(32)])
    busy = """
        SLI s6, 32
        LOOP s3, 4
        VLD v0, s0, s6, 0
        VEXP2 v1, v0
        VRCP v2, v1
        VST v2, s5, s6, 128
        END
    """
    case.load_program(busy)
    for cycles in (3, 40, 150):
        case.run_reset(0, [DATA_A, 0, 0, 64, 0, DATA_C], cycles, DATA_C, 64 * 128)
        case.load_program(busy, ucode_addr=PROGRAM_BASE)
        assert case.run(0, [DATA_A, 0, 0, 4, 0, DATA_OUT]) == vpu.STATUS_OK
    return case


def softmax_case(rng, rows):
    case = Case("softmax", 60, 60)
    program = """
        SLI s6, 32
        VBCI v15, 0x3FB8AA3B
        LOOP s3, 9
        VLD v0, s0, s2, 128
        VRMAX v1, v0, s2
        VSUB v2, v0, v1
        VMUL v2, v2, v15
        VEXP2 v3, v2
        VRSUM v4, v3, s2
        VRCP v5, v4
        VMUL v6, v3, v5
        VST v6, s1, s2, 128
        END
    """
    lengths = (32, 20)
    for run, length in enumerate(lengths):
        for r in range(rows):
            base = 0x1000 * run + 128 * r
            case.put_vector(DATA_A + base, [f32_bits(rng.gauss(0, 3)) for _ in range(32)])
            case.put_vector(DATA_OUT + base, [0xDEADBEEF] * 32)
    case.load_program(program)
    for run, length in enumerate(lengths):
        status = case.run(0, [DATA_A + 0x1000 * run, DATA_OUT + 0x1000 * run, length, rows])
        assert status == vpu.STATUS_OK
        # the model's softmax stays close to NumPy's
        for r in range(rows):
            base = 0x1000 * run + 128 * r
            x = np.array([f32_value(v) for v in case.read_lanes(DATA_A + base)[:length]], dtype=np.float64)
            got = np.array([f32_value(v) for v in case.read_lanes(DATA_OUT + base)[:length]])
            expect = np.exp(x - x.max()) / np.exp(x - x.max()).sum()
            assert np.max(np.abs(got - expect) / expect) < 1e-5
    return case


# Overlapped functions and reductions

FUNCTION_RATE = 8.0
REDUCTION_RATE = 1.0 / 8


def rate_case(op, count_lengths=(64, 128)):
    """Streams of 64 and 128 independent instructions of one kind, timed by the bench. The stores
    start with the register of the last instruction, so the first write request follows the last
    result. The 64-instruction job is held to the rate from the cycle it is taken, latency
    included, and the difference of the two jobs to the sustained rate."""
    reduction = op in ("VRSUM", "VRMAX")
    name = "reductions" if reduction else op.lower()[1:]
    case = Case("rate_" + name, 100, 100)
    inputs = [f32_bits(v) for v in np.linspace(-3.0, 3.0, 32)] if op != "VRSQRT" else \
        [f32_bits(v) for v in np.linspace(0.25, 40.0, 32)]
    case.put_vector(DATA_A, inputs)
    case.load_program("SLI s6, 32\nVLD v0, s0, s6, 0\nEND")
    assert case.run(0, [DATA_A]) == vpu.STATUS_OK
    for index, count in enumerate(count_lengths):
        if reduction:
            stream = ["%s v%d, v0, s6" % (("VRSUM", "VRMAX")[i % 2], 1 + i % 15) for i in range(count)]
        else:
            stream = ["%s v%d, v0" % (op, 1 + i % 15) for i in range(count)]
        last = 1 + (count - 1) % 15
        order = [last] + [r for r in range(1, 16) if r != last]
        stores = ["VST v%d, s5, s6, 128" % r for r in order]
        pm_addr = 64 + 256 * index
        case.load_program("\n".join(stream + stores + ["END"]), pm_addr=pm_addr,
                          ucode_addr=PROGRAM_BASE + 0x1000 * (index + 1))
        results = count if reduction else 32 * count
        target = REDUCTION_RATE if reduction else FUNCTION_RATE
        label = "%s_%d" % (name, count)
        case.measure(label, results, target if index == 0 else None)
        out = DATA_OUT + 0x1000 * index
        assert case.run(pm_addr, [0, 0, 0, 0, 0, out, 32]) == vpu.STATUS_OK
    first, second = ("%s_%d" % (name, count) for count in count_lengths)
    extra = count_lengths[1] - count_lengths[0]
    case.steady_rate("%s_sustained" % name, extra if reduction else 32 * extra, target, first, second)
    return case


def overlap_case(rng):
    """Instructions that meet a function or reduction still in flight: an independent add beside
    it, a dependent one right behind it, a store of the register it is writing, and a write of
    its source register in the next cycle."""
    case = Case("overlap_hazards", 80, 80)
    for v in range(3):
        case.put_vector(DATA_A + 128 * v, [f32_bits(rng.uniform(-4.0, 4.0)) for _ in range(32)])
    program = """
        SLI s6, 32
        VLD v0, s0, s6, 128
        VLD v1, s0, s6, 128
        VLD v2, s0, s6, 128
        VEXP2 v3, v2
        VADD v4, v0, v1
        VMUL v5, v3, v4
        VEXP2 v6, v4
        VST v3, s5, s6, 128
        VRSUM v7, v5, s6
        VBCI v5, 2.0
        VRCP v8, v7
        VST v7, s5, s6, 128
        VRSQRT v9, v2
        VMAX v2, v0, v1
        VST v8, s5, s6, 128
        VST v9, s5, s6, 128
        VST v2, s5, s6, 128
        VRMAX v10, v6, s6
        VSUB v11, v10, v6
        VEXP2 v12, v11
        VST v12, s5, s6, 128
        VST v5, s5, s6, 128
        VST v6, s5, s6, 128
        VST v4, s5, s6, 128
        VEXP2 v13, v0
        VST v13, s5, s6, 128
        END
    """
    case.load_program(program)
    assert case.run(0, [DATA_A, 0, 0, 0, 0, DATA_OUT]) == vpu.STATUS_OK
    return case


def fault_in_flight_case(rng):
    """Faults behind functions and reductions in flight. Every instruction before the fault
    writes its result, which a second job stores from the registers the first one left."""
    case = Case("fault_in_flight", 70, 70)
    for v in range(2):
        case.put_vector(DATA_A + 128 * v, [f32_bits(rng.uniform(0.5, 8.0)) for _ in range(32)])
    case.put_vector(DATA_OUT, [0x5A5A5A5A] * 32)
    case.put_vector(DATA_OUT + 0x200, [0x5A5A5A5A] * 32)
    illegal = """
        SLI s6, 32
        VLD v0, s0, s6, 128
        VLD v1, s0, s6, 128
        VEXP2 v3, v0
        VRSUM v4, v1, s6
        VRCP v5, v1
        VRSQRT v6, v0
        VRMAX v7, v0, s6
        .word 0x%016x
        VST v3, s5, s6, 128
        END
    """ % vpu.encode(vpu.OP_VRSQRT, rd=1, ra=0, bf16=True)
    address = """
        SLI s6, 32
        VLD v0, s0, s6, 0
        VEXP2 v8, v0
        VRSUM v9, v0, s6
        SLI s7, 0x3FFE0
        VLD v10, s7, s6, 0
        VST v8, s5, s6, 128
        END
    """
    dump = "\n".join(["SLI s6, 32"] + ["VST v%d, s5, s6, 128" % r for r in (3, 4, 5, 6, 7, 8, 9)] + ["END"])
    case.load_program(illegal)
    case.load_program(address, pm_addr=32, ucode_addr=PROGRAM_BASE + 0x400)
    case.load_program(dump, pm_addr=64, ucode_addr=PROGRAM_BASE + 0x800)
    assert case.run(0, [DATA_A, 0, 0, 0, 0, DATA_OUT]) == vpu.STATUS_VPU_FAULT
    assert case.run(32, [DATA_A, 0, 0, 0, 0, DATA_OUT + 0x200]) == vpu.STATUS_VPU_FAULT
    assert case.run(64, [0, 0, 0, 0, 0, DATA_OUT + 0x400]) == vpu.STATUS_OK
    return case


def reset_in_flight_case(rng):
    """Resets while functions and reductions are in flight, each followed by a program load in
    the first cycle after it and a full run."""
    case = Case("reset_in_flight", 90, 90)
    for v in range(4):
        case.put_vector(DATA_A + 128 * v, [f32_bits(rng.uniform(-6.0, 6.0)) for _ in range(32)])
    busy = """
        SLI s6, 32
        LOOP s3, 8
        VLD v0, s0, s6, 0
        VEXP2 v1, v0
        VRSUM v2, v0, s6
        VRCP v3, v0
        VRMAX v4, v0, s6
        VRSQRT v5, v1
        VST v1, s5, s6, 128
        VST v2, s5, s6, 128
        END
    """
    case.load_program(busy)
    for cycles in (4, 8, 12, 17, 25, 60):
        case.run_reset(0, [DATA_A, 0, 0, 64, 0, DATA_C], cycles, DATA_C, 128 * 128)
        case.load_program(busy)
        assert case.run(0, [DATA_A, 0, 0, 4, 0, DATA_OUT]) == vpu.STATUS_OK
    return case


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--seed", type=int, default=2026)
    parser.add_argument("--out", default=str(REPO / "dv" / "tests" / "cases" / "vpu" /
                                             "vpu_small.hex"))
    args = parser.parse_args()
    rng = random.Random(args.seed)

    cases = []
    cases += fp32_directed(rng)
    cases += fp32_random(rng, 160)
    cases += bf16_cases(rng, 40)
    cases.append(simple_ops_case(rng))
    cases.append(convert_case(rng))
    cases += transcendental_cases(rng, 40)
    cases.append(reduction_case(rng))
    cases.append(reduction_gap_case(random.Random(9)))
    cases.append(loop_case())
    cases.append(unaligned_case(rng))
    cases.append(r8_case(rng))
    cases.append(war_case(rng))
    cases.append(store_then_load_held_case(random.Random(8)))
    cases.append(load_then_store_held_case(random.Random(13)))
    cases += fault_cases()
    cases.append(reset_case(rng))
    cases.append(softmax_case(rng, 6))
    cases.append(bf16_forms_case(rng))
    cases += [rate_case(op) for op in ("VEXP2", "VRCP", "VRSQRT", "VRSUM")]
    cases.append(overlap_case(rng))
    cases.append(fault_in_flight_case(rng))
    cases.append(reset_in_flight_case(rng))
    cases.append(convert_classes_case())
    cases.append(loop_entry_case())
    cases.append(loop_at_body_end_case())
    cases.append(random_loop_case(random.Random(7)))

    lines = ["# generated by dv/vpu/gen_vectors.py",
             "# build small, seed %d, %d cases" % (args.seed, len(cases)),
             "# C name read_grant_percent write_grant_percent [read_hold write_hold] / M word data / "
             "J load pm_addr count ucode_addr param0..7 status / R cycles (reset the next job "
             "after that many cycles) / D word (not compared) / E word data / Z",
             "# T label results per_cycle (time the next job and check its rate) / P label (time "
             "the next job) / S label results per_cycle first second (rate over the difference)"]
    for case in cases:
        lines += case.lines()
    out = pathlib.Path(args.out)
    out.parent.mkdir(parents=True, exist_ok=True)
    out.write_text("\n".join(lines) + "\n")
    print("wrote %s: %d cases, %d lines" % (out, len(cases), len(lines)))


if __name__ == "__main__":
    main()
