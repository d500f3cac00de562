"""Top-level VECTOR cases: programs and data moved by DMA, results checked in DRAM."""

import math
import struct

import numpy as np
import softfloatpy as sf

from . import desc, vpu, vpu_asm
from .case import Case
from .jobs import (
    CQ_BASE_HI,
    CQ_BASE_LO,
    CQ_TAIL,
    REG_IRQ_ENABLE,
    REG_IRQ_STATUS,
    REG_STATUS,
    RING_BASE_HI,
    RING_BASE_LO,
    RING_CTRL,
    RING_ERROR,
    RING_HEAD,
    RING_SIZE,
    RING_STATUS,
    RING_TAIL,
    ring_reg,
    sem_reg,
)

RING_AREA = 0x10000
RING_STEP = 0x1000
CQ_AREA = 0x20000
CQ_STEP = 0x400
DRAM_PROGRAM = 0x40000
DRAM_IN = 0x100000
DRAM_OUT = 0x200000

SPM_IN = 0x00000
SPM_OUT = 0x10000
SPM_PROGRAM = 0x3C000
VECTOR_BYTES = 128
MAX_ULP = 2.0
STATUS_VECTOR_BUSY = 1 << 12

FP32_CORNERS = [
    0x00000000, 0x80000000, 0x3F800000, 0xBF800000, 0x00000001, 0x80000001, 0x007FFFFF,
    0x807FFFFF, 0x00800000, 0x80800000, 0x7F7FFFFF, 0xFF7FFFFF, 0x7F800000, 0xFF800000,
    0x7FC00000, 0x7F800001, 0xFFC00001, 0x3FC00000, 0x3F800001, 0x33800000, 0x33800001,
    0x4B800000, 0x3EFFFFFF, 0x00400000, 0x3F000000, 0x7F000000, 0x0C000000, 0x73000000,
]
BF16_CORNERS = [0x0000, 0x8000, 0x0001, 0x8001, 0x007F, 0x0080, 0x8080, 0x3F80, 0xBF80, 0x3F81,
                0x3B80, 0x7F7F, 0xFF7F, 0x7F80, 0xFF80, 0x7FC0, 0x7F81, 0xFFC1]


# Values

def f32_value(bits):
    return struct.unpack("<f", struct.pack("<I", bits))[0]


def f32_bits(value):
    return struct.unpack("<I", struct.pack("<f", value))[0]


def random_fp32(rng):
    """Every class, with most values near one and some at the ends of the range."""
    sign = rng.getrandbits(1) << 31
    choice = rng.random()
    if choice < 0.1:
        return rng.choice(FP32_CORNERS)
    if choice < 0.2:
        return sign | rng.getrandbits(23)
    if choice < 0.3:
        biased = rng.choice([1, 2, 3, 126, 127, 128, 252, 253, 254])
    elif choice < 0.75:
        biased = rng.randrange(112, 143)
    else:
        biased = rng.randrange(1, 255)
    return sign | (biased << 23) | rng.getrandbits(23)


def random_bf16(rng):
    return random_fp32(rng) >> 16


def lane_bytes(lanes, width=4):
    return b"".join(lane.to_bytes(width, "little") for lane in lanes)


def ulp_error(result, exact):
    """Distance of an FP32 result from a float64 value, in FP32 ulps at that value."""
    limit = 2.0 ** 128
    value = f32_value(result)
    if math.isinf(value):
        if abs(exact) >= limit * (1 - 2.0 ** -25) and math.copysign(1, exact) == math.copysign(1, value):
            return 0.0
        value = math.copysign(limit, value)
    magnitude = abs(exact)
    exponent = -126 if magnitude == 0 else min(max(math.frexp(magnitude)[1] - 1, -126), 127)
    return abs(value - exact) / 2.0 ** (exponent - 23)


# SoftFloat, the reference of the FP32 lane operations

def _sf32(bits):
    return sf.Float32.from_bytes(bits.to_bytes(4, "big"))


def _sf_bits(value):
    bits = int.from_bytes(value.to_bytes(), "big")
    return vpu.FP32_QNAN if vpu.is_nan(bits) else bits


SOFTFLOAT = {
    "add": lambda a, b: _sf_bits(sf.f32_add(_sf32(a), _sf32(b))),
    "sub": lambda a, b: _sf_bits(sf.f32_sub(_sf32(a), _sf32(b))),
    "mul": lambda a, b: _sf_bits(sf.f32_mul(_sf32(a), _sf32(b))),
    "fma": lambda a, b, c: _sf_bits(sf.f32_mul_add(_sf32(a), _sf32(b), _sf32(c))),
}

