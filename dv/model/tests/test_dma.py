# LOAD and STORE moves: strides, packing, transposes, validity and AXI errors
import random

import pytest

from czn_model import dma
from czn_model.dma import PACK_FP4, PACK_FP6, PACK_NONE, STATUS_DECERR, STATUS_INVALID, STATUS_OK, STATUS_SLVERR
from czn_model.memory import RESP_DECERR, RESP_SLVERR, Dram, Scratchpad


def body(**fields):
    out = {
        "dram_addr": 0, "dram_bit_offset": 0, "pack": PACK_NONE, "transpose": 0, "elem_size_log2": 0,
        "spm_addr": 0, "row_len": 1, "count1": 1, "count2": 1, "count3": 1,
        "dram_stride1": 0, "dram_stride2": 0, "dram_stride3": 0,
        "spm_stride1": 0, "spm_stride2": 0, "spm_stride3": 0,
    }
    out.update(fields)
    return out


def fill(dram, rng, addr, length):
    data = bytes(rng.getrandbits(8) for _ in range(length))
    dram.write(addr, data)
    return data


def test_strided_load_and_store():
    rng = random.Random(1)
    dram, spm = Dram(), Scratchpad()
    fill(dram, rng, 0x10000, 0x4000)
    job = body(dram_addr=0x10003, row_len=13, count1=3, count2=2, count3=2,
               dram_stride1=40, dram_stride2=200, dram_stride3=1000,
               spm_addr=0x105, spm_stride1=16, spm_stride2=64, spm_stride3=256)
    assert dma.load(dram, spm, job)[0] == STATUS_OK
    for i3 in range(2):
        for i2 in range(2):
            for i1 in range(3):
                source = 0x10003 + 40 * i1 + 200 * i2 + 1000 * i3
                target = 0x105 + 16 * i1 + 64 * i2 + 256 * i3
                assert spm.read(target, 13) == dram.read(source, 13)
    # Bytes between rows stay untouched
    assert spm.read(0x105 + 13, 3) == bytes(3)

    back = dict(job, dram_addr=0x40001)
    status, _, written = dma.store(dram, spm, back)
    assert status == STATUS_OK and len(written) == 13 * 12
    for i3 in range(2):
        for i2 in range(2):
            for i1 in range(3):
                offset = 40 * i1 + 200 * i2 + 1000 * i3
                assert dram.read(0x40001 + offset, 13) == dram.read(0x10003 + offset, 13)


def bit_string(data):
    return "".join(format(byte, "08b")[::-1] for byte in data)


