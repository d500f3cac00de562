# Vector unit model against SoftFloat, exact rationals and NumPy float64
import math
import os
import random
import subprocess
import sys
from fractions import Fraction

import ml_dtypes
import numpy as np
import pytest
import softfloatpy as sf

from czn_model import desc, vpu, vpu_asm, vpu_func
from czn_model.case import Case, evaluate
from czn_model.jobs import (
    CQ_BASE_LO, RESP_OKAY, RING_BASE_LO, RING_SIZE, RING_TAIL, STATUS_INVALID, STATUS_OK,
    STATUS_VPU_FAULT, Model, ring_reg,
)
from czn_model.memory import BUILDS, Scratchpad

from reference import round_fp32

PROGRAMS = os.path.join(os.path.dirname(__file__), "..", "..", "tests", "cases", "vpu_programs")
BENCH_GENERATOR = os.path.join(os.path.dirname(__file__), "..", "..", "vpu", "gen_vectors.py")
BENCH_CASES = os.path.join(os.path.dirname(__file__), "..", "..", "tests", "cases", "vpu", "vpu_small.hex")

QNAN = 0x7FC00000
SNAN = 0x7F800001
POS_INF = 0x7F800000
NEG_INF = 0xFF800000
NEG_ZERO = 0x80000000
ONE = 0x3F800000
MAX_FINITE = 0x7F7FFFFF
U = 2.0 ** -24

CORNERS = [
    0x00000000, 0x80000000, 0x00000001, 0x80000001, 0x007FFFFF, 0x807FFFFF, 0x00800000, 0x80800000,
    0x00400000, 0x3F800000, 0xBF800000, 0x3F800001, 0xBF7FFFFF, 0x3FC00000, 0x33800000, 0xB3800000,
    0x34000000, 0x7F7FFFFF, 0xFF7FFFFF, 0x7F000000, 0x1F800000, 0x5F800000, POS_INF, NEG_INF, QNAN,
    SNAN, 0xFFC00001,
]


# References

def sf32(bits):
    return sf.Float32.from_bytes(bits.to_bytes(4, "big"))


def sf_bits(value):
    bits = int.from_bytes(value.to_bytes(), "big")
    return QNAN if vpu.is_nan(bits) else bits


def sf_add(a, b):
    return sf_bits(sf.f32_add(sf32(a), sf32(b)))


def sf_sub(a, b):
    return sf_bits(sf.f32_sub(sf32(a), sf32(b)))


def sf_mul(a, b):
    return sf_bits(sf.f32_mul(sf32(a), sf32(b)))


def sf_fma(a, b, c):
    return sf_bits(sf.f32_mul_add(sf32(a), sf32(b), sf32(c)))


def f32_value(bits):
    return float(np.array([bits], dtype=np.uint32).view(np.float32)[0])


def f32_bits(value):
    return int(np.array([value], dtype=np.float32).view(np.uint32)[0])


def bf16_value(bits):
    return float(np.array([bits], dtype=np.uint16).view(ml_dtypes.bfloat16)[0])


def bf16_fraction(bits):
    return Fraction(bf16_value(bits))


BF16_OVERFLOW_EDGE = Fraction(2) ** 128 - Fraction(2) ** 119


def round_bf16(value):
    """Nearest BF16 bits of an exact rational, ties to even, chosen among the neighbours."""
    if value == 0:
        raise ValueError("zero has no sign here")
    sign = 0x8000 if value < 0 else 0
    magnitude = abs(value)
    if magnitude >= BF16_OVERFLOW_EDGE:
        return sign | 0x7F80
    guess = np.array([float(magnitude)], dtype=np.float64).astype(ml_dtypes.bfloat16).view(np.uint16)[0]
    candidates = {int(guess) + d for d in (-1, 0, 1) if 0 <= int(guess) + d < 0x7F80}
    best = min(candidates, key=lambda c: (abs(bf16_fraction(c) - magnitude), c & 1))
    return sign | best


# Operand generators

def random_fp32(rng):
    sign = rng.getrandbits(1) << 31
    kind = rng.random()
    if kind < 0.04:
        return sign | rng.choice([0, POS_INF, QNAN, SNAN, 0x7FFFFFFF])
    if kind < 0.16:
        return sign | rng.getrandbits(23)
    if kind < 0.28:
        biased = rng.choice([1, 2, 3, 4, 250, 251, 252, 253, 254])
    elif kind < 0.7:
        biased = rng.randrange(110, 145)
    else:
        biased = rng.randrange(1, 255)
    fraction = rng.choice([rng.getrandbits(23), rng.getrandbits(23), 0, 0x7FFFFF, 1 << rng.randrange(23)])
    return sign | (biased << 23) | fraction


def near(bits, rng, spread=4):
    """A value a few ulps from bits, with either sign."""
    magnitude = (bits & 0x7FFFFFFF) + rng.randrange(-spread, spread + 1)
    return (rng.getrandbits(1) << 31) | min(max(magnitude, 0), MAX_FINITE)


def add_pairs(rng, count):
    for _ in range(count):
        a = random_fp32(rng)
        style = rng.random()
        if style < 0.3:
            b = near(a, rng)
        elif style < 0.5:
            # Ties and near-ties below the LSB of a
            shift = rng.randrange(1, 30)
            biased = ((a >> 23) & 0xFF) - 23 - shift
            b = (rng.getrandbits(1) << 31) | (max(biased, 0) << 23) | rng.choice([0, 1, 0x400000, rng.getrandbits(23)])
        else:
            b = random_fp32(rng)
        yield a, b


def fma_triples(rng, count):
    for _ in range(count):
        a, b = random_fp32(rng), random_fp32(rng)
        style = rng.random()
        if style < 0.3:
            c = near(sf_mul(a, b) ^ NEG_ZERO, rng, 2)
            c = c if not vpu.is_nan(c) else random_fp32(rng)
        elif style < 0.45:
            # Products far below the addend, so the sticky bits decide the rounding
            c = random_fp32(rng)
            a = (a & 0x807FFFFF) | (rng.randrange(60, 100) << 23)
            b = (b & 0x807FFFFF) | (rng.randrange(60, 100) << 23)
        else:
            c = random_fp32(rng)
        yield a, b, c


# Encoding and assembler

def test_spec_encoding_example():
    assert vpu_asm.assemble("VFMA v3, v1, v2, v0") == [0x0000000002130023]
    word = vpu_asm.assemble("VLD.BF16 v5, s2, s3, -32")[0]
    instr = vpu.decode(word)
    assert (instr.op, instr.bf16, instr.rd, instr.ra, instr.rb, instr.simm) == (vpu.OP_VLD, True, 5, 2, 3, -32)
    assert vpu_asm.disassemble(word) == "VLD.BF16 v5, s2, s3, 0xffffffe0"


def test_decode_legality():
    for op in range(256):
        for bf16 in (False, True):
            for reserved in (0, 0x7F):
                instr = vpu.decode(op | (bf16 << 8) | (reserved << 9) | (0xABCD << 16) | (0x12345678 << 32))
                legal = op in vpu.MNEMONICS and (not bf16 or op in vpu.BF16_FORMS)
                assert (instr is not None) == legal
                if legal:
                    assert (instr.rd, instr.ra, instr.rb, instr.rc, instr.imm) == (0xD, 0xC, 0xB, 0xA, 0x12345678)


def test_assembler_rejects_bad_source():
    for line in ("VADD v1, v2", "VEXP2.BF16 v1, v2", "VADD v1, s2, v3", "LOOP s1, 1024", "FOO v1", "SLI s1, 0x100000000"):
        with pytest.raises(vpu_asm.AsmError):
            vpu_asm.assemble(line)
    assert vpu_asm.assemble("VBCI v1, 1.5") == [vpu.encode(vpu.OP_VBCI, rd=1, imm=0x3FC00000)]


def test_assembler_raw_words():
    word = vpu.encode(vpu.OP_VMIN, rd=1, bf16=True) | (0x55 << 9)
    assert vpu_asm.assemble(f".word 0x{word:x}") == [word]
    assert vpu_asm.assemble(".word 0x0000_0000_0000_00FF") == [0xFF]
    for line in (".word", ".word 0x10000000000000000", ".word -1", ".word v1"):
        with pytest.raises(vpu_asm.AsmError):
            vpu_asm.assemble(line)


