#!/usr/bin/env python3
"""Write the scratchpad-resident utilization case from the reference model.

The operands are loaded first and the block goes idle. The host then clears the counters and
releases the GEMM, which runs as 128 x 128 jobs over resident A and B while a load ring, and
unless told otherwise a store ring, keep the DMA busy. The host reads the counters once the last
GEMM has signalled its semaphore, so the span ends with the GEMM and not with the traffic.

With --grid-idle the GEMM jobs and their C stores are left out, and the host reads the counters
after as many cycles as the GEMM takes at full rate, so the bench measures the streams alone.

With --sparse B is 2:4 sparse, and each 128-row chunk of it is loaded with its metadata. With
--dram the generator writes the sparse form of the DRAM utilization case instead.
"""

import argparse
import os
import random
import sys

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "model"))

import gen_cases  # noqa: E402
from gen_cases import (  # noqa: E402
    PERF_TILE,
    SPM_SCALES,
    Case,
    GemmMemo,
    Rings,
    arenas,
    check_out,
    configure_ring,
    dma_body,
    post,
    random_codes,
    random_scales,
    write_case,
)
from czn_model import cases_sparse_perf, desc, engines, gemm  # noqa: E402
from czn_model.case import evaluate  # noqa: E402
from czn_model.formats import FMT_E4M3  # noqa: E402
from czn_model.jobs import (  # noqa: E402
    REG_IRQ_ENABLE,
    REG_PERF_BUSY_HI,
    REG_PERF_BUSY_LO,
    REG_PERF_CTRL,
    REG_PERF_CYCLES_HI,
    REG_PERF_CYCLES_LO,
    REG_PERF_MACS_HI,
    REG_PERF_MACS_LO,
    REG_STATUS,
    RING_TAIL,
    ring_reg,
    sem_reg,
)

GRID_MACS = 2048
STREAM_BYTES = 16 << 10
COUNTERS = [REG_PERF_CYCLES_LO, REG_PERF_CYCLES_HI, REG_PERF_BUSY_LO, REG_PERF_BUSY_HI, REG_PERF_MACS_LO,
            REG_PERF_MACS_HI]

# Rings and semaphores
LOAD_RING, GEMM_RING, STORE_RING, STREAM_RING = 0, 1, 2, 3
SEM_C_DONE = 9
SEM_C_FREE = 11
SEM_START = 13
SEM_END = 14

# Every stream job moves the same bytes, and the GEMM jobs and C stores are ordered by
# semaphores, so two event orders besides the priority order are enough. The default count
# would play the 512 x 512 x 512 case eight times as often.
SCHEDULES = 2


def spm_name(size, stores=True, grid_idle=False, sparse=False):
    kind = "spm_idle" if grid_idle else "spm" if stores else "spm_load"
    return cases_sparse_perf.shape_name(kind + ("_sparse" if sparse else "") + "_mxfp8", size)