@pytest.mark.parametrize("offset", [0, 2, 4, 6])
@pytest.mark.parametrize("row_len", [1, 5, 32, 37])
def test_fp6_load(offset, row_len):
    rng = random.Random(offset * 100 + row_len)
    dram, spm = Dram(), Scratchpad()
    spm.write(0x200, bytes([0xAA]) * 256)
    data = fill(dram, rng, 0x800, 64)
    job = body(dram_addr=0x800, dram_bit_offset=offset, pack=PACK_FP6, row_len=row_len, count1=2,
               dram_stride1=30, spm_addr=0x200, spm_stride1=96)
    assert dma.load(dram, spm, job)[0] == STATUS_OK
    padded = -(-row_len // 32) * 32
    for row in range(2):
        bits = bit_string(data[30 * row:])
        expected = [int(bits[offset + 6 * j:offset + 6 * j + 6][::-1], 2) for j in range(row_len)]
        got = spm.read(0x200 + 96 * row, padded)
        assert list(got[:row_len]) == expected
        assert got[row_len:] == bytes(padded - row_len)
    assert spm.read(0x200 + padded, 1) == b"\xaa"


@pytest.mark.parametrize("offset", [0, 4])
@pytest.mark.parametrize("row_len", [1, 2, 31, 33])
def test_fp4_load(offset, row_len):
    rng = random.Random(offset * 100 + row_len)
    dram, spm = Dram(), Scratchpad()
    spm.write(0x400, bytes([0x55]) * 128)
    data = fill(dram, rng, 0x900, 64)
    job = body(dram_addr=0x900, dram_bit_offset=offset, pack=PACK_FP4, row_len=row_len, spm_addr=0x400)
    assert dma.load(dram, spm, job)[0] == STATUS_OK
    padded = -(-row_len // 32) * 16
    bits = bit_string(data)
    elements = [int(bits[offset + 4 * j:offset + 4 * j + 4][::-1], 2) for j in range(row_len)]
    got = spm.read(0x400, padded)
    for j, value in enumerate(elements):
        assert (got[j // 2] >> (4 * (j % 2))) & 0xF == value
    if row_len % 2:
        assert got[row_len // 2] >> 4 == 0
    assert got[-(-row_len // 2):] == bytes(padded - -(-row_len // 2))
    assert spm.read(0x400 + padded, 1) == b"\x55"


@pytest.mark.parametrize("pack,row_len", [(PACK_FP6, 7), (PACK_FP6, 32), (PACK_FP4, 5), (PACK_FP4, 32)])
def test_packed_store(pack, row_len):
    rng = random.Random(row_len)
    dram, spm = Dram(), Scratchpad()
    dram.write(0x1000, bytes([0xCC]) * 64)
    bits = 6 if pack == PACK_FP6 else 4
    elements = [rng.getrandbits(bits) for _ in range(row_len)]
    if pack == PACK_FP6:
        spm.write(0x600, bytes(elements))
    else:
        packed = bytearray(16)
        for j, value in enumerate(elements):
            packed[j // 2] |= value << (4 * (j % 2))
        spm.write(0x600, bytes(packed))
        # The other nibble of the last byte is not part of the row
        if row_len % 2:
            spm.write(0x600 + row_len // 2, bytes([packed[row_len // 2] | 0xF0]))
    job = body(dram_addr=0x1001, pack=pack, row_len=row_len, spm_addr=0x600)
    assert dma.store(dram, spm, job)[0] == STATUS_OK
    length = -(-row_len * bits // 8)
    stream = "".join(format(v, f"0{bits}b")[::-1] for v in elements)
    stream += "0" * (8 * length - len(stream))
    expected = bytes(int(stream[8 * i:8 * i + 8][::-1], 2) for i in range(length))
    assert dram.read(0x1001, length) == expected
    assert dram.read(0x1000, 1) == b"\xcc" and dram.read(0x1001 + length, 1) == b"\xcc"


def test_packed_round_trip_at_offsets():
    rng = random.Random(7)
    for pack, offsets in ((PACK_FP6, (0, 2, 4, 6)), (PACK_FP4, (0, 4))):
        for offset in offsets:
            dram, spm = Dram(), Scratchpad()
            fill(dram, rng, 0x2000, 128)
            load = body(dram_addr=0x2000, dram_bit_offset=offset, pack=pack, row_len=50, spm_addr=0x800)
            assert dma.load(dram, spm, load)[0] == STATUS_OK
            assert dma.store(dram, spm, body(dram_addr=0x3000, pack=pack, row_len=50, spm_addr=0x800))[0] == STATUS_OK
            assert dma.load(dram, spm, body(dram_addr=0x3000, pack=pack, row_len=50, spm_addr=0xA00))[0] == STATUS_OK
            assert spm.read(0x800, 64) == spm.read(0xA00, 64)


@pytest.mark.parametrize("size_log2", [0, 1, 2])
def test_transposed_round_trip(size_log2):
    rng = random.Random(size_log2)
    esize = 1 << size_log2
    dram, spm = Dram(), Scratchpad()
    rows, cols = 5, 9
    spm_base = 0x1000
    fill(dram, rng, 0x5000, 0x400)
    load = body(dram_addr=0x5000, transpose=1, elem_size_log2=size_log2, row_len=cols, count1=rows,
                dram_stride1=64, spm_addr=spm_base, spm_stride1=32)
    assert dma.load(dram, spm, load)[0] == STATUS_OK
    for i in range(rows):
        for j in range(cols):
            assert spm.read(spm_base + j * 32 + i * esize, esize) == dram.read(0x5000 + i * 64 + j * esize, esize)
    # Storing the transposed tile transposed again gives the source back
    store = body(dram_addr=0x9000, transpose=1, elem_size_log2=size_log2, row_len=rows, count1=cols,
                 dram_stride1=64, spm_addr=spm_base, spm_stride1=32)
    assert dma.store(dram, spm, store)[0] == STATUS_OK
    for i in range(rows):
        assert dram.read(0x9000 + i * 64, cols * esize) == dram.read(0x5000 + i * 64, cols * esize)


def test_scale_store_alias():
    dram, spm = Dram(), Scratchpad("small")
    dram.write(0, bytes(range(1, 9)))
    assert dma.load(dram, spm, body(row_len=8, spm_addr=0x100000 + 0x2000))[0] == STATUS_OK
    assert spm.read(0x100000, 8) == bytes(range(1, 9))
    assert spm.read(0, 8) == bytes(8)


INVALID_LOADS = [
    body(count1=0), body(count2=0), body(count3=0), body(row_len=0), body(pack=3),
    body(dram_bit_offset=1),
    body(transpose=1, elem_size_log2=3),
    body(transpose=1, pack=PACK_FP6, spm_addr=0, row_len=32),
    body(transpose=1, count2=2),
    body(transpose=1, count3=2),
    body(pack=PACK_FP6, dram_bit_offset=1),
    body(pack=PACK_FP6, dram_bit_offset=3),
    body(pack=PACK_FP4, dram_bit_offset=2),
    body(pack=PACK_FP6, spm_addr=16),
    body(pack=PACK_FP6, spm_stride1=16),
    body(pack=PACK_FP6, spm_stride3=48),
    body(pack=PACK_FP4, spm_addr=8),
    body(pack=PACK_FP4, spm_stride2=24),
]


@pytest.mark.parametrize("job", INVALID_LOADS)
def test_invalid_load(job):
    dram, spm = Dram(), Scratchpad()
    dram.write(0, bytes([0x11]) * 256)
    assert dma.load(dram, spm, job) == (STATUS_INVALID, set(), set())
    assert spm.read(0, 256) == bytes(256)


@pytest.mark.parametrize("job", [body(pack=PACK_FP6, dram_bit_offset=2), body(pack=PACK_FP4, dram_bit_offset=4)])
def test_packed_store_needs_byte_offset(job):
    dram, spm = Dram(), Scratchpad()
    assert dma.store(dram, spm, job)[0] == STATUS_INVALID
    assert dma.load(dram, spm, job)[0] == STATUS_OK
    assert dram.data == {}


def test_read_error_poisons_destination():
    dram, spm = Dram(beat_bytes=32), Scratchpad()
    fill(dram, random.Random(3), 0x1000, 256)
    # The fault range shares a beat with the last row byte but none of its bytes
    dram.add_fault(0x10F0, 0x10F0, RESP_SLVERR, "R")
    job = body(dram_addr=0x1000, row_len=0xE8, spm_addr=0x40)
    status, _, written = dma.load(dram, spm, job)
    assert status == STATUS_SLVERR
    assert spm.is_undefined([0x40]) and spm.is_undefined([0x40 + 0xE7]) and not spm.is_undefined([0x40 + 0xE8])
    assert dma.load(dram, spm, dict(job, row_len=0xE0))[0] == STATUS_OK
    assert not spm.is_undefined([0x40])


def test_write_error_and_direction():
    dram, spm = Dram(beat_bytes=32), Scratchpad()
    dram.add_fault(0x2000, 0x203F, RESP_DECERR, "W")
    job = body(dram_addr=0x2010, row_len=8, spm_addr=0)
    assert dma.store(dram, spm, job)[0] == STATUS_DECERR
    assert dram.is_undefined([0x2010])
    assert dma.load(dram, spm, job)[0] == STATUS_OK


def test_both_errors_depend_on_timing():
    dram, spm = Dram(beat_bytes=32), Scratchpad()
    dram.add_fault(0x0, 0x1F, RESP_SLVERR)
    dram.add_fault(0x40, 0x5F, RESP_DECERR)
    with pytest.raises(dma.TimingDependent):
        dma.load(dram, spm, body(row_len=0x60))
