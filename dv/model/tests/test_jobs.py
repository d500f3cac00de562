# Rings, semaphores, fences, completion records, errors and host registers
import random

import pytest

from czn_model import desc, fp32
from czn_model.case import Case, evaluate, play
from czn_model.dma import TimingDependent
from czn_model.formats import FMT_E2M1, FMT_E4M3
from czn_model.gemm import gemm
from czn_model.jobs import (
    CQ_BASE_LO, CQ_HEAD, CQ_TAIL, REG_BUILD, REG_IRQ_ENABLE, REG_IRQ_STATUS, REG_STATUS, RESP_OKAY,
    RING_BASE_LO, RING_CTRL, RING_ERROR, RING_HEAD, RING_SIZE, RING_STATUS, RING_TAIL,
    STATUS_ABORTED, STATUS_CQ_SLVERR, STATUS_DECERR, STATUS_FETCH_SLVERR,
    STATUS_INVALID, STATUS_OK, STATUS_SEM_OVERFLOW, STATUS_SLVERR, Model, ring_reg, sem_reg,
)
from czn_model.memory import RESP_DECERR, RESP_SLVERR

RESP_SLVERR_AXIL = 2
SYNC, FENCE = desc.OP_SYNC, desc.OP_FENCE


def make_model(seed=None, rings=((0x1000, 3, 0x8000),)):
    model = Model("small", rng=None if seed is None else random.Random(seed))
    for ring, (base, size_log2, cq_base) in enumerate(rings):
        assert model.write(ring_reg(ring, RING_BASE_LO), base) == RESP_OKAY
        assert model.write(ring_reg(ring, RING_SIZE), size_log2) == RESP_OKAY
        assert model.write(ring_reg(ring, CQ_BASE_LO), cq_base) == RESP_OKAY
    return model


def post(model, ring, descriptors, start=0):
    state = model.rings[ring]
    for offset, data in enumerate(descriptors):
        model.dram.write(state.base + 64 * ((start + offset) % state.size), data)
    assert model.write(ring_reg(ring, RING_TAIL), (start + len(descriptors)) & 0xFFFF) == RESP_OKAY


def records(model, ring):
    return [(r.index, r.status, r.seq) for r in model.records[ring]]


def test_sync_signals_and_records():
    model = make_model()
    post(model, 0, [desc.encode(SYNC, signals=[(2, 3)], irq=True), desc.encode(SYNC, waits=[(2, 2)], signals=[(4, 1)])])
    model.settle()
    assert model.sems[2] == 1 and model.sems[4] == 1
    assert records(model, 0) == [(0, STATUS_OK, 0), (1, STATUS_OK, 1)]
    word = model.dram.read_word(0x8000, 8)
    assert desc.decode_record(word) == {"seq": 0, "reserved": 0, "ring": 0, "status": 0, "index": 0}
    assert model.dram.read_word(0x8008, 8) == 1 | (1 << 32)
    assert model.irq_status == 1 and model.read(ring_reg(0, CQ_TAIL))[0] == 2


def test_waits_hold_dispatch_until_host_delta():
    model = make_model()
    post(model, 0, [desc.encode(SYNC, waits=[(5, 2)], signals=[(6, 1)])])
    model.settle()
    assert model.read(ring_reg(0, RING_HEAD))[0] == 0
    assert model.write(sem_reg(5), 1) == RESP_OKAY
    model.settle()
    assert model.rings[0].head == 0
    assert model.write(sem_reg(5), 1) == RESP_OKAY
    model.settle()
    assert model.sems[5] == 0 and model.sems[6] == 1


def test_zero_count_references_are_no_ops():
    model = make_model()
    post(model, 0, [desc.encode(SYNC, waits=[(1, 0)], signals=[(1, 0), (2, 0)])])
    model.settle()
    assert records(model, 0) == [(0, STATUS_OK, 0)] and model.sems == [0] * 16