def spm_mxfp8(size, stores, rng, grid_idle=False, sparse=False):
    rows, cols, k = size
    blocks = k // 32
    case = Case(spm_name(size, stores, grid_idle, sparse), build="large", latency=80, timeout=4_000_000)
    dram, spm, _ = arenas("large")

    a = [random_codes(rng, FMT_E4M3, k) for _ in range(rows)]
    if sparse:
        b = cases_sparse_perf.SparseB(gen_cases, rng, cols, k)
        b_chunk, b_image = b.chunk_bytes, b.image()
    else:
        b = [random_codes(rng, FMT_E4M3, k) for _ in range(cols)]
        b_chunk, b_image = PERF_TILE * k, b"".join(bytes(row) for row in b)
    a_scales, b_scales = random_scales(rng, rows, blocks, 122, 132), random_scales(rng, cols, blocks, 122, 132)
    dram_a, dram_b = dram.take(rows * k, 4096), dram.take(len(b_image), 4096)
    case.load(dram_a, b"".join(bytes(row) for row in a))
    case.load(dram_b, b_image)
    dram_scales = dram.take((rows + cols) * blocks, 4096)
    case.load(dram_scales, b"".join(bytes(a_scales[m][kb] for m in range(rows)) + bytes(b_scales[n][kb] for n in range(cols))
                                    for kb in range(blocks)))
    spm_a, spm_b = spm.take(rows * k, 32), spm.take(len(b_image), 256)
    spm_c = [spm.take(PERF_TILE * PERF_TILE * 4, 32) for _ in range(2)]
    dram_c = dram.take(rows * cols * 4, 4096)

    # Side traffic: a DRAM block loaded into one scratchpad area, and another area stored to DRAM,
    # the same bytes every time, for longer than the GEMM can take. The blocks are small, so a C
    # store waits little behind the stream in the store engine's queue.
    dram_stream_in, dram_stream_out = dram.take(STREAM_BYTES, 4096), dram.take(STREAM_BYTES, 4096)
    case.load(dram_stream_in, bytes(rng.getrandbits(8) for _ in range(STREAM_BYTES)))
    spm_stream_in, spm_stream_out = spm.take(STREAM_BYTES, 32), spm.take(STREAM_BYTES, 32)
    gemm_cycles = rows * cols * k // (cases_sparse_perf.SPARSE_GRID_MACS if sparse else GRID_MACS)
    stream_jobs = gemm_cycles * 64 // STREAM_BYTES * 3 // 2 + 2

    # Operands, and the store area filled once
    rings = Rings()
    chunk_bytes = PERF_TILE * k
    rings.add(LOAD_RING, desc.OP_LOAD, dma_body(dram_addr=dram_scales, spm_addr=SPM_SCALES, row_len=rows + cols,
                                                count1=blocks, dram_stride1=rows + cols, spm_stride1=rows + cols))
    for index in range(rows // PERF_TILE):
        rings.add(LOAD_RING, desc.OP_LOAD, dma_body(dram_addr=dram_a + chunk_bytes * index,
                                                    spm_addr=spm_a + chunk_bytes * index, row_len=chunk_bytes))
    for index in range(cols // PERF_TILE):
        rings.add(LOAD_RING, desc.OP_LOAD, dma_body(dram_addr=dram_b + b_chunk * index,
                                                    spm_addr=spm_b + b_chunk * index, row_len=b_chunk))
    rings.add(LOAD_RING, desc.OP_LOAD, dma_body(dram_addr=dram_stream_in, spm_addr=spm_stream_out,
                                                row_len=STREAM_BYTES))
    preload = len(rings.queues[LOAD_RING])
    for _ in range(stream_jobs):
        rings.add(LOAD_RING, desc.OP_LOAD, dma_body(dram_addr=dram_stream_in, spm_addr=spm_stream_in,
                                                    row_len=STREAM_BYTES))
        if stores:
            rings.add(STREAM_RING, desc.OP_STORE, dma_body(dram_addr=dram_stream_out, spm_addr=spm_stream_out,
                                                           row_len=STREAM_BYTES))

    # GEMM tiles, two C buffers handed between the GEMM ring and the store ring
    tiles = [] if grid_idle else [(i, j) for i in range(rows // PERF_TILE) for j in range(cols // PERF_TILE)]
    for tile, (i, j) in enumerate(tiles):
        buffer = tile % 2
        if tile >= 2:
            rings.add(GEMM_RING, desc.OP_SYNC, waits=[(SEM_C_FREE + buffer, 1)])
        body = {"fmt_a": FMT_E4M3, "fmt_b": FMT_E4M3, "m": PERF_TILE, "n": PERF_TILE, "k": k,
                "a_addr": spm_a + chunk_bytes * i, "a_stride": k,
                "a_scale_addr": SPM_SCALES + PERF_TILE * i, "a_scale_stride": rows + cols,
                "b_addr": spm_b + chunk_bytes * j, "b_stride": k,
                "b_scale_addr": SPM_SCALES + rows + PERF_TILE * j, "b_scale_stride": rows + cols,
                "c_addr": spm_c[buffer], "c_stride": PERF_TILE * 4}
        if sparse:
            body.update(b.fields(spm_b, j))
        waits = [(SEM_START, 1)] if tile == 0 else []
        signals = [(SEM_C_DONE + buffer, 1)] + ([(SEM_END, 1)] if tile == len(tiles) - 1 else [])
        rings.add(GEMM_RING, desc.OP_GEMM, body, waits=waits, signals=signals)
        store = dma_body(dram_addr=dram_c + 4 * (i * PERF_TILE * cols + j * PERF_TILE), spm_addr=spm_c[buffer],
                         row_len=PERF_TILE * 4, count1=PERF_TILE, dram_stride1=4 * cols, spm_stride1=PERF_TILE * 4)
        rings.add(STORE_RING, desc.OP_STORE, store, waits=[(SEM_C_DONE + buffer, 1)],
                  signals=[(SEM_C_FREE + buffer, 1)])

    # Host: preload, start the traffic and park the GEMM ring on its start semaphore, then clear
    # the counters and release it
    for ring in rings.used():
        post(case, rings.base(ring), rings.size_log2(ring), 0, rings.queues[ring])
    case.write(REG_IRQ_ENABLE, 0xFF)
    for ring in rings.used():
        configure_ring(case, ring, rings.base(ring), rings.size_log2(ring), rings.cq_base(ring))
    case.write(ring_reg(LOAD_RING, RING_TAIL), preload)
    case.wait_idle()
    case.write(ring_reg(LOAD_RING, RING_TAIL), len(rings.queues[LOAD_RING]))
    if stores:
        case.write(ring_reg(STREAM_RING, RING_TAIL), len(rings.queues[STREAM_RING]))
    if not grid_idle:
        case.write(ring_reg(STORE_RING, RING_TAIL), len(rings.queues[STORE_RING]))
        case.write(ring_reg(GEMM_RING, RING_TAIL), len(rings.queues[GEMM_RING]))
    case.wait(400)
    case.write(REG_PERF_CTRL, 1)
    case.write(sem_reg(SEM_START), 1)
    if grid_idle:
        case.wait(gemm_cycles)
    else:
        case.poll(sem_reg(SEM_END), 0xFF, 1)
    log_position = len(case.ops)

    # The streams must outlast the span. The model has no timing, so the bench's check is written here.
    if grid_idle:
        busy = sum(1 << (4 + ring) for ring in (LOAD_RING, STREAM_RING) if rings.queues[ring])
        case.ops.append(("call", lambda model: [f"RM {REG_STATUS:x} {busy:x} {busy:x}"]))
    check_out(case, rings, sems=range(15))
    if grid_idle:
        return case, {}, log_position

    if sparse:
        expected = b.expected(a, a_scales, b_scales)
    else:
        expected = gemm.gemm(FMT_E4M3, FMT_E4M3, a, b, a_scales, b_scales, k)
    checks = {dram_c + 4 * (m * cols + n): value.to_bytes(4, "little")
              for m, row in enumerate(expected) for n, value in enumerate(row)}
    return case, checks, log_position


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--out", required=True, help="folder that receives the case folder")
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--size", nargs=3, type=int, default=(256, 256, 512), metavar=("M", "N", "K"),
                        help="GEMM shape, multiples of 128")
    parser.add_argument("--loads-only", action="store_true", help="no store stream on the side")
    parser.add_argument("--grid-idle", action="store_true",
                        help="no GEMM jobs and C stores, the span as long as the GEMM at full rate")
    parser.add_argument("--sparse", action="store_true", help="B 2:4 sparse")
    parser.add_argument("--dram", action="store_true", help="the sparse DRAM utilization case")
    args = parser.parse_args()
    if any(value % PERF_TILE for value in args.size):
        parser.error("--size takes multiples of 128")

    engines.run_gemm = GemmMemo(engines.run_gemm)
    if args.dram:
        case, checks, log_position = cases_sparse_perf.util_sparse_mxfp8(gen_cases, tuple(args.size),
                                                                         random.Random(args.seed))
    else:
        case, checks, log_position = spm_mxfp8(tuple(args.size), not args.loads_only, random.Random(args.seed),
                                               args.grid_idle, args.sparse)
    outcome = evaluate(case, getattr(case, "schedules", SCHEDULES))
    for addr, value in checks.items():
        if bytes(outcome.image[addr + i] for i in range(len(value))) != value:
            raise SystemExit(f"{case.name}: job model and GEMM model disagree at {addr:#x}")

    # Counter reads right after the poll, logged by the bench and not compared
    for offset, reg in enumerate(COUNTERS):
        outcome.host.insert(log_position + offset, f"RM {reg:x} 0 0")

    # Header naming this generator
    gen_cases.HEADER = "# generated by dv/perf/gen_perf_cases.py, do not edit"
    write_case(case, outcome, args.out)
    print(f"{case.name}: {len(outcome.host)} host lines, {len(outcome.records)} records")


if __name__ == "__main__":
    main()
