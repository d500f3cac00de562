"""Rings, semaphores, dispatch, completion records and host registers."""

from dataclasses import dataclass, field

from . import desc, dma, engines
from .dma import TimingDependent
from .memory import BUILDS, RESP_DECERR, RESP_SLVERR, Dram, Scratchpad
from .vpu import Vpu

RINGS = 4
SEMS = 16
SEM_MAX = 255

STATUS_OK = 0x00
STATUS_INVALID = 0x01
STATUS_SLVERR = 0x02
STATUS_DECERR = 0x03
STATUS_FETCH_SLVERR = 0x04
STATUS_FETCH_DECERR = 0x05
STATUS_SEM_OVERFLOW = 0x06
STATUS_VPU_FAULT = 0x07
STATUS_ABORTED = 0x08
STATUS_CQ_SLVERR = 0x09
STATUS_CQ_DECERR = 0x0A

RESP_OKAY = 0

ENGINE_OF = {
    desc.OP_LOAD: "load",
    desc.OP_STORE: "store",
    desc.OP_GEMM: "gemm",
    desc.OP_QUANT: "quant",
    desc.OP_VECTOR: "vector",
}
ENGINES = ("load", "store", "gemm", "quant", "vector")

# Register offsets
REG_ID = 0x0000
REG_VERSION = 0x0004
REG_BUILD = 0x0008
REG_STATUS = 0x0010
REG_IRQ_STATUS = 0x0020
REG_IRQ_ENABLE = 0x0024
REG_PERF_CYCLES_LO = 0x0030
REG_PERF_CYCLES_HI = 0x0034
REG_PERF_BUSY_LO = 0x0038
REG_PERF_BUSY_HI = 0x003C
REG_PERF_MACS_LO = 0x0040
REG_PERF_MACS_HI = 0x0044
REG_PERF_CTRL = 0x0048
REG_PWR_STATUS = 0x0050
REG_SEM = 0x0080
REG_RING = 0x0100
RING_STRIDE = 0x40

RING_BASE_LO = 0x00
RING_BASE_HI = 0x04
RING_SIZE = 0x08
RING_HEAD = 0x0C
RING_TAIL = 0x10
CQ_BASE_LO = 0x14
CQ_BASE_HI = 0x18
CQ_HEAD = 0x1C
CQ_TAIL = 0x20
RING_CTRL = 0x24
RING_STATUS = 0x28
RING_ERROR = 0x2C

ID_VALUE = 0x435A4E31
VERSION_VALUE = 0x00010000


def sem_reg(sem):
    return REG_SEM + 4 * sem


def ring_reg(ring, offset):
    return REG_RING + RING_STRIDE * ring + offset


@dataclass
class Job:
    ring: int
    seq: int
    opcode: int
    irq: bool
    waits: list
    signals: list
    body: dict
    status: int = STATUS_OK


@dataclass
class Record:
    ring: int
    index: int
    status: int
    seq: int
    lost: bool = False

    def key(self):
        return (self.ring, self.index, self.status, self.seq, self.lost)


@dataclass
class Ring:
    base: int = 0
    size_log2: int = 0
    head: int = 0
    tail: int = 0
    cq_base: int = 0
    cq_head: int = 0
    cq_written: int = 0
    halted: bool = False
    abort_end: int = None
    fetched: int = 0
    error_count: int = 0
    error_index: int = 0
    error_status: int = 0
    in_flight: list = field(default_factory=list)

    @property
    def size(self):
        return 1 << self.size_log2

    def pending(self):
        """Descriptors posted and not yet taken."""
        return (self.tail - self.head) & 0xFFFF

    def empty(self):
        return self.pending() == 0 and not self.in_flight