FUNCTIONS = {
    "VEXP2": (vpu.exp2, np.exp2),
    "VRCP": (vpu.rcp, lambda x: 1.0 / x),
    "VRSQRT": (vpu.rsqrt, lambda x: 1.0 / np.sqrt(x)),
}


def check_function(name, inputs):
    """Worst ulp of the model's function over the inputs; fails past 2 ulp of NumPy float64."""
    function, reference = FUNCTIONS[name]
    worst = 0.0
    for bits in inputs:
        result = function(bits)
        with np.errstate(all="ignore"):
            exact = float(reference(np.float64(f32_value(bits))))
        if math.isnan(exact):
            assert result == vpu.FP32_QNAN, (name, hex(bits), hex(result))
            continue
        error = ulp_error(result, exact)
        assert error <= MAX_ULP, f"{name}({bits:#010x}) = {result:#010x} is {error:.2f} ulp from float64"
        worst = max(worst, error)
    return worst


# Rings and host

class Rings:
    """Descriptors of the rings in use, placed in DRAM and started by the host."""

    def __init__(self):
        self.queues = [[] for _ in range(4)]

    def add(self, ring, opcode, body=None, irq=False, waits=(), signals=()):
        self.queues[ring].append(desc.encode(opcode, body, irq=irq, waits=list(waits), signals=list(signals)))
        return len(self.queues[ring]) - 1

    def used(self):
        return [ring for ring, queue in enumerate(self.queues) if queue]

    def size_log2(self, ring):
        return max(1, (len(self.queues[ring]) - 1).bit_length())

    def start(self, case, order=None):
        for ring in self.used():
            base = RING_AREA + RING_STEP * ring
            for index, data in enumerate(self.queues[ring]):
                case.load(base + 64 * index, data)
        case.write(REG_IRQ_ENABLE, 0xFF)
        for ring in self.used():
            base, cq_base = RING_AREA + RING_STEP * ring, CQ_AREA + CQ_STEP * ring
            case.write(ring_reg(ring, RING_BASE_LO), base)
            case.write(ring_reg(ring, RING_BASE_HI), 0)
            case.write(ring_reg(ring, RING_SIZE), self.size_log2(ring))
            case.write(ring_reg(ring, CQ_BASE_LO), cq_base)
            case.write(ring_reg(ring, CQ_BASE_HI), 0)
        for ring in order or self.used():
            case.write(ring_reg(ring, RING_TAIL), len(self.queues[ring]))


def check_out(case, rings, sems=()):
    case.wait_idle()
    for ring in rings.used():
        case.read(ring_reg(ring, RING_HEAD))
        case.read(ring_reg(ring, CQ_TAIL))
        case.read(ring_reg(ring, RING_STATUS))
    case.read(REG_STATUS)
    for sem in sems:
        case.read(sem_reg(sem))
    case.read(REG_IRQ_STATUS)
    case.write(REG_IRQ_STATUS, 0xFF)
    case.read(REG_IRQ_STATUS)


def move(dram_addr, spm_addr, length):
    return {"dram_addr": dram_addr, "spm_addr": spm_addr, "row_len": length, "count1": 1, "count2": 1, "count3": 1}


def load_program(case, rings, ring, source, signal, dram_addr=DRAM_PROGRAM, spm_addr=SPM_PROGRAM, pm_addr=0):
    """DMA the program in, then a VECTOR program load that waits for it."""
    words = vpu_asm.assemble(source)
    image = vpu_asm.to_bytes(words + [0] * (-len(words) % 4))
    case.load(dram_addr, image)
    rings.add(ring, desc.OP_LOAD, move(dram_addr, spm_addr, len(image)), signals=[(signal, 1)])
    rings.add(ring, desc.OP_VECTOR, {"load": 1, "pm_addr": pm_addr, "count": len(words), "ucode_addr": spm_addr},
              waits=[(signal, 1)])
    return len(words)


def run(rings, ring, params, pm_addr=0, waits=(), signals=(), irq=False):
    body = {"load": 0, "pm_addr": pm_addr}
    body.update({f"param{i}": p for i, p in enumerate(params)})
    return rings.add(ring, desc.OP_VECTOR, body, irq=irq, waits=waits, signals=signals)