@pytest.mark.parametrize("data", [
    desc.encode(0), desc.encode(8), desc.encode(15),
    desc.encode(SYNC, waits=[(3, 0), (3, 0)]),
    desc.encode(SYNC, signals=[(9, 1), (9, 2)]),
])
def test_invalid_descriptor_halts_ring(data):
    model = make_model()
    post(model, 0, [data, desc.encode(SYNC, signals=[(0, 1)])])
    model.settle()
    assert records(model, 0) == [(0, STATUS_INVALID, 0)]
    assert model.read(ring_reg(0, RING_STATUS))[0] == 0x101
    assert model.read(ring_reg(0, RING_ERROR))[0] == STATUS_INVALID << 16
    assert model.irq_status == 0x10

    # Resume needs the current error count
    assert model.write(ring_reg(0, RING_CTRL), 0x0002) == RESP_SLVERR_AXIL
    assert model.write(ring_reg(0, RING_CTRL), 0x0102) == RESP_OKAY
    model.settle()
    assert records(model, 0)[1] == (1, STATUS_OK, 1) and model.sems[0] == 1


def test_same_semaphore_in_wait_and_signal_is_valid():
    model = make_model()
    model.write(sem_reg(3), 1)
    post(model, 0, [desc.encode(SYNC, waits=[(3, 1)], signals=[(3, 2)])])
    model.settle()
    assert records(model, 0) == [(0, STATUS_OK, 0)] and model.sems[3] == 2


def test_semaphore_overflow():
    model = make_model()
    model.write(sem_reg(1), 250)
    post(model, 0, [desc.encode(SYNC, signals=[(1, 5), (2, 1)]), desc.encode(SYNC, signals=[(1, 6), (2, 1)])])
    model.settle()
    assert records(model, 0) == [(0, STATUS_OK, 0), (1, STATUS_SEM_OVERFLOW, 1)]
    assert model.sems[1] == 255 and model.sems[2] == 1
    assert model.rings[0].halted


def test_host_semaphore_deltas():
    model = make_model()
    assert model.write(sem_reg(0), 0xFFFFFFFF) == RESP_SLVERR_AXIL
    assert model.write(sem_reg(0), 255) == RESP_OKAY
    assert model.write(sem_reg(0), 1) == RESP_SLVERR_AXIL
    assert model.write(sem_reg(0), 0x80000000) == RESP_SLVERR_AXIL
    assert model.write(sem_reg(0), (-200) & 0xFFFFFFFF) == RESP_OKAY
    assert model.read(sem_reg(0)) == (55, RESP_OKAY)


def test_fence_waits_for_earlier_jobs():
    model = make_model()
    model.dram.write(0x20000, bytes(range(64)))
    load = {"dram_addr": 0x20000, "row_len": 64, "count1": 1, "count2": 1, "count3": 1, "spm_addr": 0x400}
    post(model, 0, [desc.encode(desc.OP_LOAD, load), desc.encode(FENCE, signals=[(7, 1)])])
    assert [e[0] for e in model.events()] == ["dispatch"]
    model.step()
    assert [e[0] for e in model.events()] == ["complete"]
    model.settle()
    assert model.sems[7] == 1 and model.spm.read(0x400, 64) == bytes(range(64))


def test_completion_queue_reservation():
    model = make_model(rings=((0x1000, 1, 0x8000),))
    post(model, 0, [desc.encode(SYNC), desc.encode(SYNC)])
    model.settle()
    assert model.write(ring_reg(0, RING_TAIL), 3) == RESP_OKAY
    model.settle()
    assert model.rings[0].head == 2
    assert model.write(ring_reg(0, CQ_HEAD), 3) == RESP_SLVERR_AXIL
    assert model.write(ring_reg(0, CQ_HEAD), 1) == RESP_OKAY
    model.settle()
    assert model.rings[0].head == 3 and model.read(ring_reg(0, CQ_TAIL))[0] == 3
    # Third record reuses slot 0
    assert desc.decode_record(model.dram.read_word(0x8000, 8))["seq"] == 2


def test_ring_tail_and_config_rules():
    model = make_model(rings=((0x1000, 1, 0x8000),))
    assert model.write(ring_reg(0, RING_TAIL), 3) == RESP_SLVERR_AXIL
    assert model.write(ring_reg(0, RING_SIZE), 16) == RESP_SLVERR_AXIL
    model.write(sem_reg(0), 0)
    post(model, 0, [desc.encode(SYNC, waits=[(0, 1)])])
    model.settle()
    assert model.write(ring_reg(0, RING_BASE_LO), 0x2000) == RESP_SLVERR_AXIL
    assert model.read(ring_reg(0, RING_BASE_LO))[0] == 0x1000
    assert model.write(ring_reg(1, RING_BASE_LO), 0x2345) == RESP_OKAY
    assert model.read(ring_reg(1, RING_BASE_LO))[0] == 0x2340
    assert model.write(ring_reg(1, CQ_BASE_LO), 0x2345) == RESP_OKAY
    assert model.read(ring_reg(1, CQ_BASE_LO))[0] == 0x2340


