"""Top-level cases of the Q-Channel handshake, resets while stopped and ring tails moved back."""

from . import desc
from .jobs import (
    CQ_HEAD,
    CQ_TAIL,
    ENGINES,
    REG_IRQ_ENABLE,
    REG_IRQ_STATUS,
    REG_STATUS,
    RING_HEAD,
    RING_STATUS,
    RING_TAIL,
    RINGS,
    SEMS,
    Ring,
    ring_reg,
    sem_reg,
)
from .memory import Scratchpad
from .vpu import Vpu

REG_PWR_STATUS = 0x0050
PWR_STOPPED = 0x1
PWR_DENIED = 0x2
STATUS_GEMM_BUSY = 1 << 10
ANSWER_CYCLES = 3000
WAKE_CYCLES = 8


def call(case, action):
    """An operation that acts on the model and returns its host lines."""
    case.ops.append(("call", action))


def lines(case, *text):
    call(case, lambda model: list(text))


def idle(model):
    return bool(model.status_word() >> 16 & 1)


def stop_accepted(case, timeout=ANSWER_CYCLES):
    """A request on a block that has settled, so idle, and stays stopped."""
    def action(model):
        model.settle()
        if not idle(model):
            raise ValueError(f"{case.name}: a stop request here would be denied")
        return ["QSTOP now 0", f"QWAIT accept {timeout}"]
    call(case, action)


def stop_denied(case, timeout=ANSWER_CYCLES):
    """A request while the model still has work that needs more than the request's few cycles."""
    def action(model):
        if idle(model):
            raise ValueError(f"{case.name}: a stop request here would be accepted")
        return ["QSTOP now 0", f"QWAIT deny {timeout}", f"RM {REG_PWR_STATUS:x} {PWR_DENIED:x} 3"]
    call(case, action)


def run_again(case, timeout=ANSWER_CYCLES):
    lines(case, f"QRUN {timeout}", f"RM {REG_PWR_STATUS:x} 0 3")


def until_gemm_runs(case, timeout):
    """Events up to the dispatch of a GEMM, which then stays running, and a poll of its busy bit."""
    def action(model):
        while not model.queues["gemm"]:
            options = [event for event in model.events() if event != ("complete", "gemm")]
            if not options:
                raise ValueError(f"{case.name}: the GEMM is never dispatched")
            model.apply(model.rng.choice(options) if model.rng else options[0])
        return [f"POLL {REG_STATUS:x} {STATUS_GEMM_BUSY:x} {STATUS_GEMM_BUSY:x} {timeout}"]
    call(case, action)


def timed_write(case, reg, data, gap):
    """A write whose W is presented gap cycles after its AW (before it when negative)."""
    def action(model):
        model.wander()
        if model.write(reg, data) != 0:
            raise ValueError(f"{case.name}: write {reg:#x} = {data:#x} would be refused")
        return [f"WT {reg:x} {data:x} {gap}"]
    call(case, action)


def reset_block(case, cycles):
    """A reset of a stopped, idle block. Records and DRAM stay, every register and queue is lost."""
    def action(model):
        model.settle()
        if not idle(model):
            raise ValueError(f"{case.name}: reset with work in flight")
        model.sems = [0] * SEMS
        model.rings = [Ring() for _ in range(RINGS)]
        model.queues = {engine: [] for engine in ENGINES}
        model.irq_status = 0
        model.irq_enable = 0
        model.spm = Scratchpad(model.build)
        model.vpu = Vpu(model.build)
        return [f"RESET {cycles}"]
    call(case, action)


def copy_job(helpers, case, rng, rings, ring, dram, spm, sem, size=256, irq=True):
    """A load of random bytes and a store of them elsewhere, ordered by one semaphore."""
    source, target, buffer = dram.take(size), dram.take(size), spm.take(size, 32)
    case.load(source, bytes(rng.getrandbits(8) for _ in range(size)))
    rings.add(ring, desc.OP_LOAD, helpers.dma_body(dram_addr=source, spm_addr=buffer, row_len=size),
              signals=[(sem, 1)])
    rings.add(ring, desc.OP_STORE, helpers.dma_body(dram_addr=target, spm_addr=buffer, row_len=size),
              irq=irq, waits=[(sem, 1)])


