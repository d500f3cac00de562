"""Top-level cases of the done bits of aborted descriptors and of descriptors whose read failed."""

import functools

from . import desc
from .cases_qch import call, consume, reset_block
from .jobs import (
    CQ_TAIL,
    REG_IRQ_ENABLE,
    REG_IRQ_STATUS,
    REG_STATUS,
    RING_CTRL,
    RING_ERROR,
    RING_HEAD,
    RING_STATUS,
    RING_TAIL,
    ring_reg,
    sem_reg,
)
from .memory import RESP_DECERR, RESP_SLVERR

HALT = 0x1
RESUME = 0x2
ABORT = 0x4
PREFETCH_CYCLES = 100
RECORD_DELAY = 400

# A LOAD long enough to keep 16 reads outstanding at this latency, and the wait from its doorbell
# until its descriptor has been read and its bursts fill the port
BUSY_LATENCY = 400
BUSY_BYTES = 32 << 10
BUSY_WAIT = 700

# Every byte of an error beat, so that word 0 reads as a FENCE with its irq bit set
ERROR_DATA = 0x07


def prefetched(case, cycles=PREFETCH_CYCLES):
    """A wait long enough for every descriptor read that the rings may issue to arrive."""
    if cycles < 2 * case.latency + 16:
        raise ValueError(f"{case.name}: {cycles} cycles do not cover two descriptor reads")

    def action(model):
        model.wander()
        model.prefetch()
        return [f"WAIT {cycles}"]
    call(case, action)


def until_records(case, ring, count, timeout=20000):
    """Events up to the record that takes CQ_TAIL to count, and a poll for it. The next record
    must not be answered by then (its write response is delayed)."""
    def action(model):
        state = model.rings[ring]
        while state.cq_written < count:
            options = model.events()
            if not options:
                raise ValueError(f"{case.name}: ring {ring} never writes record {count}")
            model.apply(model.rng.choice(options) if model.rng else options[0])
        if state.cq_written != count:
            raise ValueError(f"{case.name}: ring {ring} passed record {count}")
        return [f"POLL {ring_reg(ring, CQ_TAIL):x} ffff {count:x} {timeout}"]
    call(case, action)


def finish(case, rings, sems):
    case.wait_idle(40000)
    for ring in rings:
        case.read(ring_reg(ring, RING_HEAD))
        case.read(ring_reg(ring, CQ_TAIL))
        case.read(ring_reg(ring, RING_STATUS))
    case.read(REG_STATUS)
    for sem in sems:
        case.read(sem_reg(sem))
    case.read(REG_IRQ_STATUS)
    case.write(REG_IRQ_STATUS, 0xFF)
    case.read(REG_IRQ_STATUS)


def abort_stale(helpers, build, rng):
    """Descriptor 0 waits on a semaphore that stays 0 and descriptor 1 has its irq bit set. Both
    are read, then the ring is halted and aborted. Descriptors 2 and 3, without irq, are aborted
    in the prefetch slots that 0 and 1 used. The write response of record 3 is held back so that
    the host can read and clear the done bit of record 1 first, and record 3 must not set it again."""
    del rng
    case = helpers.Case(helpers.case_name("irq_done_abort", build), build=build, latency=30)
    rings = helpers.Rings()
    rings.add(0, desc.OP_SYNC, waits=[(0, 1)])
    rings.add(0, desc.OP_SYNC, irq=True)
    rings.add(0, desc.OP_SYNC)
    rings.add(0, desc.OP_SYNC)

    # Record 3 starts a 64-byte line of its own, so that only its write is delayed
    base, size_log2 = rings.base(0), 2
    cq_base = rings.cq_base(0) + 0x28
    record3 = cq_base + 8 * 3
    case.meta_lines = [f"write_delay {record3:x} {record3 + 7:x} {RECORD_DELAY}"]

    helpers.post(case, base, size_log2, 0, rings.queues[0])
    case.write(REG_IRQ_ENABLE, 0xFF)
    helpers.configure_ring(case, 0, base, size_log2, cq_base)
    case.write(ring_reg(0, RING_TAIL), 4)
    prefetched(case)
    case.read(ring_reg(0, RING_HEAD))
    case.write(ring_reg(0, RING_CTRL), HALT)
    case.write(ring_reg(0, RING_CTRL), ABORT)
    until_records(case, 0, 3)
    case.read(REG_IRQ_STATUS)
    case.write(REG_IRQ_STATUS, 0x1)
    case.poll(ring_reg(0, CQ_TAIL), 0xFFFF, 4, 20000)
    case.read(REG_IRQ_STATUS)
    finish(case, [0], sems=[0])
    return case, {}


