"""Top-level cases of 2:4 pruning in the quantizer and of the sparse training step."""

import functools

from . import cases_quant_rate, desc, fp32, mlp, quant, sparse
from .formats import BLOCK_ELEMS, FMT_E2M1, FMT_E3M2, FMT_E4M3, FMT_INT8
from .jobs import RING_CTRL, RING_ERROR, RING_STATUS, ring_reg

KEPT = BLOCK_ELEMS // 2
GROUP = 4
META_UNIT = sparse.META_STRIDE_UNIT
META_ALIGN = sparse.META_ADDR_ALIGN

# Sources of the pruning QUANT jobs: rows, columns, BF16 source, element format
PRUNE_SOURCES = [
    (40, 72, False, FMT_E4M3),
    (40, 70, True, FMT_E2M1),
    (70, 44, False, FMT_INT8),
    (33, 100, True, FMT_E3M2),
]


# A quantizer that misses a bad descriptor leaves the host polling for the halt, so each poll
# gives up well inside the case time and the case goes on to compare its outputs.
CASE_TIMEOUT = 400_000
HALT_TIMEOUT = 30_000


def blocks(count):
    return -(-count // BLOCK_ELEMS)


def even_stride(cols):
    """Smallest legal metadata stride for N columns."""
    return blocks(cols) + blocks(cols) % 2


# Our own pruning and row layout, kept apart from the job model so that the two check each other

def keep_flags(row):
    """Two kept positions in every group of four FP32 words: larger magnitude first, NaN above
    everything, the lower position on a tie (so -0 and +0 tie)."""
    row = list(row) + [0] * (-len(row) % GROUP)
    flags = []
    for start in range(0, len(row), GROUP):
        def rank(position):
            magnitude = row[start + position] & 0x7FFFFFFF
            return (1 << 32 if magnitude > 0x7F800000 else magnitude, -position)

        chosen = sorted(range(GROUP), key=rank, reverse=True)[:2]
        flags += [position in chosen for position in range(GROUP)]
    return flags


def pruned_tile(matrix, bf16):
    """Source padded to whole blocks both ways, each row pruned on its FP32 values."""
    rows, cols = len(matrix), len(matrix[0])
    padded = [list(row) + [0] * (blocks(cols) * BLOCK_ELEMS - cols) for row in matrix]
    padded += [[0] * (blocks(cols) * BLOCK_ELEMS) for _ in range(blocks(rows) * BLOCK_ELEMS - rows)]
    widen = fp32.bf16_to_fp32 if bf16 else (lambda word: word)
    out, keeps = [], []
    for row in padded:
        flags = keep_flags([widen(v) for v in row])
        keeps.append(flags)
        out.append([v if kept else 0 for v, kept in zip(row, flags)])
    return out, keeps


def element_bytes(fmt, codes):
    if fmt == FMT_E2M1:
        return bytes(codes[i] | codes[i + 1] << 4 for i in range(0, len(codes), 2))
    return bytes(codes)


def compressed_rows(tile, keeps, fmt, bf16):
    """Kept codes and metadata words of every padded row of the pruned tile, block by block."""
    scales, codes = quant.quantize(tile, fmt, "row", src_bf16=bf16)
    kept_rows, meta_rows = [], []
    for row_codes, flags in zip(codes, keeps):
        kept, words = [], []
        for block in range(len(row_codes) // BLOCK_ELEMS):
            span = range(BLOCK_ELEMS * block, BLOCK_ELEMS * (block + 1))
            named = [p - BLOCK_ELEMS * block for p in span if flags[p]]
            kept += [row_codes[p] for p in span if flags[p]]
            words.append(sum((position % GROUP) << (2 * e) for e, position in enumerate(named)))
        kept_rows.append(kept)
        meta_rows.append(words)
    return scales, kept_rows, meta_rows


def scale_lines(scales, line_count):
    """Scale words K-block-major, one byte a line, as a store reads them."""
    lines = -(-line_count // 32) * 32
    return b"".join(bytes(scales[line][block] for line in range(lines)) for block in range(len(scales[0])))


def expected_outputs(matrix, fmt, bf16):
    """DRAM bytes of the pruned row output (elements, scales, metadata) and of the column output
    (elements, scales), in the order the stores of one job write them."""
    rows, cols = len(matrix), len(matrix[0])
    tile, keeps = pruned_tile(matrix, bf16)
    scales, kept_rows, meta_rows = compressed_rows(tile, keeps, fmt, bf16)
    row_elements = b"".join(element_bytes(fmt, kept_rows[m]) for m in range(rows))
    metadata = b"".join(
        b"".join(meta_rows[32 * group + r][block].to_bytes(4, "little") for r in range(32))
        for group in range(blocks(rows)) for block in range(blocks(cols)))
    col_scales, col_codes = quant.quantize(tile, fmt, "col", src_bf16=bf16)
    col_elements = b"".join(element_bytes(fmt, col_codes[n]) for n in range(cols))
    return {"row": [row_elements, scale_lines(scales, rows), metadata],
            "col": [col_elements, scale_lines(col_scales, cols)]}


def prune_written(body):
    """(spm address, bytes a line, lines, spm stride) of every byte a pruning QUANT writes that we
    store: compressed rows, row scales and metadata groups, then the dense column outputs."""
    rows, cols = body["m"], body["n"]
    block_bytes = 8 if body["fmt"] == FMT_E2M1 else KEPT
    out = []
    if body["row_en"]:
        out.append((body["row_addr"], blocks(cols) * block_bytes, rows, body["row_stride"]))
        out.append((body["row_scale_addr"], blocks(rows) * 32, blocks(cols), body["row_scale_stride"]))
        out.append((body["meta_addr"], blocks(cols) * META_UNIT, blocks(rows), body["meta_stride"] * META_UNIT))
    if body["col_en"]:
        out += [entry for entry in cases_quant_rate.written(dict(body, row_en=0))]
    return out


# Sources with the awkward groups placed where pruning decides them

def f32(value):
    return fp32.float_to_bits(value)


NAN = 0x7FC00000
NEG_NAN = 0xFFC00000
INF = 0x7F800000
NEG_INF = 0xFF800000
NEG_ZERO = 0x80000000

# Row, first column of a group, the four FP32 words
SPECIAL_GROUPS = [
    (3, 4, [NAN, f32(1.0), INF, f32(2.0)]),
    (5, 8, [f32(3.0), f32(-3.0), f32(3.0), f32(1.0)]),
    (6, 12, [NEG_ZERO, 0, NEG_ZERO, 0]),
    (7, 16, [f32(1.0), f32(2.0), f32(-2.0), f32(2.0)]),
    (9, 20, [NAN, NAN, NEG_INF, f32(5.0)]),
    (10, 24, [NEG_INF, NEG_NAN, NAN, f32(1.0)]),
    (12, 28, [f32(1.0625), f32(-1.1875), f32(0.5), f32(1.0625)]),
    (13, 32, [f32(2.0 ** -130), NEG_ZERO, f32(-(2.0 ** -133)), 0]),
]


def prune_source(rng, rows, cols, bf16):
    """Random source with the special groups, and the last group of row 0 and row 1 partly past N."""
    matrix = cases_quant_rate.random_source(rng, rows, cols, bf16)
    value = fp32.to_bf16 if bf16 else (lambda bits: bits)
    for row, start, words in SPECIAL_GROUPS:
        for offset, word in enumerate(words):
            if row < rows and start + offset < cols:
                matrix[row][start + offset] = value(word)
    last = cols - cols % GROUP if cols % GROUP else cols - GROUP
    for col in range(last, cols):
        matrix[0][col] = value(NEG_ZERO)
        matrix[1][col] = value(f32(0.5) if col == last else NEG_ZERO)
    return matrix


def quant_prune(helpers, build, rng):
    """Pruning QUANT jobs on sources of uneven shapes: rows and columns in one pass, then rows
    alone and columns alone. Every output is stored, and each one of the single pass must equal
    its separate pass byte for byte. Then descriptors with bad metadata fields, which must
    complete INVALID without touching their outputs, and a column pass whose metadata fields are
    ignored."""
    name = "quant_prune" if build == "small" else "quant_prune_large"
    case = helpers.Case(name, build=build, latency=40 if build == "large" else 20, backpressure=10,
                        timeout=CASE_TIMEOUT)
    case.schedules = 4
    dram, spm, scales = helpers.build_arenas(build)
    rings = helpers.Rings()
    checks, stores = {}, []
    quants = 0

    def take_outputs(body, rows, cols, fmt):
        block_bytes = 8 if fmt == FMT_E2M1 else KEPT
        line_bytes = 16 if fmt == FMT_E2M1 else 32
        if body["row_en"]:
            body["row_stride"] = helpers.round_up(blocks(cols) * block_bytes, 32)
            body["row_addr"] = spm.take(body["row_stride"] * rows, 32)
            body["row_scale_stride"] = helpers.round_up(rows, 32)
            body["row_scale_addr"] = scales.take(body["row_scale_stride"] * blocks(cols), 32)
            body["meta_stride"] = even_stride(cols) + 2 * rng.randrange(2)
            body["meta_addr"] = spm.take(body["meta_stride"] * META_UNIT * blocks(rows), META_ALIGN)
        if body["col_en"]:
            body["col_stride"] = helpers.round_up(blocks(rows) * line_bytes, 32)
            body["col_addr"] = spm.take(body["col_stride"] * cols, 32)
            body["col_scale_stride"] = helpers.round_up(cols, 32)
            body["col_scale_addr"] = scales.take(body["col_scale_stride"] * blocks(rows), 32)

    def quant_job(body, expected):
        nonlocal quants
        rings.add(1, desc.OP_QUANT, body, waits=[(0, loads), (3, 1)] if quants == 0 else (), signals=[(1, 1)])
        quants += 1
        outputs = (expected["row"] if body["row_en"] else []) + (expected["col"] if body["col_en"] else [])
        for (spm_addr, length, count, spm_stride), payload in zip(prune_written(body), outputs):
            assert len(payload) == length * count
            dram_addr = dram.take(length * count)
            stores.append(helpers.dma_body(dram_addr=dram_addr, spm_addr=spm_addr, row_len=length, count1=count,
                                           dram_stride1=length, spm_stride1=spm_stride))
            checks[dram_addr] = payload

    # Sources
    loads = 0
    sources = []
    for rows, cols, bf16, fmt in PRUNE_SOURCES:
        size = 2 if bf16 else 4
        matrix = prune_source(rng, rows, cols, bf16)
        raw = b"".join(value.to_bytes(size, "little") for row in matrix for value in row)
        dram_source = dram.take(len(raw))
        case.load(dram_source, raw)
        stride = helpers.round_up(cols * size, 64)
        spm_source = spm.take(stride * rows, 64)
        rings.add(0, desc.OP_LOAD, helpers.dma_body(dram_addr=dram_source, spm_addr=spm_source, row_len=cols * size,
                                                    count1=rows, dram_stride1=cols * size, spm_stride1=stride),
                  signals=[(0, 1)])
        loads += 1
        sources.append((matrix, {"src_addr": spm_source, "src_stride": stride, "src_bf16": int(bf16), "m": rows,
                                 "n": cols, "fmt": fmt, "prune": 1}))

    # Outputs that bad descriptors name, loaded with random bytes that must survive. The guard
    # spans the whole row output and the metadata of the widest bad stride from a base one unit up.
    rows, cols = PRUNE_SOURCES[0][:2]
    row_bytes = helpers.round_up(blocks(cols) * KEPT, 32) * rows
    odd_stride = even_stride(cols) + 1
    meta_bytes = META_UNIT + ((blocks(rows) - 1) * odd_stride + blocks(cols)) * META_UNIT
    guard_bytes = max(row_bytes, meta_bytes)
    guard = spm.take(guard_bytes, META_ALIGN)
    guard_data = bytes(rng.getrandbits(8) for _ in range(guard_bytes))
    dram_guard = dram.take(guard_bytes)
    case.load(dram_guard, guard_data)
    rings.add(0, desc.OP_LOAD, helpers.dma_body(dram_addr=dram_guard, spm_addr=guard, row_len=guard_bytes),
              signals=[(2, 1)])

    # Both axes, rows alone, columns alone
    for matrix, source in sources:
        expected = expected_outputs(matrix, source["fmt"], bool(source["src_bf16"]))
        for row_en, col_en in ((1, 1), (1, 0), (0, 1)):
            body = dict(source, row_en=row_en, col_en=col_en)
            take_outputs(body, source["m"], source["n"], source["fmt"])
            quant_job(body, expected)

    # Each bad descriptor breaks one metadata rule: base on the 128-byte grid but off the 256-byte
    # one, odd stride above the minimum, stride one below the minimum, base in the scale store.
    # Each halts ring 3, and a FENCE behind it keeps the next one back until the host resumes the
    # ring. The valid jobs wait for ring 3, so that the quantizer is idle when a bad one comes.
    matrix, source = sources[0]
    legal = even_stride(source["n"])
    assert blocks(source["n"]) % 2, "the short stride must be even to break one rule only"
    bad_meta = ((guard + META_UNIT, legal), (guard, odd_stride), (guard, blocks(source["n"]) - 1),
                (guard | helpers.SPM_SCALES, legal))
    for meta_addr, meta_stride in bad_meta:
        body = dict(source, row_en=1, col_en=0, row_stride=helpers.round_up(blocks(source["n"]) * KEPT, 32),
                    row_addr=guard, row_scale_stride=helpers.round_up(source["m"], 32),
                    row_scale_addr=scales.take(helpers.round_up(source["m"], 32) * blocks(source["n"]), 32),
                    meta_addr=meta_addr, meta_stride=meta_stride)
        rings.add(3, desc.OP_QUANT, body, waits=[(2, 1)] if not rings.queues[3] else ())
        rings.add(3, desc.OP_FENCE)
    rings.add(3, desc.OP_SYNC, signals=[(3, 1)])
    dram_after = dram.take(guard_bytes)
    stores.append(helpers.dma_body(dram_addr=dram_after, spm_addr=guard, row_len=guard_bytes))
    checks[dram_after] = guard_data

    # Columns alone ignore the metadata fields, even invalid ones
    body = dict(source, row_en=0, col_en=1, meta_addr=0x65, meta_stride=0)
    take_outputs(body, source["m"], source["n"], source["fmt"])
    quant_job(body, expected_outputs(matrix, source["fmt"], bool(source["src_bf16"])))

    rings.add(2, desc.OP_SYNC, waits=[(1, quants)])
    for body in stores:
        rings.add(2, desc.OP_STORE, body)
    rings.add(2, desc.OP_FENCE, irq=True)
    rings.start(case, order=[2, 1, 3, 0])
    for count in range(1, len(bad_meta) + 1):
        case.poll(ring_reg(3, RING_STATUS), 0xFF01, (count << 8) | 1, timeout=HALT_TIMEOUT)
        case.read(ring_reg(3, RING_ERROR))
        case.write(ring_reg(3, RING_CTRL), (count << 8) | 2)
    case.irq("done")
    helpers.check_out(case, rings, sems=range(4))
    return case, checks


def builders(helpers):
    """(case name, builder) pairs; helpers is the generator module with the shared staging code."""
    return [
        ("quant_prune", functools.partial(quant_prune, helpers, "small")),
        ("quant_prune_large", functools.partial(quant_prune, helpers, "large")),
    ] + [(name, functools.partial(mlp.sparse_training_case, name, build)) for name, build in mlp.SPARSE_CASES]
