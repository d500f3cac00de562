"""Host scripts played against the model under several event orders."""

import random
from dataclasses import dataclass, field

from .dma import TimingDependent
from .jobs import RESP_OKAY, Model

SCHEDULES = 24


@dataclass
class Case:
    name: str
    build: str = "small"
    latency: int = 20
    backpressure: int = 0
    timeout: int = 200000
    preload: list = field(default_factory=list)
    faults: list = field(default_factory=list)
    ops: list = field(default_factory=list)

    # Host script

    def load(self, addr, payload):
        self.preload.append((addr, bytes(payload)))

    def fault(self, lo, hi, resp, direction="RW"):
        self.faults.append((lo, hi, resp, direction))

    def write(self, reg, data):
        self.ops.append(("write", reg, data))

    def read(self, reg, mask=None):
        self.ops.append(("read", reg, mask))

    def poll(self, reg, mask, value, timeout=None):
        self.ops.append(("poll", reg, mask, value, timeout or self.timeout))

    def wait(self, cycles):
        self.ops.append(("wait", cycles))

    def wait_idle(self, timeout=None):
        self.ops.append(("waitidle", timeout or self.timeout))

    def irq(self, which, timeout=None):
        self.ops.append(("irq", which, timeout or self.timeout))


@dataclass
class Outcome:
    host: list
    image: dict
    records: list
    sems: list


def _model(case, seed):
    model = Model(case.build, rng=None if seed is None else random.Random(seed))
    for lo, hi, resp, direction in case.faults:
        model.dram.add_fault(lo, hi, resp, direction)
    for addr, payload in case.preload:
        model.dram.write(addr, payload)
    return model


def play(case, seed=None):
    """Host lines with their expected values, final DRAM image and records for one event order."""
    model = _model(case, seed)
    host = []
    for op in case.ops:
        kind = op[0]
        if kind == "write":
            _, reg, data = op
            model.wander()
            resp = model.write(reg, data)
            host.append(f"W {reg:x} {data:x}" if resp == RESP_OKAY else f"WE {reg:x} {data:x} {resp:x}")
        elif kind == "read":
            _, reg, mask = op
            model.wander()
            data, resp = model.read(reg)
            if data is None or resp != RESP_OKAY:
                raise ValueError(f"register {reg:#x} has no expected value")
            if mask is None:
                host.append(f"R {reg:x} {data:x}")
            else:
                host.append(f"RM {reg:x} {data & mask:x} {mask:x}")
        elif kind == "poll":
            _, reg, mask, value, timeout = op
            model.settle()
            data, _ = model.read(reg)
            if data is None or data & mask != value:
                raise ValueError(f"poll of {reg:#x} would time out (model reads {data})")
            host.append(f"POLL {reg:x} {mask:x} {value:x} {timeout}")
        elif kind == "wait":
            model.wander()
            host.append(f"WAIT {op[1]}")
        elif kind == "waitidle":
            model.settle()
            if not model.status_word() >> 16 & 1:
                raise ValueError("the block would never go idle")
            host.append(f"WAITIDLE {op[1]}")
        elif kind == "irq":
            _, which, timeout = op
            model.settle()
            level = model.irq_done() if which == "done" else model.irq_error()
            if not level:
                raise ValueError(f"irq_{which} would never be raised")
            host.append(f"IRQ {which} {timeout}")
        elif kind == "call":
            # An operation written by a case module: it acts on the model and returns host lines
            host.extend(op[1](model))
        else:
            raise ValueError(kind)
    model.settle()
    return Outcome(host, model.dram_image(), model.record_set(), list(model.sems))


def evaluate(case, schedules=SCHEDULES):
    """Play the case in priority order and in random orders; every order must agree."""
    reference = play(case, None)
    for seed in range(schedules):
        other = play(case, seed)
        for name in ("host", "image", "records", "sems"):
            if getattr(other, name) != getattr(reference, name):
                raise TimingDependent(f"case {case.name}: {name} depends on the order of events (seed {seed})")
    return reference
