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

Quantizer
---------

The quantizer reads its source in pairs of 256-bit words, 64 bytes a request, and is built to
take one pair per cycle. A 32 x 32 tile is 64 pairs of FP32 or 32 pairs of BF16, and its 32 row
blocks and 32 column blocks leave on the two write ports. A whole-word block costs its port one
cycle, and an E2M1 block, a half word, costs two when the blocks of a tile share a bank (see
"Scratchpad arbitration" in the interface specification). Each job is therefore bound by its
reads or its writes, whichever needs more cycles per tile:

.. list-table::
   :header-rows: 1

   * - Source
     - Element format
     - Read cycles per tile
     - Write cycles per tile and port
     - Source pairs per cycle
   * - FP32
     - any
     - 64
     - 32, or 64 for E2M1
     - 1
   * - BF16
     - whole word (all but E2M1)
     - 32
     - 32
     - 1
   * - BF16
     - E2M1
     - 32
     - 64
     - 0.5

These rates hold while nothing else meets the quantizer's ports on their banks. A BF16 tile to a
whole-word format needs every cycle of all three ports, so a cycle that one of them loses to
another is lost to the job unless that port has other work it can do instead. We give each write
port a queue that does not have to be taken in order (32 blocks for rows, 16 for columns). Each
cycle a queue picks its oldest block whose banks the quantizer's own reader will not use in the
next cycle, and the column queue also keeps off the block the row queue has just picked. A block
on a bank that the reader holds for a whole tile then waits while younger blocks go, and leaves
once the reader has moved on. The queues only steer around the quantizer's own reads. Against
other clients of the scratchpad the arbiter decides as before.

The dense BF16 case below shows why the queues must be that deep. Its source rows are 512 bytes
apart, one turn of the 16 banks, so the 32 reads of tile column c all go to banks 2c and 2c + 1.
The row blocks of that tile alternate between banks c and c + 8 (row stride 256 bytes) and its
column blocks go to bank 6j + r mod 16 for column j and tile row r (column stride 192 bytes).
Tile column 0 therefore reads bank 0 for 32 cycles while half of its own row blocks are due on
bank 0. The row queue sends the 16 row blocks for bank 8 and 16 blocks still queued from the tile
before, keeps the 16 for bank 0, and sends them during tile column 1, whose reads are on banks 2
and 3. The row queue thus carries about 16 blocks from tile to tile besides those in the
pipeline. In the same way the reader holds one of the eight banks of a tile's column blocks, so
four of them wait in the column queue for the next tile. Before the queues this case lost about
a hundred cycles in 256 to such meetings and ran at 0.73 pairs per cycle.

The ``qnt`` bench grants every request at once and checks
one pair per cycle from the first read to the last (``make test-qnt`` gives 1.0000 in all six of
its rate cases, FP32 and BF16 on rows, columns and both).

At the top level the ``quant_rate_*`` cases of ``make test-top`` time QUANT jobs with the cycle
counter. The host writes ``PERF_CTRL``, rings the doorbell of a ring that holds one QUANT, waits
for its interrupt and reads ``PERF_CYCLES``. A span thus includes the descriptor fetch and the
completion record, each one DRAM latency (30 cycles in these cases), besides the job. The case's
``rate.txt`` gives every span its source pairs, its target and an allowance, and the bench fails
a span that takes longer than pairs / target + allowance cycles. The allowance is two DRAM
latencies, two tile times at the target rate and 64 cycles for the handshakes: 252 cycles for
FP32 and for E2M1, and 188 for BF16 to a whole-word format. Each shape that runs on both axes is
also run with its first 32 rows only, and the difference of the two spans gives a sustained rate
without the start and end of the job, which must be within 2% of the target. The host runs
these cases without its random delays and the DRAM model without its reordering delay, so that
the spans carry no jitter of the testbench. Every output is stored to DRAM and compared with the
model, as in every other case.

Two layouts are used. In the dense one, the lines of every matrix follow each other (a 128 x 256
FP32 source has a stride of 1,024 bytes, its row output 256 and its column output 128). In the
separate one, the source rows are 256 bytes at a stride of 512 bytes, one turn of the 16 banks,
so the source sits on banks 0 to 7, and the row and column lines sit in the upper half of the same
turns from banks 8 and 12. Each tile then writes all its row blocks to one bank and all its
column blocks to another, and neither is read.