def test_register_access_rules():
    model = make_model()
    assert model.write(REG_STATUS, 1) == RESP_SLVERR_AXIL
    assert model.write(0x0FFC, 1) == RESP_SLVERR_AXIL
    assert model.read(0x0FFC)[1] == RESP_SLVERR_AXIL
    assert model.write(REG_IRQ_ENABLE, 0xFF, strobe=0x1) == RESP_SLVERR_AXIL
    assert model.read(REG_IRQ_ENABLE)[0] == 0
    assert model.read(ring_reg(0, RING_CTRL)) == (0, RESP_OKAY)
    assert model.read(REG_BUILD)[0] == 0x10041004
    assert model.write(ring_reg(0, RING_CTRL), 0x6) == RESP_SLVERR_AXIL
    assert model.write(ring_reg(0, RING_CTRL), 0x4) == RESP_SLVERR_AXIL
    assert model.write(ring_reg(0, RING_CTRL), 0x2) == RESP_SLVERR_AXIL


def test_host_halt_and_abort():
    model = make_model()
    assert model.write(ring_reg(0, RING_CTRL), 0x1) == RESP_OKAY
    post(model, 0, [desc.encode(SYNC, signals=[(0, 1)], irq=True), desc.encode(SYNC, signals=[(0, 1)])])
    model.settle()
    assert model.rings[0].head == 0
    assert model.write(ring_reg(0, RING_CTRL), 0x4) == RESP_OKAY
    model.settle()
    assert records(model, 0) == [(0, STATUS_ABORTED, 0), (1, STATUS_ABORTED, 1)]
    assert model.sems[0] == 0 and model.irq_status == 0x1
    assert model.read(ring_reg(0, RING_STATUS))[0] == 0x5
    assert model.write(ring_reg(0, RING_CTRL), 0x2) == RESP_OKAY
    post(model, 0, [desc.encode(SYNC, signals=[(0, 1)])], start=2)
    model.settle()
    assert records(model, 0)[-1] == (2, STATUS_OK, 2)


def test_job_error_halts_only_its_ring():
    model = make_model(rings=((0x1000, 3, 0x8000), (0x1400, 3, 0x8100)))
    model.dram.add_fault(0x20000, 0x2003F, RESP_DECERR, "R")
    load = {"dram_addr": 0x20000, "row_len": 32, "count1": 1, "count2": 1, "count3": 1, "spm_addr": 0}
    post(model, 0, [desc.encode(desc.OP_LOAD, load, signals=[(4, 1)]), desc.encode(FENCE)])
    post(model, 1, [desc.encode(SYNC, signals=[(1, 1)]), desc.encode(SYNC, waits=[(4, 1)])])
    model.settle()
    assert records(model, 0) == [(0, STATUS_DECERR, 0)]
    assert records(model, 1) == [(0, STATUS_OK, 0)]
    assert model.read(ring_reg(0, RING_ERROR))[0] == STATUS_DECERR << 16
    assert model.spm.is_undefined([0])

    # Clearing the stranded consumer on ring 1 takes a host halt and an abort
    assert model.write(ring_reg(1, RING_CTRL), 0x1) == RESP_OKAY
    assert model.write(ring_reg(1, RING_CTRL), 0x4) == RESP_OKAY
    model.settle()
    assert records(model, 1)[-1] == (1, STATUS_ABORTED, 1)
    assert model.read(ring_reg(1, RING_STATUS))[0] == 0x5


def test_fetch_error():
    model = make_model()
    model.dram.add_fault(0x1040, 0x107F, RESP_SLVERR, "R")
    post(model, 0, [desc.encode(SYNC), desc.encode(SYNC), desc.encode(SYNC, signals=[(0, 1)])])
    model.settle()
    assert records(model, 0) == [(0, STATUS_OK, 0), (1, STATUS_FETCH_SLVERR, 1)]
    assert model.write(ring_reg(0, RING_CTRL), 0x0102) == RESP_OKAY
    model.settle()
    assert records(model, 0)[-1] == (2, STATUS_OK, 2) and model.sems[0] == 1