def test_reset_clears_program_and_registers():
    unit, spm = make_vpu(vpu_asm.assemble("VBCI v1, 2.0\nEND"))
    assert run(unit, spm) == STATUS_OK and unit.vdefined[1]
    unit.reset()
    assert not any(unit.vdefined)
    with pytest.raises(vpu.UndefinedProgram):
        run(unit, spm)


@pytest.mark.parametrize("name", ["softmax", "layernorm"])
def test_program_files_match_their_source(name):
    with open(os.path.join(PROGRAMS, name + ".s")) as handle:
        words = vpu_asm.assemble(handle.read())
    path = os.path.join(PROGRAMS, name + ".hex")
    with open(path) as handle:
        assert handle.readline().startswith("// Generated by dv/model/czn_model/vpu_asm.py")
    assert vpu_asm.read_hex(path) == words


def test_bench_cases_match_the_model(tmp_path):
    fresh = tmp_path / "vpu_small.hex"
    subprocess.run([sys.executable, BENCH_GENERATOR, "--out", str(fresh)], check=True, capture_output=True)
    with open(BENCH_CASES) as kept:
        assert fresh.read_text() == kept.read(), "dv/tests/cases/vpu/vpu_small.hex is not what dv/vpu/gen_vectors.py writes"


# FP32 arithmetic against SoftFloat

def test_fp32_corners_against_softfloat():
    for a in CORNERS:
        for b in CORNERS:
            assert vpu.add(a, b) == sf_add(a, b), (hex(a), hex(b))
            assert vpu.sub(a, b) == sf_sub(a, b), (hex(a), hex(b))
            assert vpu.mul(a, b) == sf_mul(a, b), (hex(a), hex(b))
            for c in CORNERS:
                assert vpu.fma(a, b, c) == sf_fma(a, b, c), (hex(a), hex(b), hex(c))


def test_fp32_directed_rules():
    # Exact zero sums, ties, overflow and gradual underflow
    assert vpu.add(ONE, 0xBF800000) == 0
    assert vpu.add(NEG_ZERO, NEG_ZERO) == NEG_ZERO
    assert vpu.add(NEG_ZERO, 0) == 0
    assert vpu.mul(NEG_ZERO, ONE) == NEG_ZERO
    assert vpu.fma(ONE, NEG_ZERO, NEG_ZERO) == NEG_ZERO
    assert vpu.fma(ONE, ONE, 0xBF800000) == 0
    assert vpu.add(ONE, 0x33800000) == ONE
    assert vpu.add(0x3F800001, 0x33800000) == 0x3F800002
    assert vpu.add(MAX_FINITE, 0x73000000) == POS_INF
    assert vpu.add(MAX_FINITE, 0x72FFFFFF) == MAX_FINITE
    assert vpu.mul(0x00800000, 0x3F000000) == 0x00400000
    assert vpu.mul(0x00000001, 0x3F000000) == 0
    assert vpu.mul(0x00000003, 0x3F000000) == 0x00000002
    assert vpu.fma(POS_INF, 0, QNAN) == QNAN
    assert vpu.fma(POS_INF, ONE, NEG_INF) == QNAN
    assert vpu.add(SNAN, ONE) == QNAN and vpu.mul(0xFFC12345, ONE) == QNAN


@pytest.mark.parametrize("seed", [1, 2, 3])
def test_fp32_add_sub_mul_random_against_softfloat(seed):
    rng = random.Random(seed)
    for a, b in add_pairs(rng, 12000):
        assert vpu.add(a, b) == sf_add(a, b), (hex(a), hex(b))
        assert vpu.sub(a, b) == sf_sub(a, b), (hex(a), hex(b))
        assert vpu.mul(a, b) == sf_mul(a, b), (hex(a), hex(b))


@pytest.mark.parametrize("seed", [4, 5, 6])
def test_fp32_fma_random_against_softfloat(seed):
    rng = random.Random(seed)
    for a, b, c in fma_triples(rng, 15000):
        assert vpu.fma(a, b, c) == sf_fma(a, b, c), (hex(a), hex(b), hex(c))


def test_scaled_fma_rounds_once():
    # Scaled results round once, in the subnormal range too, so (1 + 2^-24) * 2^-150 rounds up
    a = 0x3F800001
    c = 0x33800000
    exact = (Fraction(f32_value(a)) + Fraction(f32_value(c))) * Fraction(2) ** -140
    assert vpu.fma(a, ONE, c, scale=-140) == f32_bits(float(exact))
    assert vpu.fma(ONE, ONE, c, scale=-150) == 1
    assert vpu.fma(ONE, ONE, 0, scale=-150) == 0
    assert vpu.fma(ONE, ONE, 0x3F000000, scale=-150) == 1
    assert vpu.fma(ONE, ONE, ONE, scale=127) == POS_INF
    assert vpu.fma(ONE, ONE, 0, scale=-149) == 1


# BF16 lane operations against a single rounding of the exact result

def random_bf16(rng):
    return random_fp32(rng) >> 16


BF16_EXACT = {
    "add": lambda x, y: x + y,
    "sub": lambda x, y: x - y,
    "mul": lambda x, y: x * y,
    "fma": lambda x, y, z: x * y + z,
}
SOFTFLOAT = {"add": sf_add, "sub": sf_sub, "mul": sf_mul, "fma": sf_fma}


def bf16_reference(op, *operands):
    """Exact result rounded once to BF16. Specials and exact zeros come from SoftFloat on the
    widened operands, which is exact for them."""
    kinds = [vpu.unpack(x, vpu.BF16)[0] for x in operands]
    exact = None
    if vpu.NAN not in kinds and vpu.INF not in kinds:
        exact = BF16_EXACT[op](*(bf16_fraction(x) for x in operands))
    if exact:
        return round_bf16(exact), True
    wide = SOFTFLOAT[op](*(x << 16 for x in operands))
    return (0x7FC0 if wide == QNAN else wide >> 16), False


def test_bf16_spec_examples():
    assert vpu.add(0x3F80, 0x3B80, vpu.BF16) == 0x3F80
    # 35/32 * 11/8 is the tie 1.5 + 2^-8, and 2^-40 lifts it, which an FP32 rounding would lose
    assert vpu.fma(0x3F8C, 0x3FB0, 0x2B80, vpu.BF16) == 0x3FC1
    assert vpu.fma(0x3F8C, 0x3FB0, 0, vpu.BF16) == 0x3FC0
    assert vpu.add(0x7F7F, 0x7B00, vpu.BF16) == 0x7F80
    assert vpu.add(0x7F80, 0xFF80, vpu.BF16) == 0x7FC0
    assert vpu.mul(0x0001, 0x3F00, vpu.BF16) == 0
    assert vpu.add(0x8000, 0x8000, vpu.BF16) == 0x8000


BF16_FUNCTIONS = {"add": vpu.add, "sub": vpu.sub, "mul": vpu.mul, "fma": vpu.fma}


@pytest.mark.parametrize("op, seed", [("add", 21), ("sub", 22), ("mul", 23), ("fma", 24)])
def test_bf16_random_against_exact_rounding(op, seed):
    rng = random.Random(seed)
    rounded = 0
    for _ in range(8000):
        a, b, c = random_bf16(rng), random_bf16(rng), random_bf16(rng)
        if op == "fma" and rng.random() < 0.3:
            product = vpu.fma(a, b, 0x8000, vpu.BF16) ^ 0x8000
            c = (product + rng.choice([-1, 0, 0, 1])) & 0xFFFF
        operands = (a, b, c) if op == "fma" else (a, b)
        expected, exact = bf16_reference(op, *operands)
        assert BF16_FUNCTIONS[op](*operands, vpu.BF16) == expected, [hex(x) for x in operands]
        rounded += exact
    assert rounded > 6000


# Min, max, compares, select and conversions

def test_min_max_rules():
    assert vpu.vmin(0, NEG_ZERO) == NEG_ZERO and vpu.vmin(NEG_ZERO, 0) == NEG_ZERO
    assert vpu.vmax(0, NEG_ZERO) == 0 and vpu.vmax(NEG_ZERO, 0) == 0
    assert vpu.vmin(QNAN, ONE) == QNAN and vpu.vmax(ONE, SNAN) == QNAN and vpu.vmax(0xFFC00001, NEG_INF) == QNAN
    rng = random.Random(7)
    for _ in range(20000):
        a, b = random_fp32(rng), random_fp32(rng)
        if vpu.is_nan(a) or vpu.is_nan(b):
            assert vpu.vmin(a, b) == QNAN and vpu.vmax(a, b) == QNAN
            continue
        x, y = f32_value(a), f32_value(b)
        if x == y:
            both = {a, b}
            assert vpu.vmin(a, b) == min(both, key=lambda v: -(v >> 31))
            assert vpu.vmax(a, b) == min(both, key=lambda v: v >> 31)
        else:
            assert vpu.vmin(a, b) == (a if x < y else b)
            assert vpu.vmax(a, b) == (a if x > y else b)