def prepare(helpers, case, rings):
    """Descriptors in DRAM and the rings configured, with no doorbell yet."""
    for ring in rings.used():
        helpers.post(case, rings.base(ring), rings.size_log2(ring), 0, rings.queues[ring])
    case.write(REG_IRQ_ENABLE, 0xFF)
    for ring in rings.used():
        helpers.configure_ring(case, ring, rings.base(ring), rings.size_log2(ring), rings.cq_base(ring))


def finish(case, rings, sems):
    """Idle, then the ring counters, status and interrupt bits the model predicts. The waits are
    bounded well inside the case's time limit, so a block that never goes idle fails on a line of
    its own."""
    case.wait_idle(40000)
    for ring in rings.used():
        case.read(ring_reg(ring, RING_HEAD))
        case.read(ring_reg(ring, CQ_TAIL))
        case.read(ring_reg(ring, RING_STATUS))
    case.read(REG_STATUS)
    for sem in sems:
        case.read(sem_reg(sem))
    case.read(REG_IRQ_STATUS)
    case.write(REG_IRQ_STATUS, 0xFF)
    case.read(REG_IRQ_STATUS)


def consume(case, ring, count):
    case.poll(ring_reg(ring, CQ_TAIL), 0xFFFF, count & 0xFFFF, ANSWER_CYCLES * 10)
    case.write(ring_reg(ring, CQ_HEAD), count & 0xFFFF)


# Cases


def gemm_deny(helpers, rng):
    """A request while a GEMM runs is denied and the job completes. Once the queues drain the next
    request is accepted, and a run request brings the block back."""
    case = helpers.Case("qch_gemm_deny", latency=80, timeout=400000)
    dram, spm, scales = helpers.arenas()
    staged = helpers.small_gemm(case, rng, dram, spm, scales, shape=(32, 32, 256))
    rings = helpers.Rings()
    helpers.pipeline(rings, [staged], 0, 0, 0)
    rings.start(case)
    until_gemm_runs(case, 40000)
    stop_denied(case)
    case.irq("done", 80000)
    case.wait_idle(20000)
    case.poll(ring_reg(0, CQ_TAIL), 0xFFFF, len(rings.queues[0]), 20000)
    stop_accepted(case)
    lines(case, "QCHECK 000")
    run_again(case)
    finish(case, rings, sems=range(2))
    return case, staged[3]


def doorbell_race(helpers, rng):
    """qreq_n falls from four cycles before to three after a doorbell write, and between the AW and
    the W of a doorbell whose W comes six cycles late. Either answer is allowed, and the bench
    checks that it agrees with the cycle in which the write was taken."""
    case = helpers.Case("qch_doorbell_race", latency=40, timeout=600000)
    dram, spm, _ = helpers.arenas()
    races = [(offset, None) for offset in range(-4, 4)] + [(offset, 6) for offset in (1, 3, 5)]
    rings = helpers.Rings()
    for _ in races:
        copy_job(helpers, case, rng, rings, 0, dram, spm, 0)
    prepare(helpers, case, rings)
    lines(case, f"QWAKE {WAKE_CYCLES}")
    for number, (offset, gap) in enumerate(races):
        tail = 2 * (number + 1)
        case.wait_idle(20000)
        case.poll(ring_reg(0, CQ_TAIL), 0xFFFF, 2 * number, 20000)
        lines(case, f"QSTOP write {offset}")
        if gap is None:
            case.write(ring_reg(0, RING_TAIL), tail)
        else:
            timed_write(case, ring_reg(0, RING_TAIL), tail, gap)
        lines(case, f"QWAIT any {ANSWER_CYCLES}")
        case.irq("done", 20000)
        case.poll(ring_reg(0, CQ_TAIL), 0xFFFF, tail, 20000)
        case.write(REG_IRQ_STATUS, 0x1)
    lines(case, "QWAKE 0")
    finish(case, rings, sems=range(1))
    return case, {}