def test_completion_write_error():
    model = make_model()
    # The fault covers the whole first beat of the queue, so records 0 to 3 are all lost
    model.dram.add_fault(0x8000, 0x801F, RESP_SLVERR, "W")
    post(model, 0, [desc.encode(SYNC, irq=True, signals=[(0, 1)]), desc.encode(SYNC, irq=True)])
    model.settle()
    assert [(r.index, r.lost) for r in model.records[0]] == [(0, True)]
    assert model.read(ring_reg(0, RING_ERROR))[0] == STATUS_CQ_SLVERR << 16
    assert model.read(ring_reg(0, RING_STATUS))[0] == 0x101
    assert model.read(ring_reg(0, CQ_TAIL))[0] == 1
    assert model.sems[0] == 1
    assert model.irq_status == 0x10
    assert model.dram.is_undefined([0x8000])
    assert model.write(ring_reg(0, RING_CTRL), 0x0102) == RESP_OKAY
    model.settle()
    assert model.read(ring_reg(0, RING_ERROR))[0] == 1 | (STATUS_CQ_SLVERR << 16)
    assert model.read(ring_reg(0, RING_STATUS))[0] == 0x205


def test_gemm_job_matches_numerics():
    rng = random.Random(9)
    model = make_model()
    rows, cols, k = 5, 3, 70
    a = [[rng.getrandbits(4) for _ in range(96)] for _ in range(rows)]
    b = [[rng.getrandbits(4) for _ in range(96)] for _ in range(cols)]
    a_scales = [[rng.randrange(120, 130) for _ in range(3)] for _ in range(rows)]
    b_scales = [[rng.randrange(120, 130) for _ in range(3)] for _ in range(cols)]
    for m in range(rows):
        model.spm.write(m * 64, bytes(a[m][2 * j] | a[m][2 * j + 1] << 4 for j in range(48)))
    for n in range(cols):
        model.spm.write(0x1000 + n * 64, bytes(b[n][2 * j] | b[n][2 * j + 1] << 4 for j in range(48)))
    for block in range(3):
        model.spm.write(0x100000 + 32 * block, bytes(a_scales[m][block] for m in range(rows)))
        model.spm.write(0x100100 + 32 * block, bytes(b_scales[n][block] for n in range(cols)))
    body = {"fmt_a": FMT_E2M1, "fmt_b": FMT_E2M1, "m": rows, "n": cols, "k": k, "a_addr": 0, "a_stride": 64,
            "b_addr": 0x1000, "b_stride": 64, "a_scale_addr": 0x100000, "a_scale_stride": 32,
            "b_scale_addr": 0x100100, "b_scale_stride": 32, "c_addr": 0x2002, "c_stride": 6, "out_bf16": 1}
    post(model, 0, [desc.encode(desc.OP_GEMM, body)])
    model.settle()
    assert records(model, 0) == [(0, STATUS_OK, 0)]
    expected = gemm(FMT_E2M1, FMT_E2M1, a, b, a_scales, b_scales, k, None, out_bf16=True)
    for m in range(rows):
        for n in range(cols):
            assert int.from_bytes(model.spm.read(0x2002 + 6 * m + 2 * n, 2), "little") == expected[m][n]


@pytest.mark.parametrize("field,value", [("fmt_a", 6), ("fmt_b", 7), ("m", 0), ("k", 0), ("a_addr", 16),
                                         ("b_stride", 8), ("a_scale_stride", 4), ("c_addr", 2), ("bias_addr", 2)])
def test_gemm_invalid_fields(field, value):
    model = make_model()
    body = {"fmt_a": FMT_E4M3, "fmt_b": FMT_E4M3, "m": 1, "n": 1, "k": 1, "a_stride": 32, "b_stride": 32,
            "a_scale_addr": 0x100000, "b_scale_addr": 0x100020, "c_addr": 0x800, "bias_en": 1, "bias_addr": 0x900}
    body[field] = value
    post(model, 0, [desc.encode(desc.OP_GEMM, body, signals=[(0, 1)])])
    model.settle()
    assert records(model, 0) == [(0, STATUS_INVALID, 0)] and model.sems[0] == 0
    assert model.spm.read(0x800, 4) == bytes(4)


