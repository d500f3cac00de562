Performance
===========

The matrix path is measured by the block's own counters. ``PERF_CYCLES`` counts every cycle
since the last write of 1 to ``PERF_CTRL``, and ``PERF_BUSY`` counts the grid's busy cycles as
the interface specification defines them in its section "Registers", so utilization is
``PERF_BUSY / PERF_CYCLES`` over the span between the clear and the read of
``PERF_CYCLES_LO``. For an MXFP8 GEMM on the large build ``PERF_MACS`` must equal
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
     - 95%, and the DMA at 95% or more of its grid-idle rate in each direction
     - From the clear, written just before the host releases the first GEMM job through a
       semaphore, to the read that follows the last GEMM job's semaphore signal. The streams
       run before and after the span.
   * - 512 x 512 x 512 MXFP8 GEMM with B 2:4 sparse, fed from DRAM at 80 cycles of latency
     - 80% of the sparse peak
     - As for the dense GEMM from DRAM.

Running
-------

``make perf`` runs ``make perf-dram``, ``make perf-spm``, ``make perf-spm-load`` and their
sparse forms ``make perf-dram-sparse`` and ``make perf-spm-sparse`` on the large build. Each prints
the counters and fails when the case fails its checks or the utilization is below its target.
``make perf-spm`` first runs the same streams with the grid idle and then judges the DMA of the
GEMM run against them (below). A figure that is missing from the log, or a line that the make
rule cannot read, fails the run.
A case that is not under ``dv/tests/cases`` is generated into the build folder first. ``make
perf-release`` runs ``make perf-dram``, ``make perf-spm`` and ``make perf-dram-sparse`` at
512 x 512 x 512, the three figures a release gives (the scratchpad one with its grid-idle run),
and generates their cases in the build folder rather than keeping them in the repository.

.. list-table::
   :header-rows: 1

   * - Variable
     - Default
     - Meaning
   * - ``PERF_SIZE``
     - ``256 256 512``
     - M, N and K, multiples of 128 (``512 512 512`` for the full GEMM)
   * - ``PERF_DRAM_TARGET``, ``PERF_SPM_TARGET``, ``PERF_DRAM_SPARSE_TARGET``
     - 80, 95, 80
     - Targets in percent
   * - ``PERF_DMA_TARGET``
     - 95
     - Share of the grid-idle DMA rate, in percent, that ``make perf-spm`` needs in each
       direction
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

The DMA of the scratchpad case is judged against a grid-idle run of the same generator
(``spm_idle_mxfp8_*``, written with ``--grid-idle``). It holds the same operand loads and the
same two streams but no GEMM jobs and no C stores. The host clears the counters at the same
point, 400 cycles after the streams start, and reads them after M x N x K / 2,048 cycles, the
GEMM's length at full rate. The bench checks that both streams' rings are still busy at that
read and that the grid counters read zero. It counts job data beats on R and W over the span as
in the GEMM run and prints them as beats per cycle, and ``make perf-spm`` passes both figures to
the GEMM run. That run passes only if the grid reaches its target and the DMA moves at least
``PERF_DMA_TARGET`` percent of the grid-idle rate in each direction. Note that the written
beats of the GEMM run include the C tile stores (128 / K beats per cycle at full grid rate, so
0.25 at K = 512), which the grid-idle run does not have, so that figure is the whole store
engine's rate.

How the grid is kept busy
-------------------------

A K chunk of one tile is 8 blocks on the large build, so the grid takes 32 cycles over it. In
that time each element side must make 16 row requests of 8 words, and the scale port 16
one-word requests, one per K block for each side. Three things cost cycles, and the operand
fetch unit is built around them.

* The scales of all K blocks of one side usually sit in one scale bank (the scale stride of
  the job is a multiple of 128 bytes). They go through a port of their own, S, which reads
  A's and B's scale words in turn for each K block, so neither element port carries scales.