def words_at(base, lanes, width=4):
    """Checks of the generator: DRAM address to the bytes of each lane."""
    return {base + width * i: lane.to_bytes(width, "little") for i, lane in enumerate(lanes)}


# Cases

STREAM_FP32 = """
    LOOP s3, 11
    VLD v0, s0, s4, 128
    VLD v1, s1, s4, 128
    VLD v2, s2, s4, 128
    VADD v3, v0, v1
    VSUB v4, v0, v1
    VMUL v5, v0, v1
    VFMA v6, v0, v1, v2
    VST v3, s5, s4, 128
    VST v4, s5, s4, 128
    VST v5, s5, s4, 128
    VST v6, s5, s4, 128
    END
"""


def fp32_operands(rng, vectors):
    """Corner pairs first, then products cancelled by their rounded value, then random sets."""
    a, b, c = [], [], []
    for x in FP32_CORNERS:
        for y in FP32_CORNERS:
            a.append(x)
            b.append(y)
            c.append(rng.choice(FP32_CORNERS))
    while len(a) < 32 * vectors:
        x, y = random_fp32(rng), random_fp32(rng)
        product = vpu.mul(x, y)
        a.append(x)
        b.append(y)
        if rng.random() < 0.3 and vpu.unpack(product)[0] == vpu.FINITE:
            c.append(product ^ 0x80000000 ^ rng.choice([0, 0, 1, 0x400000]))
        else:
            c.append(random_fp32(rng))
    return a[:32 * vectors], b[:32 * vectors], c[:32 * vectors]


def vector_fp32(rng):
    """A program load, then two runs with their own parameters, of FP32 add, subtract, multiply
    and fused multiply-add over corner and random operands."""
    case = Case("vector_fp32", latency=30, backpressure=20)
    vectors = 40
    a, b, c = fp32_operands(rng, vectors)
    size = VECTOR_BYTES * vectors
    sources = [DRAM_IN, DRAM_IN + size, DRAM_IN + 2 * size]
    for base, lanes in zip(sources, (a, b, c)):
        case.load(base, lane_bytes(lanes))

    rings = Rings()
    load_program(case, rings, 0, STREAM_FP32, signal=0)
    rings.add(1, desc.OP_LOAD, move(DRAM_IN, SPM_IN, 3 * size), signals=[(1, 1)])
    half = vectors // 2
    for part in range(2):
        offset = VECTOR_BYTES * half * part
        params = [SPM_IN + offset, SPM_IN + size + offset, SPM_IN + 2 * size + offset, half, 32,
                  SPM_OUT + 4 * offset]
        run(rings, 0, params, waits=[(1, 1)] if part == 0 else (), signals=[(2, 1)])
    rings.add(0, desc.OP_STORE, move(DRAM_OUT, SPM_OUT, 4 * size), irq=True, waits=[(2, 2)])
    rings.start(case, order=[1, 0])
    case.irq("done")
    check_out(case, rings, sems=range(3))

    # SoftFloat gives every lane independently of the model
    checks = {}
    ops = ("add", "sub", "mul", "fma")
    for v in range(vectors):
        for k, op in enumerate(ops):
            lanes = slice(32 * v, 32 * v + 32)
            operands = (a[lanes], b[lanes], c[lanes]) if op == "fma" else (a[lanes], b[lanes])
            expected = [SOFTFLOAT[op](*lane) for lane in zip(*operands)]
            checks.update(words_at(DRAM_OUT + VECTOR_BYTES * (4 * v + k), expected))
    return case, checks