def test_quant_job_both_axes():
    rng = random.Random(11)
    model = make_model()
    rows, cols = 40, 36
    values = [[fp32.float_to_bits(rng.gauss(0, 3)) for _ in range(cols)] for _ in range(rows)]
    for m in range(rows):
        model.spm.write(m * 256, b"".join(v.to_bytes(4, "little") for v in values[m]))
    body = {"m": rows, "n": cols, "fmt": FMT_E4M3, "src_addr": 0, "src_stride": 256, "row_en": 1, "col_en": 1,
            "row_addr": 0x10000, "row_stride": 64, "row_scale_addr": 0x100000, "row_scale_stride": 64,
            "col_addr": 0x14000, "col_stride": 64, "col_scale_addr": 0x100400, "col_scale_stride": 64}
    post(model, 0, [desc.encode(desc.OP_QUANT, body)])
    model.settle()
    single = model.spm

    separate = make_model()
    for m in range(rows):
        separate.spm.write(m * 256, b"".join(v.to_bytes(4, "little") for v in values[m]))
    post(separate, 0, [desc.encode(desc.OP_QUANT, dict(body, col_en=0)), desc.encode(desc.OP_QUANT, dict(body, row_en=0))])
    separate.settle()
    assert single.elem == separate.spm.elem and single.scale == separate.spm.scale
    # Padded rows get the zero-block scale and a scale word is written whole
    assert single.read(0x100000 + 40, 24) == bytes(24)
    assert single.read(0x100000, 1) != b"\x00"


def test_quant_output_over_itself_is_undefined():
    model = make_model()
    rows, cols = 64, 32
    for m in range(rows):
        model.spm.write(m * 128, b"".join(fp32.float_to_bits(float(m + n)).to_bytes(4, "little") for n in range(cols)))
    body = {"m": rows, "n": cols, "fmt": FMT_E4M3, "src_addr": 0, "src_stride": 128, "row_en": 1, "col_en": 1,
            "row_addr": 0x10000, "row_stride": 0, "row_scale_addr": 0x100000, "row_scale_stride": 64,
            "col_addr": 0x14000, "col_stride": 64, "col_scale_addr": 0x100400, "col_scale_stride": 32}
    post(model, 0, [desc.encode(desc.OP_QUANT, body)])
    model.settle()
    assert records(model, 0) == [(0, STATUS_OK, 0)]
    # Every row block lands on the same 32 bytes, and the column output is written once
    assert model.spm.is_undefined([0x10000 + i for i in range(32)])
    assert not any(model.spm.is_undefined([0x14000 + 64 * n + i]) for n in range(cols) for i in range(rows))
    assert not model.spm.is_undefined([0x100000 + m for m in range(rows)])


def gemm_chain_case(with_semaphores):
    case = Case("chain")
    rng = random.Random(2)
    case.load(0x20000, bytes(rng.getrandbits(7) for _ in range(64)))
    case.load(0x20100, bytes([127]))
    load = {"row_len": 32, "count1": 1, "count2": 1, "count3": 1}
    first = [desc.encode(desc.OP_LOAD, dict(load, dram_addr=0x20000, spm_addr=0), signals=[(0, 1)] if with_semaphores else []),
             desc.encode(desc.OP_LOAD, dict(load, dram_addr=0x20100, spm_addr=0x100000, row_len=1),
                         signals=[(1, 1)] if with_semaphores else [])]
    body = {"fmt_a": FMT_E4M3, "fmt_b": FMT_E4M3, "m": 1, "n": 1, "k": 32, "a_addr": 0, "b_addr": 0, "a_stride": 32,
            "b_stride": 32, "a_scale_addr": 0x100000, "b_scale_addr": 0x100000, "c_addr": 0x800}
    waits = [(0, 1), (1, 1)] if with_semaphores else []
    second = [desc.encode(desc.OP_GEMM, body, waits=waits, signals=[(2, 1)]),
              desc.encode(desc.OP_STORE, dict(load, dram_addr=0x30000, spm_addr=0x800, row_len=4), waits=[(2, 1)])]
    for i, data in enumerate(first):
        case.load(0x1000 + 64 * i, data)
    for i, data in enumerate(second):
        case.load(0x1400 + 64 * i, data)
    case.write(ring_reg(0, RING_BASE_LO), 0x1000)
    case.write(ring_reg(0, RING_SIZE), 2)
    case.write(ring_reg(0, CQ_BASE_LO), 0x8000)
    case.write(ring_reg(1, RING_BASE_LO), 0x1400)
    case.write(ring_reg(1, RING_SIZE), 2)
    case.write(ring_reg(1, CQ_BASE_LO), 0x8100)
    case.write(ring_reg(1, RING_TAIL), 2)
    case.write(ring_reg(0, RING_TAIL), 2)
    case.wait_idle()
    return case


