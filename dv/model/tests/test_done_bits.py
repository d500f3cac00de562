# Done bits of aborted descriptors and of descriptors whose read failed
import pytest

from czn_model import desc
from czn_model.case import Case, evaluate
from czn_model.dma import TimingDependent
from czn_model.jobs import (
    CQ_BASE_LO, REG_IRQ_STATUS, RESP_OKAY, RING_BASE_LO, RING_CTRL, RING_HEAD, RING_SIZE, RING_TAIL,
    STATUS_ABORTED, STATUS_FETCH_DECERR, STATUS_FETCH_SLVERR, Model, ring_reg,
)
from czn_model.memory import RESP_DECERR, RESP_SLVERR

SYNC = desc.OP_SYNC
HALT, ABORT = 0x1, 0x4


def ring_model():
    model = Model("small")
    assert model.write(ring_reg(0, RING_BASE_LO), 0x1000) == RESP_OKAY
    assert model.write(ring_reg(0, RING_SIZE), 3) == RESP_OKAY
    assert model.write(ring_reg(0, CQ_BASE_LO), 0x8000) == RESP_OKAY
    return model


def statuses(model):
    return [r.status for r in model.records[0]]


def test_read_descriptor_aborted_with_irq_sets_done():
    model = ring_model()
    model.dram.write(0x1000, desc.encode(SYNC, waits=[(0, 1)]))
    model.dram.write(0x1040, desc.encode(SYNC, irq=True))
    assert model.write(ring_reg(0, RING_TAIL), 2) == RESP_OKAY
    model.settle()
    assert model.write(ring_reg(0, RING_CTRL), HALT) == RESP_OKAY
    assert model.write(ring_reg(0, RING_CTRL), ABORT) == RESP_OKAY
    model.settle()
    assert statuses(model) == [STATUS_ABORTED] * 2 and model.irq_status == 0x1


def test_unread_descriptor_aborted_sets_no_done():
    # Descriptors 2 and 3 lie past the two that can be read ahead of a held head
    model = ring_model()
    model.dram.write(0x1000, desc.encode(SYNC, waits=[(0, 1)]))
    for slot in (1, 2, 3):
        model.dram.write(0x1000 + 64 * slot, desc.encode(SYNC))
    assert model.write(ring_reg(0, RING_TAIL), 4) == RESP_OKAY
    model.settle()
    assert model.rings[0].fetched == 2
    assert model.write(ring_reg(0, RING_CTRL), HALT) == RESP_OKAY
    assert model.write(ring_reg(0, RING_CTRL), ABORT) == RESP_OKAY
    model.settle()
    assert statuses(model) == [STATUS_ABORTED] * 4 and model.irq_status == 0


@pytest.mark.parametrize("resp, status", [(RESP_SLVERR, STATUS_FETCH_SLVERR), (RESP_DECERR, STATUS_FETCH_DECERR)])
def test_failed_read_sets_no_done(resp, status):
    model = ring_model()
    model.dram.add_fault(0x1000, 0x103F, resp, "R")
    model.dram.write(0x1000, desc.encode(SYNC, irq=True))
    assert model.write(ring_reg(0, RING_TAIL), 1) == RESP_OKAY
    model.settle()
    assert statuses(model) == [status] and model.irq_status == 0x10


def test_aborted_after_failed_read_sets_no_done():
    model = ring_model()
    model.dram.add_fault(0x1040, 0x107F, RESP_SLVERR, "R")
    model.dram.write(0x1000, desc.encode(SYNC, waits=[(0, 1)]))
    model.dram.write(0x1040, desc.encode(SYNC, irq=True))
    assert model.write(ring_reg(0, RING_TAIL), 2) == RESP_OKAY
    model.settle()
    assert model.write(ring_reg(0, RING_CTRL), HALT) == RESP_OKAY
    assert model.write(ring_reg(0, RING_CTRL), ABORT) == RESP_OKAY
    model.settle()
    assert statuses(model) == [STATUS_ABORTED] * 2 and model.irq_status == 0


def abort_case(settled):
    """A halted ring given its tail and aborted, with or without time for its reads first."""
    case = Case("abort_irq")
    case.load(0x1000, desc.encode(SYNC, irq=True))
    case.write(ring_reg(0, RING_BASE_LO), 0x1000)
    case.write(ring_reg(0, RING_SIZE), 2)
    case.write(ring_reg(0, CQ_BASE_LO), 0x8000)
    case.write(ring_reg(0, RING_CTRL), HALT)
    case.write(ring_reg(0, RING_TAIL), 1)
    if settled:
        case.poll(ring_reg(0, RING_HEAD), 0xFFFF, 0)
    case.write(ring_reg(0, RING_CTRL), ABORT)
    case.wait_idle()
    case.read(REG_IRQ_STATUS)
    return case


def test_abort_of_a_descriptor_that_may_be_unread_is_timing_dependent():
    with pytest.raises(TimingDependent):
        evaluate(abort_case(False))
    outcome = evaluate(abort_case(True))
    assert outcome.host[-1] == "R 20 1"
