"""Instruction-level model of the vector unit."""

from dataclasses import dataclass

import numpy as np

from . import vpu_func
from .memory import BUILDS

STATUS_OK = 0x00
STATUS_INVALID = 0x01
STATUS_VPU_FAULT = 0x07

LANES = 32
BF16_LANES = 64
VREGS = 16
SREGS = 16
PARAMS = 8
PM_DEPTH = 1024
PM_WORD_INSTRS = 4
SPM_WORD_BYTES = 32
VECTOR_BYTES = 128
LOOP_DEPTH = 2
MASK32 = 0xFFFFFFFF

# Opcodes
OP_NOP = 0x00
OP_END = 0x01
OP_LOOP = 0x02
OP_SLI = 0x08
OP_SADD = 0x09
OP_SSUB = 0x0A
OP_SADDI = 0x0B
OP_SSHLI = 0x0C
OP_SSHRI = 0x0D
OP_VLD = 0x10
OP_VST = 0x11
OP_VADD = 0x20
OP_VSUB = 0x21
OP_VMUL = 0x22
OP_VFMA = 0x23
OP_VMIN = 0x24
OP_VMAX = 0x25
OP_VCMPLT = 0x26
OP_VCMPLE = 0x27
OP_VCMPEQ = 0x28
OP_VSEL = 0x29
OP_VBCS = 0x2A
OP_VBCI = 0x2B
OP_VCVTBF = 0x30
OP_VCVTF = 0x31
OP_VEXP2 = 0x38
OP_VRCP = 0x39
OP_VRSQRT = 0x3A
OP_VRSUM = 0x40
OP_VRMAX = 0x41

MNEMONICS = {
    OP_NOP: "NOP", OP_END: "END", OP_LOOP: "LOOP",
    OP_SLI: "SLI", OP_SADD: "SADD", OP_SSUB: "SSUB", OP_SADDI: "SADDI", OP_SSHLI: "SSHLI", OP_SSHRI: "SSHRI",
    OP_VLD: "VLD", OP_VST: "VST",
    OP_VADD: "VADD", OP_VSUB: "VSUB", OP_VMUL: "VMUL", OP_VFMA: "VFMA",
    OP_VMIN: "VMIN", OP_VMAX: "VMAX", OP_VCMPLT: "VCMPLT", OP_VCMPLE: "VCMPLE", OP_VCMPEQ: "VCMPEQ",
    OP_VSEL: "VSEL", OP_VBCS: "VBCS", OP_VBCI: "VBCI", OP_VCVTBF: "VCVTBF", OP_VCVTF: "VCVTF",
    OP_VEXP2: "VEXP2", OP_VRCP: "VRCP", OP_VRSQRT: "VRSQRT", OP_VRSUM: "VRSUM", OP_VRMAX: "VRMAX",
}
BF16_FORMS = {
    OP_VLD, OP_VST, OP_VADD, OP_VSUB, OP_VMUL, OP_VFMA, OP_VMIN, OP_VMAX, OP_VCMPLT, OP_VCMPLE,
    OP_VCMPEQ, OP_VSEL, OP_VBCS, OP_VBCI, OP_VCVTBF,
}

# FP32 constants
FP32_ONE = 0x3F800000
FP32_NEG_ZERO = 0x80000000
FP32_POS_INF = 0x7F800000
FP32_NEG_INF = 0xFF800000
FP32_QNAN = 0x7FC00000
BF16_QNAN = 0x7FC0
BF16_ONE = 0x3F80
BF16_NEG_ZERO = 0x8000



@dataclass(frozen=True)
class Format:
    width: int
    fraction_bits: int
    qnan: int

    @property
    def sign_bit(self):
        return 1 << (self.width - 1)

    @property
    def exponent_mask(self):
        return ((1 << (self.width - 1)) - 1) ^ ((1 << self.fraction_bits) - 1)

    @property
    def min_exponent(self):
        """Exponent of the least significant bit of a subnormal."""
        return -126 - self.fraction_bits


FP32 = Format(32, 23, FP32_QNAN)
BF16 = Format(16, 7, BF16_QNAN)

ZERO, FINITE, INF, NAN = range(4)


class UndefinedProgram(Exception):
    """The run reached a program memory entry that holds no defined instruction."""


class StepLimit(Exception):
    """A run took more instructions than the model was allowed to execute."""


class Fault(Exception):
    """An instruction faulted and had no effect."""


# Exact floating-point arithmetic