def function_inputs(name, rng, vectors):
    """Every input class of the function, then values spread over its whole domain."""
    values = [
        0x00000000, 0x80000000, 0x00000001, 0x80000001, 0x00000003, 0x007FFFFF, 0x807FFFFF, 0x00400000,
        0x00800000, 0x80800000, 0x00800001, 0x3F800000, 0xBF800000, 0x7F7FFFFF, 0xFF7FFFFF,
        0x7F000000, 0x7F800000, 0xFF800000, 0x7FC00000, 0xFFC00000, 0x7F800001, 0xFFBFFFFF,
        0x40400000, 0x3F7FFFFF, 0x3FFFFFFF, 0x40000000, 0x3E800000, 0x7E800000, 0x01000000,
    ]
    if name == "VEXP2":
        values += [f32_bits(v) for v in (
            127.0, 127.5, 127.99999, 128.0, 128.5, 1000.0, -126.0, -126.5, -127.0, -149.0, -149.5,
            -150.0, -150.5, -151.0, -151.00002, -152.0, -1000.0, 0.5, -0.5, 1.5, -0.25, 0.49999997,
            -0.49999997, 1e-8, -1e-8, 63.75, -63.75, 100.3, -100.7)]
    elif name == "VRCP":
        # Reciprocals of the top binades are subnormal, of the smallest subnormals infinite
        values += [(rng.getrandbits(1) << 31) | (rng.choice([252, 253, 254]) << 23) | rng.getrandbits(23)
                   for _ in range(24)]
        values += [0x7E800000, 0x7E7FFFFF, 0x00200000, 0x001FFFFF, 0x00100000]
    else:
        values += [0x00000002, 0x00000004, 0x00000008, 0x01800000, 0x3F000000, 0x40800000, 0x7F7FFFFE]
    while len(values) < 32 * vectors:
        if name == "VEXP2":
            values.append(f32_bits(rng.uniform(-155.0, 130.0)) if rng.random() < 0.6
                          else f32_bits(rng.uniform(-1.0, 1.0)))
        elif name == "VRSQRT":
            values.append(rng.getrandbits(31) % 0x7F800000 if rng.random() < 0.9 else rng.getrandbits(23))
        else:
            values.append((rng.getrandbits(1) << 31) | (rng.getrandbits(31) % 0x7F800000))
    return values[:32 * vectors]


STREAM_FUNCTIONS = """
    LOOP s3, 9
    VLD v0, s0, s4, 128
    VLD v1, s1, s4, 128
    VLD v2, s2, s4, 128
    VEXP2 v3, v0
    VRCP v4, v1
    VRSQRT v5, v2
    VST v3, s5, s4, 128
    VST v4, s6, s4, 128
    VST v5, s7, s4, 128
    END
"""


def vector_functions(rng, log=print):
    """exp2, reciprocal and reciprocal square root over every input class and their domains."""
    case = Case("vector_functions", latency=20)
    vectors = 24
    size = VECTOR_BYTES * vectors
    inputs = {name: function_inputs(name, rng, vectors) for name in FUNCTIONS}
    for name, values in inputs.items():
        log(f"vector_functions: {name} worst {check_function(name, values):.3f} ulp against NumPy float64")
    for k, name in enumerate(FUNCTIONS):
        case.load(DRAM_IN + k * size, lane_bytes(inputs[name]))

    rings = Rings()
    load_program(case, rings, 0, STREAM_FUNCTIONS, signal=0)
    rings.add(0, desc.OP_LOAD, move(DRAM_IN, SPM_IN, 3 * size), signals=[(1, 1)])
    params = [SPM_IN, SPM_IN + size, SPM_IN + 2 * size, vectors, 32, SPM_OUT, SPM_OUT + size, SPM_OUT + 2 * size]
    run(rings, 0, params, waits=[(1, 1)], signals=[(2, 1)])
    rings.add(0, desc.OP_STORE, move(DRAM_OUT, SPM_OUT, 3 * size), irq=True, waits=[(2, 1)])
    rings.start(case)
    case.irq("done")
    check_out(case, rings, sems=range(3))

    checks = {}
    for k, name in enumerate(FUNCTIONS):
        checks.update(words_at(DRAM_OUT + k * size, [FUNCTIONS[name][0](x) for x in inputs[name]]))
    return case, checks


BF16_PROGRAM = """
    SLI s8, 64
    VBCS.BF16 v13, s6
    VBCI.BF16 v14, 0x0000BF81
    VST.BF16 v13, s5, s8, 128
    VST.BF16 v14, s5, s8, 128
    LOOP s3, 23
    VLD.BF16 v0, s0, s8, 128
    VLD.BF16 v1, s1, s8, 128
    VLD.BF16 v2, s2, s8, 128
    VADD.BF16 v3, v0, v1
    VSUB.BF16 v4, v0, v1
    VMUL.BF16 v5, v0, v1
    VFMA.BF16 v6, v0, v1, v2
    VMIN.BF16 v7, v0, v1
    VMAX.BF16 v8, v0, v1
    VCMPLT.BF16 v9, v0, v1
    VCMPLE.BF16 v10, v0, v1
    VCMPEQ.BF16 v11, v0, v1
    VSEL.BF16 v12, v0, v1, v9
    VST.BF16 v3, s5, s8, 128
    VST.BF16 v4, s5, s8, 128
    VST.BF16 v5, s5, s8, 128
    VST.BF16 v6, s5, s8, 128
    VST.BF16 v7, s5, s8, 128
    VST.BF16 v8, s5, s8, 128
    VST.BF16 v9, s5, s8, 128
    VST.BF16 v10, s5, s8, 128
    VST.BF16 v11, s5, s8, 128
    VST.BF16 v12, s5, s8, 128
    LOOP s4, 4
    VLD v0, s7, s8, 128
    VLD v1, s7, s8, 128
    VCVTBF.BF16 v2, v0, v1
    VST.BF16 v2, s5, s8, 128
    END
"""


