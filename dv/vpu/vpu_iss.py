"""Instruction-level model of the vector unit, written from doc/vector_unit.rst."""

import struct

import softfloatpy as sf

import asm
import vpu_ref as ref

STATUS_OK = 0x00
STATUS_INVALID = 0x01
STATUS_VPU_FAULT = 0x07
ELEM_BYTES = {"small": 256 * 1024, "large": 1024 * 1024}
PM_DEPTH = 1024
LANES = 32
OP = asm.OPCODES
BF16_OPS = {OP["VLD"], OP["VST"], OP["VADD"], OP["VSUB"], OP["VMUL"], OP["VFMA"]}
MASK32 = 0xFFFFFFFF


def _f32(bits):
    return sf.Float32.from_bytes(struct.pack(">I", bits))


def _bits(value):
    return struct.unpack(">I", value.to_bytes())[0]


def _canon(bits):
    return ref.FP32_QNAN if ref.is_nan(bits) else bits


def sf_add(a, b):
    return _canon(_bits(sf.f32_add(_f32(a), _f32(b))))


def sf_sub(a, b):
    return _canon(_bits(sf.f32_sub(_f32(a), _f32(b))))


def sf_mul(a, b):
    return _canon(_bits(sf.f32_mul(_f32(a), _f32(b))))


def sf_fma(a, b, c):
    return _canon(_bits(sf.f32_mul_add(_f32(a), _f32(b), _f32(c))))


def _key(bits):
    return (~bits & MASK32) if bits >> 31 else (bits | 0x80000000)


def vmin(a, b):
    if ref.is_nan(a) or ref.is_nan(b):
        return ref.FP32_QNAN
    return a if _key(a) <= _key(b) else b


def vmax(a, b):
    if ref.is_nan(a) or ref.is_nan(b):
        return ref.FP32_QNAN
    return a if _key(a) >= _key(b) else b


def compare(a, b, relation):
    if ref.is_nan(a) or ref.is_nan(b):
        return 0
    both_zero = ref.is_zero(a) and ref.is_zero(b)
    equal = both_zero or a == b
    less = not both_zero and _key(a) < _key(b)
    result = {"lt": less, "le": less or equal, "eq": equal}[relation]
    return MASK32 if result else 0


def split32(vector):
    return [(vector >> (32 * i)) & MASK32 for i in range(32)]


def split16(vector):
    return [(vector >> (16 * i)) & 0xFFFF for i in range(64)]


def join32(lanes):
    value = 0
    for i, lane in enumerate(lanes):
        value |= (lane & MASK32) << (32 * i)
    return value


def join16(lanes):
    value = 0
    for i, lane in enumerate(lanes):
        value |= (lane & 0xFFFF) << (16 * i)
    return value


def reduce_tree(lanes, combine):
    values = list(lanes)
    width = 16
    while width >= 1:
        for i in range(width):
            values[i] = combine(values[i], values[i + width])
        width //= 2
    return values[0]


class Fault(Exception):
    pass