* With K = 512 the rows of A and of B each alternate between the same two groups of eight
  banks. Once either side lost a cycle to the DMA, the two would meet on every later request
  until one of them lost again. Each side therefore takes rows from an even and an odd stream
  and picks the stream whose bank group the other side's request register does not hold.
* A chunk never stalls once started, so the issue stage releases its staging buffers
  ``RELEASE_AHEAD`` issues before its last block goes out. That is 7 issues, the two cycles
  from a fetch decision to the port, the cycle in the scratchpad's queue and its read latency of
  four, and a checker property fails any response that lands in a buffer still being read. The
  next fetch then starts early enough to absorb a few lost grants.

Each fetch side works out its next request a cycle ahead and holds the one at its port in a
register, which the queue's registered ready only reloads. The stream choice looks at the other
side's request register alone, which can differ from the request at the scratchpad's queue
head. Its effect on the grid was not measured on its own.

Results
-------

All runs use seed 1. The DRAM model answers after 80 cycles and reorders between IDs. These
runs are outside CI. The two 512-cube rows come from ``make -j2 perf-release`` on the RTL in the
tree. The 256-cube ``make perf-spm`` row comes from the RTL with the scratchpad's request
queues, before 2:4 sparsity, and the 256-cube DRAM row and the ``make perf-spm-load`` row from
RTL before the request queues, and these three have not been run on the RTL in the tree.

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
     - 69,711
     - 65,536
     - 94.01%
     - 80%
   * - ``make perf-spm``
     - 256 x 256 x 512
     - 16,496
     - 16,384
     - 99.32%
     - 95%, and the DMA at 95% of its grid-idle rate, missed (see the next table)
   * - ``make perf-spm PERF_SIZE="512 512 512"``
     - 512 x 512 x 512
     - 65,743
     - 65,536
     - 99.69%
     - 95%, and the DMA at 95% of its grid-idle rate, missed (see the next table)
   * - ``make perf-spm-load``
     - 256 x 256 x 512
     - 16,471
     - 16,384
     - 99.47%
     - 95% (the load stream moved 0.695 beats per cycle)

The DMA figures of the two ``make perf-spm`` runs are job data beats per cycle over each span.
The grid-idle figures come from the ``spm_idle_mxfp8_*`` run that the same target makes first.

.. list-table::
   :header-rows: 1

   * - Make target
     - Read, grid busy
     - Written, grid busy
     - Read, grid idle
     - Written, grid idle
     - Share of the grid-idle rate
   * - ``make perf-spm``
     - 0.758
     - 0.758
     - 0.992
     - 0.992
     - 82.71% read, 82.66% written (target 95%, missed)
   * - ``make perf-spm PERF_SIZE="512 512 512"``
     - 0.819
     - 0.819
     - 0.992
     - 0.992
     - 82.57% read, 82.55% written (target 95%, missed)

With the grid idle the streams move 0.992 beats per cycle each way, so the DMA keeps about 83%
of its rate while the grid is busy, a miss that the known-issues list gives.

The full-size DRAM run takes about two minutes in the simulator. The two 512-cube rows are the
runs that ``make perf-release`` makes. The scratchpad run at 512 x 512 x 512 (``make perf-spm
PERF_SIZE="512 512 512"``) took about 14 minutes on a busy machine, most of it in the model,
whose job model moves the DMA streams of the case byte by byte. ``make perf-spm-load`` is the
same run with the store stream left out, so only loads stream besides the C stores. It was not
run at 512 x 512 x 512.

The DMA asks for four words a cycle. With the ports ranked only by their distance from a turn
pointer, A and B lose most of their bank conflicts to the DMA's two ports, and the grid waits
for operands. The operand ports therefore lead while their oldest request is urgent (see
"Scratchpad arbitration" in the interface specification). This moves the loss to the DMA
streams. The operand fetch keeps its two staging buffers full whenever it can, and so asks in
most cycles although the grid needs only 24 request cycles of every 32 on each side, while a
DMA port that waits for it loses a beat it cannot make up. A rule that lets the DMA win while
the operand fetch is ahead of the grid needs to know how full the staging buffers are, which
the scratchpad does not see.