def unpack(bits, fmt=FP32):
    """(kind, sign, magnitude, exponent) with value = magnitude * 2^exponent."""
    sign = (bits >> (fmt.width - 1)) & 1
    biased = (bits & fmt.exponent_mask) >> fmt.fraction_bits
    fraction = bits & ((1 << fmt.fraction_bits) - 1)
    if biased == (fmt.exponent_mask >> fmt.fraction_bits):
        return (NAN if fraction else INF), sign, 0, 0
    if biased == 0:
        return (FINITE if fraction else ZERO), sign, fraction, fmt.min_exponent
    return FINITE, sign, fraction | (1 << fmt.fraction_bits), biased - 127 - fmt.fraction_bits


def round_pack(sign, magnitude, exponent, fmt=FP32):
    """Bits of magnitude * 2^exponent rounded to nearest even, with subnormals and overflow to infinity."""
    sign_bits = fmt.sign_bit if sign else 0
    if magnitude == 0:
        return sign_bits
    top = exponent + magnitude.bit_length() - 1
    lsb = max(top - fmt.fraction_bits, fmt.min_exponent)

    # Align to the result LSB
    if lsb <= exponent:
        significand = magnitude << (exponent - lsb)
    else:
        shift = lsb - exponent
        significand = magnitude >> shift
        rest = magnitude & ((1 << shift) - 1)
        half = 1 << (shift - 1)
        if rest > half or (rest == half and significand & 1):
            significand += 1
        if significand >> (fmt.fraction_bits + 1):
            significand >>= 1
            lsb += 1

    # Pack
    if significand < 1 << fmt.fraction_bits:
        return sign_bits | significand
    biased = lsb - fmt.min_exponent + 1
    if biased >= (fmt.exponent_mask >> fmt.fraction_bits):
        return sign_bits | fmt.exponent_mask
    return sign_bits | (biased << fmt.fraction_bits) | (significand & ((1 << fmt.fraction_bits) - 1))


def fma(a, b, c, fmt=FP32, scale=0):
    """Bits of (a * b + c) * 2^scale with one rounding."""
    kind_a, sign_a, mag_a, exp_a = unpack(a, fmt)
    kind_b, sign_b, mag_b, exp_b = unpack(b, fmt)
    kind_c, sign_c, mag_c, exp_c = unpack(c, fmt)
    product_sign = sign_a ^ sign_b
    infinity = fmt.exponent_mask

    # Specials
    if NAN in (kind_a, kind_b, kind_c):
        return fmt.qnan
    if INF in (kind_a, kind_b):
        if ZERO in (kind_a, kind_b):
            return fmt.qnan
        if kind_c == INF and sign_c != product_sign:
            return fmt.qnan
        return (fmt.sign_bit if product_sign else 0) | infinity
    if kind_c == INF:
        return (fmt.sign_bit if sign_c else 0) | infinity

    # Exact sum
    product = mag_a * mag_b * (-1 if product_sign else 1)
    addend = mag_c * (-1 if sign_c else 1)
    exp_p = exp_a + exp_b
    exponent = min(exp_p, exp_c)
    total = (product << (exp_p - exponent)) + (addend << (exp_c - exponent))
    if total == 0:
        both_zero = product == 0 and addend == 0
        negative = both_zero and product_sign and sign_c
        return fmt.sign_bit if negative else 0
    return round_pack(total < 0, abs(total), exponent + scale, fmt)


def negate(bits, fmt=FP32):
    return bits ^ fmt.sign_bit


def add(a, b, fmt=FP32):
    return fma(a, FP32_ONE if fmt is FP32 else BF16_ONE, b, fmt)


def sub(a, b, fmt=FP32):
    return add(a, negate(b, fmt), fmt)


def mul(a, b, fmt=FP32):
    return fma(a, b, FP32_NEG_ZERO if fmt is FP32 else BF16_NEG_ZERO, fmt)


def is_nan(bits, fmt=FP32):
    return unpack(bits, fmt)[0] == NAN


def _order_key(bits):
    """Integer that orders FP32 values, with -0 below +0."""
    return -(bits & 0x7FFFFFFF) - 1 if bits >> 31 else bits


def vmin(a, b, fmt=FP32):
    if is_nan(a, fmt) or is_nan(b, fmt):
        return fmt.qnan
    shift = 32 - fmt.width
    return a if _order_key(a << shift) <= _order_key(b << shift) else b


def vmax(a, b, fmt=FP32):
    if is_nan(a, fmt) or is_nan(b, fmt):
        return fmt.qnan
    shift = 32 - fmt.width
    return a if _order_key(a << shift) >= _order_key(b << shift) else b