def completion_pending(helpers, rng):
    """A SYNC with an interrupt completes at dispatch and its record is then on its way to DRAM.
    qreq_n falls 0 to 24 cycles after the descriptor's last read beat, so some requests meet the
    record before its write is issued, and every request is denied (review case C4)."""
    del rng
    case = helpers.Case("qch_completion_pending", latency=80, timeout=600000)
    offsets = [0, 1, 2, 3, 4, 5, 6, 8, 10, 12, 16, 24]
    rings = helpers.Rings()
    for _ in offsets:
        rings.add(0, desc.OP_SYNC, irq=True, signals=[(0, 1)])
    prepare(helpers, case, rings)
    for number, offset in enumerate(offsets):
        lines(case, f"QSTOP fetch {offset}")
        case.write(ring_reg(0, RING_TAIL), number + 1)
        lines(case, f"QWAIT deny {ANSWER_CYCLES}", f"RM {REG_PWR_STATUS:x} {PWR_DENIED:x} 3")
        case.irq("done", 20000)
        case.poll(ring_reg(0, CQ_TAIL), 0xFFFF, number + 1, 20000)
        case.read(sem_reg(0))
        case.write(REG_IRQ_STATUS, 0x1)
    stop_accepted(case)
    run_again(case)
    finish(case, rings, sems=range(1))
    return case, {}


def stopped_access(helpers, rng):
    """Register reads and a doorbell while stopped raise qactive and are held. The controller
    runs the block again after 16 cycles of qactive, and only then is the access taken."""
    case = helpers.Case("qch_stopped_access", latency=40, timeout=300000)
    dram, spm, _ = helpers.arenas()
    rings = helpers.Rings()
    copy_job(helpers, case, rng, rings, 0, dram, spm, 0)
    prepare(helpers, case, rings)
    stop_accepted(case)
    lines(case, "QCHECK 000", "QWAKE 16")
    case.read(0x0000)
    lines(case, "QCHECK 10x", f"RM {REG_PWR_STATUS:x} 0 3")
    stop_accepted(case)
    case.write(ring_reg(0, RING_TAIL), 2)
    case.irq("done", 20000)
    case.wait_idle(20000)
    case.poll(ring_reg(0, CQ_TAIL), 0xFFFF, 2, 20000)
    stop_accepted(case)
    case.read(ring_reg(0, RING_HEAD))
    lines(case, "QWAKE 0")
    finish(case, rings, sems=range(1))
    return case, {}


def reset_stopped(helpers, rng):
    """A reset while stopped. A register read and the first write of a new job are presented in
    the first cycle after the release, are held until the block runs, and the job completes."""
    case = helpers.Case("qch_reset_stopped", latency=40, timeout=300000)
    dram, spm, _ = helpers.arenas()
    before = helpers.Rings()
    copy_job(helpers, case, rng, before, 0, dram, spm, 0)
    after = helpers.Rings()
    copy_job(helpers, case, rng, after, 1, dram, spm, 1)
    before.start(case)
    case.irq("done", 20000)
    consume(case, 0, 2)
    stop_accepted(case)
    reset_block(case, 6)
    helpers.configure_ring(case, 1, after.base(1), after.size_log2(1), after.cq_base(1))
    helpers.post(case, after.base(1), after.size_log2(1), 0, after.queues[1])
    case.write(REG_IRQ_ENABLE, 0xFF)
    case.read(ring_reg(0, RING_STATUS))
    case.write(ring_reg(1, RING_TAIL), len(after.queues[1]))
    case.irq("done", 20000)
    finish(case, after, sems=range(2))
    return case, {}