Request queues and urgency
~~~~~~~~~~~~~~~~~~~~~~~~~~

The urgency comes from the operand fetch, which tells the scratchpad how close the grid is to
needing each port's oldest ungranted request. We measured the rules
below with ``make perf-spm`` at 256 x 256 x 512 on the RTL with the request queues, each on a
copy with one rule changed, and the DMA figures are shares of the 0.992 beats per cycle that
the same streams move with the grid idle.

.. list-table::
   :header-rows: 1

   * - Rule
     - Utilization
     - DMA read
     - DMA written
   * - Urgent within 19 issues of the next buffer (the slack of a fill that nothing holds up)
     - 99.44%
     - 76.38%
     - 76.34%
   * - Urgent within 8 issues (committed)
     - 99.32%
     - 82.71%
     - 82.66%
   * - Urgent within 3 issues
     - 99.00%
     - 83.85%
     - 83.80%
   * - Age limit of one cycle, urgent within 19 issues
     - 99.27%
     - 75.57%
     - 75.51%
   * - Age limit of one cycle, urgent within 8 issues
     - 99.25%
     - 78.66%
     - 77.53%
   * - Operand ports last while not urgent, within 19 issues
     - 97.65%
     - 83.29%
     - 82.31%
   * - Operand ports last while not urgent, within 8 issues
     - 91.46%
     - 88.57%
     - 87.04%
   * - Operand ports last while not urgent, within 3 issues
     - 88.44%
     - 91.83%
     - 90.98%

The committed rule with the urgent claim of review Y1 gave the same figures as the rule without
it. Lowering the distance helps the DMA only a little, because the DMA loses most of its cycles
to operand ports that are not urgent and rank ahead of it by distance or age. Ranking them
last gives the DMA more, but then the operand fetch falls behind and turns urgent, and the grid
loses more than the DMA gains. Each operand request covers eight of the 32 banks, so about half
of them meet one of the DMA's two requests, and the DMA, which moves at most one beat a cycle,
never makes up a refused cycle. A fetch that steered its streams off the banks at the DMA's
queue heads could avoid most of those meetings, but it would need those banks from the
scratchpad, which is not built. The miss is listed in the known issues.

Sparse GEMM
-----------

A GEMM with B 2:4 sparse issues one sparse slot per busy cycle, and each slot stands for twice
the MACs of a dense one. ``PERF_MACS`` counts the dense GEMM's MACs, so on the large build an
MXFP8 sparse GEMM must count 4,096 MACs for every ``PERF_BUSY`` cycle and M x N x K in all. The
sparse peak is therefore 4,096 MACs a cycle, and ``PERF_BUSY / PERF_CYCLES`` is the share of it
that a run reaches. The make rule passes ``+perf_grid_macs=4096`` to the bench for these runs.

``make perf-dram-sparse`` and ``make perf-spm-sparse`` use the job graphs of ``make perf-dram``
and ``make perf-spm`` (the latter with its grid-idle run first). Only B changes. Its metadata
has two distinct random positions in every group, and every 128-row chunk of B holds the
compressed rows (256 bytes each at K = 512) followed by the metadata of its four 32-row groups,
with ``meta_stride`` equal to the number of K blocks. One LOAD thus brings in a whole chunk, in
the place of the dense chunk's LOAD. The cases (``util_sparse_mxfp8_*``, ``spm_sparse_mxfp8_*``
and ``spm_idle_sparse_mxfp8_*``) are written by ``dv/perf/gen_perf_cases.py`` into the build
folder, and their C is checked against the sparse GEMM of the reference model.