def _compare_key(bits):
    """Integer that orders FP32 values, with -0 equal to +0."""
    magnitude = bits & 0x7FFFFFFF
    return -magnitude if bits >> 31 else magnitude


def less(a, b, fmt=FP32):
    shift = 32 - fmt.width
    return not (is_nan(a, fmt) or is_nan(b, fmt)) and _compare_key(a << shift) < _compare_key(b << shift)


def less_equal(a, b, fmt=FP32):
    shift = 32 - fmt.width
    return not (is_nan(a, fmt) or is_nan(b, fmt)) and _compare_key(a << shift) <= _compare_key(b << shift)


def equal(a, b, fmt=FP32):
    shift = 32 - fmt.width
    return not (is_nan(a, fmt) or is_nan(b, fmt)) and _compare_key(a << shift) == _compare_key(b << shift)


def to_bf16(bits):
    kind, sign, magnitude, exponent = unpack(bits)
    if kind == NAN:
        return BF16_QNAN
    if kind == INF:
        return (BF16.sign_bit if sign else 0) | BF16.exponent_mask
    return round_pack(sign, magnitude, exponent, BF16)


def from_bf16(bits):
    if unpack(bits, BF16)[0] == NAN:
        return FP32_QNAN
    return (bits & 0xFFFF) << 16


# Transcendental functions, evaluated on arrays by the function unit's model

def rcp(x):
    return int(vpu_func.rcp_array(np.array([x]))[0])


def rsqrt(x):
    return int(vpu_func.rsqrt_array(np.array([x]))[0])


def exp2(x):
    return int(vpu_func.exp2_array(np.array([x]))[0])


FUNCTION_ARRAYS = {OP_VEXP2: vpu_func.exp2_array, OP_VRCP: vpu_func.rcp_array, OP_VRSQRT: vpu_func.rsqrt_array}


# Reductions

def reduce_lanes(lanes, count, op):
    identity = FP32_NEG_ZERO if op == OP_VRSUM else FP32_NEG_INF
    combine = add if op == OP_VRSUM else vmax
    x = [lane if i < count else identity for i, lane in enumerate(lanes)]
    width = LANES // 2
    while width:
        x = [combine(x[i], x[i + width]) for i in range(width)]
        width //= 2
    return x[0]


# Instructions

@dataclass(frozen=True)
class Instruction:
    op: int
    bf16: bool
    rd: int
    ra: int
    rb: int
    rc: int
    imm: int

    @property
    def simm(self):
        return self.imm - (1 << 32) if self.imm >> 31 else self.imm


def decode(word):
    """Fields of a 64-bit instruction, or None when it is illegal."""
    op = word & 0xFF
    bf16 = bool((word >> 8) & 1)
    if op not in MNEMONICS or (bf16 and op not in BF16_FORMS):
        return None
    return Instruction(op, bf16, (word >> 16) & 0xF, (word >> 20) & 0xF, (word >> 24) & 0xF, (word >> 28) & 0xF, word >> 32)


def encode(op, rd=0, ra=0, rb=0, rc=0, imm=0, bf16=False):
    return op | (int(bf16) << 8) | (rd << 16) | (ra << 20) | (rb << 24) | (rc << 28) | ((imm & MASK32) << 32)


def split_bf16(lanes):
    out = []
    for lane in lanes:
        out += [lane & 0xFFFF, lane >> 16]
    return out


def join_bf16(halves):
    return [halves[2 * i] | (halves[2 * i + 1] << 16) for i in range(LANES)]


@dataclass
class Loop:
    start: int
    end: int
    remaining: int