def test_compares_against_numpy():
    rng = random.Random(8)
    pairs = [(a, b) for a in CORNERS for b in CORNERS] + [(random_fp32(rng), random_fp32(rng)) for _ in range(20000)]
    a = np.array([p[0] for p in pairs], dtype=np.uint32).view(np.float32)
    b = np.array([p[1] for p in pairs], dtype=np.uint32).view(np.float32)
    with np.errstate(invalid="ignore"):
        expected = zip(a < b, a <= b, a == b)
    for (x, y), (lt, le, eq) in zip(pairs, expected):
        assert (vpu.less(x, y), vpu.less_equal(x, y), vpu.equal(x, y)) == (lt, le, eq), (hex(x), hex(y))


def test_conversions_against_ml_dtypes():
    rng = random.Random(9)
    values = CORNERS + [random_fp32(rng) for _ in range(30000)] + [rng.getrandbits(32) for _ in range(10000)]
    floats = np.array(values, dtype=np.uint32).view(np.float32)
    with np.errstate(invalid="ignore"):
        narrow = floats.astype(ml_dtypes.bfloat16).view(np.uint16)
    for bits, value, expected in zip(values, floats, narrow):
        assert vpu.to_bf16(bits) == (0x7FC0 if np.isnan(value) else int(expected)), hex(bits)

    halves = np.arange(0x10000, dtype=np.uint32).astype(np.uint16)
    wide = halves.view(ml_dtypes.bfloat16).astype(np.float32)
    for bits, value in zip(halves.tolist(), wide):
        assert vpu.from_bf16(bits) == (QNAN if np.isnan(value) else int(value.view(np.uint32)))


# Transcendental functions: the definition's examples, the bits of the definition written again
# from the text, and the error against NumPy float64

def test_function_table_spec_rows():
    assert vpu_func.TABLE[64].tolist() == [715827880, -3728214, 19267]
    assert vpu_func.TABLE[76].tolist() == [673720358, -3302507, 16071]
    assert vpu_func.TABLE[288][0] == 679093955
    assert vpu_func.TABLE[473].tolist() == [1738640489, 9415082, 25562]
    assert vpu_func.TABLE.shape == (512, 3)
    assert all(0 < c0 < 2 ** 31 for c0 in vpu_func.TABLE[:, 0])
    assert all(-2 ** 24 <= c1 < 2 ** 24 for c1 in vpu_func.TABLE[:, 1])
    assert all(-2 ** 16 <= c2 < 2 ** 16 for c2 in vpu_func.TABLE[:, 2])


def reference_quadratic(address, t, k):
    """The integer steps and the single rounding, in Python integers and exact rationals."""
    c0, c1, c2 = (int(c) for c in vpu_func.TABLE[address])
    p1 = (c1 * t) >> 24
    s = t >> 8
    q = (s * s) >> 16
    p2 = (c2 * q) >> 16
    y = c0 + p1 + p2
    assert 2 ** 28 < y < 2 ** 32
    return round_fp32(Fraction(y) * Fraction(2) ** (k - 30)), (p1, s, q, p2, y)


def reduce_argument(bits):
    """E and the 23-bit fraction f of |x| = (1 + f * 2^-23) * 2^E, by frexp rather than by bits."""
    mantissa, exponent = math.frexp(abs(f32_value(bits)))
    return exponent - 1, int((Fraction(mantissa) * 2 - 1) * 2 ** 23)


def reference_rcp(bits):
    e, f = reduce_argument(bits)
    result, steps = reference_quadratic(f >> 16, (f & 0xFFFF) << 8, -e)
    return result | (bits & NEG_ZERO), steps