.. list-table::
   :header-rows: 1

   * - Make target
     - Shape
     - PERF_CYCLES
     - PERF_BUSY
     - Utilization of the sparse peak
     - Target
   * - ``make perf-dram-sparse``
     - 256 x 256 x 512
     - 11,840
     - 8,192
     - 69.19%
     - 80% (set for 512 x 512 x 512)
   * - ``make perf-dram-sparse PERF_SIZE="512 512 512"``
     - 512 x 512 x 512
     - 37,012
     - 32,768
     - 88.53%
     - 80%
   * - ``make perf-spm-sparse``
     - 256 x 256 x 512
     - 9,630
     - 8,192
     - 85.07%
     - 95%, missed, and the DMA at 95% of its grid-idle rate, missed
   * - ``make perf-spm-sparse PERF_SIZE="512 512 512"``
     - 512 x 512 x 512
     - 39,792
     - 32,768
     - 82.35%
     - 95%, missed, and the DMA at 95% of its grid-idle rate, missed

The DRAM run at the default size fails its target, as expected. Its GEMM takes only 8,192
cycles at the sparse rate, while the first A and B chunks must be loaded before the first job
(about 3,000 cycles) and the last 64 KiB C tile stored after it. At 512 x 512 x 512 the same
overheads are a tenth of the span.

The DMA figures of the scratchpad runs are job data beats per cycle over each span.

.. list-table::
   :header-rows: 1

   * - Make target
     - Read, grid busy
     - Written, grid busy
     - Read, grid idle
     - Written, grid idle
     - Share of the grid-idle rate
   * - ``make perf-spm-sparse``
     - 0.816
     - 0.811
     - 0.992
     - 0.992
     - 82.30% read, 81.75% written (target 95%, missed)
   * - ``make perf-spm-sparse PERF_SIZE="512 512 512"``
     - 0.821
     - 0.813
     - 0.992
     - 0.992
     - 82.71% read, 81.93% written (target 95%, missed)

The 512-cube DRAM row comes from ``make perf-release`` on the RTL in the tree. The other rows
were made on an earlier RTL with 2:4 sparsity and have not been repeated on the RTL in the tree.
The DMA keeps about what it keeps beside the dense GEMM. The grid, however, was
busy for only 85.07% of the span at 256 x 256 x 512 and 82.35% at 512 x 512 x 512, where the
dense GEMM keeps 99.32% and 99.69% beside the same streams. We ran both scratchpad cases once more at
256 x 256 x 512 with the streams left out (on a copy of the generator that is not kept). The
sparse GEMM then reached 97.90% (8,368 cycles) and the dense one 99.52% (16,463 cycles), so the
sparse operand fetch loses most of its cycles to the DMA's bank requests. A sparse tile needs 40 B requests and 32 A requests
in its 64 grid cycles, where a dense tile needs 32 on each side, so the B port has less slack to
make up a refused cycle. We did not find out which of the B port's reads (compressed rows or
metadata) lose most.

The simulations took 36 s (DRAM, default size), 48 s (DRAM, 512 x 512 x 512), 13 s and 27 s
(the two runs of the scratchpad target at the default size) and 33 s and 78 s (the same at
512 x 512 x 512). The model took about a minute to write the 512-cube DRAM case and one to two
minutes for each 512-cube scratchpad case.

``make power`` also reports the energy per dense-equivalent MAC of a sparse MXFP8 GEMM beside
the dense figure, with no target. Its case ``power_sparse_mxfp8`` is ``power_mxfp8`` with twice
the columns and B sparse (16 x 32 x 256 on the small build), so both keep the grid busy for the
same cycles. The RTL run that finds its window (``make build/power/power_sparse_mxfp8.window``)
gave 128 busy cycles, every one a sparse issue, and 131,072 MACs, against 128 cycles and 65,536
MACs for ``power_mxfp8``. The window bench counts a sparse issue cycle as two dense ones, and the
summary fails if any issue cycle of the sparse window was dense. The energy figure is given in
the implementation results (section "Energy").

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

