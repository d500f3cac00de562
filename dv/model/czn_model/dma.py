"""LOAD and STORE tensor moves between DRAM and the scratchpad."""

from .memory import RESP_DECERR, RESP_SLVERR

PACK_NONE = 0
PACK_FP6 = 1
PACK_FP4 = 2

STATUS_OK = 0x00
STATUS_INVALID = 0x01
STATUS_SLVERR = 0x02
STATUS_DECERR = 0x03

PACK_BITS = {PACK_FP6: 6, PACK_FP4: 4}
PACK_SPM_ALIGN = {PACK_FP6: 32, PACK_FP4: 16}
LOAD_BIT_OFFSETS = {PACK_FP6: (0, 2, 4, 6), PACK_FP4: (0, 4)}
DRAM_MASK = (1 << 40) - 1


class TimingDependent(Exception):
    """The outcome depends on timing that the specification leaves free."""


def is_valid(body, store):
    pack = body["pack"]
    if pack not in (PACK_NONE, PACK_FP6, PACK_FP4):
        return False
    if 0 in (body["count1"], body["count2"], body["count3"]) or body["row_len"] == 0:
        return False
    if pack == PACK_NONE and body["dram_bit_offset"] != 0:
        return False
    if body["transpose"]:
        if body["elem_size_log2"] == 3 or pack != PACK_NONE:
            return False
        if body["count2"] != 1 or body["count3"] != 1:
            return False
    if pack != PACK_NONE:
        align = PACK_SPM_ALIGN[pack]
        if any(body[f] % align for f in ("spm_addr", "spm_stride1", "spm_stride2", "spm_stride3")):
            return False
        allowed = (0,) if store else LOAD_BIT_OFFSETS[pack]
        if body["dram_bit_offset"] not in allowed:
            return False
    return True


def _rows(body):
    for i3 in range(body["count3"]):
        for i2 in range(body["count2"]):
            for i1 in range(body["count1"]):
                dram_row = body["dram_addr"] + i1 * body["dram_stride1"] + i2 * body["dram_stride2"] + i3 * body["dram_stride3"]
                spm_row = body["spm_addr"] + i1 * body["spm_stride1"] + i2 * body["spm_stride2"] + i3 * body["spm_stride3"]
                yield dram_row & DRAM_MASK, spm_row