def reference_rsqrt(bits):
    e, f = reduce_argument(bits)
    d = e % 2
    return reference_quadratic(128 + 128 * d + (f >> 16), (f & 0xFFFF) << 8, -(e - d) // 2)


def reference_exp2(bits):
    x = Fraction(f32_value(bits))
    n = math.floor(x)
    g = math.floor((x - n) * 2 ** 31)
    return reference_quadratic(384 + (g >> 24), g & 0xFFFFFF, n)


def test_function_spec_examples():
    # 1 / 0.1, 1 / sqrt(10) and 2^-1.3 with their intermediate values
    assert reference_rcp(0x3DCCCCCD) == (0x41200000, (-2642016, 52429, 41943, 10285, 671088627))
    assert vpu.rcp(0x3DCCCCCD) == 0x41200000
    assert reference_rsqrt(0x41200000)[0] == 0x3EA1E89B and vpu.rsqrt(0x41200000) == 0x3EA1E89B
    assert reference_rsqrt(0x41200000)[1][4] == 679093955
    result, (p1, _, q, p2, y) = reference_exp2(0xBFA66666)
    assert (result, p1, q, p2, y) == (0x3ECFEFC6, 5649106, 23593, 9202, 1744298797)
    assert vpu.exp2(0xBFA66666) == 0x3ECFEFC6


def function_sample(rng, count):
    values = list(CORNERS)
    for _ in range(count):
        kind = rng.random()
        if kind < 0.2:
            values.append(rng.getrandbits(1) << 31 | rng.getrandbits(23))
        elif kind < 0.5:
            values.append(rng.getrandbits(32))
        else:
            values.append(f32_bits(rng.uniform(-160.0, 140.0)))
    return [v for v in values if not vpu.is_nan(v)]


@pytest.mark.parametrize("name, seed", [("rcp", 41), ("rsqrt", 42), ("exp2", 43)])
def test_function_bits_follow_the_definition(name, seed):
    inputs = function_sample(random.Random(seed), 6000)
    model = {"rcp": vpu_func.rcp_array, "rsqrt": vpu_func.rsqrt_array, "exp2": vpu_func.exp2_array}[name]
    results = model(np.array(inputs, dtype=np.uint32)).tolist()
    checked = 0
    for bits, result in zip(inputs, results):
        kind, sign = vpu.unpack(bits)[:2]
        if name == "rcp" and kind == vpu.FINITE:
            expected = reference_rcp(bits)[0]
        elif name == "rsqrt" and kind == vpu.FINITE and not sign:
            expected = reference_rsqrt(bits)[0]
        elif name == "exp2" and kind == vpu.FINITE and -151 <= f32_value(bits) < 128 and abs(f32_value(bits)) >= 2.0 ** -25:
            expected = reference_exp2(bits)[0]
        else:
            continue
        assert result == expected, (name, hex(bits), hex(result), hex(expected))
        checked += 1
    assert checked > 2500


def test_function_special_inputs():
    # Reciprocal
    assert vpu.rcp(QNAN) == QNAN and vpu.rcp(SNAN) == QNAN and vpu.rcp(0xFFC00001) == QNAN
    assert vpu.rcp(0) == POS_INF and vpu.rcp(NEG_ZERO) == NEG_INF
    assert vpu.rcp(POS_INF) == 0 and vpu.rcp(NEG_INF) == NEG_ZERO
    assert vpu.rcp(0x00000001) == POS_INF and vpu.rcp(0x80000001) == NEG_INF

    # Reciprocal square root
    assert vpu.rsqrt(QNAN) == QNAN and vpu.rsqrt(NEG_INF) == QNAN and vpu.rsqrt(0xBF800000) == QNAN
    assert vpu.rsqrt(0x80000001) == QNAN and vpu.rsqrt(0xFF7FFFFF) == QNAN
    assert vpu.rsqrt(0) == POS_INF and vpu.rsqrt(NEG_ZERO) == NEG_INF and vpu.rsqrt(POS_INF) == 0

    # Base-2 exponential, with the edges of each row of its table
    assert vpu.exp2(QNAN) == QNAN and vpu.exp2(NEG_INF) == 0 and vpu.exp2(POS_INF) == POS_INF
    assert vpu.exp2(f32_bits(128.0)) == POS_INF and vpu.exp2(MAX_FINITE) == POS_INF
    assert vpu.exp2(f32_bits(-151.00002)) == 0 and vpu.exp2(0xFF7FFFFF) == 0
    for bits in (0, NEG_ZERO, 0x00000001, 0x80000001, 0x007FFFFF, 0x32FFFFFF, 0xB2FFFFFF):
        assert vpu.exp2(bits) == ONE, hex(bits)
    assert vpu.exp2(0x33000000) == reference_exp2(0x33000000)[0]
    assert vpu.exp2(0xB3000000) == reference_exp2(0xB3000000)[0]


# Error against NumPy float64, vectorized over whole binades

WORST_ULP = {}


def ulp_errors(results, reference):
    """FP32 results (uint32) against float64 references, in FP32 ulps at the reference."""
    value = results.astype(np.uint32).view(np.float32).astype(np.float64)
    magnitude = np.abs(reference)
    with np.errstate(divide="ignore", invalid="ignore"):
        exponent = np.clip(np.floor(np.log2(np.where(magnitude > 0, magnitude, 1.0))), -126, 127)
        # An infinite result is right where the reference rounds past the largest value
        rounds_to_inf = magnitude >= 2.0 ** 128 * (1 - 2.0 ** -25)
        value = np.where(np.isinf(value) & ~rounds_to_inf, np.copysign(2.0 ** 128, value), value)
        error = np.abs(value - reference) / np.exp2(exponent - 23)
        error = np.where(np.isinf(value) & rounds_to_inf & (np.sign(value) == np.sign(reference)), 0.0, error)
    return error


def sweep_ulp(name, model, reference, inputs):
    inputs = np.asarray(inputs, dtype=np.uint32)
    with np.errstate(all="ignore"):
        expected = reference(inputs.view(np.float32).astype(np.float64))
    errors = ulp_errors(model(inputs), expected)
    worst = int(np.argmax(errors))
    WORST_ULP[name] = max(WORST_ULP.get(name, 0.0), float(errors[worst]))
    assert errors[worst] <= 2.0, (name, hex(int(inputs[worst])), hex(int(model(inputs[worst:worst + 1])[0])), errors[worst])
    return float(errors[worst])


def binade(biased, sign=0):
    return (sign << 31) | (biased << 23) | np.arange(1 << 23, dtype=np.uint32)


SUBNORMALS = np.arange(1, 1 << 23, dtype=np.uint32)


def test_rcp_within_two_ulp():
    reciprocal = lambda x: 1.0 / x  # noqa: E731
    sweep_ulp("rcp binade E=0", vpu_func.rcp_array, reciprocal, binade(127))
    # The normal boundary, the largest binade (subnormal results), every subnormal input
    sweep_ulp("rcp binade E=-126, negative", vpu_func.rcp_array, reciprocal, binade(1, 1))
    sweep_ulp("rcp binade E=127", vpu_func.rcp_array, reciprocal, binade(254))
    sweep_ulp("rcp subnormal inputs", vpu_func.rcp_array, reciprocal, SUBNORMALS[::7])


def test_rsqrt_within_two_ulp():
    inverse_root = lambda x: 1.0 / np.sqrt(x)  # noqa: E731
    sweep_ulp("rsqrt binade E=0", vpu_func.rsqrt_array, inverse_root, binade(127))
    sweep_ulp("rsqrt binade E=1", vpu_func.rsqrt_array, inverse_root, binade(128))
    sweep_ulp("rsqrt binade E=-126", vpu_func.rsqrt_array, inverse_root, binade(1)[::5])
    sweep_ulp("rsqrt binade E=127", vpu_func.rsqrt_array, inverse_root, binade(254)[::5])
    sweep_ulp("rsqrt subnormal inputs", vpu_func.rsqrt_array, inverse_root, SUBNORMALS[::7])


def test_exp2_within_two_ulp():
    sweep_ulp("exp2 binade [1, 2)", vpu_func.exp2_array, np.exp2, binade(127))
    sweep_ulp("exp2 binade [-1, -0.5)", vpu_func.exp2_array, np.exp2, binade(126, 1)[::3])
    # A dense sweep of the whole domain, the underflow end and the edge of the 1.0 rule
    domain = np.linspace(-151.0, 128.0, 1 << 21, endpoint=False).astype(np.float32).view(np.uint32)
    sweep_ulp("exp2 domain", vpu_func.exp2_array, np.exp2, domain)
    low = np.linspace(-151.0, -125.0, 1 << 20).astype(np.float32).view(np.uint32)
    sweep_ulp("exp2 subnormal results", vpu_func.exp2_array, np.exp2, low)
    edge = np.concatenate([binade(biased, sign)[::64] for biased in range(96, 106) for sign in (0, 1)])
    sweep_ulp("exp2 near zero", vpu_func.exp2_array, np.exp2, edge)
    top = np.linspace(120.0, 128.0, 1 << 18, endpoint=False).astype(np.float32).view(np.uint32)
    sweep_ulp("exp2 near overflow", vpu_func.exp2_array, np.exp2, top)


def test_every_input_class_within_two_ulp():
    # Every exponent field with both signs, the end fractions and random ones
    rng = random.Random(44)
    inputs = []
    for sign in (0, 1):
        for biased in range(255):
            for fraction in [0, 1, 0x7FFFFF, 0x400000] + [rng.getrandbits(23) for _ in range(60)]:
                if biased or fraction:
                    inputs.append((sign << 31) | (biased << 23) | fraction)
    inputs = np.array(inputs, dtype=np.uint32)
    positive = inputs[inputs >> 31 == 0]
    sweep_ulp("rcp classes", vpu_func.rcp_array, lambda x: 1.0 / x, inputs)
    sweep_ulp("rsqrt classes", vpu_func.rsqrt_array, lambda x: 1.0 / np.sqrt(x), positive)
    sweep_ulp("exp2 classes", vpu_func.exp2_array, np.exp2, inputs)


# Programs on the scratchpad model

def make_vpu(words, build="small", base=0x30000):
    spm = Scratchpad(build)
    unit = vpu.Vpu(build)
    load_program(unit, spm, words, base)
    return unit, spm


def load_program(unit, spm, words, base=0x30000, pm_addr=0):
    spm.write(base, vpu_asm.to_bytes(words))
    body = {"load": 1, "pm_addr": pm_addr, "count": len(words), "ucode_addr": base}
    assert unit.job(spm, body)[0] == STATUS_OK


def run(unit, spm, params=(), start=0):
    return unit.run(spm, start, list(params) + [0] * (8 - len(params)))[0]


def write_lanes(spm, addr, bits):
    spm.write(addr, b"".join(b.to_bytes(4, "little") for b in bits))


def read_lanes(spm, addr, count=32):
    data = spm.read(addr, 4 * count)
    return [int.from_bytes(data[4 * i:4 * i + 4], "little") for i in range(count)]


def lane_program(mnemonic, arity):
    loads = "\n".join(f"VLD v{k}, s0, s3, 128" for k in range(arity))
    operands = ", ".join(f"v{k}" for k in range(arity))
    return vpu_asm.assemble(f"{loads}\n{mnemonic} v3, {operands}\nVST v3, s1, s3, 0\nEND")


@pytest.mark.parametrize("mnemonic, reference", [
    ("VADD", sf_add), ("VSUB", sf_sub), ("VMUL", sf_mul), ("VFMA", sf_fma),
])
def test_fp32_instructions_per_lane(mnemonic, reference):
    rng = random.Random(13)
    arity = 3 if mnemonic == "VFMA" else 2
    unit, spm = make_vpu(lane_program(mnemonic, arity))
    for _ in range(20):
        operands = [[random_fp32(rng) for _ in range(32)] for _ in range(arity)]
        for k, lanes in enumerate(operands):
            write_lanes(spm, 0x1000 + 128 * k, lanes)
        assert run(unit, spm, [0x1000, 0x2000, 0, 32]) == STATUS_OK
        assert read_lanes(spm, 0x2000) == [reference(*lane) for lane in zip(*operands)]


def test_bf16_instructions_per_lane():
    rng = random.Random(14)
    words = vpu_asm.assemble("""
        VLD.BF16  v0, s0, s3, 128
        VLD.BF16  v1, s0, s3, 128
        VLD.BF16  v2, s0, s3, 0
        VADD.BF16 v4, v0, v1
        VSUB.BF16 v5, v0, v1
        VMUL.BF16 v6, v0, v1
        VFMA.BF16 v7, v0, v1, v2
        VST.BF16  v4, s1, s3, 128
        VST.BF16  v5, s1, s3, 128
        VST.BF16  v6, s1, s3, 128
        VST.BF16  v7, s1, s3, 128
        END
    """)
    unit, spm = make_vpu(words)
    for _ in range(5):
        a, b, c = ([random_bf16(rng) for _ in range(64)] for _ in range(3))
        for k, lanes in enumerate((a, b, c)):
            spm.write(0x1000 + 128 * k, b"".join(x.to_bytes(2, "little") for x in lanes))
        assert run(unit, spm, [0x1000, 0x2000, 0, 64]) == STATUS_OK
        for k, op in enumerate(("add", "sub", "mul", "fma")):
            out = spm.read(0x2000 + 128 * k, 128)
            operands = zip(a, b, c) if op == "fma" else zip(a, b)
            assert [int.from_bytes(out[2 * i:2 * i + 2], "little") for i in range(64)] == [
                bf16_reference(op, *lane)[0] for lane in operands]


def test_compare_select_broadcast_convert_program():
    words = vpu_asm.assemble("""
        VLD    v0, s0, s3, 128
        VLD    v1, s0, s3, 0
        VCMPLT v2, v0, v1
        VSEL   v3, v0, v1, v2
        VST    v3, s1, s3, 128
        VCMPEQ v4, v0, v1
        VST    v4, s1, s3, 128
        VCMPLE v4, v0, v1
        VST    v4, s1, s3, 128
        VBCS   v5, s4
        VST    v5, s1, s3, 128
        VBCI   v6, -2.5
        VST    v6, s1, s3, 128
        VCVTBF v7, v0
        VST    v7, s1, s3, 128
        VCVTF  v8, v7, 0
        VST    v8, s1, s3, 128
        VCVTF  v9, v7, 1
        VST    v9, s1, s3, 128
        END
    """)
    rng = random.Random(15)
    unit, spm = make_vpu(words)
    a = [random_fp32(rng) for _ in range(30)] + [0, NEG_ZERO]
    b = [random_fp32(rng) for _ in range(30)] + [NEG_ZERO, 0]
    write_lanes(spm, 0x1000, a)
    write_lanes(spm, 0x1080, b)
    assert run(unit, spm, [0x1000, 0x2000, 0, 32, 0xDEADBEEF]) == STATUS_OK
    lt = [vpu.MASK32 if vpu.less(x, y) else 0 for x, y in zip(a, b)]
    assert read_lanes(spm, 0x2000) == [x if m else y for x, y, m in zip(a, b, lt)]
    assert read_lanes(spm, 0x2080)[30:] == [vpu.MASK32, vpu.MASK32]
    assert read_lanes(spm, 0x2100) == [vpu.MASK32 if vpu.less_equal(x, y) else 0 for x, y in zip(a, b)]
    assert read_lanes(spm, 0x2180) == [0xDEADBEEF] * 32
    assert read_lanes(spm, 0x2200) == [0xC0200000] * 32
    halves = [vpu.to_bf16(x) for x in a]
    assert read_lanes(spm, 0x2280) == [halves[2 * i] | (halves[2 * i + 1] << 16) for i in range(16)] + [0] * 16
    assert read_lanes(spm, 0x2300) == [vpu.from_bf16(h) for h in halves]
    assert read_lanes(spm, 0x2380) == [0] * 32


# BF16 forms of min, max, compares, select, broadcasts and conversion

def test_bf16_compare_min_spec_example():
    assert vpu.less(0xBF80, 0x8000, vpu.BF16) and not vpu.less(0x8000, 0x0000, vpu.BF16)
    assert vpu.vmin(0x8000, 0x0000, vpu.BF16) == 0x8000 and vpu.vmin(0x0000, 0x8000, vpu.BF16) == 0x8000
    assert vpu.vmax(0x8000, 0x0000, vpu.BF16) == 0x0000
    assert vpu.vmin(0x7F81, 0x3F80, vpu.BF16) == 0x7FC0 and vpu.vmax(0xFF80, 0xFFC1, vpu.BF16) == 0x7FC0


def bf16_pairs(rng, count):
    corners = [0x0000, 0x8000, 0x0001, 0x8001, 0x007F, 0x0080, 0x3F80, 0xBF80, 0x7F7F, 0xFF7F, 0x7F80,
               0xFF80, 0x7FC0, 0x7F81, 0xFFC1]
    pairs = [(a, b) for a in corners for b in corners]
    for _ in range(count):
        a = random_bf16(rng)
        b = a if rng.random() < 0.1 else (a ^ 0x8000 if rng.random() < 0.1 else random_bf16(rng))
        pairs.append((a, b))
    return pairs


def test_bf16_min_max_compares_against_ml_dtypes():
    pairs = bf16_pairs(random.Random(31), 30000)
    with np.errstate(invalid="ignore"):
        a = np.array([p[0] for p in pairs], dtype=np.uint16).view(ml_dtypes.bfloat16).astype(np.float64)
        b = np.array([p[1] for p in pairs], dtype=np.uint16).view(ml_dtypes.bfloat16).astype(np.float64)
        expected = list(zip(a < b, a <= b, a == b))
    for (x, y), (lt, le, eq), fx, fy in zip(pairs, expected, a, b):
        assert (vpu.less(x, y, vpu.BF16), vpu.less_equal(x, y, vpu.BF16), vpu.equal(x, y, vpu.BF16)) == (lt, le, eq)
        low, high = vpu.vmin(x, y, vpu.BF16), vpu.vmax(x, y, vpu.BF16)
        if np.isnan(fx) or np.isnan(fy):
            assert low == high == 0x7FC0
        elif fx == fy:
            assert {low, high} <= {x, y}
            assert low == (x if x >> 15 else y) and high == (y if x >> 15 else x)
        else:
            assert low == (x if fx < fy else y) and high == (x if fx > fy else y)


def test_bf16_forms_program():
    words = vpu_asm.assemble("""
        VLD.BF16    v0, s0, s3, 128
        VLD.BF16    v1, s0, s3, 128
        VLD         v2, s0, s3, 0
        VMIN.BF16   v4, v0, v1
        VMAX.BF16   v5, v0, v1
        VCMPLT.BF16 v6, v0, v1
        VCMPLE.BF16 v7, v0, v1
        VCMPEQ.BF16 v8, v0, v1
        VSEL.BF16   v9, v0, v1, v6
        VBCS.BF16   v10, s4
        VBCI.BF16   v11, 0x1234C0A0
        VCVTBF.BF16 v12, v1, v2
        VCVTBF      v13, v1, v2
        VST.BF16    v4, s1, s3, 128
        VST.BF16    v5, s1, s3, 128
        VST.BF16    v6, s1, s3, 128
        VST.BF16    v7, s1, s3, 128
        VST.BF16    v8, s1, s3, 128
        VST.BF16    v9, s1, s3, 128
        VST.BF16    v10, s1, s3, 128
        VST.BF16    v11, s1, s3, 128
        VST.BF16    v12, s1, s3, 128
        VST.BF16    v13, s1, s3, 128
        END
    """)
    assert vpu.decode(words[12]).rb == 2 and not vpu.decode(words[12]).bf16
    rng = random.Random(32)
    pairs = bf16_pairs(rng, 64)[-64:]
    a = [p[0] for p in pairs]
    b = [p[1] for p in pairs]
    wide = [random_fp32(rng) for _ in range(32)]
    unit, spm = make_vpu(words)
    spm.write(0x1000, b"".join(x.to_bytes(2, "little") for x in a + b))
    write_lanes(spm, 0x1100, wide)
    assert run(unit, spm, [0x1000, 0x2000, 0, 64, 0xABCD8765]) == STATUS_OK

    def halves(index):
        data = spm.read(0x2000 + 128 * index, 128)
        return [int.from_bytes(data[2 * i:2 * i + 2], "little") for i in range(64)]

    lt = [0xFFFF if vpu.less(x, y, vpu.BF16) else 0 for x, y in zip(a, b)]
    assert halves(0) == [vpu.vmin(x, y, vpu.BF16) for x, y in zip(a, b)]
    assert halves(1) == [vpu.vmax(x, y, vpu.BF16) for x, y in zip(a, b)]
    assert halves(2) == lt
    assert halves(3) == [0xFFFF if vpu.less_equal(x, y, vpu.BF16) else 0 for x, y in zip(a, b)]
    assert halves(4) == [0xFFFF if vpu.equal(x, y, vpu.BF16) else 0 for x, y in zip(a, b)]
    assert halves(5) == [x if m else y for x, y, m in zip(a, b, lt)]
    assert halves(6) == [0x8765] * 64
    assert halves(7) == [0xC0A0] * 64
    b_wide = [b[2 * i] | (b[2 * i + 1] << 16) for i in range(32)]
    assert halves(8) == [vpu.to_bf16(x) for x in b_wide] + [vpu.to_bf16(x) for x in wide]
    assert halves(9) == [vpu.to_bf16(x) for x in b_wide] + [0] * 32


def test_two_source_conversion_rounds_each_lane_once():
    # 1 + 2^-8 + 2^-30 lies just above a BF16 tie, 1 + 2^-8 on it, 1 + 3 * 2^-8 on the other tie
    words = vpu_asm.assemble("VLD v0, s0, s3, 128\nVLD v1, s0, s3, 0\nVCVTBF.BF16 v2, v0, v1\nVST v2, s1, s3, 0\nEND")
    unit, spm = make_vpu(words)
    low = [0x3F808001, 0x3F808000, 0x3F818000, QNAN, SNAN, 0x7F7FFFFF, 0x00008000, 0x80018000] * 4
    high = [POS_INF, NEG_ZERO, 0x7F7F8000, 0x7F7F7FFF, 0x00000001, 0x807F8000, 0xFFC00001, 0x3F800000] * 4
    write_lanes(spm, 0x1000, low + high)
    assert run(unit, spm, [0x1000, 0x2000, 0, 32]) == STATUS_OK
    out = read_lanes(spm, 0x2000)
    got = [h for word in out for h in (word & 0xFFFF, word >> 16)]
    assert got[:8] == [0x3F81, 0x3F80, 0x3F82, 0x7FC0, 0x7FC0, 0x7F80, 0x0000, 0x8002]
    assert got[32:40] == [0x7F80, 0x8000, 0x7F80, 0x7F7F, 0x0000, 0x8080, 0x7FC0, 0x3F80]


# Reductions

def reference_max(a, b):
    if vpu.is_nan(a) or vpu.is_nan(b):
        return QNAN
    x, y = f32_value(a), f32_value(b)
    if x == y:
        return a if not a >> 31 else b
    return a if x > y else b


def tree_reference(lanes, count, combine, identity):
    x = [v if i < count else identity for i, v in enumerate(lanes)]
    for width in (16, 8, 4, 2, 1):
        x = [combine(x[i], x[i + width]) for i in range(width)]
    return x[0]


def test_reductions_tree_order_and_mask():
    words = vpu_asm.assemble("""
        VLD   v0, s0, s4, 0
        VRSUM v1, v0, s3
        VRMAX v2, v0, s3
        VST   v1, s1, s4, 0
        VST   v2, s2, s4, 0
        END
    """)
    unit, spm = make_vpu(words)
    rng = random.Random(16)
    cases = [[f32_bits(v) for v in (1e8, 1.0, -1e8, 1.0) * 8]]
    cases += [[random_fp32(rng) for _ in range(32)] for _ in range(200)]
    cases += [[f32_bits(rng.uniform(-10, 10)) for _ in range(32)] for _ in range(200)]
    cases += [[NEG_ZERO] * 32, [0] * 16 + [NEG_ZERO] * 16]
    for lanes in cases:
        write_lanes(spm, 0x1000, lanes)
        for count in (0, 1, 5, 16, 31, 32, 33, 0xFFFFFFFF):
            assert run(unit, spm, [0x1000, 0x2000, 0x2080, count, 32]) == STATUS_OK
            total = tree_reference(lanes, count, sf_add, NEG_ZERO)
            biggest = tree_reference(lanes, count, reference_max, NEG_INF)
            assert read_lanes(spm, 0x2000) == [total] * 32
            assert read_lanes(spm, 0x2080) == [biggest] * 32

    # Tree order differs from a running sum here
    write_lanes(spm, 0x1000, cases[0])
    run(unit, spm, [0x1000, 0x2000, 0x2080, 32, 32])
    assert f32_value(read_lanes(spm, 0x2000)[0]) == 16.0
    assert run(unit, spm, [0x1000, 0x2000, 0x2080, 0, 32]) == STATUS_OK
    assert read_lanes(spm, 0x2000, 1) == [NEG_ZERO] and read_lanes(spm, 0x2080, 1) == [NEG_INF]


def test_reduction_sum_against_float64():
    # Five rounding levels of relative error u at most, on the sum of magnitudes
    rng = random.Random(17)
    lanes_list = [[f32_bits(rng.uniform(-100, 100) * 2.0 ** rng.randrange(-20, 20)) for _ in range(32)] for _ in range(500)]
    for lanes in lanes_list:
        values = [f32_value(b) for b in lanes]
        result = f32_value(vpu.reduce_lanes(lanes, 32, vpu.OP_VRSUM))
        bound = ((1 + U) ** 5 - 1) * sum(abs(v) for v in values)
        assert abs(result - math.fsum(values)) <= bound


# Loops

def test_scalar_arithmetic():
    words = vpu_asm.assemble("""
        SLI   s8, 0xFFFFFFFF
        SADD  s9, s8, s0
        SSUB  s10, s1, s0
        SADDI s11, s0, -5
        SSHLI s12, s8, 36
        SSHRI s13, s8, 33
        SADDI s2, s2, 1
        END
    """)
    unit, spm = make_vpu(words)
    assert run(unit, spm, [3, 1, 7, 9]) == STATUS_OK
    assert unit.sregs[8:14] == [0xFFFFFFFF, 2, 0xFFFFFFFE, 0xFFFFFFFE, 0xFFFFFFF0, 0x7FFFFFFF]
    assert unit.sregs[2] == 8 and unit.sregs[3] == 9 and unit.sregs[14:] == [0, 0]


def test_nested_loops_and_zero_counts():
    source = """
        SLI   s5, 0
        LOOP  s0, 4
        SADDI s6, s6, 100
        LOOP  s1, 2
        SADDI s5, s5, 1
        SADDI s1, s1, 7
        END
    """
    # The inner loop ends with the outer body, so both turn round together, and the inner
    # count is read at each entry
    unit, spm = make_vpu(vpu_asm.assemble(source))
    assert run(unit, spm, [3, 4]) == STATUS_OK
    assert unit.sregs[5] == 4 + 32 + 256 and unit.sregs[6] == 300 and unit.sregs[1] == 2048

    assert run(unit, spm, [0, 4]) == STATUS_OK
    assert unit.sregs[5] == 0 and unit.sregs[6] == 0 and unit.sregs[1] == 4

    # A skipped inner body that ends with the outer body still turns the outer loop round
    assert run(unit, spm, [2, 0]) == STATUS_OK
    assert unit.sregs[6] == 200 and unit.sregs[5] == 0 and unit.sregs[1] == 0


def test_loop_count_read_once_and_inner_end_inside_outer():
    unit, spm = make_vpu(vpu_asm.assemble("""
        LOOP  s0, 5
        LOOP  s1, 2
        SADDI s5, s5, 1
        SADDI s0, s0, 1
        SADDI s6, s6, 1
        SADDI s1, s1, -1
        END
    """))
    assert run(unit, spm, [2, 3]) == STATUS_OK
    assert unit.sregs[5] == 3 + 2 and unit.sregs[6] == 2


@pytest.mark.parametrize("source, executed", [
    ("SADDI s5, s5, 1\nLOOP s0, 0\nSADDI s5, s5, 1", 1),
    ("SADDI s5, s5, 1\nLOOP s0, 3\nLOOP s0, 2\nLOOP s0, 1\nSADDI s5, s5, 1", 1),
    ("LOOP s0, 3\nSADDI s5, s5, 1\nLOOP s0, 2\nSADDI s5, s5, 1\nSADDI s5, s5, 1", 1),
    ("SADDI s5, s5, 1\nVEXP2.BF16 v1, v2", 1),
    ("SADDI s5, s5, 1\n.word", 1),
])
def test_illegal_instructions_fault(source, executed):
    lines = source.splitlines()
    words = []
    for line in lines:
        if line == ".word":
            words.append(0x0000_0000_0000_0003)
        elif line.startswith("VEXP2.BF16"):
            words.append(vpu.encode(vpu.OP_VEXP2, rd=1, ra=2, bf16=True))
        else:
            words += vpu_asm.assemble(line)
    unit, spm = make_vpu(words + vpu_asm.assemble("SADDI s5, s5, 50\nEND"))
    assert run(unit, spm, [1]) == STATUS_VPU_FAULT
    assert unit.sregs[5] == executed


def test_zero_count_loop_rules_still_apply():
    # The legality rules hold whatever the count, so a zero-count loop can fault
    unit, spm = make_vpu(vpu_asm.assemble("LOOP s0, 0\nEND"))
    assert run(unit, spm, [0]) == STATUS_VPU_FAULT


def test_loop_past_end_of_program_memory():
    unit, spm = make_vpu(vpu_asm.assemble("END"))
    load_program(unit, spm, vpu_asm.assemble("SADDI s5, s5, 1\nNOP\nNOP\nEND"), base=0x31000, pm_addr=1020)
    assert run(unit, spm, [1], start=1020) == STATUS_OK and unit.sregs[5] == 1

    # Running off the end, with the loop taken or skipped
    load_program(unit, spm, vpu_asm.assemble("SADDI s5, s5, 1\nLOOP s0, 2\nSADDI s5, s5, 1\nNOP"), base=0x31000, pm_addr=1020)
    assert run(unit, spm, [3], start=1020) == STATUS_VPU_FAULT and unit.sregs[5] == 4
    assert run(unit, spm, [0], start=1020) == STATUS_VPU_FAULT and unit.sregs[5] == 1

    # A body past entry 1,023 is illegal
    load_program(unit, spm, vpu_asm.assemble("SADDI s5, s5, 1\nLOOP s0, 3\nSADDI s5, s5, 1\nNOP"), base=0x31000, pm_addr=1020)
    assert run(unit, spm, [3], start=1020) == STATUS_VPU_FAULT and unit.sregs[5] == 1


def test_step_limit_is_an_error():
    unit, spm = make_vpu(vpu_asm.assemble("SLI s1, 0xFFFFFFFF\nLOOP s1, 1\nNOP\nEND"))
    unit.step_limit = 1000
    with pytest.raises(vpu.StepLimit):
        run(unit, spm)


def test_unloaded_program_memory_is_undefined():
    unit = vpu.Vpu("small")
    with pytest.raises(vpu.UndefinedProgram):
        run(unit, Scratchpad("small"), start=8)


# Memory access

def test_strided_walk_and_tail_mask():
    words = vpu_asm.assemble("""
        LOOP    s3, 2
        VLD     v0, s0, s2, 256
        VST     v0, s1, s2, -128
        VLD.BF16 v1, s4, s5, 0
        VST.BF16 v1, s6, s5, 0
        END
    """)
    unit, spm = make_vpu(words)
    rng = random.Random(18)
    source = bytes(rng.getrandbits(8) for _ in range(1024))
    spm.write(0x1000, source)
    spm.write(0x2000, b"\xEE" * 4096)
    assert run(unit, spm, [0x1000, 0x2300, 5, 3, 0x1040, 7, 0x2800]) == STATUS_OK
    out = spm.read(0x2000, 1024)
    for row in range(3):
        dest = 0x300 - 128 * row
        assert out[dest:dest + 20] == source[256 * row:256 * row + 20]
        assert out[dest + 20:dest + 128] == b"\xEE" * 108
    assert unit.sregs[0] == 0x1000 + 768 and unit.sregs[1] == 0x2300 - 384
    assert unit.vregs[0][5:] == [0] * 27
    assert spm.read(0x2800, 16) == source[0x40:0x4E] + b"\xEE\xEE"
    assert unit.vregs[1][:3] == [int.from_bytes(source[0x40 + 4 * i:0x44 + 4 * i], "little") for i in range(3)]
    assert unit.vregs[1][3] == int.from_bytes(source[0x4C:0x4E], "little") and unit.vregs[1][4:] == [0] * 28


def test_store_store_load_order_and_zero_count():
    words = vpu_asm.assemble("""
        VBCI v0, 1.0
        VBCI v1, 2.0
        VST  v0, s0, s1, 0
        VST  v1, s0, s2, 0
        VLD  v0, s0, s1, 0
        VST  v0, s3, s1, 0
        END
    """)
    unit, spm = make_vpu(words)
    spm.write(0x2000, b"\x55" * 128)
    assert run(unit, spm, [0x1000, 32, 0, 0x2000]) == STATUS_OK
    assert read_lanes(spm, 0x2000) == [ONE] * 32
    assert run(unit, spm, [0x1000, 32, 3, 0x2000]) == STATUS_OK
    assert read_lanes(spm, 0x2000) == [0x40000000] * 3 + [ONE] * 29


@pytest.mark.parametrize("build", ["small", "large"])
@pytest.mark.parametrize("address, ok", [(0x1010, False), (0x1020, True), ("edge", True), ("edge+32", False), (0xFFFFFFE0, False)])
def test_address_faults(build, address, ok):
    size = BUILDS[build]["elem_bytes"]
    address = {"edge": size - 128, "edge+32": size - 96}.get(address, address)
    for mnemonic in ("VLD v2, s0, s1, 64", "VST v3, s0, s1, 64"):
        words = vpu_asm.assemble(f"VBCI v3, 7\nSADDI s5, s5, 1\n{mnemonic}\nSADDI s5, s5, 1\nEND")
        unit, spm = make_vpu(words, build)
        unit.vregs[2] = [9] * 32
        status = run(unit, spm, [address, 0])
        assert status == (STATUS_OK if ok else STATUS_VPU_FAULT)
        assert unit.sregs[0] == ((address + 64) & 0xFFFFFFFF if ok else address)
        assert unit.sregs[5] == (2 if ok else 1)
        if not ok and mnemonic.startswith("VLD"):
            assert unit.vregs[2] == [9] * 32


def test_vld_address_register_same_number_as_destination():
    unit, spm = make_vpu(vpu_asm.assemble("VLD v0, s0, s1, 32\nEND"))
    write_lanes(spm, 0x1000, list(range(32)))
    assert run(unit, spm, [0x1000, 32]) == STATUS_OK
    assert unit.vregs[0] == list(range(32)) and unit.sregs[0] == 0x1020


def test_address_increment_wraps():
    unit, spm = make_vpu(vpu_asm.assemble("VLD v0, s0, s1, -64\nVST v0, s2, s1, -0x7FFFFFE0\nEND"))
    assert run(unit, spm, [0x20, 32, 0x40]) == STATUS_OK
    assert unit.sregs[0] == 0xFFFFFFE0 and unit.sregs[2] == 0x80000060


# Jobs

def vector_body(**fields):
    body = {"load": 0, "pm_addr": 0, "count": 0, "ucode_addr": 0}
    body.update(fields)
    return body


@pytest.mark.parametrize("build", ["small", "large"])
def test_program_load_invalid_rules(build):
    size = BUILDS[build]["elem_bytes"]
    invalid = [
        dict(count=0, pm_addr=0, ucode_addr=0),
        dict(count=4, pm_addr=2, ucode_addr=0),
        dict(count=5, pm_addr=1020, ucode_addr=0),
        dict(count=4, pm_addr=0, ucode_addr=16),
        dict(count=5, pm_addr=0, ucode_addr=size - 32),
        dict(count=0xFFFF, pm_addr=0, ucode_addr=0),
    ]
    valid = [
        dict(count=4, pm_addr=1020, ucode_addr=0),
        dict(count=5, pm_addr=0, ucode_addr=size - 64),
        dict(count=1024, pm_addr=0, ucode_addr=0),
    ]
    spm = Scratchpad(build)
    spm.write(size - 64, bytes(range(64)))
    for fields in invalid:
        unit = vpu.Vpu(build)
        assert unit.job(spm, vector_body(load=1, **fields))[0] == STATUS_INVALID, fields
        assert unit.program == [None] * 1024
    for fields in valid:
        unit = vpu.Vpu(build)
        assert unit.job(spm, vector_body(load=1, **fields))[0] == STATUS_OK, fields


def test_program_load_fills_whole_words():
    spm = Scratchpad("small")
    words = list(range(0x100, 0x108))
    spm.write(0x400, vpu_asm.to_bytes(words))
    unit = vpu.Vpu("small")
    assert unit.job(spm, vector_body(load=1, count=5, pm_addr=8, ucode_addr=0x400))[0] == STATUS_OK
    assert unit.program[8:16] == words and unit.program[16] is None and unit.program[7] is None


def make_model(build="small"):
    model = Model(build)
    assert model.write(ring_reg(0, RING_BASE_LO), 0x1000) == RESP_OKAY
    assert model.write(ring_reg(0, RING_SIZE), 3) == RESP_OKAY
    assert model.write(ring_reg(0, CQ_BASE_LO), 0x8000) == RESP_OKAY
    return model


def post(model, descriptors):
    for index, data in enumerate(descriptors):
        model.dram.write(0x1000 + 64 * index, data)
    assert model.write(ring_reg(0, RING_TAIL), len(descriptors)) == RESP_OKAY
    model.settle()
    return [(r.index, r.status) for r in model.records[0]]


def vector(load=0, pm_addr=0, count=0, ucode_addr=0, params=()):
    body = {"load": load, "pm_addr": pm_addr, "count": count, "ucode_addr": ucode_addr}
    body.update({f"param{i}": p for i, p in enumerate(params)})
    return desc.encode(desc.OP_VECTOR, body)


def test_vector_jobs_through_rings():
    model = make_model()
    program = vpu_asm.assemble("""
        VLD   v0, s0, s2, 0
        VRSUM v1, v0, s2
        VST   v1, s1, s2, 0
        SADD  s9, s8, s7
        VBCS  v2, s9
        VST   v2, s3, s2, 0
        END
        VST   v2, s3, s2, 1
    """)
    model.spm.write(0x4000, vpu_asm.to_bytes(program))
    write_lanes(model.spm, 0x1000, [f32_bits(float(i)) for i in range(32)])
    records = post(model, [
        vector(load=1, pm_addr=64, count=len(program), ucode_addr=0x4000),
        vector(pm_addr=64, params=[0x1000, 0x2000, 32, 0x3000, 0, 0, 0, 77]),
        vector(pm_addr=71, params=[0, 0, 32, 0x3010]),
    ])
    assert records == [(0, STATUS_OK), (1, STATUS_OK), (2, STATUS_VPU_FAULT)]
    assert read_lanes(model.spm, 0x2000) == [f32_bits(496.0)] * 32
    assert read_lanes(model.spm, 0x3000) == [77] * 32
    assert model.rings[0].halted


def test_vector_load_invalid_through_rings():
    model = make_model()
    assert post(model, [vector(load=1, pm_addr=0, count=0, ucode_addr=0x4000)]) == [(0, STATUS_INVALID)]


# Kernels against float64

def program(name):
    with open(os.path.join(PROGRAMS, name + ".s")) as handle:
        return vpu_asm.assemble(handle.read())


def test_softmax_program_against_float64():
    # Per element, the argument of exp2 carries about 2.4u|y| of error and exp2, the tree sum,
    # the reciprocal and the product add about 12u more, so 2^-17 relative leaves margin for
    # inputs in [-8, 8] (|y| <= 23.1)
    bound = 2.0 ** -17
    rng = random.Random(19)
    unit, spm = make_vpu(program("softmax"))
    rows = 64
    for width in (1, 2, 7, 31, 32):
        data = [[f32_bits(rng.uniform(-8, 8)) for _ in range(32)] for _ in range(rows)]
        for row, lanes in enumerate(data):
            write_lanes(spm, 0x1000 + 128 * row, lanes)
        spm.write(0x8000, b"\xEE" * 128 * rows)
        assert run(unit, spm, [0x1000, 0x8000, width, rows]) == STATUS_OK
        for row, lanes in enumerate(data):
            x = np.array([f32_value(b) for b in lanes[:width]], dtype=np.float64)
            expected = np.exp(x - x.max()) / np.exp(x - x.max()).sum()
            got = np.array([f32_value(b) for b in read_lanes(spm, 0x8000 + 128 * row, width)])
            assert np.all(np.abs(got - expected) <= bound * expected), (width, row)
            assert spm.read(0x8000 + 128 * row + 4 * width, 128 - 4 * width) == b"\xEE" * (128 - 4 * width)


def test_layernorm_program_against_float64():
    # Absolute bound of 2^-16 (|gamma| + |beta|) for rows whose deviation is not small against their
    # mean: the rounding of the mean and of x - mean gives about 8u |x|max / sigma, the variance and
    # VRSQRT about 6u relative on the normalized value
    bound = 2.0 ** -16
    rng = random.Random(20)
    unit, spm = make_vpu(program("layernorm"))
    rows = 32
    epsilon = f32_bits(1e-5)
    for width in (4, 17, 32):
        gamma = [f32_bits(rng.uniform(0.5, 2.0)) for _ in range(32)]
        beta = [f32_bits(rng.uniform(-1, 1)) for _ in range(32)]
        write_lanes(spm, 0x6000, gamma)
        write_lanes(spm, 0x6080, beta)
        data = [[f32_bits(rng.uniform(-4, 4)) for _ in range(32)] for _ in range(rows)]
        for row, lanes in enumerate(data):
            write_lanes(spm, 0x1000 + 128 * row, lanes)
        inverse = f32_bits(1.0 / width)
        assert run(unit, spm, [0x1000, 0x8000, width, rows, 0x6000, 0x6080, inverse, epsilon]) == STATUS_OK
        g = np.array([f32_value(b) for b in gamma[:width]])
        bt = np.array([f32_value(b) for b in beta[:width]])
        for row, lanes in enumerate(data):
            x = np.array([f32_value(b) for b in lanes[:width]], dtype=np.float64)
            norm = (x - x.mean()) / np.sqrt(x.var() + f32_value(epsilon))
            expected = norm * g + bt
            got = np.array([f32_value(b) for b in read_lanes(spm, 0x8000 + 128 * row, width)])
            assert np.all(np.abs(got - expected) <= bound * (np.abs(g) + np.abs(bt))), (width, row)


def test_softmax_job_chain_from_dram():
    rows, width = 4, 20
    rng = random.Random(21)
    data = [[f32_bits(rng.uniform(-8, 8)) for _ in range(32)] for _ in range(rows)]
    words = program("softmax")
    case = Case("vpu_softmax")
    case.load(0x20000, vpu_asm.to_bytes(words + [0] * (-len(words) % 4)))
    case.load(0x21000, b"".join(b.to_bytes(4, "little") for lanes in data for b in lanes))

    # Loads, program load and run, store, ordered by semaphores
    move = {"count1": 1, "count2": 1, "count3": 1}
    descriptors = [
        desc.encode(desc.OP_LOAD, dict(move, dram_addr=0x20000, spm_addr=0x4000, row_len=128), signals=[(0, 1)]),
        desc.encode(desc.OP_LOAD, dict(move, dram_addr=0x21000, spm_addr=0x1000, row_len=128 * rows), signals=[(1, 1)]),
        desc.encode(desc.OP_VECTOR, {"load": 1, "pm_addr": 0, "count": len(words), "ucode_addr": 0x4000}, waits=[(0, 1)]),
        desc.encode(desc.OP_VECTOR, {"load": 0, "param0": 0x1000, "param1": 0x8000, "param2": width, "param3": rows},
                    waits=[(1, 1)], signals=[(2, 1)]),
        desc.encode(desc.OP_STORE, dict(move, dram_addr=0x30000, spm_addr=0x8000, row_len=128 * rows), waits=[(2, 1)]),
    ]
    for index, data_bytes in enumerate(descriptors):
        case.load(0x1000 + 64 * index, data_bytes)
    case.write(ring_reg(0, RING_BASE_LO), 0x1000)
    case.write(ring_reg(0, RING_SIZE), 3)
    case.write(ring_reg(0, CQ_BASE_LO), 0x8000)
    case.write(ring_reg(0, RING_TAIL), len(descriptors))
    case.wait_idle()
    outcome = evaluate(case)

    assert [r[2] for r in outcome.records] == [STATUS_OK] * len(descriptors)
    for row, lanes in enumerate(data):
        x = np.array([f32_value(b) for b in lanes[:width]])
        expected = np.exp(x - x.max()) / np.exp(x - x.max()).sum()
        got = [int.from_bytes(bytes(outcome.image[0x30000 + 128 * row + 4 * i + k] for k in range(4)), "little")
               for i in range(width)]
        assert np.all(np.abs(np.array([f32_value(b) for b in got]) - expected) <= 2.0 ** -17 * expected)