def vector_bf16(rng):
    """BF16 add, subtract, multiply, fused multiply-add, min, max, compares, select, broadcasts
    and the two-source conversion on 64 lanes."""
    case = Case("vector_bf16", latency=25, backpressure=10)
    vectors = 12
    size = VECTOR_BYTES * vectors
    a, b, c = [], [], []
    for _ in range(64 * vectors):
        x = rng.choice(BF16_CORNERS) if rng.random() < 0.3 else random_bf16(rng)
        choice = rng.random()
        y = x if choice < 0.1 else x ^ 0x8000 if choice < 0.2 else rng.choice(BF16_CORNERS) if choice < 0.4 \
            else random_bf16(rng)
        a.append(x)
        b.append(y)
        c.append(rng.choice(BF16_CORNERS) if rng.random() < 0.2 else random_bf16(rng))
    # Ties of the single rounding, among them the example of the specification
    a[:4], b[:4], c[:4] = [0x3F80, 0x3F8C, 0x3F8C, 0x3F80], [0x3B80, 0x3FB0, 0x3FB0, 0x3F80], [0, 0x2B80, 0, 0x3B80]
    wide = [random_fp32(rng) for _ in range(32 * 8)]
    wide[:6] = [0x3F808000, 0x3F818000, 0x3F808001, 0x7F7F8000, 0x00008000, 0x80018000]
    for k, lanes in enumerate((a, b, c)):
        case.load(DRAM_IN + k * size, lane_bytes(lanes, 2))
    case.load(DRAM_IN + 3 * size, lane_bytes(wide))

    rings = Rings()
    load_program(case, rings, 0, BF16_PROGRAM, signal=0)
    rings.add(0, desc.OP_LOAD, move(DRAM_IN, SPM_IN, 3 * size + 32 * 8 * 4), signals=[(1, 1)])
    params = [SPM_IN, SPM_IN + size, SPM_IN + 2 * size, vectors, 4, SPM_OUT, 0x00007F3C, SPM_IN + 3 * size]
    run(rings, 0, params, waits=[(1, 1)], signals=[(2, 1)])
    out_bytes = VECTOR_BYTES * (2 + 10 * vectors + 4)
    rings.add(0, desc.OP_STORE, move(DRAM_OUT, SPM_OUT, out_bytes), irq=True, waits=[(2, 1)])
    rings.start(case)
    case.irq("done")
    check_out(case, rings, sems=range(3))

    # Broadcasts, and the ties of lanes 0 to 3 of the first add and fused multiply-add
    checks = words_at(DRAM_OUT, [0x7F3C] * 64 + [0xBF81] * 64, 2)
    first = DRAM_OUT + 2 * VECTOR_BYTES
    checks.update(words_at(first, [0x3F80], 2))
    checks.update(words_at(first + 3 * VECTOR_BYTES + 2, [0x3FC1, 0x3FC0, 0x3F80], 2))
    return case, checks


REDUCTION_PROGRAM = """
    SLI s8, 32
    LOOP s3, 7
    VLD v0, s0, s8, 128
    VRSUM v1, v0, s7
    VRMAX v2, v0, s7
    VST v1, s5, s8, 128
    VST v2, s5, s8, 128
    SADD s7, s7, s6
    SSUB s6, s6, s4
    END
"""