def tail_back(helpers, rng):
    """Ring tails moved back. Ring 0 is held at its first descriptor by a semaphore until both
    prefetch slots are filled, so moving the tail behind the second descriptor is refused and the
    ring then runs up to the old tail. Later the tail moves back over two descriptors that cannot
    have been fetched, which never run, and then forward again over them."""
    case = helpers.Case("ring_tail_back", latency=40, timeout=400000)
    dram, spm, _ = helpers.arenas()
    rings = helpers.Rings()
    sync, load, store = desc.OP_SYNC, desc.OP_LOAD, desc.OP_STORE
    buffers = []
    for _ in range(4):
        source, target, buffer = dram.take(256), dram.take(256), spm.take(256, 32)
        case.load(source, bytes(rng.getrandbits(8) for _ in range(256)))
        case.load(target, bytes([0xA5]) * 256)
        buffers.append((source, target, buffer))

    def move(index, sem, irq=False):
        source, target, buffer = buffers[index]
        rings.add(0, load, helpers.dma_body(dram_addr=source, spm_addr=buffer, row_len=256), signals=[(sem, 1)])
        rings.add(0, store, helpers.dma_body(dram_addr=target, spm_addr=buffer, row_len=256), irq=irq,
                  waits=[(sem, 1)])

    rings.add(0, sync, waits=[(0, 1)])
    move(0, 2)
    rings.add(0, sync)
    move(1, 3, irq=True)
    rings.add(0, sync, waits=[(1, 1)])
    rings.add(0, load, helpers.dma_body(dram_addr=buffers[2][0], spm_addr=buffers[2][2], row_len=256),
              signals=[(4, 1)])
    rings.add(0, store, helpers.dma_body(dram_addr=buffers[2][1], spm_addr=buffers[2][2], row_len=256),
              waits=[(4, 1)])
    rings.add(0, sync, irq=True)
    rings.add(0, store, helpers.dma_body(dram_addr=buffers[3][1], spm_addr=buffers[2][2], row_len=256))
    rings.add(0, sync, irq=True)
    tail_reg = ring_reg(0, RING_TAIL)

    # Descriptors 0 to 5, held at descriptor 0 until both prefetch slots have long been filled
    post_size = 4
    helpers.post(case, rings.base(0), post_size, 0, rings.queues[0])
    case.write(REG_IRQ_ENABLE, 0xFF)
    helpers.configure_ring(case, 0, rings.base(0), post_size, rings.cq_base(0))
    case.write(tail_reg, 6)
    case.wait(400)

    def refused(model):
        ring = model.rings[0]
        if ring.head != 0 or ring.tail != 6:
            raise ValueError(f"{case.name}: ring 0 is not held at descriptor 0")
        return [f"WE {tail_reg:x} 1 2", f"WE {tail_reg:x} 0 2", f"R {tail_reg:x} 6"]
    call(case, refused)
    case.write(sem_reg(0), 1)
    case.irq("done", 20000)
    case.wait_idle(20000)
    case.read(ring_reg(0, RING_HEAD))
    case.poll(ring_reg(0, CQ_TAIL), 0xFFFF, 6, 20000)
    case.write(REG_IRQ_STATUS, 0x1)

    # Descriptors 6 to 11, held at 6. At most 6 and 7 can have been fetched.
    case.write(tail_reg, 12)
    case.wait(400)

    def accepted(model):
        ring = model.rings[0]
        if ring.head != 6:
            raise ValueError(f"{case.name}: ring 0 is not held at descriptor 6")
        if model.write(tail_reg, 8) != 0:
            raise ValueError(f"{case.name}: the model refuses the tail")
        return [f"W {tail_reg:x} 8", f"R {tail_reg:x} 8"]
    call(case, accepted)
    case.write(sem_reg(1), 1)
    case.wait_idle(20000)
    case.read(ring_reg(0, RING_HEAD))
    case.poll(ring_reg(0, CQ_TAIL), 0xFFFF, 8, 20000)
    case.wait(400)
    case.read(ring_reg(0, CQ_TAIL))

    # Forward over 8 and 9 again
    case.write(tail_reg, 10)
    case.irq("done", 20000)
    case.wait_idle(20000)
    case.poll(ring_reg(0, CQ_TAIL), 0xFFFF, 10, 20000)
    case.read(tail_reg)
    finish(case, rings, sems=range(5))
    return case, {}


def builders(helpers):
    """(case name, builder) pairs; helpers is the generator module with the shared staging code."""
    cases = [("qch_gemm_deny", gemm_deny), ("qch_doorbell_race", doorbell_race),
             ("qch_completion_pending", completion_pending), ("qch_stopped_access", stopped_access),
             ("qch_reset_stopped", reset_stopped), ("ring_tail_back", tail_back)]
    return [(name, lambda rng, make=make: make(helpers, rng)) for name, make in cases]