class Model:
    """Untimed model of the block: every event is atomic, and the order of events is a choice."""

    def __init__(self, build="small", rng=None):
        geometry = BUILDS[build]
        self.build = build
        self.dram = Dram(beat_bytes=geometry["axi_bytes"])
        self.spm = Scratchpad(build)
        self.vpu = Vpu(build)
        self.sems = [0] * SEMS
        self.rings = [Ring() for _ in range(RINGS)]
        self.queues = {engine: [] for engine in ENGINES}
        self.irq_status = 0
        self.irq_enable = 0
        self.records = [[] for _ in range(RINGS)]
        self.cq_bytes = set()
        self.rng = rng

    # Descriptor checks

    def _fetch(self, ring_id, seq):
        ring = self.rings[ring_id]
        addr = ring.base + 64 * (seq % ring.size)
        found = self.dram.responses(range(addr, addr + 64), write=False)
        if len(found) > 1:
            raise TimingDependent("descriptor fetch meets both SLVERR and DECERR")
        data = self.dram.read(addr, 64)
        return data, (found.pop() if found else RESP_OKAY)

    @staticmethod
    def _refs(decoded, prefix):
        out = []
        for slot in (0, 1):
            ref = decoded["refs"][f"{prefix}{slot}"]
            if ref["enable"]:
                out.append((ref["sem"], ref["count"]))
        return out

    def _make_job(self, ring_id, seq, data):
        decoded = desc.decode(data)
        waits = self._refs(decoded, "wait")
        signals = self._refs(decoded, "signal")
        job = Job(ring_id, seq, decoded["opcode"], bool(decoded["irq"]), waits, signals, decoded["body"])
        valid_opcode = desc.OP_LOAD <= job.opcode <= desc.OP_FENCE
        duplicate = len({s for s, _ in waits}) < len(waits) or len({s for s, _ in signals}) < len(signals)
        return job, valid_opcode and not duplicate

    # Events

    def _can_take(self, ring_id):
        ring = self.rings[ring_id]
        if ring.pending() == 0:
            return False
        reserved = (ring.cq_written - ring.cq_head) + len(ring.in_flight)
        if reserved >= ring.size:
            return False
        if ring.abort_end is not None:
            return True
        return not ring.halted

    def _take_event(self, ring_id):
        """The event that taking the head descriptor would be, or None if it must wait."""
        ring = self.rings[ring_id]
        if not self._can_take(ring_id):
            return None
        data, resp = self._fetch(ring_id, ring.head)
        if ring.abort_end is not None:
            return ("abort", ring_id, data, resp)
        if resp != RESP_OKAY:
            return ("fetch_error", ring_id, resp)
        job, valid = self._make_job(ring_id, ring.head, data)
        if not valid:
            return ("invalid", ring_id, job)
        if job.opcode == desc.OP_FENCE and ring.in_flight:
            return None
        if any(self.sems[s] < c for s, c in job.waits):
            return None
        return ("dispatch", ring_id, job)

    def events(self):
        out = []
        for ring_id in range(RINGS):
            event = self._take_event(ring_id)
            if event:
                out.append(event)
        for engine in ENGINES:
            if self.queues[engine]:
                out.append(("complete", engine))
        return out

    def _take(self, ring_id):
        ring = self.rings[ring_id]
        seq = ring.head
        ring.head += 1
        ring.fetched = max(ring.fetched, ring.head)
        return seq

    def apply(self, event):
        kind = event[0]
        if kind == "abort":
            # Only a descriptor that was read, and read without error, has an irq bit. Whether one
            # past the known reads was read before its abort is left to timing, so a random order
            # may take either answer and evaluate() catches a case that depends on it.
            _, ring_id, data, resp = event
            ring = self.rings[ring_id]
            irq = bool(desc.decode(data)["irq"]) and resp == RESP_OKAY
            if irq and ring.head >= ring.fetched and self.rng is not None:
                irq = self.rng.random() < 0.5
            seq = self._take(ring_id)
            self._finish(Job(ring_id, seq, 0, irq, [], [], {}, STATUS_ABORTED))
            if ring.head == ring.abort_end:
                ring.abort_end = None
        elif kind == "fetch_error":
            _, ring_id, resp = event
            seq = self._take(ring_id)
            status = STATUS_FETCH_DECERR if resp == RESP_DECERR else STATUS_FETCH_SLVERR
            self._finish(Job(ring_id, seq, 0, False, [], [], {}, status))
        elif kind == "invalid":
            _, ring_id, job = event
            self._take(ring_id)
            job.status = STATUS_INVALID
            self._finish(job)
        elif kind == "dispatch":
            _, ring_id, job = event
            self._take(ring_id)
            for sem, count in job.waits:
                self.sems[sem] -= count
            if job.opcode in (desc.OP_SYNC, desc.OP_FENCE):
                self._finish(job)
            else:
                self.rings[ring_id].in_flight.append(job)
                self.queues[ENGINE_OF[job.opcode]].append(job)
        elif kind == "complete":
            job = self.queues[event[1]].pop(0)
            self.rings[job.ring].in_flight.remove(job)
            job.status = self._execute(job)
            self._finish(job)
        else:
            raise ValueError(kind)

    def _execute(self, job):
        if job.opcode == desc.OP_LOAD:
            return dma.load(self.dram, self.spm, job.body)[0]
        if job.opcode == desc.OP_STORE:
            return dma.store(self.dram, self.spm, job.body)[0]
        if job.opcode == desc.OP_GEMM:
            return engines.run_gemm(self.spm, job.body)[0]
        if job.opcode == desc.OP_QUANT:
            return engines.run_quant(self.spm, job.body)[0]
        if job.opcode == desc.OP_VECTOR:
            return engines.run_vector(self.vpu, self.spm, job.body)[0]
        raise ValueError(f"opcode {job.opcode} has no engine")

    def _finish(self, job):
        """Signals, record write and halt for a completed or failed descriptor."""
        ring = self.rings[job.ring]
        if job.status == STATUS_OK and job.signals:
            if any(self.sems[s] + c > SEM_MAX for s, c in job.signals):
                job.status = STATUS_SEM_OVERFLOW
            else:
                for sem, count in job.signals:
                    self.sems[sem] += count

        # Record write
        slot = ring.cq_written % ring.size
        addr = ring.cq_base + 8 * slot
        word = desc.encode_record(job.seq, job.status, job.ring, job.seq)
        found = self.dram.responses(range(addr, addr + 8), write=True)
        if len(found) > 1:
            raise TimingDependent("completion write meets both SLVERR and DECERR")
        ring.cq_written += 1
        self.cq_bytes.update(range(addr, addr + 8))
        if job.status not in (STATUS_OK, STATUS_ABORTED):
            self._halt_on_error(job.ring, job.seq, job.status)
        if found:
            # The slot is consumed but holds no defined record
            cq_status = STATUS_CQ_DECERR if found.pop() == RESP_DECERR else STATUS_CQ_SLVERR
            self.dram.mark_undefined(range(addr, addr + 8))
            self.records[job.ring].append(Record(job.ring, job.seq & 0xFFFF, job.status, job.seq & 0xFFFFFFFF, lost=True))
            self._halt_on_error(job.ring, job.seq, cq_status)
            return
        self.dram.write_word(addr, word, 8)
        self.records[job.ring].append(Record(job.ring, job.seq & 0xFFFF, job.status, job.seq & 0xFFFFFFFF))
        if job.irq:
            self.irq_status |= 1 << job.ring

    def _halt_on_error(self, ring_id, seq, status):
        ring = self.rings[ring_id]
        ring.halted = True
        ring.error_count = (ring.error_count + 1) & 0xFF
        ring.error_index = seq & 0xFFFF
        ring.error_status = status
        self.irq_status |= 1 << (4 + ring_id)

    def step(self):
        """Apply one event, chosen at random if a generator was given, else the first."""
        options = self.events()
        if not options:
            return False
        self.apply(self.rng.choice(options) if self.rng else options[0])
        return True

    def settle(self, limit=1_000_000):
        for _ in range(limit):
            if not self.step():
                self.prefetch()
                return
        raise RuntimeError("the model did not settle")

    def prefetch(self):
        """Every descriptor read that the rings may have issued has arrived."""
        for ring in self.rings:
            ring.fetched = max(ring.fetched, min(ring.head + 2, ring.tail))

    def wander(self):
        """Apply a random number of events, to place a host access at an arbitrary time."""
        if self.rng is None:
            return
        for _ in range(self.rng.randrange(4)):
            if not self.step():
                return

    # Host registers

    def _ring_config_open(self, ring):
        return ring.empty() and ring.abort_end is None

    def write(self, addr, data, strobe=0xF):
        """Register write; returns the AXI response."""
        data &= 0xFFFFFFFF
        if strobe != 0xF or addr & 3:
            return RESP_SLVERR
        if addr == REG_IRQ_STATUS:
            self.irq_status &= ~data & 0xFF
            return RESP_OKAY
        if addr == REG_IRQ_ENABLE:
            self.irq_enable = data & 0xFF
            return RESP_OKAY
        if addr == REG_PERF_CTRL:
            return RESP_OKAY
        if REG_SEM <= addr < REG_SEM + 4 * SEMS:
            sem = (addr - REG_SEM) // 4
            delta = data - (1 << 32) if data >> 31 else data
            if not 0 <= self.sems[sem] + delta <= SEM_MAX:
                return RESP_SLVERR
            self.sems[sem] += delta
            return RESP_OKAY
        if REG_RING <= addr < REG_RING + RING_STRIDE * RINGS:
            return self._write_ring((addr - REG_RING) // RING_STRIDE, (addr - REG_RING) % RING_STRIDE, data)
        return RESP_SLVERR

    def _write_ring(self, ring_id, offset, data):
        ring = self.rings[ring_id]
        if offset in (RING_BASE_LO, RING_BASE_HI, RING_SIZE, CQ_BASE_LO, CQ_BASE_HI):
            if not self._ring_config_open(ring):
                return RESP_SLVERR
            if offset == RING_BASE_LO:
                ring.base = (ring.base & ~0xFFFFFFFF) | (data & 0xFFFFFFC0)
            elif offset == RING_BASE_HI:
                ring.base = (ring.base & 0xFFFFFFFF) | ((data & 0xFF) << 32)
            elif offset == RING_SIZE:
                if data > 15:
                    return RESP_SLVERR
                ring.size_log2 = data
            elif offset == CQ_BASE_LO:
                ring.cq_base = (ring.cq_base & ~0xFFFFFFFF) | (data & 0xFFFFFFF8)
            else:
                ring.cq_base = (ring.cq_base & 0xFFFFFFFF) | ((data & 0xFF) << 32)
            return RESP_OKAY
        if offset == RING_TAIL:
            new = data & 0xFFFF
            if (new - ring.head) & 0xFFFF > ring.size or data >> 16:
                return RESP_SLVERR
            ring.tail = ring.head + ((new - ring.head) & 0xFFFF)
            return RESP_OKAY
        if offset == CQ_HEAD:
            new = data & 0xFFFF
            if data >> 16 or (new - ring.cq_head) & 0xFFFF > (ring.cq_written - ring.cq_head) & 0xFFFF:
                return RESP_SLVERR
            ring.cq_head += (new - ring.cq_head) & 0xFFFF
            return RESP_OKAY
        if offset == RING_CTRL:
            action = data & 0x7
            if action not in (0, 1, 2, 4):
                return RESP_SLVERR
            if action == 1:
                ring.halted = True
            elif action == 2:
                if not ring.halted or ring.abort_end is not None or (data >> 8) & 0xFF != ring.error_count:
                    return RESP_SLVERR
                ring.halted = False
            elif action == 4:
                if not ring.halted or ring.abort_end is not None:
                    return RESP_SLVERR
                if ring.pending():
                    ring.abort_end = ring.tail
            return RESP_OKAY
        return RESP_SLVERR

    def read(self, addr):
        """Register read; returns (data, response). Timing counters read as None."""
        if addr & 3:
            return 0, RESP_SLVERR
        geometry = BUILDS[self.build]
        if addr == REG_ID:
            return ID_VALUE, RESP_OKAY
        if addr == REG_VERSION:
            return VERSION_VALUE, RESP_OKAY
        if addr == REG_BUILD:
            spm_field = geometry["elem_bytes"] >> 14
            value = geometry["grid"] | (geometry["elem_banks"] << 8) | ((geometry["axi_bytes"] // 8) << 16)
            return value | ((spm_field & 0xFF) << 24), RESP_OKAY
        if addr == REG_STATUS:
            return self.status_word(), RESP_OKAY
        if addr == REG_IRQ_STATUS:
            return self.irq_status, RESP_OKAY
        if addr == REG_IRQ_ENABLE:
            return self.irq_enable, RESP_OKAY
        if REG_PERF_CYCLES_LO <= addr <= REG_PERF_MACS_HI or addr == REG_PWR_STATUS:
            return None, RESP_OKAY
        if addr == REG_PERF_CTRL:
            return 0, RESP_OKAY
        if REG_SEM <= addr < REG_SEM + 4 * SEMS:
            return self.sems[(addr - REG_SEM) // 4], RESP_OKAY
        if REG_RING <= addr < REG_RING + RING_STRIDE * RINGS:
            return self._read_ring((addr - REG_RING) // RING_STRIDE, (addr - REG_RING) % RING_STRIDE)
        return 0, RESP_SLVERR

    def _read_ring(self, ring_id, offset):
        ring = self.rings[ring_id]
        values = {
            RING_BASE_LO: ring.base & 0xFFFFFFC0,
            RING_BASE_HI: (ring.base >> 32) & 0xFF,
            RING_SIZE: ring.size_log2,
            RING_HEAD: ring.head & 0xFFFF,
            RING_TAIL: ring.tail & 0xFFFF,
            CQ_BASE_LO: ring.cq_base & 0xFFFFFFF8,
            CQ_BASE_HI: (ring.cq_base >> 32) & 0xFF,
            CQ_HEAD: ring.cq_head & 0xFFFF,
            CQ_TAIL: ring.cq_written & 0xFFFF,
            RING_CTRL: 0,
            RING_STATUS: self.ring_status(ring_id),
            RING_ERROR: ring.error_index | (ring.error_status << 16),
        }
        if offset not in values:
            return 0, RESP_SLVERR
        return values[offset], RESP_OKAY

    def ring_status(self, ring_id):
        ring = self.rings[ring_id]
        return int(ring.halted) | (int(ring.abort_end is not None) << 1) | (int(ring.empty()) << 2) | (ring.error_count << 8)

    def status_word(self):
        halted = sum(int(r.halted) << i for i, r in enumerate(self.rings))
        busy = sum(int(not r.empty()) << (4 + i) for i, r in enumerate(self.rings))
        engines_busy = sum(int(bool(self.queues[e])) << (8 + i) for i, e in enumerate(ENGINES))
        idle = int(not busy and not engines_busy)
        return halted | busy | engines_busy | (idle << 16)

    def irq_done(self):
        return bool(self.irq_status & self.irq_enable & 0xF)

    def irq_error(self):
        return bool(self.irq_status & self.irq_enable & 0xF0)

    # Results

    def dram_image(self):
        """Defined DRAM bytes outside the completion queues, whose slot order depends on timing."""
        return {a: v for a, v in self.dram.data.items() if a not in self.dram.undefined and a not in self.cq_bytes}

    def record_set(self):
        return sorted(r.key() for ring in self.records for r in ring)