def vector_reductions(rng):
    """Sums and maxima with lane counts from 0 to past 32, NaN, infinity and signed zeros."""
    case = Case("vector_reductions", latency=20)
    vectors = 16
    data = []
    for v in range(vectors):
        if v == 0:
            lanes = [f32_bits(float(i + 1)) for i in range(32)]
        elif v == 1:
            lanes = [0x80000000] * 32
        elif v == 2:
            lanes = [0x3F800000, 0x4B800000, 0xCB800000] + [0x33800000] * 29
        elif v == 3:
            lanes = [random_fp32(rng) for _ in range(32)]
            lanes[3] = 0x7FC00000
        elif v == 4:
            lanes = [0x7F7FFFFF] * 32
        elif v == 5:
            lanes = [0xFF800000] + [f32_bits(rng.uniform(-1, 1)) for _ in range(31)]
        elif v == 6:
            lanes = [0x7F800000, 0xFF800000] + [0] * 30
        else:
            lanes = [f32_bits(rng.gauss(0, 50)) for _ in range(32)]
        data += lanes
    case.load(DRAM_IN, lane_bytes(data))

    rings = Rings()
    load_program(case, rings, 0, REDUCTION_PROGRAM, signal=0)
    rings.add(0, desc.OP_LOAD, move(DRAM_IN, SPM_IN, VECTOR_BYTES * vectors), signals=[(1, 1)])
    # Counts 32, 37, 40, 41, 40, 37, 32, 25, 16, 5, then wrapping to huge values and back
    run(rings, 0, [SPM_IN, 0, 0, vectors, 2, SPM_OUT, 5, 32], waits=[(1, 1)], signals=[(2, 1)])
    run(rings, 0, [SPM_IN + VECTOR_BYTES * 3, 0, 0, 4, 0, SPM_OUT + 2 * VECTOR_BYTES * vectors, 0, 0],
        signals=[(2, 1)])
    run(rings, 0, [SPM_IN, 0, 0, 8, 0, SPM_OUT + 2 * VECTOR_BYTES * (vectors + 4), 0, 1], signals=[(2, 1)])
    rings.add(0, desc.OP_STORE, move(DRAM_OUT, SPM_OUT, 2 * VECTOR_BYTES * (vectors + 12)), irq=True,
              waits=[(2, 3)])
    rings.start(case)
    case.irq("done")
    check_out(case, rings, sems=range(3))
    return case, {}


FAULT_PROGRAMS = {
    # Stores before the illegal word land, the one after it does not
    "illegal": """
        SLI s8, 32
        VLD v0, s0, s8, 0
        VEXP2 v1, v0
        VRSUM v2, v0, s8
        VST v0, s5, s8, 128
        .word 0x00000000000000FF
        VST v1, s5, s8, 128
        END
    """,
    # A load whose 128 bytes leave the element store, behind a function and a reduction in flight
    "address": """
        SLI s8, 32
        VLD v0, s0, s8, 0
        VRCP v1, v0
        VRMAX v2, v0, s8
        SLI s9, 0x3FFA0
        VLD v3, s9, s8, 0
        VST v1, s5, s8, 128
        END
    """,
    "good": """
        SLI s8, 32
        VLD v0, s0, s8, 0
        VEXP2 v1, v0
        VRSUM v2, v0, s8
        VST v1, s5, s8, 128
        VST v2, s5, s8, 128
        END
    """,
}