def test_case_with_semaphores_is_deterministic():
    outcome = evaluate(gemm_chain_case(True))
    assert any(0x30000 <= addr < 0x30004 for addr in outcome.image)
    assert len(outcome.records) == 4


def test_case_without_semaphores_is_caught():
    with pytest.raises(TimingDependent):
        evaluate(gemm_chain_case(False))


def test_error_without_fence_is_timing_dependent():
    case = Case("race")
    case.fault(0x20000, 0x2003F, RESP_SLVERR, "R")
    load = {"dram_addr": 0x20000, "row_len": 32, "count1": 1, "count2": 1, "count3": 1, "spm_addr": 0}
    case.load(0x1000, desc.encode(desc.OP_LOAD, load))
    case.load(0x1040, desc.encode(desc.OP_STORE, dict(load, dram_addr=0x30000, spm_addr=0x400)))
    case.write(ring_reg(0, RING_BASE_LO), 0x1000)
    case.write(ring_reg(0, RING_SIZE), 2)
    case.write(ring_reg(0, CQ_BASE_LO), 0x8000)
    case.write(ring_reg(0, RING_TAIL), 2)
    case.poll(ring_reg(0, RING_STATUS), 0x1, 0x1)
    with pytest.raises(TimingDependent):
        evaluate(case)
    # A fence behind the failing load makes the outcome fixed
    case.preload[1] = (0x1040, desc.encode(FENCE))
    case.preload.append((0x1080, desc.encode(desc.OP_STORE, dict(load, dram_addr=0x30000, spm_addr=0x400))))
    case.ops[3] = ("write", ring_reg(0, RING_TAIL), 3)
    outcome = evaluate(case)
    assert [r[:3] for r in outcome.records] == [(0, 0, STATUS_SLVERR)]
    assert play(case).host[-1] == "POLL 128 1 1 200000"


def test_irq_levels():
    model = make_model()
    post(model, 0, [desc.encode(SYNC, irq=True)])
    model.settle()
    assert not model.irq_done()
    model.write(REG_IRQ_ENABLE, 0x1)
    assert model.irq_done()
    model.write(REG_IRQ_STATUS, 0x1)
    assert not model.irq_done() and model.read(REG_IRQ_STATUS)[0] == 0


@pytest.mark.parametrize("out_bf16", [0, 1])
@pytest.mark.parametrize("offset", [0, 1, 2, 3])
def test_gemm_bias_addr_multiple_of_four(out_bf16, offset):
    model = make_model()
    body = {"fmt_a": FMT_E4M3, "fmt_b": FMT_E4M3, "m": 1, "n": 1, "k": 1, "a_stride": 32, "b_stride": 32,
            "a_scale_addr": 0x100000, "b_scale_addr": 0x100020, "c_addr": 0x800, "out_bf16": out_bf16,
            "bias_en": 1, "bias_addr": 0x904 + offset}
    model.spm.write(0x904 + offset, fp32.float_to_bits(1.5).to_bytes(4, "little"))
    post(model, 0, [desc.encode(desc.OP_GEMM, body, signals=[(0, 1)])])
    model.settle()
    if offset:
        assert records(model, 0) == [(0, STATUS_INVALID, 0)] and model.sems[0] == 0
        assert model.spm.read(0x800, 4) == bytes(4)
    else:
        # Zero operands leave the bias, 1.5 (0x3FC00000)
        assert records(model, 0) == [(0, STATUS_OK, 0)] and model.sems[0] == 1
        assert model.spm.read(0x800, 4) == (bytes([0xC0, 0x3F, 0, 0]) if out_bf16 else bytes([0, 0, 0xC0, 0x3F]))
