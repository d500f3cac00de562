"""Top-level cases of a LOAD or STORE that fails in mid-job, under random DRAM latency and stalls."""

import functools

from . import desc
from .jobs import RING_CTRL, RING_ERROR, RING_STATUS, ring_reg
from .memory import RESP_DECERR, RESP_SLVERR

ROW = 1024
PAGE = 4096
LATENCY = (1, 200)
STALLS = (30, 8)
RESUME = 0x2

# Bursts of a failed job that may still be presented after its first error response, the two
# already queued (interface specification, section LOAD and STORE)
LATE_BURSTS = 2

# Failing jobs of a case, in order: rows, byte offset of the job, error page within the job
STORE_JOBS = [(28, 0x7FF, 3), (24, 0xC01, 3), (28, 0x2D5, 4), (20, 0x001, 2), (26, 0x3FF, 3), (16, 0xE01, 2),
              (28, 0x555, 5), (24, 0xE01, 4), (28, 0x133, 4), (22, 0x0AB, 3)]
LOAD_JOBS = [(28, 0x7FF, 3), (28, 0x2D5, 4), (28, 0xC01, 5), (24, 0x3FF, 3), (28, 0x133, 4), (26, 0x7FF, 4),
             (28, 0x001, 5), (24, 0xE01, 4), (28, 0x555, 3), (22, 0x0AB, 3)]

# name, opcode, jobs, response, then the seed of each build (small, large) and the jobs of the
# large build. The seeds fix the DRAM model's and the host's timing for every run of a case.
CASES = [
    ("dma_error_bursts_store", desc.OP_STORE, STORE_JOBS, RESP_DECERR, (1, 2), 3),
    ("dma_error_bursts_load", desc.OP_LOAD, LOAD_JOBS, RESP_SLVERR, (11, 1), 3),
]


def random_bytes(rng, count):
    return bytes(rng.getrandbits(8) for _ in range(count))


def error_bursts(helpers, name, opcode, jobs, resp, seed, build, rng):
    """Ring 0 runs LOADs or STOREs of rows of 1 KiB, each with a 4 KiB page inside its DRAM range
    that answers with an error, and a FENCE behind each, so that the host resumes the ring after
    every failure. Rings 1 to 3 meanwhile load pairs of blocks and store them back."""
    case = helpers.Case(helpers.case_name(name, build), build=build, latency=LATENCY[1], timeout=1000000)
    dram, spm, _ = helpers.build_arenas(build)
    store = opcode == desc.OP_STORE
    direction = "W" if store else "R"
    case.meta_lines = [f"seed {seed}", f"random_latency {LATENCY[0]} {LATENCY[1]}", f"stalls {STALLS[0]} {STALLS[1]}"]
    rings = helpers.Rings()

    # The failing jobs and their error pages
    buffer = spm.take(max(rows for rows, _, _ in jobs) * ROW, 32)
    for rows, offset, page in jobs:
        size = rows * ROW
        if not PAGE <= PAGE * page <= offset + size - PAGE:
            raise ValueError(f"{name}: page {page} is not inside a job at offset {offset:#x}")
        region = dram.take(size + PAGE, align=PAGE)
        job_addr = region + offset
        fault = region + PAGE * page
        case.fault(fault, fault + PAGE - 1, resp, direction)
        case.meta_lines.append(f"error_bursts {job_addr:x} {job_addr + size - 1:x} {direction} {LATE_BURSTS}")
        rings.add(0, opcode, helpers.dma_body(dram_addr=job_addr, spm_addr=buffer, row_len=ROW, count1=rows,
                                              dram_stride1=ROW, spm_stride1=ROW))
        rings.add(0, desc.OP_FENCE)

    # Loads on the other rings, each pair stored back once both have landed. Every round moves the
    # same source to the same target.
    block = 8 * ROW
    for ring in (1, 2, 3):
        staging = spm.take(2 * block, 32)
        source, target = dram.take(2 * block), dram.take(2 * block)
        case.load(source, random_bytes(rng, 2 * block))
        for _ in jobs:
            for half in range(2):
                rings.add(ring, desc.OP_LOAD,
                          helpers.dma_body(dram_addr=source + half * block, spm_addr=staging + half * block,
                                           row_len=ROW, count1=8, dram_stride1=ROW, spm_stride1=ROW),
                          signals=[(ring, 1)])
            rings.add(ring, desc.OP_STORE, helpers.dma_body(dram_addr=target, spm_addr=staging, row_len=2 * block),
                      waits=[(ring, 2)])
            rings.add(ring, desc.OP_FENCE)

    rings.start(case, order=[1, 2, 3, 0])
    for number in range(1, len(jobs) + 1):
        case.poll(ring_reg(0, RING_STATUS), 0xFF01, (number << 8) | 1, 200000)
        case.read(ring_reg(0, RING_ERROR))
        case.write(ring_reg(0, RING_CTRL), (number << 8) | RESUME)
    helpers.check_out(case, rings, sems=(1, 2, 3))
    return case, {}


def builders(helpers):
    """(case name, builder) pairs of both builds; helpers is the generator module."""
    out = []
    for name, opcode, jobs, resp, (small_seed, large_seed), large_jobs in CASES:
        out.append((name, functools.partial(error_bursts, helpers, name, opcode, jobs, resp, small_seed, "small")))
        out.append((f"{name}_large", functools.partial(error_bursts, helpers, name, opcode, jobs[:large_jobs], resp,
                                                       large_seed, "large")))
    return out