def vector_faults(rng):
    """An illegal instruction and an out-of-range address each end their job with VPU_FAULT and
    halt ring 0, while ring 1 moves data on. The host resumes ring 0 after each."""
    case = Case("vector_faults", latency=30, backpressure=25)
    case.load(DRAM_IN, lane_bytes([f32_bits(rng.uniform(-4, 4)) for _ in range(32)]))
    # Sentinels where the stores behind each fault would go
    case.load(DRAM_IN + 0x1000, bytes([0xA5]) * 0x500)
    traffic = bytes(rng.getrandbits(8) for _ in range(4096))
    case.load(DRAM_IN + 0x10000, traffic)

    rings = Rings()
    pm = {}
    for index, (name, source) in enumerate(FAULT_PROGRAMS.items()):
        pm[name] = 64 * index
        load_program(case, rings, 0, source, signal=0, dram_addr=DRAM_PROGRAM + 0x1000 * index,
                     spm_addr=SPM_PROGRAM + 0x400 * index, pm_addr=pm[name])
    rings.add(0, desc.OP_LOAD, move(DRAM_IN, SPM_IN, VECTOR_BYTES), signals=[(1, 1)])
    rings.add(0, desc.OP_LOAD, move(DRAM_IN + 0x1000, SPM_OUT, 0x500), signals=[(2, 1)])

    # A fence behind each faulting run keeps the next run from being dispatched before the halt
    run(rings, 0, [SPM_IN, 0, 0, 0, 0, SPM_OUT], pm_addr=pm["illegal"], waits=[(1, 1), (2, 1)])
    rings.add(0, desc.OP_FENCE)
    run(rings, 0, [SPM_IN, 0, 0, 0, 0, SPM_OUT + 0x400], pm_addr=pm["address"])
    rings.add(0, desc.OP_FENCE)
    run(rings, 0, [SPM_IN, 0, 0, 0, 0, SPM_OUT + 0x800], pm_addr=pm["good"])
    rings.add(0, desc.OP_FENCE)
    rings.add(0, desc.OP_STORE, move(DRAM_OUT, SPM_OUT, 0x500))
    rings.add(0, desc.OP_STORE, move(DRAM_OUT + 0x800, SPM_OUT + 0x800, 0x100), irq=True)

    # Ring 1 copies blocks through the scratchpad, one after the other
    for step in range(4):
        spm = SPM_IN + 0x8000 + 0x400 * step
        rings.add(1, desc.OP_LOAD, move(DRAM_IN + 0x10000 + 0x400 * step, spm, 0x400), signals=[(3 + step, 1)])
        rings.add(1, desc.OP_STORE, move(DRAM_OUT + 0x10000 + 0x400 * step, spm, 0x400), waits=[(3 + step, 1)],
                  irq=step == 3)
    rings.start(case, order=[0, 1])

    # First fault
    case.irq("error")
    case.poll(ring_reg(0, RING_STATUS), 0xFF01, 0x0101)
    case.read(ring_reg(0, RING_ERROR))
    case.read(ring_reg(0, RING_HEAD))
    case.poll(ring_reg(1, CQ_TAIL), 0xFFFF, 8)
    case.read(ring_reg(0, RING_STATUS))
    case.read(REG_IRQ_STATUS, mask=0xF3)
    case.write(REG_IRQ_STATUS, 0xF0)
    case.write(ring_reg(0, RING_CTRL), 0x0102)

    # Second fault, then the good run and the store
    case.poll(ring_reg(0, RING_STATUS), 0xFF01, 0x0201)
    case.read(ring_reg(0, RING_ERROR))
    case.read(REG_IRQ_STATUS, mask=0xF0)
    case.write(REG_IRQ_STATUS, 0xF0)
    case.write(ring_reg(0, RING_CTRL), 0x0202)
    case.poll(ring_reg(0, CQ_TAIL), 0xFFFF, len(rings.queues[0]))
    check_out(case, rings, sems=range(7))
    return case, {}


RESET_PROGRAM = """
    SLI s8, 32
    LOOP s3, 9
    VLD v0, s0, s8, 128
    VEXP2 v1, v0
    VRSUM v2, v1, s8
    VRCP v3, v2
    VMUL v4, v1, v3
    VRSQRT v5, v2
    VRMAX v6, v4, s8
    VST v4, s5, s8, 128
    VST v5, s5, s8, 128
    END
"""


def vector_reset(rng):
    """A long program of functions and reductions on ring 0 while ring 1 loads and stores at full
    rate, so that a reset in mid-traffic lands in the middle of the program."""
    case = Case("vector_reset", latency=20)
    vectors = 48
    size = VECTOR_BYTES * vectors
    case.load(DRAM_IN, lane_bytes([f32_bits(rng.uniform(-10, 10)) for _ in range(32 * vectors)]))
    case.load(DRAM_IN + 0x20000, bytes(rng.getrandbits(8) for _ in range(0x4000)))
    case.load(DRAM_IN + 0x30000, bytes(rng.getrandbits(8) for _ in range(0x1000)))

    rings = Rings()
    load_program(case, rings, 0, RESET_PROGRAM, signal=0)
    rings.add(0, desc.OP_LOAD, move(DRAM_IN, SPM_IN, size), signals=[(1, 2)])
    # A short run first, whose completion starts ring 1 just as the long run begins
    run(rings, 0, [SPM_IN, 0, 0, 1, 0, SPM_OUT], waits=[(1, 1)], signals=[(2, 1)])
    run(rings, 0, [SPM_IN, 0, 0, vectors, 0, SPM_OUT + 0x100], waits=[(1, 1)], signals=[(3, 1)])
    rings.add(0, desc.OP_STORE, move(DRAM_OUT, SPM_OUT, 0x100 + 2 * size), irq=True, waits=[(3, 1)])

    # Ring 1 fills its store source first, then loads and stores with nothing between them
    rings.add(1, desc.OP_LOAD, move(DRAM_IN + 0x30000, 0x30000, 0x1000), waits=[(2, 1)], signals=[(5, 1)])
    for step in range(4):
        rings.add(1, desc.OP_LOAD, move(DRAM_IN + 0x20000 + 0x1000 * step, 0x20000 + 0x1000 * step, 0x1000))
        rings.add(1, desc.OP_STORE, move(DRAM_OUT + 0x20000 + 0x1000 * step, 0x30000 + 0x800 * (step % 2), 0x800),
                  waits=[(4, 1)])
    rings.start(case, order=[0, 1])

    # The host releases ring 1's stores itself, once it has seen the vector unit busy with the
    # long run. The reset waits for a store burst, so the reads before the release always come
    # before it, and the reads after it go on past it.
    case.poll(sem_reg(5), 0xFF, 1)
    case.ops.append(("call", lambda model: vector_busy_reads(4)))
    case.write(sem_reg(4), 4)
    case.ops.append(("call", lambda model: vector_busy_reads(24)))
    case.irq("done")
    check_out(case, rings, sems=range(6))
    return case, {}