def _padded(length, align):
    return -(-length // align) * align


def _unpack(raw, bit_offset, bits, count):
    stream = int.from_bytes(raw, "little") >> bit_offset
    return [(stream >> (bits * j)) & ((1 << bits) - 1) for j in range(count)]


def _pack(elements, bits):
    stream = 0
    for j, value in enumerate(elements):
        stream |= (value & ((1 << bits) - 1)) << (bits * j)
    return stream.to_bytes(-(-len(elements) * bits // 8), "little")


def _spm_fp4_row(elements, padded_bytes):
    out = bytearray(padded_bytes)
    for j, value in enumerate(elements):
        out[j // 2] |= value << (4 * (j % 2))
    return bytes(out)


def _transpose_moves(body, load):
    """(source, destination) byte address pairs of a transposed job."""
    moves = []
    esize = 1 << body["elem_size_log2"]
    if body["transpose"]:
        for i in range(body["count1"]):
            for j in range(body["row_len"]):
                for b in range(esize):
                    if load:
                        source = body["dram_addr"] + i * body["dram_stride1"] + j * esize + b
                        target = body["spm_addr"] + j * body["spm_stride1"] + i * esize + b
                    else:
                        source = body["spm_addr"] + i * body["spm_stride1"] + j * esize + b
                        target = body["dram_addr"] + j * body["dram_stride1"] + i * esize + b
                    moves.append((source, target))
    return moves


def _raise_if_ambiguous(found):
    if len(found) > 1:
        raise TimingDependent("a job meets both SLVERR and DECERR, so its status depends on timing")


def _error_status(found):
    _raise_if_ambiguous(found)
    if RESP_DECERR in found:
        return STATUS_DECERR
    if RESP_SLVERR in found:
        return STATUS_SLVERR
    return STATUS_OK


def load(dram, spm, body):
    """Run a LOAD body; returns (status, DRAM bytes read, scratchpad bytes written)."""
    if not is_valid(body, store=False):
        return STATUS_INVALID, set(), set()
    writes = []
    reads = set()

    # Gather the moves
    if body["transpose"]:
        for source, target in _transpose_moves(body, load=True):
            source &= DRAM_MASK
            reads.add(source)
            writes.append((target, dram.read(source, 1), dram.is_undefined([source])))
    else:
        pack = body["pack"]
        for dram_row, spm_row in _rows(body):
            if pack == PACK_NONE:
                addrs = [(dram_row + i) & DRAM_MASK for i in range(body["row_len"])]
                payload = dram.read(dram_row, body["row_len"])
            else:
                bits = PACK_BITS[pack]
                length = -(-(body["dram_bit_offset"] + bits * body["row_len"]) // 8)
                addrs = [(dram_row + i) & DRAM_MASK for i in range(length)]
                elements = _unpack(dram.read(dram_row, length), body["dram_bit_offset"], bits, body["row_len"])
                if pack == PACK_FP6:
                    payload = bytes(elements) + bytes(_padded(body["row_len"], 32) - body["row_len"])
                else:
                    payload = _spm_fp4_row(elements, _padded(-(-body["row_len"] // 2), 16))
            reads.update(addrs)
            tainted = dram.is_undefined(addrs)
            for offset, value in enumerate(payload):
                writes.append((spm_row + offset, bytes([value]), tainted))

    # Apply or poison
    status = _error_status(dram.responses(reads, write=False))
    written = {spm.canonical(target) for target, _, _ in writes}
    if status != STATUS_OK:
        spm.mark_undefined(written)
        return status, reads, written
    for target, value, tainted in writes:
        spm.write(target, value)
        if tainted:
            spm.mark_undefined([target])
    return STATUS_OK, reads, written


def store(dram, spm, body):
    """Run a STORE body; returns (status, scratchpad bytes read, DRAM bytes written)."""
    if not is_valid(body, store=True):
        return STATUS_INVALID, set(), set()
    writes = []
    reads = set()

    # Gather the moves
    if body["transpose"]:
        for source, target in _transpose_moves(body, load=False):
            reads.add(spm.canonical(source))
            writes.append((target & DRAM_MASK, spm.read(source, 1), spm.is_undefined([source])))
    else:
        pack = body["pack"]
        for dram_row, spm_row in _rows(body):
            if pack == PACK_NONE:
                spm_len = body["row_len"]
                payload = spm.read(spm_row, spm_len)
            elif pack == PACK_FP6:
                spm_len = body["row_len"]
                payload = _pack(list(spm.read(spm_row, spm_len)), 6)
            else:
                spm_len = -(-body["row_len"] // 2)
                raw = spm.read(spm_row, spm_len)
                elements = [(raw[j // 2] >> (4 * (j % 2))) & 0xF for j in range(body["row_len"])]
                payload = _pack(elements, 4)
            addrs = [spm_row + i for i in range(spm_len)]
            reads.update(spm.canonical(a) for a in addrs)
            tainted = spm.is_undefined(addrs)
            for offset, value in enumerate(payload):
                writes.append(((dram_row + offset) & DRAM_MASK, bytes([value]), tainted))

    # Apply or poison
    written = {target for target, _, _ in writes}
    status = _error_status(dram.responses(written, write=True))
    if status != STATUS_OK:
        dram.mark_undefined(written)
        return status, reads, written
    for target, value, tainted in writes:
        dram.write(target, value)
        if tainted:
            dram.mark_undefined([target])
    return STATUS_OK, reads, written
