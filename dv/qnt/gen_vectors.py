#!/usr/bin/env python3
"""Writes the quantizer bench's jobs, source words and expected scratchpad words."""

import argparse
import copy
import pathlib
import random
import sys

REPO = pathlib.Path(__file__).resolve().parents[2]
sys.path.insert(0, str(REPO / "dv" / "model"))

from czn_model import engines, sparse  # noqa: E402
from czn_model.formats import EMAX, FMT_E2M1, FMT_INT8, FORMATS, LSB_EXP, MANT_BITS, largest  # noqa: E402
from czn_model.memory import SPM_SCALE_BASE, SPM_WORD_BYTES, Scratchpad  # noqa: E402
from czn_model.quant import quantize  # noqa: E402

OUT_DIR = REPO / "dv" / "tests" / "cases" / "qnt"
SEEDS = {"small": 2026, "large": 2027}
PRUNE_SEED = 24
ELEM_LIMIT = {"small": 256 << 10, "large": 1 << 20}
SCALE_LIMIT = {"small": 8 << 10, "large": 32 << 10}

# Alignment that the quantizer requires of its fields, in bytes
SRC_ALIGN = 64
OUT_ALIGN = 32
META_WINDOW = 256

KIND_RANDOM = 0
KIND_RATE = 1

GROUP_NONE = 0
ROLE_BOTH = 1
ROLE_ROW = 2
ROLE_COL = 3

FP32_QNAN = 0x7FC00000
FP32_SNAN = 0x7F800001
FP32_INF = 0x7F800000
FP32_NEG_ZERO = 0x80000000

FIELDS = (
    "src_addr", "src_stride", "m", "row_addr", "row_stride", "n", "row_scale_addr",
    "row_scale_stride", "src_bf16", "fmt", "row_en", "col_en", "col_addr", "col_stride",
    "col_scale_addr", "col_scale_stride", "prune", "meta_addr", "meta_stride",
)

FP32_NANS = (FP32_QNAN, 0xFFC10000, 0x7F810000)


def fp32_bits(sign, biased, mant):
    return (sign << 31) | (biased << 23) | mant


def power(exponent, sign=0):
    """FP32 bits of +-2^exponent for a normal exponent."""
    return fp32_bits(sign, exponent + 127, 0)