With ``prune`` set the row output is compressed. Each compressed block is one write masked to
its half word (a quarter word in E2M1), so it is a read-modify-write, and blocks are never
merged into one word because the other half belongs to another tile. After a tile's last row
block the row port writes the tile's four metadata words, whole words without a scale, so the
row port needs 36 cycles a tile, or 68 when every block of the tile falls in one bank (a row
stride that is a multiple of the bank span) and each read-modify-write holds its bank for a
second cycle. The column output is written as without pruning. A pruned job completes when its
last metadata word is granted.

.. list-table::
   :header-rows: 1

   * - Source, with ``prune``
     - Element format
     - Read cycles per tile
     - Row port cycles per tile (one bank)
     - Column port cycles per tile
     - Source pairs per cycle
   * - FP32
     - any
     - 64
     - 36 (68)
     - 32, or 64 for E2M1
     - 1 (0.94 with every row block on one bank)
   * - BF16
     - any, rows enabled
     - 32
     - 36 (68)
     - 32, or 64 for E2M1
     - 0.89 (0.47), and 0.5 for E2M1 with both outputs
   * - BF16
     - columns only
     - 32
     - --
     - 32, or 64 for E2M1
     - 1, or 0.5 for E2M1

``make test-qnt`` measures these with every request granted at once: 1.000 source pairs a cycle
for FP32 sources on rows, columns and both, 0.897 (512 pairs in 571 cycles) for BF16 sources
with rows, and 1.000 for BF16 columns alone. The one-bank figures follow from the arbitration
rule and were not measured, because the bench does not model the hold of a read-modify-write.

These rates hold while no port, the quantizer's own included, meets one of the quantizer's ports on
its banks. A BF16 tile to a whole-word format needs every cycle of all three ports, so a cycle that
one of them loses to another is lost to the job unless that port has other work it can do instead.
We give each write port a queue that does not have to be taken in order (32 blocks for rows, 16 for
columns). Each cycle a queue picks its oldest block whose banks the quantizer's own reader will not
use when the block reaches the port. The row queue picks a cycle ahead into a stage register, so it
keeps off the reader's read after next, and the column queue also keeps off the block that the row
queue has staged, which reaches its port in the same cycle as the column pick. A block on a bank
that the reader holds for a whole tile then waits while younger blocks go, and leaves once the
reader has moved on. The queues only steer around the quantizer's own reads. Against other clients
of the scratchpad the arbiter decides alone.

The dense BF16 case below shows why the queues must be that deep. Its source rows are 512 bytes
apart, one turn of the 16 banks, so the 32 reads of tile column c all go to banks 2c and 2c + 1.
The row blocks of that tile alternate between banks c and c + 8 (row stride 256 bytes) and its
column blocks go to bank 6j + r mod 16 for column j and tile row r (column stride 192 bytes).
Tile column 0 therefore reads bank 0 for 32 cycles while half of its own row blocks are due on
bank 0. The row queue sends the 16 row blocks for bank 8 and 16 blocks still queued from the tile
before, keeps the 16 for bank 0, and sends them during tile column 1, whose reads are on banks 2
and 3. The row queue thus carries about 16 blocks from tile to tile besides those in the
pipeline. In the same way the reader holds one of the eight banks of a tile's column blocks, so
four of them wait in the column queue for the next tile. Without the queues this case lost
about a hundred cycles in 256 to such meetings and ran at 0.73 pairs per cycle.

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

