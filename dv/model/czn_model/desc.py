"""Descriptor and completion-record layouts of czn_pkg."""

# Packed structs are listed as in the package, most significant field first
SEM_REF = [("enable", 1), ("reserved", 3), ("sem", 4), ("count", 8)]

DESC_CTRL = [("reserved", 48), ("reserved_flags", 7), ("irq", 1), ("reserved_op", 4), ("opcode", 4)]

DESC_SYNC = [("signal1", 16), ("signal0", 16), ("wait1", 16), ("wait0", 16)]

DMA_BODY = [
    ("reserved7", 16), ("spm_stride3", 24), ("spm_stride2", 24),
    ("reserved6", 8), ("spm_stride1", 24), ("dram_stride3", 32),
    ("dram_stride2", 32), ("dram_stride1", 32),
    ("reserved4", 16), ("count3", 16), ("count2", 16), ("count1", 16),
    ("reserved3", 16), ("row_len", 24), ("spm_addr", 24),
    ("reserved2b", 11), ("elem_size_log2", 2), ("transpose", 1), ("pack", 2),
    ("reserved2a", 5), ("dram_bit_offset", 3), ("dram_addr", 40),
]

GEMM_BODY = [
    ("meta_stride", 16), ("meta_addr", 24), ("bias_addr", 24),
    ("reserved6", 16), ("c_stride", 24), ("c_addr", 24),
    ("reserved5", 7), ("sparse", 1), ("bias_en", 1), ("out_bf16", 1), ("fmt_b", 3), ("fmt_a", 3),
    ("b_scale_stride", 24), ("b_scale_addr", 24),
    ("k", 16), ("a_scale_stride", 24), ("a_scale_addr", 24),
    ("n", 16), ("b_stride", 24), ("b_addr", 24),
    ("m", 16), ("a_stride", 24), ("a_addr", 24),
]

QUANT_BODY = [
    ("reserved7", 24), ("meta_stride", 16), ("meta_addr", 24),
    ("reserved6", 16), ("col_scale_stride", 24), ("col_scale_addr", 24),
    ("reserved5", 16), ("col_stride", 24), ("col_addr", 24),
    ("reserved4", 9), ("prune", 1), ("col_en", 1), ("row_en", 1), ("fmt", 3), ("src_bf16", 1),
    ("row_scale_stride", 24), ("row_scale_addr", 24),
    ("n", 16), ("row_stride", 24), ("row_addr", 24),
    ("m", 16), ("src_stride", 24), ("src_addr", 24),
]

VECTOR_BODY = [("param" + str(i), 32) for i in range(7, -1, -1)] + [
    ("reserved3", 40), ("ucode_addr", 24),
    ("reserved2b", 16), ("count", 16), ("reserved2a", 6), ("pm_addr", 10),
    ("reserved2", 15), ("load", 1),
]

CQ_RECORD = [("seq", 32), ("reserved", 6), ("ring", 2), ("status", 8), ("index", 16)]

OP_LOAD = 1
OP_STORE = 2
OP_GEMM = 3
OP_QUANT = 4
OP_VECTOR = 5
OP_SYNC = 6
OP_FENCE = 7

BODIES = {OP_LOAD: DMA_BODY, OP_STORE: DMA_BODY, OP_GEMM: GEMM_BODY, OP_QUANT: QUANT_BODY, OP_VECTOR: VECTOR_BODY}
BODY_BITS = 384
DESC_BYTES = 64


def layout(fields):
    """{name: (lsb, width)} of a struct given most significant field first."""
    out = {}
    lsb = sum(width for _, width in fields)
    for name, width in fields:
        lsb -= width
        out[name] = (lsb, width)
    return out


def width(fields):
    return sum(w for _, w in fields)


def pack(fields, values):
    word = 0
    for name, (lsb, bits) in layout(fields).items():
        value = values.get(name, 0)
        if not 0 <= value < (1 << bits):
            raise ValueError(f"{name}={value} does not fit {bits} bits")
        word |= value << lsb
    return word


def unpack(fields, word):
    return {name: (word >> lsb) & ((1 << bits) - 1) for name, (lsb, bits) in layout(fields).items()}


def sem_ref(sem, count, enable=True):
    return pack(SEM_REF, {"enable": int(enable), "sem": sem, "count": count})


def encode(opcode, body=None, irq=False, waits=(), signals=(), raw_body=None):
    """64 descriptor bytes. waits and signals are up to two (sem, count) pairs each."""
    ctrl = pack(DESC_CTRL, {"opcode": opcode, "irq": int(irq)})
    refs = {}
    for prefix, pairs in (("wait", waits), ("signal", signals)):
        if len(pairs) > 2:
            raise ValueError(f"at most two {prefix}s")
        for slot, (sem, count) in enumerate(pairs):
            refs[f"{prefix}{slot}"] = sem_ref(sem, count)
    sync = pack(DESC_SYNC, refs)
    if raw_body is None:
        raw_body = pack(BODIES[opcode], body or {}) if opcode in BODIES else 0
    word = ctrl | (sync << 64) | (raw_body << 128)
    return word.to_bytes(DESC_BYTES, "little")


def decode(data):
    """Fields of a 64-byte descriptor: ctrl, the four semaphore references, raw body and body."""
    word = int.from_bytes(data, "little")
    ctrl = unpack(DESC_CTRL, word & ((1 << 64) - 1))
    sync = unpack(DESC_SYNC, (word >> 64) & ((1 << 64) - 1))
    raw_body = word >> 128
    refs = {name: unpack(SEM_REF, value) for name, value in sync.items()}
    fields = BODIES.get(ctrl["opcode"])
    body = unpack(fields, raw_body) if fields else {}
    return {"opcode": ctrl["opcode"], "irq": ctrl["irq"], "refs": refs, "raw_body": raw_body, "body": body}


def encode_record(index, status, ring, seq):
    return pack(CQ_RECORD, {"index": index & 0xFFFF, "status": status, "ring": ring, "seq": seq & 0xFFFFFFFF})


def decode_record(word):
    return unpack(CQ_RECORD, word)
