Performance
===========

The matrix path is measured by the block's own counters. ``PERF_CYCLES`` counts every cycle
since the last write of 1 to ``PERF_CTRL``, and ``PERF_BUSY`` counts the cycles in which the grid
consumed a block, so utilization is ``PERF_BUSY / PERF_CYCLES`` over the span between the clear
and the read of ``PERF_CYCLES_LO``. For an MXFP8 GEMM on the large build ``PERF_MACS`` must equal
2,048 times ``PERF_BUSY`` and M x N x K for the whole GEMM, and the bench checks both. Every run
is also a normal top-level case, so the C matrix in DRAM is compared bit for bit with the
reference model.

Targets
-------

.. list-table::
   :header-rows: 1
   :widths: 40 15 45

   * - Run
     - Target
     - Span
   * - 512 x 512 x 512 MXFP8 GEMM fed from DRAM at 80 cycles of latency
     - 80%
     - From the clear, written just before the doorbell of the first load, to the read after
       the block is idle, so it holds the first loads, the last store and the completions.
   * - The same GEMM with A and B already in the scratchpad, while the DMA streams at full rate
       in both directions
     - 95%
     - From the clear, written just before the host releases the first GEMM job through a
       semaphore, to the read that follows the last GEMM job's semaphore signal. The streams
       run before and after the span.

Running
-------

``make perf`` runs ``make perf-dram`` and ``make perf-spm`` on the large build. Each prints
the counters and fails when the case fails its checks or the utilization is below its target.
A case that is not under ``dv/tests/cases`` is generated into the build folder first, which
takes the reference model about 20 minutes for the DRAM case at full size.

.. list-table::
   :header-rows: 1

   * - Variable
     - Default
     - Meaning
   * - ``PERF_SIZE``
     - ``256 256 512``
     - M, N and K, multiples of 128 (``512 512 512`` for the full GEMM)
   * - ``PERF_DRAM_TARGET``, ``PERF_SPM_TARGET``
     - 80, 95
     - Targets in percent
   * - ``PERF_SEED``
     - 1
     - Seed of the bench and the DRAM model

The DRAM case (``util_mxfp8_*``, written by ``dv/model/gen_cases.py``) loads the scales, then A
and B in chunks of 128 rows on ring 0. Ring 1 runs 128 x 128 GEMM jobs, each waiting on the
semaphores of its A and B chunks, into two C buffers that ring 2 stores while the next job
runs. The first job cannot start before 128 rows of A and of B are in, so at the reduced size
about 2,600 cycles of loads and 1,300 cycles of the last store are outside the grid's reach,
and the ceiling is about 81%.

The scratchpad case (``spm_mxfp8_*``, written by ``dv/perf/gen_perf_cases.py``) loads A, B and
the scales and waits for idle. It then starts a ring of 16 KiB loads and a ring of 16 KiB stores
that outlast the GEMM, parks the GEMM ring on a semaphore and clears the counters. The GEMM
jobs and their C stores are laid out as in the DRAM case.

How the grid is kept busy
-------------------------

A K chunk of one tile is 8 blocks on the large build, so the grid takes 32 cycles over it. In
that time each fetch stage must make 16 row requests of 8 words and 8 one-word scale requests.
We found three things that cost cycles and changed the operand fetch unit as follows.

* The scales of all K blocks of one side usually sit in one scale bank (the scale stride of
  the job is a multiple of 128 bytes), so A and B used to queue behind each other for a whole
  scale phase. A now fetches its scales before its rows and B after them.
* With K = 512 the rows of A and of B each alternate between the same two groups of eight
  banks. Once either side lost a cycle to the DMA, the two met on every later request until one
  of them lost again. Each side now takes rows from an even and an odd stream and picks the
  stream whose bank group the other side will not be using in the next cycle.
* A chunk never stalls once started, so the issue stage releases its staging buffers four
  issues before its last block goes out, and the issue queue holds one chunk more than the
  fetch queues. The next fetch then starts early enough to absorb a few lost grants.

Each fetch side works out its next request a cycle ahead and holds the one at its port in a
register, so that the scratchpad's grant only reloads it. The stream choice then has to guess
what the other side will show next. B looks at A's next request if A reloads in this cycle and
at A's port request if not, and A looks at B's port request if B does not reload and otherwise
just alternates. Both choices are worked out beforehand, and the other side's reload only picks
one of them at the end. In the variants we tried with the guess made from registered state
alone (A's port request, A's next one, or both), ``make perf-spm`` fell to between 76.4% and
83.1%. We did not trace where those cycles went.

Results
-------

All runs use seed 1. The DRAM model answers after 80 cycles and reorders between IDs.

.. list-table::
   :header-rows: 1

   * - Make target
     - Shape
     - PERF_CYCLES
     - PERF_BUSY
     - Utilization
     - Target
   * - ``make perf-dram``
     - 256 x 256 x 512
     - 20,395
     - 16,384
     - 80.33%
     - 80%
   * - ``make perf-dram PERF_SIZE="512 512 512"``
     - 512 x 512 x 512
     - 70,209
     - 65,536
     - 93.34%
     - 80%
   * - ``make perf-spm``
     - 256 x 256 x 512
     - 19,015
     - 16,384
     - 86.16%
     - 95% (missed)
   * - ``make perf-spm-load``
     - 256 x 256 x 512
     - 17,240
     - 16,384
     - 95.03%
     - 95%

The full-size DRAM run takes about two minutes in the simulator. The scratchpad runs have not
been made at 512 x 512 x 512, because the reference model needs well over half an hour to
write those cases. ``make perf-spm-load`` is the same run with the store stream left out, so
only loads stream at full rate besides the C stores.

With both streams the grid is busy about 86% of the time in steady state, and every stall
waits for operands. The DMA then asks for four words a cycle, and in the bank arbiter its two
ports come before the operand ports in seven to nine of the ten pointer positions, so A and B
lose most of their bank conflicts with it. We estimate that a row request then loses about two
grants in five, and a chunk needs about 34 request cycles against the 32 cycles the grid
spends on it. Placing the operand ports ahead of the DMA ports in the arbiter order would move
the loss to the DMA streams, which would then no longer run at full rate.