def ceil_blocks(count):
    return -(-count // 32)


def aligned(body):
    """Alignment rule of the quantizer, applied on top of the model's checks."""
    if body["src_addr"] % SRC_ALIGN or body["src_stride"] % SRC_ALIGN:
        return False
    for axis in ("row", "col"):
        if body[axis + "_en"]:
            for suffix in ("_addr", "_stride", "_scale_addr", "_scale_stride"):
                if body[axis + suffix] % OUT_ALIGN:
                    return False
    return True


# Directed blocks, each 32 FP32 bit patterns
def random_finite(rng, centre, spread):
    biased = min(254, max(1, centre + rng.randint(-spread, 0)))
    return fp32_bits(rng.randint(0, 1), biased, rng.getrandbits(23))


def ties_block(rng, fmt):
    """Values halfway between two codes, the block maximum at 2^emax so that X = 0."""
    values = [power(EMAX[fmt])]
    m = 6 if fmt == FMT_INT8 else MANT_BITS[fmt]
    lsb = LSB_EXP[fmt]
    while len(values) < 32:
        if fmt == FMT_INT8 or rng.random() < 0.3:
            # Subnormal range, or the fixed point of MXINT8
            steps = rng.randint(0, (1 << m) - 1)
            exponent = lsb - 1
        else:
            binade = rng.randint(lsb + m, EMAX[fmt])
            steps = (1 << m) + rng.randint(0, (1 << m) - 1)
            exponent = binade - m - 1
        odd = 2 * steps + 1
        # odd * 2^exponent as FP32
        top = odd.bit_length() - 1
        mant = (odd << (23 - top)) & 0x7FFFFF
        values.append(fp32_bits(rng.randint(0, 1), exponent + top + 127, mant))
    rng.shuffle(values)
    return values


def saturation_block(rng, fmt):
    """A maximum just below the next binade, so it rounds past the largest code."""
    m = 6 if fmt == FMT_INT8 else MANT_BITS[fmt]
    top_mant = ((1 << (m + 2)) - 1) << (23 - m - 2)
    values = [fp32_bits(rng.randint(0, 1), EMAX[fmt] + 127, top_mant)]
    values += [random_finite(rng, EMAX[fmt] + 127, 12) for _ in range(31)]
    assert float(largest(fmt)) < 2.0 ** (EMAX[fmt] + 1)
    return values


def directed_blocks(rng, fmt):
    blocks = {
        "zero": [0] * 32,
        "neg_zero": [FP32_NEG_ZERO] * 32,
        "mixed_zero": [rng.choice((0, FP32_NEG_ZERO)) for _ in range(32)],
        "nan": [random_finite(rng, 130, 10) for _ in range(31)] + [FP32_QNAN],
        "snan": [FP32_SNAN] + [random_finite(rng, 100, 10) for _ in range(31)],
        "inf": [random_finite(rng, 120, 10) for _ in range(30)] + [FP32_INF, 0],
        "neg_inf": [0] * 16 + [FP32_INF | FP32_NEG_ZERO] + [0] * 15,
        "subnormal": [fp32_bits(rng.randint(0, 1), 0, rng.getrandbits(23) >> rng.randint(0, 22)) for _ in range(32)],
        "subnormal_mixed": [fp32_bits(rng.randint(0, 1), rng.choice((0, 1, 2)), rng.getrandbits(23)) for _ in range(32)],
        "clamp_low": [random_finite(rng, 4, 3) for _ in range(32)],
        "saturate": saturation_block(rng, fmt),
        "ties": ties_block(rng, fmt),
        "wide_range": [random_finite(rng, 200, 60) for _ in range(32)],
        "top": [random_finite(rng, 254, 2) for _ in range(32)],
    }
    return blocks


# Jobs
class Layout:
    """Places the source and outputs of one job without overlap."""

    def __init__(self, rng, build):
        self.rng = rng
        self.elem_limit = ELEM_LIMIT[build]
        self.scale_limit = SCALE_LIMIT[build]
        self.elem_next = rng.randrange(0, 4096, 64)
        self.scale_next = rng.randrange(0, 512, 32)

    def elem(self, size, align):
        start = -(-self.elem_next // align) * align + align * self.rng.randint(0, 2)
        self.elem_next = start + size
        if self.elem_next > self.elem_limit:
            raise ValueError("element store layout overflow")
        return start

    def scale(self, size):
        start = -(-self.scale_next // OUT_ALIGN) * OUT_ALIGN + OUT_ALIGN * self.rng.randint(0, 1)
        self.scale_next = start + size
        if self.scale_next > self.scale_limit:
            raise ValueError("scale store layout overflow")
        return SPM_SCALE_BASE + start


def make_body(rng, build, m, n, fmt, bf16, row_en, col_en, tight=False, layout=None):
    layout = layout or Layout(rng, build)
    size = 2 if bf16 else 4
    block_bytes = 16 if fmt == FMT_E2M1 else 32
    pad = 0 if tight else 1

    src_stride = -(-(n * size) // SRC_ALIGN) * SRC_ALIGN + SRC_ALIGN * rng.randint(0, pad)
    row_stride = ceil_blocks(n) * block_bytes
    row_stride = -(-row_stride // OUT_ALIGN) * OUT_ALIGN + OUT_ALIGN * rng.randint(0, pad)
    col_stride = ceil_blocks(m) * block_bytes
    col_stride = -(-col_stride // OUT_ALIGN) * OUT_ALIGN + OUT_ALIGN * rng.randint(0, pad)
    row_scale_stride = ceil_blocks(m) * 32 + 32 * rng.randint(0, pad)
    col_scale_stride = ceil_blocks(n) * 32 + 32 * rng.randint(0, pad)

    body = {
        "prune": 0, "meta_addr": 0, "meta_stride": 0,
        "src_bf16": int(bf16), "fmt": fmt, "row_en": int(row_en), "col_en": int(col_en),
        "m": m, "n": n, "src_stride": src_stride,
        "row_stride": row_stride, "col_stride": col_stride,
        "row_scale_stride": row_scale_stride, "col_scale_stride": col_scale_stride,
    }
    body["src_addr"] = layout.elem(m * src_stride, SRC_ALIGN)
    body["row_addr"] = layout.elem(m * row_stride, OUT_ALIGN)
    body["col_addr"] = layout.elem(n * col_stride, OUT_ALIGN)
    body["row_scale_addr"] = layout.scale(ceil_blocks(n) * row_scale_stride)
    body["col_scale_addr"] = layout.scale(ceil_blocks(m) * col_scale_stride)
    return body


def random_matrix(rng, m, n):
    centre = rng.randint(20, 240)
    spread = rng.choice((2, 10, 40))
    matrix = []
    for _ in range(m):
        row = []
        for _ in range(n):
            pick = rng.random()
            if pick < 0.03:
                row.append(rng.choice((0, FP32_NEG_ZERO)))
            elif pick < 0.05:
                row.append(fp32_bits(rng.randint(0, 1), 0, rng.getrandbits(23)))
            else:
                row.append(random_finite(rng, centre, spread))
        matrix.append(row)
    return matrix


def directed_matrix(rng, fmt, transpose):
    """One directed block per row (or per column), padded to 32 with random blocks."""
    blocks = list(directed_blocks(rng, fmt).values())
    while len(blocks) < 32:
        blocks.append([random_finite(rng, rng.randint(1, 254), 20) for _ in range(32)])
    rng.shuffle(blocks)
    if transpose:
        return [[blocks[j][i] for j in range(32)] for i in range(32)]
    return blocks


def to_bf16_matrix(matrix):
    return [[value >> 16 for value in row] for row in matrix]


def add_meta(rng, body, layout, pad=1):
    """Prunes the job and places its metadata, one 128-byte unit per 32-row group and K block."""
    blocks = ceil_blocks(body["n"])
    stride = blocks + blocks % 2 + 2 * rng.randint(0, pad)
    size = ceil_blocks(body["m"]) * stride * sparse.META_STRIDE_UNIT
    body.update(prune=1, meta_stride=stride, meta_addr=layout.elem(size, META_WINDOW))
    return body


def pruned_body(rng, build, m, n, fmt, bf16, row_en, col_en, tight=False, layout=None):
    layout = layout or Layout(rng, build)
    body = make_body(rng, build, m, n, fmt, bf16, row_en, col_en, tight=tight, layout=layout)
    return add_meta(rng, body, layout, pad=0 if tight else 1)


def prune_groups(rng):
    """Groups of four FP32 values that test the ranking: ties, NaN, infinities and zeros."""
    value = random_finite(rng, 130, 8)
    other = random_finite(rng, 130, 8)
    tiny = fp32_bits(rng.randint(0, 1), 0, rng.getrandbits(23) | 1)
    nan = rng.choice(FP32_NANS)
    inf = FP32_INF | (rng.randint(0, 1) << 31)
    neg = FP32_NEG_ZERO
    return [
        [value, value, value, value],
        [value, value ^ neg, value, value ^ neg],
        [other, value, value ^ neg, tiny],
        [0, neg, 0, neg],
        [neg, 0, neg, 0],
        [neg, neg, 0, tiny],
        [0, tiny, neg, tiny ^ neg],
        [nan, other, value, tiny],
        [value, nan, rng.choice(FP32_NANS), other],
        [nan, rng.choice(FP32_NANS), rng.choice(FP32_NANS), value],
        [inf, nan, inf ^ neg, value],
        [inf, inf ^ neg, value, other],
        [value, inf, other, inf],
        [tiny, value, inf, 0],
        [random_finite(rng, 140, 30) for _ in range(4)],
    ]


def prune_matrix(rng, m, n, nan_rows=0.15):
    """Rows built from the directed groups, NaN and infinity groups only in some rows."""
    matrix = []
    for _ in range(m):
        groups = prune_groups(rng)
        special = rng.random() < nan_rows
        pool = groups if special else groups[:7] + groups[12:]
        row = []
        while len(row) < n:
            row += rng.choice(pool) if rng.random() < 0.7 else groups[-1]
        matrix.append(row[:n])
    return matrix


class Case:
    def __init__(self, body, matrix, kind=KIND_RANDOM, group=GROUP_NONE, role=0, delay=50, batch=0,
                 read_delay=None):
        self.body = body
        self.matrix = matrix
        self.kind = kind
        self.group = group
        self.role = role
        self.delay = delay
        self.batch = batch
        self.read_delay = delay if read_delay is None else read_delay


def run_case(rng, build, case, junk):
    """Source words and expected written words of one job from the model."""
    body = case.body
    spm = Scratchpad(build)
    size = 2 if body["src_bf16"] else 4
    src_words = {}
    if body["m"] and body["n"]:
        # Garbage around the matrix, NaN patterns included, must never leak in
        first = body["src_addr"] // SPM_WORD_BYTES
        last = (body["src_addr"] + body["m"] * body["src_stride"] - 1) // SPM_WORD_BYTES
        for word in range(first, last + 1):
            spm.write(word * SPM_WORD_BYTES, bytes(rng.choice(junk) for _ in range(SPM_WORD_BYTES)))
        for m in range(body["m"]):
            for n in range(body["n"]):
                addr = body["src_addr"] + m * body["src_stride"] + size * n
                spm.write(addr, case.matrix[m][n].to_bytes(size, "little"))
        for word in range(first, last + 1):
            src_words[spm.canonical(word * SPM_WORD_BYTES) // SPM_WORD_BYTES] = spm.read(word * SPM_WORD_BYTES, SPM_WORD_BYTES)

    layout_check = copy.deepcopy(spm) if body["prune"] else None
    status, _, writes = engines.run_quant(spm, body)
    if layout_check is not None:
        cross_check(spm, status, writes, layout_check, body, case.matrix)
    if status == engines.STATUS_OK and not aligned(body):
        status, writes = engines.STATUS_INVALID, set()
    if status != engines.STATUS_OK or not (body["row_en"] or body["col_en"]):
        # Nothing may be read, so nothing is loaded
        writes, src_words = set(), {}
    expected = {}
    for addr in writes:
        word = addr // SPM_WORD_BYTES
        mask, data = expected.get(word, (0, 0))
        offset = addr % SPM_WORD_BYTES
        expected[word] = (mask | (1 << offset), data | (spm.read_byte(addr) << (8 * offset)))
    return status, src_words, expected


def meta_valid(body):
    """Metadata rules of a pruned job with rows."""
    if not (body["prune"] and body["row_en"]):
        return True
    return (body["meta_addr"] % META_WINDOW == 0 and not body["meta_addr"] & SPM_SCALE_BASE
            and body["meta_stride"] % 2 == 0 and body["meta_stride"] >= ceil_blocks(body["n"]))


def cross_check(spm, status, writes, other, body, matrix):
    """Compares the model's pruned job with the layout worked out here from its pruning and quantizing steps."""
    other_status, other_writes = run_pruned(other, body, matrix)
    if other_status != status or {spm.canonical(a) for a in writes} != other_writes:
        raise ValueError("pruned job: the model and the layout of the contract disagree on the written bytes")
    for addr in other_writes:
        if spm.read_byte(addr) != other.read_byte(addr):
            raise ValueError("pruned job: the model and the layout of the contract disagree at %#x" % addr)


def run_pruned(spm, body, matrix):
    """Writes of a pruned job, from the model's pruning, quantizer and compression steps."""
    if not engines.quant_valid(body) or not meta_valid(body):
        return engines.STATUS_INVALID, set()
    m_count, n_count, fmt = body["m"], body["n"], body["fmt"]
    bf16 = bool(body["src_bf16"])
    blocks_n = ceil_blocks(n_count)
    padded_n = 32 * blocks_n

    # Pruned source in its own encoding, padded with zeros to whole blocks
    keep_rows, pruned = [], []
    for row in matrix:
        wide = [(v << 16) if bf16 else v for v in row[:n_count]] + [0] * (padded_n - n_count)
        keep_rows.append(sparse.prune_keep(wide))
        kept = sparse.prune(wide)
        pruned.append([(v >> 16) if bf16 else v for v in kept])
    padded = pruned + [[0] * padded_n for _ in range(32 * ceil_blocks(m_count) - m_count)]

    writes = set()
    if body["col_en"]:
        # Columns are the dense quantization of the pruned tile
        scales, codes = quantize(padded, fmt, "col", src_bf16=bf16)
        for n in range(len(codes)):
            for block in range(len(scales[n])):
                addr = SPM_SCALE_BASE | (body["col_scale_addr"] + block * body["col_scale_stride"] + n)
                spm.write_byte(addr, scales[n][block])
                writes.add(spm.canonical(addr))
            if n < n_count:
                write_codes(spm, fmt, body["col_addr"] + n * body["col_stride"], codes[n], writes)
    if body["row_en"]:
        scales, codes = quantize(padded, fmt, "row", src_bf16=bf16)
        for m in range(len(codes)):
            for block in range(len(scales[m])):
                addr = SPM_SCALE_BASE | (body["row_scale_addr"] + block * body["row_scale_stride"] + m)
                spm.write_byte(addr, scales[m][block])
                writes.add(spm.canonical(addr))
        kept_rows, meta_rows = sparse.compress(codes[:m_count], padded_n, keep=keep_rows)
        for m in range(m_count):
            write_codes(spm, fmt, body["row_addr"] + m * body["row_stride"], kept_rows[m], writes)
        for m in range(32 * ceil_blocks(m_count)):
            for kb in range(blocks_n):
                word = meta_rows[m][kb] if m < m_count else sparse.META_ZERO_ROW
                addr = (body["meta_addr"] + (m // 32) * body["meta_stride"] * sparse.META_STRIDE_UNIT
                        + sparse.META_STRIDE_UNIT * kb + 4 * (m % 32))
                for offset in range(4):
                    element = element_store(addr + offset)
                    spm.write_byte(element, (word >> (8 * offset)) & 0xFF)
                    writes.add(spm.canonical(element))
    return engines.STATUS_OK, writes


def element_store(addr):
    """Element addresses alias within their store, even past bit 20."""
    return addr & ~SPM_SCALE_BASE


def write_codes(spm, fmt, base, codes, writes):
    if fmt == FMT_E2M1:
        for j in range(0, len(codes), 2):
            addr = element_store(base + j // 2)
            spm.write_byte(addr, codes[j] | (codes[j + 1] << 4))
            writes.add(spm.canonical(addr))
    else:
        for j, code in enumerate(codes):
            addr = element_store(base + j)
            spm.write_byte(addr, code)
            writes.add(spm.canonical(addr))


def build_cases(rng, build):
    cases = []

    # Directed blocks on every format, both sources, rows and columns
    for fmt in FORMATS:
        for bf16 in (False, True):
            for transpose in (False, True):
                matrix = directed_matrix(rng, fmt, transpose)
                if bf16:
                    matrix = to_bf16_matrix(matrix)
                body = make_body(rng, build, 32, 32, fmt, bf16, True, True)
                cases.append(Case(body, matrix, delay=rng.choice((0, 30))))

    # Random shapes, formats and axes
    shapes = [(1, 1), (1, 33), (33, 1), (17, 16), (16, 17), (31, 47), (64, 64), (65, 40), (40, 65), (2, 100), (100, 3)]
    for index in range(30):
        m, n = shapes[index] if index < len(shapes) else (rng.randint(1, 90), rng.randint(1, 90))
        fmt = rng.choice(FORMATS)
        bf16 = rng.random() < 0.5
        row_en, col_en = rng.choice(((True, True), (True, False), (False, True)))
        matrix = random_matrix(rng, m, n)
        if bf16:
            matrix = to_bf16_matrix(matrix)
        body = make_body(rng, build, m, n, fmt, bf16, row_en, col_en)
        cases.append(Case(body, matrix, delay=rng.choice((0, 20, 60))))

    # One pass on both axes against two single-axis passes
    for group in range(1, 5):
        m, n = rng.randint(20, 80), rng.randint(20, 80)
        fmt = FORMATS[(group * 2 + (build == "large")) % len(FORMATS)]
        bf16 = bool(group % 2)
        matrix = random_matrix(rng, m, n)
        if bf16:
            matrix = to_bf16_matrix(matrix)
        body = make_body(rng, build, m, n, fmt, bf16, True, True)
        for role, (row_en, col_en) in ((ROLE_BOTH, (1, 1)), (ROLE_ROW, (1, 0)), (ROLE_COL, (0, 1))):
            single = dict(body, row_en=row_en, col_en=col_en)
            cases.append(Case(single, matrix, group=group, role=role, delay=rng.choice((0, 40))))

    # Jobs that complete without access, or are refused
    matrix = random_matrix(rng, 8, 8)
    base = make_body(rng, build, 8, 8, 0, False, True, True)
    cases.append(Case(dict(base, row_en=0, col_en=0), matrix))
    cases.append(Case(dict(base, fmt=6), matrix))
    cases.append(Case(dict(base, fmt=7, row_en=0, col_en=0), matrix))
    cases.append(Case(dict(base, m=0), matrix))
    cases.append(Case(dict(base, n=0), matrix))
    cases.append(Case(dict(base, src_addr=base["src_addr"] + 32), matrix))
    cases.append(Case(dict(base, src_stride=base["src_stride"] + 32), matrix))
    cases.append(Case(dict(base, row_addr=base["row_addr"] + 16), matrix))
    cases.append(Case(dict(base, row_stride=base["row_stride"] + 8), matrix))
    cases.append(Case(dict(base, row_scale_addr=base["row_scale_addr"] + 1), matrix))
    cases.append(Case(dict(base, col_scale_stride=base["col_scale_stride"] + 16), matrix))
    cases.append(Case(dict(base, col_addr=base["col_addr"] + 4, col_en=0), matrix))
    cases.append(Case(dict(base, row_stride=base["row_stride"] + 4, row_en=0), matrix))
    cases.append(Case(dict(base, row_addr=base["row_addr"] | 0x100000), matrix))
    cases.append(Case(dict(base, col_scale_addr=base["col_scale_addr"] & ~0x100000), matrix))

    # Throughput at full grant rate, per source type and axis selection
    for bf16 in (False, True):
        for row_en, col_en in ((1, 1), (1, 0), (0, 1)):
            m, n = 128, 128
            matrix = random_matrix(rng, m, n)
            if bf16:
                matrix = to_bf16_matrix(matrix)
            body = make_body(rng, build, m, n, FMT_INT8 if bf16 else 0, bf16, row_en, col_en, tight=True)
            cases.append(Case(body, matrix, kind=KIND_RATE, delay=0))

    # Jobs back to back in disjoint regions, so that they overlap in the pipeline
    batches = [
        [(rng.randint(1, 70), rng.randint(1, 70), rng.choice(FORMATS), rng.random() < 0.5,
          *rng.choice(((1, 1), (1, 0), (0, 1)))) for _ in range(6)],
        [(64, 64, 0, False, 1, 1)] * 4,
        [(40, 48, 4, True, 1, 0), (48, 40, 5, False, 0, 1), (33, 20, 1, False, 1, 0),
         (20, 33, 2, True, 0, 1), (32, 32, 3, False, 1, 1)],
        # Scale words of one axis on the other port while the next job's blocks arrive there
        [(32, 8, 0, True, 0, 1), (8, 32, 1, True, 1, 0), (2, 2, 3, True, 0, 1), (8, 32, 5, True, 1, 0)] * 3,
    ]
    for batch, shapes in enumerate(batches, start=1):
        layout = Layout(rng, build)
        delay = {2: 0, 4: 75}.get(batch, rng.choice((10, 40)))
        for m, n, fmt, bf16, row_en, col_en in shapes:
            matrix = random_matrix(rng, m, n)
            if bf16:
                matrix = to_bf16_matrix(matrix)
            body = make_body(rng, build, m, n, fmt, bf16, row_en, col_en, layout=layout)
            # The last batch reads at full rate and writes slowly
            cases.append(Case(body, matrix, delay=delay, batch=batch, read_delay=0 if batch == 4 else None))
        if batch == 1:
            # A refused job and one without work between running ones
            cases.insert(len(cases) - 2, Case(dict(body, fmt=7), matrix, delay=delay, batch=batch))
            cases.insert(len(cases) - 4, Case(dict(body, row_en=0, col_en=0), matrix, delay=delay, batch=batch))

    # The pruned cases draw from a generator of their own, so the dense cases keep their vectors
    cases += pruned_cases(random.Random(SEEDS[build] + PRUNE_SEED), build, batch_base=len(batches) + 1)
    return cases


def pruned_cases(rng, build, batch_base):
    """Jobs with 2:4 pruning."""
    cases = []
    axes = ((1, 1), (1, 0), (0, 1))

    # Directed groups on every format, both sources and every axis selection
    for fmt in FORMATS:
        for bf16 in (False, True):
            row_en, col_en = axes[(fmt + bf16) % 3] if fmt % 2 else (1, 1)
            matrix = prune_matrix(rng, 32, 32, nan_rows=0.25)
            if bf16:
                matrix = to_bf16_matrix(matrix)
            body = pruned_body(rng, build, 32, 32, fmt, bf16, row_en, col_en)
            cases.append(Case(body, matrix, delay=rng.choice((0, 30))))

    # Edges that are not whole groups or blocks
    shapes = [(1, 1), (1, 3), (5, 7), (3, 33), (33, 34), (31, 47), (17, 6), (45, 70), (2, 99), (64, 64), (66, 30)]
    for index, (m, n) in enumerate(shapes):
        fmt = FORMATS[index % len(FORMATS)]
        bf16 = bool(index % 2)
        row_en, col_en = axes[index % 3]
        matrix = prune_matrix(rng, m, n) if index % 3 else random_matrix(rng, m, n)
        if bf16:
            matrix = to_bf16_matrix(matrix)
        body = pruned_body(rng, build, m, n, fmt, bf16, row_en, col_en)
        cases.append(Case(body, matrix, delay=rng.choice((0, 20, 60))))

    # One pruned pass on both axes against two single-axis passes
    for group, fmt in enumerate((FMT_E2M1, FMT_INT8, 0), start=5):
        m, n = rng.randint(20, 80), rng.randint(20, 80)
        bf16 = bool(group % 2)
        matrix = prune_matrix(rng, m, n)
        if bf16:
            matrix = to_bf16_matrix(matrix)
        body = pruned_body(rng, build, m, n, fmt, bf16, True, True)
        for role, (row_en, col_en) in ((ROLE_BOTH, (1, 1)), (ROLE_ROW, (1, 0)), (ROLE_COL, (0, 1))):
            single = dict(body, row_en=row_en, col_en=col_en)
            cases.append(Case(single, matrix, group=group, role=role, delay=rng.choice((0, 40))))

    # Metadata rules, each broken once beside a job on the boundary of all of them. With
    # N = 100 the smallest stride is exactly ceil(N/32) = 4. The metadata is placed last, so
    # moving it up by 256 bytes overlaps nothing. Columns alone need no metadata, so their
    # fields are ignored.
    matrix = random_matrix(rng, 40, 100)
    base = pruned_body(rng, build, 40, 100, 0, False, True, True, tight=True)
    edge = dict(base, meta_addr=base["meta_addr"] | META_WINDOW, meta_stride=ceil_blocks(100))
    if edge["meta_addr"] % (2 * META_WINDOW) != META_WINDOW or edge["meta_stride"] % 2:
        raise ValueError("metadata boundary job is off its boundary")
    cases.append(Case(edge, matrix))
    cases.append(Case(dict(edge, meta_addr=edge["meta_addr"] + META_WINDOW // 2), matrix))
    cases.append(Case(dict(edge, meta_addr=edge["meta_addr"] | SPM_SCALE_BASE), matrix))
    cases.append(Case(dict(edge, meta_stride=edge["meta_stride"] + 1), matrix))
    cases.append(Case(dict(edge, meta_stride=edge["meta_stride"] - 2), matrix))
    cases.append(Case(dict(edge, row_en=0, meta_addr=edge["meta_addr"] + 4, meta_stride=1), matrix))
    cases.append(Case(dict(edge, prune=0, meta_addr=edge["meta_addr"] + 4, meta_stride=1), matrix))

    # Metadata, then rows, that run past bit 20 and wrap to the start of the element store,
    # which the layout leaves free
    for fmt, wrap in ((0, "meta_addr"), (FMT_E2M1, "row_addr")):
        layout = Layout(rng, build)
        layout.elem_next = 0x10000
        matrix = prune_matrix(rng, 40, 100)
        body = pruned_body(rng, build, 40, 100, fmt, False, True, True, layout=layout)
        if wrap == "meta_addr":
            body["meta_addr"] = SPM_SCALE_BASE - META_WINDOW
        else:
            body["row_addr"] = SPM_SCALE_BASE - 20 * body["row_stride"]
        cases.append(Case(body, matrix))

    # Throughput at full grant rate
    for bf16 in (False, True):
        for fmt in (FMT_INT8 if bf16 else 0, FMT_E2M1):
            for row_en, col_en in axes:
                m, n = 128, 128
                matrix = random_matrix(rng, m, n)
                if bf16:
                    matrix = to_bf16_matrix(matrix)
                body = pruned_body(rng, build, m, n, fmt, bf16, row_en, col_en, tight=True)
                cases.append(Case(body, matrix, kind=KIND_RATE, delay=0))

    # Pruned and dense jobs back to back, so that metadata words and the next job's blocks meet
    batches = [
        [(40, 48, 0, True, 1, 0, 1), (48, 40, 5, True, 1, 0, 0), (33, 20, 4, False, 1, 1, 1),
         (1, 5, 2, True, 1, 0, 1), (20, 33, 3, True, 1, 1, 0), (3, 64, 4, True, 1, 0, 1)],
        [(8, 32, 5, True, 1, 0, 1), (2, 2, 1, True, 1, 0, 1), (32, 8, 0, True, 0, 1, 1),
         (8, 32, 4, True, 1, 0, 0)] * 2,
    ]
    for offset, shapes in enumerate(batches):
        layout = Layout(rng, build)
        batch = batch_base + offset
        delay = (10, 75)[offset]
        for m, n, fmt, bf16, row_en, col_en, prune in shapes:
            matrix = prune_matrix(rng, m, n)
            if bf16:
                matrix = to_bf16_matrix(matrix)
            body = make_body(rng, build, m, n, fmt, bf16, row_en, col_en, layout=layout)
            if prune:
                add_meta(rng, body, layout)
            cases.append(Case(body, matrix, delay=delay, batch=batch, read_delay=0 if offset else None))

    # Rows written to the banks of their own source, slowly, so that the row queue fills with
    # blocks on the bank pair of the reader's next read
    turn = 32 * (16 if build == "small" else 32)
    for prune in (0, 1):
        layout = Layout(rng, build)
        matrix = to_bf16_matrix(prune_matrix(rng, 96, 64))
        body = make_body(rng, build, 96, 64, FMT_E2M1, True, 1, 1, tight=True, layout=layout)
        source = body["src_addr"]
        body.update(src_stride=turn, row_stride=turn, src_addr=source, row_addr=source + 96 * turn)
        layout.elem_next = source + 2 * 96 * turn
        body["col_addr"] = layout.elem(64 * body["col_stride"], OUT_ALIGN)
        if prune:
            add_meta(rng, body, layout)
        cases.append(Case(body, matrix, delay=70, read_delay=0))
    return cases


def write_file(path, build, seed, cases, rng):
    junk = list(range(256)) + [0xFF] * 32 + [0x7F] * 32 + [0x80] * 16
    lines = [
        "# generated by dv/qnt/gen_vectors.py",
        "# build %s, seed %d, %d cases" % (build, seed, len(cases)),
        "# 1 case: index kind group role delay read_delay batch status " + " ".join(FIELDS),
        "# 2 source word: word_address data",
        "# 3 expected word: word_address byte_mask data",
    ]
    for index, case in enumerate(cases):
        status, src_words, expected = run_case(rng, build, case, junk)
        header = [index, case.kind, case.group, case.role, case.delay, case.read_delay, case.batch, status]
        header += [case.body[f] for f in FIELDS]
        lines.append("1 " + " ".join("%x" % v for v in header))
        for word in sorted(src_words):
            lines.append("2 %x %s" % (word, src_words[word][::-1].hex()))
        for word in sorted(expected):
            mask, data = expected[word]
            lines.append("3 %x %08x %064x" % (word, mask, data))
    path.write_text("\n".join(lines) + "\n")


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--out", type=pathlib.Path, default=OUT_DIR)
    args = parser.parse_args()
    args.out.mkdir(parents=True, exist_ok=True)
    for build, seed in SEEDS.items():
        rng = random.Random(seed)
        cases = build_cases(rng, build)
        write_file(args.out / ("qnt_%s.hex" % build), build, seed, cases, rng)


if __name__ == "__main__":
    main()
