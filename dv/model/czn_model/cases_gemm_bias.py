"""Top-level GEMM cases on the alignment of bias_addr, with FP32 and BF16 output."""

import functools

from . import desc
from .formats import FMT_E4M3, FMT_E5M2
from .jobs import RING_CTRL, RING_ERROR, RING_HEAD, RING_STATUS, ring_reg

SHAPES = {"small": (8, 12, 64), "large": (24, 40, 70)}
BIAS_OFFSET = {False: 0x1C, True: 0x04}
MISALIGNED = (1, 2, 3)
SEM_OPERANDS, SEM_ALL_LOADS, SEM_GOOD = 0, 1, 2
SEM_BAD = 3
POLL_CYCLES = 20000


def bias_align(helpers, rng, build="small"):
    """GEMMs with bias_en whose bias_addr is 4k + 1, 4k + 2 and 4k + 3, with FP32 and with BF16
    output, complete INVALID on ring 1 without signalling and leave their C as it was. The same
    GEMMs with the bias at 4k run on ring 2 and are checked against the model."""
    h = helpers
    case = h.Case(h.case_name("gemm_bias_align", build), build=build)
    dram, spm, scales = h.build_arenas(build)
    rows, cols, k = SHAPES[build]
    blocks = h.round_up(k, 32) // 32
    a = h.random_rows(rng, FMT_E4M3, rows, k)
    b = h.random_rows(rng, FMT_E5M2, cols, k)
    a_scales, b_scales = h.random_scales(rng, rows, blocks), h.random_scales(rng, cols, blocks)

    # Valid GEMMs, each with its bias moved to a multiple of 4 that is not one of 8
    loads, good, stores, checks = [], {}, [], {}
    for out_bf16 in (False, True):
        job = h.Gemm(FMT_E4M3, FMT_E5M2, a, b, a_scales, b_scales, k, h.random_bias(rng, cols), out_bf16)
        job_loads, body, store, job_checks = job.stage(case, dram, spm, scales)
        assert job_loads[-1]["spm_addr"] == body["bias_addr"]
        bias_addr = spm.take(4 * cols + 32, 32) + BIAS_OFFSET[out_bf16]
        job_loads[-1]["spm_addr"] = bias_addr
        body["bias_addr"] = bias_addr
        loads += job_loads
        good[out_bf16] = body
        stores.append(store)
        checks.update(job_checks)

    # One C area per broken GEMM, filled first so that its store shows that nothing was written
    c_bytes = h.round_up(4 * cols * rows, 32)
    bad = [dict(good[out_bf16], bias_addr=good[out_bf16]["bias_addr"] + offset)
           for out_bf16 in (False, True) for offset in MISALIGNED]
    fill_dram = dram.take(c_bytes * len(bad))
    case.load(fill_dram, bytes(rng.getrandbits(8) for _ in range(c_bytes * len(bad))))
    fill_spm = spm.take(c_bytes * len(bad), 32)
    for index, body in enumerate(bad):
        body["c_addr"] = fill_spm + c_bytes * index
    fill = h.dma_body(dram_addr=fill_dram, spm_addr=fill_spm, row_len=c_bytes * len(bad))
    back = h.dma_body(dram_addr=dram.take(c_bytes * len(bad)), spm_addr=fill_spm, row_len=c_bytes * len(bad))

    rings = h.Rings()
    for load_body in loads:
        rings.add(0, desc.OP_LOAD, load_body, signals=[(SEM_OPERANDS, 1), (SEM_ALL_LOADS, 1)])
    rings.add(0, desc.OP_LOAD, fill, signals=[(SEM_ALL_LOADS, 1)])
    for index, body in enumerate(good.values()):
        waits = [(SEM_OPERANDS, len(loads))] if index == 0 else []
        rings.add(2, desc.OP_GEMM, body, waits=waits, signals=[(SEM_GOOD, 1)])
    rings.add(2, desc.OP_SYNC, waits=[(SEM_GOOD, len(good))])
    for store in stores:
        rings.add(2, desc.OP_STORE, store)
    rings.add(2, desc.OP_FENCE, irq=True)

    # A fence holds each next job until the host has seen the error of the one before
    for index, body in enumerate(bad):
        waits = [(SEM_ALL_LOADS, len(loads) + 1)] if index == 0 else []
        if index:
            rings.add(1, desc.OP_FENCE)
        rings.add(1, desc.OP_GEMM, body, waits=waits, signals=[(SEM_BAD + index, 1)])
    rings.add(1, desc.OP_FENCE)
    rings.add(1, desc.OP_STORE, back)
    rings.start(case, order=[1, 2, 0])

    # Every broken GEMM halts ring 1, and the host resumes it with the new error count. A poll
    # gives up well before the case does, so that a GEMM that runs still leaves the records and
    # C areas to be compared.
    for errors in range(1, len(bad) + 1):
        case.poll(ring_reg(1, RING_STATUS), 0xFF01, (errors << 8) | 1, timeout=POLL_CYCLES)
        case.read(ring_reg(1, RING_ERROR))
        case.read(ring_reg(1, RING_HEAD))
        case.write(ring_reg(1, RING_CTRL), (errors << 8) | 2)
    h.check_out(case, rings, sems=range(SEM_BAD + len(bad)))
    return case, checks


def builders(helpers):
    """(case name, builder) of both builds; helpers is the generator module."""
    return [(helpers.case_name("gemm_bias_align", build), functools.partial(bias_align, helpers, build=build))
            for build in ("small", "large")]