def fetch_errors(helpers, build, rng):
    """Descriptor reads that fail with SLVERR (ring 0) and DECERR (ring 1), whose error beats read
    as a descriptor with its irq bit set. Ring 2 aborts a descriptor whose read failed behind one
    held by a semaphore, and ring 3 sets its done bit with a good SYNC."""
    del rng
    case = helpers.Case(helpers.case_name("irq_done_fetch", build), build=build, latency=30)
    case.meta_lines = [f"error_data {ERROR_DATA:02x}"]
    rings = helpers.Rings()
    rings.add(0, desc.OP_SYNC, signals=[(1, 1)])
    rings.add(1, desc.OP_SYNC, signals=[(2, 1)])
    rings.add(2, desc.OP_SYNC, waits=[(3, 1)])
    rings.add(2, desc.OP_SYNC, signals=[(4, 1)])
    rings.add(3, desc.OP_SYNC, irq=True)
    case.fault(rings.base(0), rings.base(0) + 0x3F, RESP_SLVERR, "R")
    case.fault(rings.base(1), rings.base(1) + 0x3F, RESP_DECERR, "R")
    case.fault(rings.base(2) + 0x40, rings.base(2) + 0x7F, RESP_SLVERR, "R")

    rings.start(case)
    case.irq("error", 20000)
    for ring in (0, 1):
        case.poll(ring_reg(ring, RING_STATUS), 0xFF01, 0x0101, 20000)
        case.read(ring_reg(ring, RING_ERROR))
    prefetched(case)
    case.read(ring_reg(2, RING_HEAD))
    case.write(ring_reg(2, RING_CTRL), HALT)
    case.write(ring_reg(2, RING_CTRL), ABORT)
    case.poll(ring_reg(2, CQ_TAIL), 0xFFFF, 2, 20000)
    case.poll(ring_reg(3, CQ_TAIL), 0xFFFF, 1, 20000)
    case.read(REG_IRQ_STATUS)
    finish(case, range(4), sems=range(1, 5))
    return case, {}


def abort_after_reset(helpers, build, rng):
    """Aborts of descriptors that a halted ring has not read, first from power-up and then after a
    reset that follows descriptors with their irq bits set. A long LOAD on ring 1 keeps the AXI
    port's 16 reads outstanding while ring 0 is given its tail and aborted, to hold its
    descriptor reads back until the abort. None of the aborted descriptors has its irq bit set,
    so no done bit may rise whether or not they were read."""
    case = helpers.Case(helpers.case_name("irq_done_reset", build), build=build, latency=BUSY_LATENCY)
    dram, spm, _ = helpers.build_arenas(build)
    rings = helpers.Rings()
    for _ in range(2):
        rings.add(0, desc.OP_SYNC)
    for _ in range(4):
        rings.add(0, desc.OP_SYNC, irq=True)
    source, buffer = dram.take(BUSY_BYTES), spm.take(BUSY_BYTES, 32)
    case.load(source, bytes(rng.getrandbits(8) for _ in range(BUSY_BYTES)))
    rings.add(1, desc.OP_LOAD, helpers.dma_body(dram_addr=source, spm_addr=buffer, row_len=BUSY_BYTES))
    base, size_log2, cq_base = rings.base(0), 3, rings.cq_base(0)
    later_base, later_cq = rings.base(2), rings.cq_base(2)
    helpers.post(case, base, size_log2, 0, rings.queues[0])
    helpers.post(case, rings.base(1), 1, 0, rings.queues[1])
    helpers.post(case, later_base, 2, 0, [desc.encode(desc.OP_SYNC) for _ in range(4)])

    def busy_abort(tail):
        case.write(ring_reg(1, RING_TAIL), 1)
        case.wait(BUSY_WAIT)
        case.write(ring_reg(0, RING_TAIL), tail)
        case.write(ring_reg(0, RING_CTRL), ABORT)
        case.poll(ring_reg(0, CQ_TAIL), 0xFFFF, tail, 20000)
        case.read(REG_IRQ_STATUS, mask=0xF)
        consume(case, 1, 1)

    # From power-up, halted before the doorbell
    case.write(REG_IRQ_ENABLE, 0xFF)
    helpers.configure_ring(case, 0, base, size_log2, cq_base)
    helpers.configure_ring(case, 1, rings.base(1), 1, rings.cq_base(1))
    case.write(ring_reg(0, RING_CTRL), HALT)
    busy_abort(2)

    # Descriptors with irq through every prefetch slot
    case.write(ring_reg(0, RING_CTRL), RESUME)
    case.write(ring_reg(0, RING_TAIL), 6)
    case.irq("done", 20000)
    consume(case, 0, 6)
    case.read(REG_IRQ_STATUS)
    case.write(REG_IRQ_STATUS, 0xFF)

    # After the reset the same ring is halted and aborted from another base
    reset_block(case, 6)
    helpers.configure_ring(case, 0, later_base, 2, later_cq)
    helpers.configure_ring(case, 1, rings.base(1), 1, rings.cq_base(1))
    case.write(REG_IRQ_ENABLE, 0xFF)
    case.write(ring_reg(0, RING_CTRL), HALT)
    busy_abort(4)
    finish(case, [0, 1], sems=[])
    return case, {}


CASES = [("irq_done_abort", abort_stale), ("irq_done_fetch", fetch_errors), ("irq_done_reset", abort_after_reset)]


def builders(helpers):
    """(case name, builder) pairs of both builds; helpers is the generator module."""
    return [(helpers.case_name(name, build), functools.partial(make, helpers, build))
            for build in ("small", "large") for name, make in CASES]