class VectorUnit:
    """Program memory, registers and the scratchpad image (word address to 256-bit int)."""

    def __init__(self, build="small"):
        self.elem_bytes = ELEM_BYTES[build]
        self.pm = [None] * PM_DEPTH
        self.vreg = [None] * 16
        self.memory = {}
        self.steps = 0

    # Scratchpad bytes
    def read_bytes(self, address, length):
        data = 0
        for offset in range(0, length, 32):
            word = self.memory.get((address + offset) >> 5, 0)
            data |= word << (8 * offset)
        return data

    def write_bytes(self, address, data, byte_mask):
        for w in range(4):
            word_mask = (byte_mask >> (32 * w)) & MASK32
            if not word_mask:
                continue
            waddr = (address >> 5) + w
            old = self.memory.get(waddr, 0)
            new = (data >> (256 * w)) & ((1 << 256) - 1)
            for b in range(32):
                if word_mask >> b & 1:
                    old = (old & ~(0xFF << (8 * b))) | (new & (0xFF << (8 * b)))
            self.memory[waddr] = old

    # Jobs
    def program_load(self, pm_addr, count, ucode_addr):
        words = (count + 3) // 4
        if (count == 0 or pm_addr % 4 or pm_addr + count > PM_DEPTH or ucode_addr % 32
                or ucode_addr + 32 * words > self.elem_bytes):
            return STATUS_INVALID
        for w in range(words):
            word = self.memory.get((ucode_addr >> 5) + w, 0)
            for i in range(4):
                self.pm[pm_addr + 4 * w + i] = (word >> (64 * i)) & ((1 << 64) - 1)
        return STATUS_OK

    def run(self, pm_addr, params, step_limit=200000):
        self.sreg = list(params) + [0] * 8
        self.loops = []
        pc = pm_addr
        while True:
            self.steps += 1
            if self.steps > step_limit:
                raise RuntimeError("program does not end")
            if pc >= PM_DEPTH:
                return STATUS_VPU_FAULT
            word = self.pm[pc]
            if word is None:
                raise RuntimeError("program memory entry %d was never loaded" % pc)
            try:
                result = self.execute(pc, word)
            except Fault:
                return STATUS_VPU_FAULT
            if result is None:
                return STATUS_OK
            pc = result

    def advance(self, position):
        """Next pc after the instruction at position, with loop back edges."""
        if self.loops and position == self.loops[-1]["finish"]:
            inner = self.loops[-1]
            if inner["remaining"] > 1:
                inner["remaining"] -= 1
                return inner["start"]
            self.loops.pop()
            if self.loops and position == self.loops[-1]["finish"]:
                outer = self.loops[-1]
                if outer["remaining"] > 1:
                    outer["remaining"] -= 1
                    return outer["start"]
                self.loops.pop()
        return position + 1

    def vector(self, index):
        value = self.vreg[index]
        if value is None:
            raise RuntimeError("vector register v%d read before it was written" % index)
        return value

    def check_address(self, address):
        if address % 32 or address + 128 > self.elem_bytes:
            raise Fault()

    def execute(self, pc, word):
        op = word & 0xFF
        bf16 = (word >> 8) & 1
        rd = (word >> 16) & 15
        ra = (word >> 20) & 15
        rb = (word >> 24) & 15
        rc = (word >> 28) & 15
        imm = (word >> 32) & MASK32
        if op not in OP.values() or (bf16 and op not in BF16_OPS):
            raise Fault()
        s = self.sreg

        if op == OP["END"]:
            return None
        if op == OP["NOP"]:
            return self.advance(pc)
        if op == OP["LOOP"]:
            length = imm & 0x3FF
            finish = pc + length
            if (length == 0 or finish >= PM_DEPTH or len(self.loops) == 2
                    or (self.loops and finish > self.loops[-1]["finish"])):
                raise Fault()
            if s[ra] == 0:
                return self.advance(finish)
            self.loops.append({"start": pc + 1, "finish": finish, "remaining": s[ra]})
            return pc + 1

        scalar_ops = {
            OP["SLI"]: lambda: imm,
            OP["SADD"]: lambda: s[ra] + s[rb],
            OP["SSUB"]: lambda: s[ra] - s[rb],
            OP["SADDI"]: lambda: s[ra] + imm,
            OP["SSHLI"]: lambda: s[ra] << (imm & 31),
            OP["SSHRI"]: lambda: s[ra] >> (imm & 31),
        }
        if op in scalar_ops:
            s[rd] = scalar_ops[op]() & MASK32
            return self.advance(pc)

        if op in (OP["VLD"], OP["VST"]):
            address = s[ra]
            self.check_address(address)
            count = s[rb]
            lane_bytes = 2 if bf16 else 4
            byte_mask = 0
            for b in range(128):
                if count > b // lane_bytes:
                    byte_mask |= 1 << b
            if op == OP["VLD"]:
                data = self.read_bytes(address, 128)
                keep = 0
                for b in range(128):
                    if byte_mask >> b & 1:
                        keep |= 0xFF << (8 * b)
                self.vreg[rd] = data & keep
            else:
                self.write_bytes(address, self.vector(rd), byte_mask)
            s[ra] = (address + imm) & MASK32
            return self.advance(pc)

        self.vreg[rd] = self.vector_op(op, bf16, ra, rb, rc, imm, s)
        return self.advance(pc)

    def vector_op(self, op, bf16, ra, rb, rc, imm, s):
        if op == OP["VBCS"]:
            return join32([s[ra]] * LANES)
        if op == OP["VBCI"]:
            return join32([imm] * LANES)
        va = self.vector(ra)
        if bf16:
            vb = self.vector(rb)
            vc = self.vector(rc) if op == OP["VFMA"] else 0
            name = {OP["VADD"]: "add", OP["VSUB"]: "sub", OP["VMUL"]: "mul", OP["VFMA"]: "fma"}
            return join16([ref.bf16_op(a, b, c, name[op])
                           for a, b, c in zip(split16(va), split16(vb), split16(vc))])
        a = split32(va)
        if op == OP["VCVTBF"]:
            return join16([ref.to_bf16(x) for x in a] + [0] * 32)
        if op == OP["VCVTF"]:
            half = split16(va)[32 * (imm & 1):32 * (imm & 1) + 32]
            return join32([_canon(h << 16) for h in half])
        unary = {OP["VEXP2"]: ref.exp2, OP["VRCP"]: ref.recip, OP["VRSQRT"]: ref.rsqrt}
        if op in unary:
            return join32([unary[op](x) for x in a])
        if op in (OP["VRSUM"], OP["VRMAX"]):
            count = s[rb]
            identity = ref.FP32_NEG_ZERO if op == OP["VRSUM"] else 0xFF800000
            lanes = [x if i < count else identity for i, x in enumerate(a)]
            combine = sf_add if op == OP["VRSUM"] else vmax
            return join32([reduce_tree(lanes, combine)] * LANES)
        b = split32(self.vector(rb))
        if op == OP["VFMA"]:
            c = split32(self.vector(rc))
            return join32([sf_fma(x, y, z) for x, y, z in zip(a, b, c)])
        if op == OP["VSEL"]:
            c = split32(self.vector(rc))
            return join32([(z & x) | (~z & y & MASK32) for x, y, z in zip(a, b, c)])
        binary = {
            OP["VADD"]: sf_add, OP["VSUB"]: sf_sub, OP["VMUL"]: sf_mul,
            OP["VMIN"]: vmin, OP["VMAX"]: vmax,
            OP["VCMPLT"]: lambda x, y: compare(x, y, "lt"),
            OP["VCMPLE"]: lambda x, y: compare(x, y, "le"),
            OP["VCMPEQ"]: lambda x, y: compare(x, y, "eq"),
        }
        return join32([binary[op](x, y) for x, y in zip(a, b)])