The results below are from the small build, each case run on its own as
``make build/test/top/run_<case>.result`` with the seed that ``make test-top`` gives it. The
cycle counts were taken on an earlier RTL, before the scratchpad's request queues, and have not
been taken again. ``make test-top`` checks every span against its allowance and every sustained
rate against its target in every run.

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
     - 2,179
     - 0.940
     - 1, within 252 cycles, met
   * - ``quant_rate_fp32``
     - the same, rows only
     - 2,048
     - 2,146
     - 0.954
     - met
   * - ``quant_rate_fp32``
     - the same, columns only
     - 2,048
     - 2,178
     - 0.940
     - met
   * - ``quant_rate_fp32``
     - both axes, 128 rows less 32 rows (sustained)
     - 1,536
     - 1,536
     - 1.000
     - 1, within 2%, met
   * - ``quant_rate_bf16``
     - BF16 to E5M2, both axes, 192 x 256, dense
     - 1,536
     - 1,676
     - 0.916
     - 1, within 188 cycles, met
   * - ``quant_rate_bf16``
     - the same, rows only
     - 1,536
     - 1,652
     - 0.930
     - met
   * - ``quant_rate_bf16``
     - the same, columns only
     - 1,536
     - 1,671
     - 0.919
     - met
   * - ``quant_rate_bf16``
     - both axes, 192 rows less 32 rows (sustained)
     - 1,280
     - 1,284
     - 0.997
     - 1, within 2%, met
   * - ``quant_rate_bf16``
     - BF16 to E5M2, both axes, 128 x 128, separate banks
     - 512
     - 643
     - 0.796
     - 1, within 188 cycles, met
   * - ``quant_rate_bf16``
     - the same, 128 rows less 32 rows (sustained)
     - 384
     - 384
     - 1.000
     - 1, within 2%, met
   * - ``quant_rate_e2m1``
     - BF16 to E2M1, both axes, 192 x 128, separate banks
     - 768
     - 1,662
     - 0.462
     - 0.5, within 252 cycles, met
   * - ``quant_rate_e2m1``
     - the same, 192 rows less 32 rows (sustained)
     - 640
     - 1,277
     - 0.501
     - 0.5, within 2%, met
   * - ``quant_rate_e2m1_fp32``
     - FP32 to E2M1, both axes, 192 x 64, separate banks
     - 768
     - 929
     - 0.827
     - 1, within 252 cycles, met
   * - ``quant_rate_e2m1_fp32``
     - the same, 192 rows less 32 rows (sustained)
     - 640
     - 639
     - 1.002
     - 1, within 2%, met
   * - ``quant_rate_e2m1_shared``
     - BF16 to E2M1, both axes, 192 x 128, outputs on the source's banks
     - 768
     - 1,854
     - 0.414
     - 0.5, within 252 cycles, missed
   * - ``quant_rate_e2m1_shared``
     - the same, 192 rows less 32 rows (sustained)
     - 640
     - 1,437
     - 0.445
     - 0.5, within 2%, missed
   * - ``quant_rate_fp6``, ``quant_rate_int8``
     - BF16 to E2M3, and to MXINT8, both axes, 128 x 128, separate banks
     - 512
     - 643
     - 0.796
     - 1, within 188 cycles, met
   * - ``quant_rate_fp6``, ``quant_rate_int8``
     - the same, 128 rows less 32 rows (sustained)
     - 384
     - 383
     - 1.003
     - 1, within 2%, met
   * - ``quant_rate_fp6``, ``quant_rate_int8``
     - FP32 to E3M2, and to MXINT8, both axes, 128 x 128, dense
     - 1,024
     - 1,155
     - 0.887
     - 1, within 252 cycles, met
   * - ``quant_rate_fp6``, ``quant_rate_int8``
     - the same, 128 rows less 32 rows (sustained)
     - 768
     - 769
     - 0.999
     - 1, within 2%, met
   * - ``quant_rate_dma``
     - FP32 to E4M3, both axes, 128 x 256, dense, alone
     - 2,048
     - 2,180
     - 0.939
     - 1, within 252 cycles, met
   * - ``quant_rate_dma``
     - the same job beside a 64 KiB LOAD
     - 2,048
     - 2,348
     - 0.872
     - none