The results below are from the small build with the write queues, each case run on its own as
``make build/test/top/run_<case>.result`` with the seed that ``make test-top`` gives it.

.. list-table::
   :header-rows: 1

   * - Case
     - Job, layout
     - Pairs
     - Cycles
     - Pairs per cycle
     - Target
   * - ``quant_rate_fp32``
     - FP32 to E4M3, both axes, 128 x 256, dense
     - 2,048
     - 2,176
     - 0.941
     - 1, within 252 cycles, met
   * - ``quant_rate_fp32``
     - the same, rows only
     - 2,048
     - 2,143
     - 0.956
     - met
   * - ``quant_rate_fp32``
     - the same, columns only
     - 2,048
     - 2,176
     - 0.941
     - met
   * - ``quant_rate_fp32``
     - both axes, 128 rows less 32 rows (sustained)
     - 1,536
     - 1,535
     - 1.001
     - 1, within 2%, met
   * - ``quant_rate_bf16``
     - BF16 to E5M2, both axes, 192 x 256, dense
     - 1,536
     - 1,673
     - 0.918
     - 1, within 188 cycles, met
   * - ``quant_rate_bf16``
     - the same, rows only
     - 1,536
     - 1,649
     - 0.931
     - met
   * - ``quant_rate_bf16``
     - the same, columns only
     - 1,536
     - 1,668
     - 0.921
     - met
   * - ``quant_rate_bf16``
     - both axes, 192 rows less 32 rows (sustained)
     - 1,280
     - 1,283
     - 0.998
     - 1, within 2%, met
   * - ``quant_rate_bf16``
     - BF16 to E5M2, both axes, 128 x 128, separate banks
     - 512
     - 641
     - 0.799
     - 1, within 188 cycles, met
   * - ``quant_rate_bf16``
     - the same, 128 rows less 32 rows (sustained)
     - 384
     - 385
     - 0.997
     - 1, within 2%, met
   * - ``quant_rate_e2m1``
     - BF16 to E2M1, both axes, 192 x 128, separate banks
     - 768
     - 1,660
     - 0.463
     - 0.5, within 252 cycles, met
   * - ``quant_rate_e2m1``
     - the same, 192 rows less 32 rows (sustained)
     - 640
     - 1,277
     - 0.501
     - 0.5, within 2%, met
   * - ``quant_rate_dma``
     - FP32 to E4M3, both axes, 128 x 256, dense, alone
     - 2,048
     - 2,177
     - 0.941
     - 1, within 252 cycles, met
   * - ``quant_rate_dma``
     - the same job beside a 64 KiB LOAD
     - 2,048
     - 2,337
     - 0.876
     - none

FP32 kept its rate in the dense layout even before the queues, because its reads take 64 cycles a
tile while each write port needs only 32, and the spare write cycles absorb the bank conflicts.
In the dense BF16 layout each span is now within its allowance and the sustained rate is 0.998.
The rest of a BF16 span is the start and end of the job (the descriptor fetch, the first tile's
reads before any block leaves, the last tile's column blocks and the completion record), which
the allowance covers.

A 64 KiB LOAD started with the FP32 job, into the last quarter of the element store, stretches
the job by 160 cycles (7%), while the LOAD's own 2,048 word writes take at least 2,048 cycles on
the DMA write port. The specification sets no rate for a quantizer that shares its banks, so this
figure is only reported.

The sustained figures of the separate layouts rest on 384 and 640 pairs, so they resolve about a
cycle a tile. They repeat from seed to seed only because the rate cases run the host without its
random delays and the DRAM model without the delay that lets one ID overtake another. With both,
the separate BF16 job ranged from 0.930 to 1.024 sustained over seeds 1 to 6, since each span
starts with a descriptor fetch and ends with a completion record that took up to 22 cycles more
or less. Without them, seeds 1 to 6 gave the separate BF16 case the same figures before the
write queues. With the queues only each case's own seed was run.
