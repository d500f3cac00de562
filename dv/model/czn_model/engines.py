"""GEMM, QUANT and VECTOR jobs on the scratchpad image."""

from . import fp32, sparse
from .formats import BLOCK_ELEMS, FMT_E2M1, WIDTH
from .gemm import gemm
from .memory import SPM_SCALE_BASE
from .quant import quantize

STATUS_OK = 0x00
STATUS_INVALID = 0x01
MAX_FMT = 5


def _blocks(count):
    return -(-count // BLOCK_ELEMS)


def gemm_valid(body):
    if body["fmt_a"] > MAX_FMT or body["fmt_b"] > MAX_FMT:
        return False
    if 0 in (body["m"], body["n"], body["k"]):
        return False
    aligned_32 = ("a_addr", "b_addr", "a_stride", "b_stride", "a_scale_addr", "b_scale_addr", "a_scale_stride", "b_scale_stride")
    if any(body[f] % 32 for f in aligned_32):
        return False
    out_align = 2 if body["out_bf16"] else 4
    if body["c_addr"] % out_align or body["c_stride"] % out_align:
        return False
    if body["bias_en"] and body["bias_addr"] % 4:
        return False
    if body.get("sparse") and not meta_valid(body["meta_addr"], body["meta_stride"], body["k"]):
        return False
    return True


def meta_valid(addr, stride, count):
    """Metadata of a sparse GEMM (count = K) or a pruning row QUANT (count = N)."""
    if addr % sparse.META_STRIDE_UNIT or addr & SPM_SCALE_BASE:
        return False
    return stride >= _blocks(count)


def meta_address(body, row, block):
    group_bytes = body["meta_stride"] * sparse.META_STRIDE_UNIT
    return body["meta_addr"] + (row // BLOCK_ELEMS) * group_bytes + 128 * block + 4 * (row % BLOCK_ELEMS)


def _read_codes(spm, fmt, base, count, reads):
    codes = []
    for k in range(count):
        if fmt == FMT_E2M1:
            addr = base + k // 2
            code = (spm.read_byte(addr) >> (4 * (k % 2))) & 0xF
        else:
            addr = base + k
            # Six-bit elements sit in bits [5:0]; bits [7:6] are not part of the element
            code = spm.read_byte(addr) & ((1 << WIDTH[fmt]) - 1)
        reads.add(spm.canonical(addr))
        codes.append(code)
    return codes


def run_gemm(spm, body):
    """Returns (status, scratchpad bytes read, scratchpad bytes written)."""
    if not gemm_valid(body):
        return STATUS_INVALID, set(), set()
    fmt_a, fmt_b, k = body["fmt_a"], body["fmt_b"], body["k"]
    blocks = _blocks(k)
    reads = set()

    # Operands, scales and bias
    a_rows, a_scales = [], []
    for m in range(body["m"]):
        a_rows.append(_read_codes(spm, fmt_a, body["a_addr"] + m * body["a_stride"], k, reads))
        scales = []
        for block in range(blocks):
            addr = body["a_scale_addr"] + block * body["a_scale_stride"] + m
            reads.add(spm.canonical(addr))
            scales.append(spm.read_byte(addr))
        a_scales.append(scales)
    b_rows, b_scales, b_meta = [], [], []
    is_sparse = bool(body.get("sparse"))
    for n in range(body["n"]):
        b_base = body["b_addr"] + n * body["b_stride"]
        if is_sparse:
            b_rows.append(_read_codes(spm, fmt_b, b_base, blocks * sparse.KEPT, reads))
            words = []
            for block in range(blocks):
                addr = meta_address(body, n, block)
                reads.update(spm.canonical(addr + i) for i in range(4))
                words.append(int.from_bytes(spm.read(addr, 4), "little"))
            b_meta.append(words)
        else:
            b_rows.append(_read_codes(spm, fmt_b, b_base, k, reads))
        scales = []
        for block in range(blocks):
            addr = body["b_scale_addr"] + block * body["b_scale_stride"] + n
            reads.add(spm.canonical(addr))
            scales.append(spm.read_byte(addr))
        b_scales.append(scales)
    bias = [0] * body["n"]
    if body["bias_en"]:
        for n in range(body["n"]):
            addr = body["bias_addr"] + 4 * n
            reads.update(spm.canonical(addr + i) for i in range(4))
            bias[n] = int.from_bytes(spm.read(addr, 4), "little")
    tainted = spm.is_undefined(reads)

    # Outputs
    size = 2 if body["out_bf16"] else 4
    writes = set()
    if is_sparse:
        values = sparse.gemm(fmt_a, fmt_b, a_rows, b_rows, b_meta, a_scales, b_scales, k, bias, body["out_bf16"])
    else:
        values = gemm(fmt_a, fmt_b, a_rows, b_rows, a_scales, b_scales, k, bias, body["out_bf16"])
    for m in range(body["m"]):
        for n in range(body["n"]):
            value = values[m][n]
            addr = body["c_addr"] + m * body["c_stride"] + size * n
            spm.write(addr, value.to_bytes(size, "little"))
            writes.update(spm.canonical(addr + i) for i in range(size))
    if tainted:
        spm.mark_undefined(writes)
    return STATUS_OK, reads, writes


def quant_valid(body):
    if body["fmt"] > MAX_FMT or body["m"] == 0 or body["n"] == 0:
        return False
    if body["src_addr"] % 64 or body["src_stride"] % 64:
        return False
    for axis in ("row", "col"):
        if body[f"{axis}_en"]:
            fields = (f"{axis}_addr", f"{axis}_stride", f"{axis}_scale_addr", f"{axis}_scale_stride")
            if any(body[name] % 32 for name in fields):
                return False
            # Each output must start in the store it is written to
            if body[f"{axis}_addr"] & SPM_SCALE_BASE or not body[f"{axis}_scale_addr"] & SPM_SCALE_BASE:
                return False
    if body.get("prune") and body["row_en"] and not meta_valid(body["meta_addr"], body["meta_stride"], body["n"]):
        return False
    return True


def _element_store(addr):
    return addr & ~SPM_SCALE_BASE


def _scale_store(addr):
    return addr | SPM_SCALE_BASE


def _note(spm, addr, output, repeated):
    """Adds a byte to the bytes one output has written, and to repeated if it was already there."""
    canonical = spm.canonical(addr)
    if canonical in output:
        repeated.add(canonical)
    output.add(canonical)


def _write_codes(spm, fmt, base, codes, output, repeated):
    if fmt == FMT_E2M1:
        for j in range(0, len(codes), 2):
            addr = _element_store(base + j // 2)
            spm.write_byte(addr, codes[j] | (codes[j + 1] << 4))
            _note(spm, addr, output, repeated)
    else:
        for j, code in enumerate(codes):
            addr = _element_store(base + j)
            spm.write_byte(addr, code)
            _note(spm, addr, output, repeated)


def run_quant(spm, body):
    """Returns (status, scratchpad bytes read, scratchpad bytes written)."""
    if not quant_valid(body):
        return STATUS_INVALID, set(), set()
    rows, cols, fmt = body["m"], body["n"], body["fmt"]
    size = 2 if body["src_bf16"] else 4
    reads = set()

    # Source tile, padded with zeros to whole blocks on both axes
    padded_rows = _blocks(rows) * BLOCK_ELEMS
    padded_cols = _blocks(cols) * BLOCK_ELEMS
    matrix = [[0] * padded_cols for _ in range(padded_rows)]
    for m in range(rows):
        for n in range(cols):
            addr = body["src_addr"] + m * body["src_stride"] + size * n
            reads.update(spm.canonical(addr + i) for i in range(size))
            matrix[m][n] = int.from_bytes(spm.read(addr, size), "little")
    tainted = spm.is_undefined(reads)

    # Pruning along rows, ranked on the FP32 value of each source word
    pruned = bool(body.get("prune"))
    if pruned:
        widen = fp32.bf16_to_fp32 if body["src_bf16"] else (lambda word: word)
        keep = [sparse.prune_keep([widen(v) for v in row]) for row in matrix]
        matrix = [[v if kept else 0 for v, kept in zip(row, flags)] for row, flags in zip(matrix, keep)]

    # The blocks of one output may be written in any order, so a byte that one output writes more
    # than once (an output that overlaps itself) is undefined.
    writes = set()
    repeated = set()
    if body["row_en"]:
        scales, codes = quantize(matrix, fmt, "row", src_bf16=bool(body["src_bf16"]))
        elements, scale_bytes, meta_bytes = set(), set(), set()
        for m in range(padded_rows):
            for block in range(len(scales[m])):
                addr = _scale_store(body["row_scale_addr"] + block * body["row_scale_stride"] + m)
                spm.write_byte(addr, scales[m][block])
                _note(spm, addr, scale_bytes, repeated)
            row_codes = codes[m]
            if pruned:
                row_codes = []
                for block in range(len(scales[m])):
                    span = slice(BLOCK_ELEMS * block, BLOCK_ELEMS * (block + 1))
                    kept, word = sparse.compress_block(codes[m][span], keep[m][span])
                    row_codes += kept
                    addr = meta_address(body, m, block)
                    spm.write(addr, word.to_bytes(4, "little"))
                    for i in range(4):
                        _note(spm, addr + i, meta_bytes, repeated)
            if m < rows:
                _write_codes(spm, fmt, body["row_addr"] + m * body["row_stride"], row_codes, elements, repeated)
        writes |= elements | scale_bytes | meta_bytes
    if body["col_en"]:
        scales, codes = quantize(matrix, fmt, "col", src_bf16=bool(body["src_bf16"]))
        elements, scale_bytes = set(), set()
        for n in range(padded_cols):
            for block in range(len(scales[n])):
                addr = _scale_store(body["col_scale_addr"] + block * body["col_scale_stride"] + n)
                spm.write_byte(addr, scales[n][block])
                _note(spm, addr, scale_bytes, repeated)
            if n < cols:
                _write_codes(spm, fmt, body["col_addr"] + n * body["col_stride"], codes[n], elements, repeated)
        writes |= elements | scale_bytes
    if tainted:
        spm.mark_undefined(writes)
    else:
        spm.mark_undefined(repeated)
    return STATUS_OK, reads, writes


def run_vector(vpu, spm, body):
    """Returns (status, scratchpad bytes read, scratchpad bytes written)."""
    return vpu.job(spm, body)