FP32 keeps its rate in the dense layout even without the write queues, because its reads take
64 cycles a tile while each write port needs only 32, and the spare write cycles absorb the bank
conflicts. In the dense BF16 layout each span is within its allowance and the sustained rate is
0.997.
The rest of a BF16 span is the start and end of the job (the descriptor fetch, the first tile's
reads before any block leaves, the last tile's column blocks and the completion record), which
the allowance covers.

E2M3 and MXINT8 from BF16 took the same cycles, and so did E3M2 and MXINT8 from FP32, as
expected for formats whose blocks are whole words. In the shared layout of ``quant_rate_e2m1_shared``
the row lines start at bank 0 and the column lines at bank 4 of each turn of another area, so
every block write meets the source reads on its bank. That layout misses half a pair per cycle,
and the miss is in the known-issues list.

The row queue's stage and the quantizer block's scale stage (design review) each add a cycle
to a row block's way to its port, and the scale stage also to every column block. The spans
above carry those cycles.

A 64 KiB LOAD started with the FP32 job, into the last quarter of the element store, stretches
the job by 168 cycles (8%), while the LOAD's own 2,048 word writes take at least 2,048 cycles on
the DMA write port. The specification sets no rate for a quantizer that shares its banks, so this
figure is only reported.

The sustained figures of the separate layouts rest on 384 and 640 pairs, so they resolve about a
cycle a tile. They repeat from seed to seed only because the rate cases run the host without its
random delays and the DRAM model without the delay that lets one ID overtake another. With both,
the separate BF16 job ranged from 0.930 to 1.024 sustained over seeds 1 to 6, since each span
starts with a descriptor fetch and ends with a completion record that took up to 22 cycles more
or less. With the delays off, each case was run at its own seed only.

Transposed DMA jobs
-------------------

A transposed LOAD or STORE must move at least half the AXI data rate, 16 bytes per cycle on the
small build. The ``dma_transpose_load`` and ``dma_transpose_store`` cases of ``make test-top``
time such jobs at 80 cycles of DRAM latency, in the same way as the quantizer cases: the host
clears ``PERF_CYCLES``, rings the doorbell of a ring that holds the job, and reads the counter
at its interrupt. Each element size of 4, 2 and 1 bytes runs a tile of 32 rows and one of 128
rows, each row 256 bytes, so the tile has 64, 128 or 256 element columns. The ``rate.txt`` of
these cases counts 32-byte AXI beats, and a span may take beats / 0.5 cycles plus 304 (three
DRAM latencies and 64 cycles of handshakes). The difference of the two tiles gives a sustained
rate, which must be within 2% of 0.5. A LOAD's tile is stored back to DRAM by a plain STORE,
and a STORE's source is loaded by a plain LOAD, so every byte a timed job moved is compared
with the model.

.. list-table::
   :header-rows: 1

   * - Job
     - 32 rows, cycles
     - 128 rows, cycles
     - Sustained, beats per cycle
   * - LOAD, 4-byte elements
     - 656
     - 1,687
     - 0.745
   * - LOAD, 2-byte elements
     - 691
     - 1,723
     - 0.744
   * - LOAD, 1-byte elements
     - 771
     - 1,803
     - 0.744
   * - STORE, 4-byte elements
     - 659
     - 1,715
     - 0.727
   * - STORE, 2-byte elements
     - 967 (limit 816, missed)
     - 1,751
     - --
   * - STORE, 1-byte elements
     - 1,639 (limit 816, missed)
     - 1,831
     - --

These are the figures of ``make build/test/top/run_dma_transpose_load.result`` and
``run_dma_transpose_store.result`` (seeds 47 and 48). ``make test-top`` checks every span
against its limit in every run. A span of 32 rows may take 816 cycles and one of 128 rows 2,352.
Every 128-row job meets its limit at 0.56 to 0.61 beats per cycle with the latency counted in. A
32-row STORE of 2- or 1-byte elements never fills a STORE tile of 4E rows and misses, as the
known-issues list says, and for those two sizes the difference of the spans is no sustained rate.