def vector_busy_reads(count):
    """STATUS reads that expect the vector unit busy, written directly because the model has no
    timing to say so."""
    return ["RM %x %x %x" % (REG_STATUS, STATUS_VECTOR_BUSY, STATUS_VECTOR_BUSY)] * count


LARGE_FAULT = """
    SLI s8, 32
    VLD v0, s0, s8, 0
    VEXP2 v1, v0
    VST v1, s5, s8, 0
    SLI s9, 0xFFFA0
    VLD v2, s9, s8, 0
    END
"""


def vector_large(rng):
    """The function stream on the large build, with its data above the small build's element
    store, and a load whose 128 bytes leave the large element store."""
    case = Case("vector_large", build="large", latency=30)
    vectors = 8
    size = VECTOR_BYTES * vectors
    spm_in, spm_out = 0x80000, 0xC0000
    inputs = {name: function_inputs(name, rng, vectors) for name in FUNCTIONS}
    for k, name in enumerate(FUNCTIONS):
        case.load(DRAM_IN + k * size, lane_bytes(inputs[name]))

    rings = Rings()
    load_program(case, rings, 0, STREAM_FUNCTIONS, signal=0)
    load_program(case, rings, 0, LARGE_FAULT, signal=0, dram_addr=DRAM_PROGRAM + 0x1000,
                 spm_addr=SPM_PROGRAM + 0x400, pm_addr=64)
    rings.add(0, desc.OP_LOAD, move(DRAM_IN, spm_in, 3 * size), signals=[(1, 2)])
    params = [spm_in, spm_in + size, spm_in + 2 * size, vectors, 32, spm_out, spm_out + size, spm_out + 2 * size]
    run(rings, 0, params, waits=[(1, 1)], signals=[(2, 1)])
    run(rings, 0, [spm_in, 0, 0, 0, 0, spm_out + 3 * size], pm_addr=64, waits=[(1, 1)])
    rings.add(0, desc.OP_FENCE)
    rings.add(0, desc.OP_STORE, move(DRAM_OUT, spm_out, 3 * size + VECTOR_BYTES), irq=True, waits=[(2, 1)])
    rings.start(case)
    case.irq("error")
    case.poll(ring_reg(0, RING_STATUS), 0xFF01, 0x0101)
    case.read(ring_reg(0, RING_ERROR))
    case.write(REG_IRQ_STATUS, 0xF0)
    case.write(ring_reg(0, RING_CTRL), 0x0102)
    case.irq("done")
    check_out(case, rings, sems=range(3))

    checks = {}
    for k, name in enumerate(FUNCTIONS):
        checks.update(words_at(DRAM_OUT + k * size, [FUNCTIONS[name][0](x) for x in inputs[name]]))
    return case, checks


def builders():
    """(case name, builder) of the VECTOR cases."""
    return [
        ("vector_fp32", vector_fp32),
        ("vector_functions", vector_functions),
        ("vector_bf16", vector_bf16),
        ("vector_reductions", vector_reductions),
        ("vector_faults", vector_faults),
        ("vector_reset", vector_reset),
        ("vector_large", vector_large),
    ]