class Vpu:
    """Program memory and register files, kept from job to job like the unit's own state."""

    def __init__(self, build="small", step_limit=20_000_000):
        self.elem_bytes = BUILDS[build]["elem_bytes"]
        self.program = [None] * PM_DEPTH
        self.vregs = [[0] * LANES for _ in range(VREGS)]
        self.vdefined = [False] * VREGS
        self.sregs = [0] * SREGS
        self.step_limit = step_limit

    def reset(self):
        """A reset keeps neither the program memory nor the vector registers."""
        self.program = [None] * PM_DEPTH
        self.vdefined = [False] * VREGS

    # Jobs

    def job(self, spm, body):
        """Returns (status, scratchpad bytes read, scratchpad bytes written)."""
        if body["load"]:
            return self.load(spm, body)
        params = [body[f"param{i}"] for i in range(PARAMS)]
        return self.run(spm, body["pm_addr"], params)

    def load_valid(self, body):
        count, pm_addr, ucode_addr = body["count"], body["pm_addr"], body["ucode_addr"]
        words = -(-count // PM_WORD_INSTRS)
        return (count != 0 and pm_addr % PM_WORD_INSTRS == 0 and pm_addr + count <= PM_DEPTH
                and ucode_addr % SPM_WORD_BYTES == 0 and ucode_addr + SPM_WORD_BYTES * words <= self.elem_bytes)

    def load(self, spm, body):
        if not self.load_valid(body):
            return STATUS_INVALID, set(), set()
        words = -(-body["count"] // PM_WORD_INSTRS)
        reads = set()
        for word in range(words):
            base = body["ucode_addr"] + SPM_WORD_BYTES * word
            data = spm.read(base, SPM_WORD_BYTES)
            for i in range(PM_WORD_INSTRS):
                addrs = range(base + 8 * i, base + 8 * i + 8)
                reads.update(spm.canonical(a) for a in addrs)
                instr = int.from_bytes(data[8 * i:8 * i + 8], "little")
                self.program[body["pm_addr"] + PM_WORD_INSTRS * word + i] = None if spm.is_undefined(addrs) else instr
        return STATUS_OK, reads, set()

    def run(self, spm, start, params):
        self.sregs = [p & MASK32 for p in params] + [0] * (SREGS - PARAMS)
        self.reads, self.writes = set(), set()
        self.executed = 0
        status = STATUS_OK if self._execute(spm, start) else STATUS_VPU_FAULT
        return status, self.reads, self.writes

    # Sequencing

    def _execute(self, spm, pc):
        """Runs from pc; True at END, False at a fault."""
        loops = []
        while True:
            if pc >= PM_DEPTH:
                return False
            word = self.program[pc]
            if word is None:
                raise UndefinedProgram(f"program memory entry {pc} was never loaded with defined data")
            self.executed += 1
            if self.executed > self.step_limit:
                raise StepLimit(f"more than {self.step_limit} instructions")
            instr = decode(word)
            if instr is None:
                return False
            if instr.op == OP_END:
                return True

            last = pc
            if instr.op == OP_LOOP:
                length = instr.imm & 0x3FF
                end = pc + length
                if length == 0 or end >= PM_DEPTH or len(loops) == LOOP_DEPTH or (loops and end > loops[-1].end):
                    return False
                count = self.sregs[instr.ra]
                if count:
                    loops.append(Loop(pc + 1, end, count))
                else:
                    # A skipped body counts as finished, so an enclosing loop that ends with it turns round
                    last = end
            else:
                try:
                    self._issue(spm, instr)
                except Fault:
                    return False

            # Back edges
            pc = last + 1
            while loops and loops[-1].end == last:
                loops[-1].remaining -= 1
                if loops[-1].remaining:
                    pc = loops[-1].start
                    break
                loops.pop()

    # Execution

    def _issue(self, spm, instr):
        op, s = instr.op, self.sregs
        if op == OP_NOP:
            return
        if op == OP_SLI:
            s[instr.rd] = instr.imm
        elif op == OP_SADD:
            s[instr.rd] = (s[instr.ra] + s[instr.rb]) & MASK32
        elif op == OP_SSUB:
            s[instr.rd] = (s[instr.ra] - s[instr.rb]) & MASK32
        elif op == OP_SADDI:
            s[instr.rd] = (s[instr.ra] + instr.imm) & MASK32
        elif op == OP_SSHLI:
            s[instr.rd] = (s[instr.ra] << (instr.imm & 31)) & MASK32
        elif op == OP_SSHRI:
            s[instr.rd] = s[instr.ra] >> (instr.imm & 31)
        elif op == OP_VLD:
            self._load(spm, instr)
        elif op == OP_VST:
            self._store(spm, instr)
        else:
            self._vector(instr)

    def _check_address(self, addr):
        if addr % SPM_WORD_BYTES or addr + VECTOR_BYTES > self.elem_bytes:
            raise Fault()

    def _lane_bytes(self, instr):
        count = self.sregs[instr.rb]
        lane_size = 2 if instr.bf16 else 4
        return min(count, VECTOR_BYTES // lane_size) * lane_size

    def _load(self, spm, instr):
        addr = self.sregs[instr.ra]
        self._check_address(addr)
        kept = self._lane_bytes(instr)
        data = spm.read(addr, kept) + bytes(VECTOR_BYTES - kept)
        self.reads.update(spm.canonical(addr + i) for i in range(VECTOR_BYTES))
        self.vregs[instr.rd] = [int.from_bytes(data[4 * i:4 * i + 4], "little") for i in range(LANES)]
        self.vdefined[instr.rd] = not spm.is_undefined(range(addr, addr + kept))
        self.sregs[instr.ra] = (addr + instr.imm) & MASK32

    def _store(self, spm, instr):
        addr = self.sregs[instr.ra]
        self._check_address(addr)
        kept = self._lane_bytes(instr)
        data = b"".join(lane.to_bytes(4, "little") for lane in self.vregs[instr.rd])[:kept]
        spm.write(addr, data)
        written = {spm.canonical(addr + i) for i in range(kept)}
        if not self.vdefined[instr.rd]:
            spm.mark_undefined(written)
        self.writes.update(written)
        self.sregs[instr.ra] = (addr + instr.imm) & MASK32

    def _vector(self, instr):
        op, v = instr.op, self.vregs
        va, vb, vc = v[instr.ra], v[instr.rb], v[instr.rc]
        sources = {
            OP_VBCS: (), OP_VBCI: (),
            OP_VCVTBF: (instr.ra, instr.rb) if instr.bf16 else (instr.ra,),
            OP_VCVTF: (instr.ra,), OP_VEXP2: (instr.ra,), OP_VRCP: (instr.ra,),
            OP_VRSQRT: (instr.ra,), OP_VRSUM: (instr.ra,), OP_VRMAX: (instr.ra,),
            OP_VFMA: (instr.ra, instr.rb, instr.rc), OP_VSEL: (instr.ra, instr.rb, instr.rc),
        }.get(op, (instr.ra, instr.rb))
        defined = all(self.vdefined[r] for r in sources)

        if op == OP_VSEL:
            result = [(c & a) | (~c & b & MASK32) for a, b, c in zip(va, vb, vc)]
        elif op == OP_VCVTBF:
            upper = [to_bf16(lane) for lane in vb] if instr.bf16 else [0] * LANES
            result = join_bf16([to_bf16(lane) for lane in va] + upper)
        elif instr.bf16 and op in (OP_VBCS, OP_VBCI):
            half = (self.sregs[instr.ra] if op == OP_VBCS else instr.imm) & 0xFFFF
            result = [half | (half << 16)] * LANES
        elif instr.bf16:
            a, b, c = split_bf16(va), split_bf16(vb), split_bf16(vc)
            true = 0xFFFF
            lanes = {
                OP_VADD: lambda i: add(a[i], b[i], BF16),
                OP_VSUB: lambda i: sub(a[i], b[i], BF16),
                OP_VMUL: lambda i: mul(a[i], b[i], BF16),
                OP_VFMA: lambda i: fma(a[i], b[i], c[i], BF16),
                OP_VMIN: lambda i: vmin(a[i], b[i], BF16),
                OP_VMAX: lambda i: vmax(a[i], b[i], BF16),
                OP_VCMPLT: lambda i: true if less(a[i], b[i], BF16) else 0,
                OP_VCMPLE: lambda i: true if less_equal(a[i], b[i], BF16) else 0,
                OP_VCMPEQ: lambda i: true if equal(a[i], b[i], BF16) else 0,
            }[op]
            result = join_bf16([lanes(i) for i in range(BF16_LANES)])
        elif op in (OP_VRSUM, OP_VRMAX):
            result = [reduce_lanes(va, self.sregs[instr.rb], op)] * LANES
        elif op in FUNCTION_ARRAYS:
            result = [int(x) for x in FUNCTION_ARRAYS[op](np.array(va, dtype=np.uint32))]
        elif op == OP_VCVTF:
            halves = split_bf16(va)
            base = LANES * (instr.imm & 1)
            result = [from_bf16(halves[base + i]) for i in range(LANES)]
        elif op == OP_VBCS:
            result = [self.sregs[instr.ra]] * LANES
        elif op == OP_VBCI:
            result = [instr.imm] * LANES
        else:
            function = {
                OP_VADD: add, OP_VSUB: sub, OP_VMUL: mul,
                OP_VFMA: fma, OP_VMIN: vmin, OP_VMAX: vmax,
                OP_VCMPLT: lambda a, b: MASK32 if less(a, b) else 0,
                OP_VCMPLE: lambda a, b: MASK32 if less_equal(a, b) else 0,
                OP_VCMPEQ: lambda a, b: MASK32 if equal(a, b) else 0,
            }[op]
            arity = len(sources)
            result = [function(*operands[:arity]) for operands in zip(va, vb, vc)]

        v[instr.rd] = result
        self.vdefined[instr.rd] = defined
