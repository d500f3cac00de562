Test plan
=========

Verification of Chaozhou-NPU rests on one Python reference model (``dv/model``), written from
the interface and numerics specifications by engineers who did not read the RTL. The model
produces every expected value: whole test cases for the top-level bench, and vector files for
the unit benches of the numeric units. The benches of the control units (cmd, dma, spm, pwr)
carry their own models of the specified rules. Every bench is self-checking, counts its
checks, runs on fixed seeds with assertions on, and has a cycle watchdog. Unit benches start the
design from a random two-state state, and the top-level bench starts it from unknown (X) values,
so control state that reset does not clear shows up as X at a checked output.

``make test`` runs all of it: the model's own tests, every unit bench and every top-level case.
It prints one line per run and ends with ``N passed, N failed``.

Levels
------

.. list-table::
   :header-rows: 1
   :widths: 16 34 50

   * - Bench
     - Expected values
     - Main content
   * - ``model-test``
     - NumPy float64, ml-dtypes, softfloatpy, exact rationals
     - Every element code against ml-dtypes, exact block sums and whole GEMMs of all 36
       format pairs bit for bit against exact rationals (zero blocks, NaN and infinity
       elements, NaN and extreme scales, K not a multiple of 32), FP32 accumulation against
       exact rounding, the recursive-summation bound of GEMM outputs,
       quantization rules (an output that overlaps itself leaves undefined bytes), DMA moves,
       job semantics under 25 event orders, the vector unit's
       instruction set, FP32 lane operations against softfloatpy, BF16 operations against
       exact rationals, exp2, reciprocal and reciprocal square root within 2 ulp of NumPy
       float64 over whole binades.
   * - ``fifo``, ``lap_fifo``, ``head_fifo``, ``skid``, ``ready_slice``, ``ram``
     - Queue and memory models in the bench
     - Shared FIFO, FIFO with lap flags, FIFO with a head register, register slice, ready slice
       and RAM wrapper shapes, with backpressure and reset. The ``lap_fifo`` bench is the
       ``fifo`` bench on the FIFO with lap flags, at the depths 1, 2, 5, 8 and 64 (the tag
       count of cmd's free tag list). Both offer a push and a pop through every reset and check
       that nothing is taken in the cycle it is released, and both drain every depth at the end
       and fail if a word is left. The ``ready_slice`` bench checks in every cycle
       that a word offered while the slice holds nothing leaves in the same cycle, and offers
       a word through reset and in the cycle it is released. The ``head_fifo`` bench checks
       the ready, valid and level of the port against its model in every cycle, offers a push
       in the cycle a reset is released, and requires every depth to reach each way a word
       can take (a push into an empty queue, a push beside the pop of the last word, a push
       behind the head, a refill of the head with and without a push).
   * - ``cmd``
     - The bench's model of the ring, semaphore and completion rules
     - Registers, semaphores at 0, 1, 254 and 255 with host deltas in the cycle of a dispatch
       or completion, duplicate semaphores, fences, priorities, errors on two rings, stranded
       consumers cleared by halt and abort, stale resume, fetch errors, a full completion
       queue, record-write errors, power handshake, reset in mid-traffic, random job graphs
       with injected errors and each ring's final error count checked against them, ring
       tails moved back against the fetch pointer, with held descriptor reads and across the
       wrap of the 16-bit counters. Semaphore writes with
       every partial strobe and at byte offsets 1 to 3, refused with no change to the count or
       to a waiter. Engines that finish a job in the cycle it reaches them, so that its
       completion is granted in the cycle after its dispatch. Done bits of aborted
       descriptors that were never read, with slots left from before a reset or holding
       power-up values, and of descriptor reads that fail with the ``irq`` bit set in the
       error beat, against done bits that the model predicts from the read outcomes.
       The power stop raised while rings want reads, with a read held by the DRAM port and at
       each cycle of the reads after a doorbell (``test_stop_fetch``). Rings placed across
       4 MiB boundaries and completion queues across 512 KiB boundaries, where the slot offset
       carries into the upper base bits, through changes of base and size
       (``test_ring_carry`` and ``test_cq_carry``), with every descriptor read address checked
       against the ring model. A semaphore write refused in the cycle of a dispatch, and
       accepted ones, with BREADY held for 32 cycles while completions and later waiters move
       the count (``test_sem_answer_hold``). Resume writes swept across a head failure on a
       running ring and across a job error and a record write error on a halted one, and two
       or three of these errors landing on one ring in one cycle (``test_fail_and_resume``).
       Head failures on rings 1 to 3 whose reads are answered in consecutive cycles while
       ring 0 is released into a LOAD, swept so that a failed head loses to the LOAD and two
       or three failed heads are ready in one cycle, with every ring's error count, halted bit
       and ``RING_ERROR`` checked afterwards (``test_failed_heads_meet``).
       All five engine job queues held full for 150 cycles and drained under four ready
       patterns, with every engine's jobs checked in ring order and every refused job held
       on its port (``test_engine_queues``).
   * - ``dma``
     - The bench's byte model of LOAD and STORE
     - Full-rate contiguous moves, 4-D strides, unaligned rows, transposes of 1, 2 and 4-byte
       elements, FP6 and FP4 at every offset, every INVALID rule, SLVERR and DECERR in the
       middle of long jobs, at most two requests of a failed 40-burst load or store after
       its first error response, also for loads and stores of 16 to 28 KiB under AW, W and
       AR stalls of 1 to 8 cycles (about 30% of cycles), 16 bursts in flight at 80 cycles of latency, reset in
       mid-traffic, read data of two IDs interleaved. Transposes of two tiles each way with
       edge tiles, back-to-back transposed jobs of each element size followed by an
       untransposed one, a transposed job failing in mid-tile followed by a good one, a
       reset in mid-tile, and the rate of 1-, 2- and 4-byte transposed loads and stores
       against half the AXI data rate. Both builds.
   * - ``spm``
     - The bench's memory model
     - Random traffic on all eleven ports with partial writes, scale words and random
       urgency, the request queues (ready, order, one push per cycle on every port), the grant
       pulses, the wait bounds from the head and from the push with a directed worst case,
       urgency rounds (a head that turns urgent while it waits, one urgent from its push, a
       non-urgent operand head granted in its third cycle), a reset with every queue full and
       reset in mid-traffic. Both builds.
   * - ``dpe``
     - Block products from the model
     - Every format pair, the E2M1 dual mode with distinct scales, MXINT8 four-phase blocks,
       specials, extreme scales, cancellation.
   * - ``acc``
     - FP32 accumulation from the model
     - Overflow, underflow to subnormals and zero, ties, NaN and infinity flags, bias, BF16
       output, partial tiles, one-block tiles under a slow scratchpad. Both builds.
   * - ``opf``
     - Operand streams from the bench's model of the GEMM layout
     - Tile walk, K chunks, masking past K, M and N, the dual mode and the credit rule.
       ``czn_opf_fetch_chk`` checks each side's registered stream-done flags against its rows
       and the bank group it gives the other side against its request candidates.
   * - ``qnt``
     - Quantized blocks from the model
     - Every format, FP32 and BF16, rows, columns and both, edge tiles, specials, throughput,
       jobs back to back under random grants with the write queues taking blocks out of order.
       ``czn_qnt_wqueue_chk`` checks every pick against the age order, the reader's banks, the
       job-end barrier and the order of scale words, and the row queue's stage against the
       banks it reports to the column queue. ``czn_qnt_chk`` keeps its own registered copy of the
       reader's next-cycle busy and stream flags and bank pairs, checks that copy against the
       walk and the two bank masks (``row_read_banks_q`` and ``col_read_banks_q``) against it,
       and checks that no row block of the reader's job is queued in the cycle the pair after
       next is stale. ``czn_qnt_block_chk`` works out
       every lane's rounding shift and exponent field again from the block's format, scale and
       exponent in integer arithmetic and compares them with the block's. In the rate cases,
       where every request is granted at once, no two of the three ports may present requests
       on one bank in the same cycle. Both builds.
   * - ``vpu``
     - Programs and results from the model
     - Every instruction on corner and random operands, BF16 forms, functions over every
       input class, reductions, loops, tail masks, load and store order under rare grants,
       faults and resets with functions and reductions in flight, and the function and
       reduction rates.
   * - ``pwr``
     - The bench's cycle model of the Q-Channel rules
     - Accept, deny, the doorbell race, a pending completion, reset while stopped.
   * - ``tbenv``
     - Hand-written expectations
     - The testbench models against each other.
   * - ``top``
     - Whole cases from the model (``dv/top/cases``)
     - GEMMs over every format pair, edge shapes, random job graphs across four rings,
       injected faults, done bits of aborted and failed descriptors, late bursts of failed
       DMA jobs, a reset in mid-traffic, Q-Channel requests during a GEMM, against a
       doorbell and against a pending completion, register access and reset while stopped,
       ring tails moved back, VECTOR jobs (FP32 and BF16 arithmetic, functions, reductions,
       faults, a reset in mid-program, loads and stores of the same rows against DMA streams),
       the training step, STOREs that change packing and transpose from job to job, full
       engine queues (section "Job queues and the store data path"), and against the cycle
       counter the quantizer's rate for every element format and the rate of transposed LOAD and STORE jobs
       of 4-, 2- and 1-byte elements at 80 cycles of latency, all with interleaved read data, on
       the small build.
   * - ``top_large``
     - Whole cases from the model (``dv/top_large/cases``, and ``dv/top_large/cases_release``
       before a release)
     - Two-word write-back with partial masks, the 32 x 16 E2M1 tile, packed and unaligned
       DMA on 512-bit beats, VECTOR jobs above the small build's element store, and the small
       build's GEMM, quantizer, job graph, vector and Q-Channel cases at the large grid's shapes
       (section "Large build").

Cover points
------------

Each point must be seen at least once in ``make test``. The table names the run that reaches
it. ``make coverage`` measures the points through bench-side monitors
(``dv/coverage/czn_cover_points.sv``, mapped in ``dv/coverage/cover_points``) together with line
and branch coverage. Every point is reached there.

.. list-table::
   :header-rows: 1
   :widths: 50 50

   * - Cover point
     - Reached by
   * - Each of the 36 format pairs in a GEMM, FP32 and BF16 output, with and without bias
     - ``top`` cases ``gemm_pairs_*``, ``dpe``
   * - E2M1 dual mode with a distinct scale per row (review R7)
     - ``top`` case ``gemm_pairs_e2m1``, ``dpe``, ``top_large``
   * - K of 1, 33 and 32 with back-to-back tiles (review R6)
     - ``top`` case ``gemm_edges``, ``acc``
   * - A GEMM with ``bias_en`` and ``bias_addr`` at 4k + 1, 4k + 2 and 4k + 3, with FP32 and
       BF16 output, refused with C untouched, beside the same GEMMs with the bias at 4k
     - ``top`` case ``gemm_bias_align`` (and ``_large``)
   * - Combined scale beyond FP32 range, NaN scale, NaN elements past K
     - ``top`` case ``gemm_edges``, ``dpe``, ``acc``. The operand fetch monitor counts a
       code of 0x7F or 0xFF (NaN in both E4M3 and E5M2) masked past K in a last block.
   * - Quantizer block saturating past the largest element, feeding a GEMM
     - ``top`` case ``gemm_edges_quant``, ``qnt``. The quantizer monitor redoes the rounding
       without the clamp to see a saturation, and the GEMM monitor counts a GEMM job that
       starts after one in the same run. It does not compare addresses, so "feeding" rests on
       the case, which orders the GEMM after the quantizer job with a semaphore.
   * - Semaphore at 0, 1, 254 and 255 with same-cycle host delta (review R5)
     - ``cmd`` (``test_sem_dispatch_race``, ``test_sem_completion_race`` and
       ``test_sem_race_limits``, which sweeps a host delta across a completion at 0 and a
       dispatch at 255), ``top`` cases ``faults_*`` and the two below.
       ``sem_race_tokens``: 160 short jobs (SYNCs and 32-byte moves) on the four rings pass six
       tokens of S0, ring 0 also keeps S2 within six of 255, ring 1 signals S1 for rings 2 and 3,
       and a SYNC on ring 3 overflows S3, loses its S0 token and halts the ring until a resume.
       ``sem_race_limits``: every job takes and returns a token of S8 and 0 to 3 counts of S9,
       so S9 stays within nine counts of 255 or 0 while the host writes it, and the last 103
       tokens lift the limit.
       In both, about 20 host writes of ``SEM[s]`` land during the traffic, accepted and refused
       ones, at the range limits and with deltas of 256 and beyond that must not be truncated.
       Their answers, the final counts and the records hold for every interleaving, because the
       cycle of a host write is not known to the model. A write refused only because of a
       same-cycle dispatch or completion has no such answer, so it is left to the ``cmd`` bench.
   * - Completion granted in the cycle after its dispatch, before its table entry is written
     - ``cmd`` (``test_alloc_bypass``, whose engines answer a job in the cycle it is offered).
       The bench counts such completions and fails without one (16 to 19 per seed), and the
       completion checker's ``c_completion_after_alloc`` counts them in coverage runs. A copy
       of the completion unit that always reads the table fails the test on its records and
       on the checker's ``table_entry_kept``.
   * - A ring's takes at 0xFFFF and 0x10000 in consecutive cycles, the second in the cycle
       in which the lap count of its sequence number is bypassed (review H2)
     - ``cmd`` (``test_lap_bypass``, seed 2), whose record check sees the sequence numbers
       0x10000 to 0x10002. A copy without the bypass fails it on the record of 0x10000 alone.
   * - Completion queue full, ring waiting on ``CQ_HEAD`` (case C1)
     - ``cmd``, ``top`` cases ``ring_sync_fence`` and ``faults_5``
   * - Second error before resume (case C2), fetch error behind a waiting descriptor (case C3)
     - ``cmd``, ``top`` cases ``faults_*``
   * - SLVERR and DECERR on job data while other rings finish (reviews R2, R11)
     - ``dma``, ``cmd``, ``top`` cases ``ring_dma_faults`` and ``faults_*``
   * - Reset with a write burst part-sent and reads outstanding (review R1)
     - ``top`` reset run, ``dma``, ``cmd``, ``spm``
   * - Q-Channel request meeting a doorbell write (review R3), pending completion (case C4)
     - ``pwr``, ``top`` cases ``qch_doorbell_race`` and ``qch_completion_pending``
   * - Q-Channel request during a GEMM, denied, then accepted once drained
     - ``top`` case ``qch_gemm_deny``. The power monitor counts a denial while the matrix
       unit is busy or has work pending, and a later accept.
   * - Register access and doorbell while stopped, reset while stopped with an access in the
       first cycle after it
     - ``pwr``, ``top`` cases ``qch_stopped_access`` and ``qch_reset_stopped``. The power
       monitor counts a register request while stopped after a run, a reset that comes while
       so stopped, and a register request in the first cycle after that reset.
   * - R beats of two IDs interleaved
     - ``dma``, every ``top`` case that has descriptor reads during job reads. The DMA
       monitor counts an R beat while a burst of another ID is part-way.
   * - Scratchpad port waiting its full bound behind read-modify-writes (review R4)
     - ``spm`` (directed worst-case phase), ``make formal``
   * - Urgent operand head refused by a promoted turn holder and granted over an unpromoted
       one
     - ``spm`` (urgency rounds and random phases, cover points ``c_turn_over_urgent`` and
       ``c_urgent_over_turn``), ``make formal-spm_arb``
   * - Scratchpad request queue full while its head is granted, and an operand head that turns
       urgent while it waits (review R15)
     - ``spm`` (rate and reset phases, urgency rounds), cover points ``c_full`` and
       ``c_head_turns_urgent``
   * - Packed FP4 store at an odd nibble rejected (review R10)
     - ``dma``
   * - FP32 add, multiply and fused multiply-add on subnormals, signed zeros, infinities, NaN,
       overflow and underflow, bit-exact
     - ``vpu`` cases ``fp32_*``, ``top`` case ``vector_fp32``
   * - exp2, reciprocal and reciprocal square root on zeros, subnormals, the normal boundary,
       the largest value, infinities, NaNs, underflowing and overflowing results
     - ``vpu`` cases ``transcendental_*``, ``top`` case ``vector_functions``, ``model-test``
   * - Every BF16 form, including min, max, compares, select, broadcasts and the two-source
       conversion
     - ``vpu`` cases ``bf16_*``, ``top`` case ``vector_bf16``
   * - ``VCVTF`` on zeros, subnormals, normals, infinities and NaNs with ``imm`` 0 to 3, on the
       ties and overflows of both forms of ``VCVTBF``, and with ``b`` set, which faults and
       leaves its destination unchanged
     - ``vpu`` case ``convert_classes``
   * - Reduction lane counts of 0, 1, 32 and above 32, with NaN and infinity lanes
     - ``vpu`` case ``reductions``, ``top`` case ``vector_reductions``
   * - Two independent reductions issued back to back and 8 to 16 cycles apart, in every order
       of ``VRSUM`` and ``VRMAX``
     - ``top`` case ``vector_reduction_gaps`` (and ``_large``)
   * - A load of the words that an earlier store writes, and a store over words that an earlier
       load reads, with the earlier request waiting in its port's register slice
     - ``vpu`` cases ``store_then_load`` and ``load_then_store``, with the port order
       assertions of ``czn_vpu_chk``. At the top level ``vector_store_load`` and
       ``vector_load_store`` on both builds (section "Vector unit order"), which do not see
       whether a request waited
   * - An independent instruction issued beside a function in flight, a dependent one right
       behind it, a store of the register it is still writing
     - ``vpu`` case ``overlap_hazards``
   * - A fault with functions and reductions in flight, and its ring halted while another
       ring runs
     - ``vpu`` case ``fault_in_flight``, ``top`` case ``vector_faults``
   * - A reset with functions and reductions in flight, then a job in the first cycle after it
     - ``vpu`` cases ``reset_in_flight`` and ``reset_mid_run``
   * - A reset during a VECTOR job with DMA traffic, with the vector unit seen busy in
       ``STATUS`` before it, the case replayed from the first cycle after it
     - ``top`` case ``vector_reset`` (run with ``reset_test``)
   * - Function and reduction streams at the target rate
     - ``vpu`` cases ``rate_*``
   * - A loop entered with its first body instruction held behind the ``LOOP``, a body of one
       instruction, a body that begins with ``LOOP`` or ``END``, a zero-trip loop, and a
       ``LOOP`` that arrives while the fetch queue is full
     - ``vpu`` cases ``loops`` and ``loop_entries``, with the assertions of
       ``czn_vpu_fetch_chk``
   * - A ``LOOP`` at the last instruction of an open body while fetch closes that loop behind
       it, and random loop programs loaded over each other
     - ``vpu`` cases ``loop_at_body_end`` and ``loops_random``

Vector unit order
-----------------

Design review findings R8 and R13 concern the vector unit's own order: a load must see the
data of an earlier store to the same words, and a store must not overtake an earlier load of
them. The ``top`` cases ``vector_store_load`` and ``vector_load_store``, and their ``_large``
copies in ``top_large``, check both with DMA traffic on every bank. Each runs five programs, one
per row stride, and each program walks eight rows six times:

* ``vector_store_load`` stores two new rows, loads the same two rows into other registers with
  no register in common, and copies them to an output area.
* ``vector_load_store`` loads two rows, stores new data over them at once (data that it loaded
  a pair earlier, so the stores are ready as soon as the loads have issued), and copies the old
  rows to the output area.

The strides are 128 bytes, 32 and -96 (neighbouring rows overlap, so a store of one row meets
the load of the next), 160, and one turn of the banks (512 bytes on the small build, 1,024 on the
large one), which keeps every row on four banks. The second store of each pair writes 27, 32, 9,
1 or no lanes, so a partial store leaves old bytes in the row. While the runs go, ring 1 streams
16 KiB LOADs (32 KiB on the large build) into the element store and ring 2 streams STOREs out of
it, each job right behind the last. The host checks that both rings are still busy when the last
run has completed, and the bench reports the cycles from the counter clear, just before the rings
are started, to that point. The whole area
of the runs is stored to DRAM and compared with the model, and the generator also replays the
programs in plain program order on a byte array and stops if the model disagrees.

On an earlier RTL, before the scratchpad's request queues, that span was 5,649 to 6,103 cycles
on the small build and 4,707 to 5,016 on the large one (``make build/test/top/run_<case>.result``
and its ``top_large`` form, with the seeds of ``make test``), and copies of the four cases
without the streams, run with the same seeds, took 267 to 412 cycles less (5 to 10%), so the
vector unit's ports do lose turns to the DMA. The spans have not been taken again. The cases cannot tell how often a request waited
behind the other port or whether a wrong order came close. The ``vpu`` bench and
``czn_vpu_chk`` look at that.

Done bits and failed DMA jobs
-----------------------------

A descriptor whose read failed, and an aborted descriptor that was never read, set no done bit
in ``IRQ_STATUS`` (interface specification, section Completion). The model takes an aborted
descriptor as read only once the case has waited for the ring's reads, or when a later
descriptor has been taken, and otherwise lets each event order choose. A case whose expected
values would depend on that choice is therefore refused by the generator. Three ``top`` cases
check the rule, and their ``_large`` copies run in the release list:

* ``irq_done_abort``: descriptor 0 waits on a semaphore that stays 0, so descriptors 0 and 1
  (with irq) are read and 2 and 3 (without) are not. The ring is halted and aborted. The DRAM
  model holds the write response of record 3 back by 400 cycles, so the host reads and clears
  the done bit of record 1 before record 3 lands, and the bit must stay clear after it.
* ``irq_done_fetch``: descriptor reads that fail with SLVERR (ring 0) and DECERR (ring 1), and
  an aborted descriptor whose read failed (ring 2). Every byte of an error beat is 0x07, a FENCE
  with its irq bit set. Ring 3 sets its done bit with a good SYNC.
* ``irq_done_reset``: a halted ring is given its tail and aborted while a LOAD on ring 1 keeps
  the port's 16 reads outstanding at 400 cycles of latency, to hold its descriptor reads back
  until the abort has taken them. This runs once from power-up and once after a reset that
  follows descriptors with irq. No aborted descriptor has its irq bit set, so no done bit may
  rise whether or not they were read. The case does not check that the reads were held back.

``dma_error_bursts_store`` and ``dma_error_bursts_load`` check that a failed LOAD or STORE
presents at most two more of its bursts after its first error response. Ring 0 runs ten jobs of
16 to 28 rows of 1 KiB at odd byte offsets, each with a 4 KiB page inside its range that answers
DECERR on B (STORE) or SLVERR on R (LOAD), and a FENCE behind each, so the host resumes the ring
after every failure. Rings 1 to 3 meanwhile load 8 KiB blocks and store them back. Every burst
draws its latency from 1 to 200 cycles, AWREADY, WREADY and ARREADY stall in runs of up to 8
cycles, and a burst watch of the AXI4 checker on each job's range counts the late bursts. The
count depends on the exact timing, so each case fixes its seed (the seeds were picked among
those tried for a run that shows a fault). The ``_large`` copies run three jobs each in the
release list.

Job queues and the store data path
----------------------------------

Each engine takes its jobs through a two-entry queue in the command unit, and a job boundary
there meets a stall whenever the queue is full, a completion cannot be taken yet, or the DMA
still has the last words of one STORE on their way out when the next one starts. Three ``top``
cases aim at these meetings, and their ``_large`` copies run in ``dv/top_large/cases``. The
generator is ``dv/model/czn_model/cases_queues.py``.

* ``store_pack_switch``: STOREs posted back to back, whose modes (plain, FP6, FP4 and
  transposed with 1-, 2- and 4-byte elements) follow a walk that takes every ordered pair of
  the six modes once, 37 jobs on ring 1, and 24 random ones on ring 2 that ring 1's FENCEs let
  in between. Half of them move a few bytes, so the job ends right behind the one before. The
  others have edge tiles on both sides of a transpose, rows of 1 to 5 AXI words, 4-D plain
  moves and transposed columns that cross a 4 KiB boundary. Every job writes its own DRAM
  region, which holds random bytes first, so the bytes a job must leave alone (pad bits aside,
  the gaps between rows and columns) are compared too. Ring 3 loads plain blocks and stores
  them back meanwhile. AWREADY, WREADY and ARREADY stall in runs of 1 to 8 cycles (30%), 20% of
  handshakes are dropped, and every burst draws its latency from 1 to 200 cycles.
* ``quant_queue_full``: twelve QUANT jobs back to back on ring 1 and eight between SYNCs on
  ring 2, from FP32 and BF16 sources, to every element format, on rows, columns, both or
  neither, pruned and not, from 1 x 1 up to 72 x 64. Ring 3 completes 48 SYNCs at the same
  time, and the DRAM model holds the write response of every completion record 300 cycles,
  so completions queue behind the record writes while the quantizer finishes its next jobs.
  Every output, elements, scales and metadata, is stored to DRAM at the end.
* ``engine_queues_full``: one long job on each of the five engines, each with seven short ones
  behind it on its ring (VECTOR runs and STOREs alternate on ring 3). The host starts the
  rings one by one, and 300 cycles after each start it reads ``RING_HEAD``, which must show
  at least the two jobs that fill the engine's queue taken (four on ring 3). Then ``STATUS``
  must show every ring busy, no ring halted and all five engines busy. The long jobs are sized
  so that each one outlasts those reads by at least half as much again, from the rates that
  bound it: the grid's MACs a cycle, one R or W beat a cycle, one 64-byte request a cycle on the
  quantizer's read port and one vector instruction a cycle. How many jobs an engine takes from
  its queue while it works is left to the implementation (interface specification,
  "Dispatch"), so the reads set no upper bound. All outputs are stored to DRAM and compared.

Every case also compares the whole DRAM image and every completion record with the model.
``store_pack_switch`` and ``quant_queue_full`` fix their seeds, so that a list change does not
move their timing. The three cases were also run without the fixed seeds at seeds 11 to 18,
and ``engine_queues_full`` at seeds 1 to 6, all passing on both builds. Copies with one
descriptor changed fail: an FP6 STORE given FP4 packing (79 bytes differ), a transposed STORE
given 1-byte elements in place of 2 (1,788 bytes), a QUANT given E4M3 in place of E5M2, and the
long GEMM cut to K = 32, which also fails the ``STATUS`` read. None of the cases can see from
the ports whether a completion really waited or which job boundary met a stall in the DMA.

.. list-table::
   :header-rows: 1
   :widths: 34 22 22

   * - Case
     - Small build
     - Large build
   * - ``store_pack_switch``
     - 7.0 s
     - 28.7 s
   * - ``quant_queue_full``
     - 7.6 s
     - 19.3 s
   * - ``engine_queues_full``
     - 17.6 s
     - 43.7 s

The times are wall times of ``make build/test/top/run_<case>.result`` and its ``top_large``
form, one at a time, compile included, on a shared machine. Regenerating the six cases takes
67 s of processor time, which ``make model-test`` now spends as well.

Utilization runs
----------------

``make perf`` and ``make perf-release`` run outside ``make test`` (see the performance document).
Each run is also a whole top-level case checked against the model. ``make perf-spm`` passes only
if the grid is busy at least 95% of the span and the DMA moves at least 95% of its grid-idle
rate in each direction, the latter measured by a run of the same generator without the GEMM
jobs. A missing counter read, a missing grid-idle figure or a log line that the make rule cannot
read fails the run. The grid reaches its target while the DMA does not (performance document,
"Results"), so ``make perf-spm`` fails, as the known-issues list expects.

Training step
-------------

Use case 2 runs as one job graph: a training step of a two-layer MLP with a batch of 32, 64
inputs, 64 hidden units and 32 outputs, in the cases ``mlp_step`` (``top``, small build) and
``mlp_step_large`` (``top_large``). The generator is ``dv/model/czn_model/mlp.py``, and the vector
programs are in ``dv/tests/cases/vpu_programs``.

The step normalizes the input rows with LayerNorm (a fixed gain and shift, which are not
trained), runs layer 1 with bias in MXFP8 (E4M3), GELU in its sigmoid form, layer 2 with bias,
and softmax with the cross-entropy gradient (p - y) / 32. The data gradient of the hidden layer
goes through W2 transposed, which the quantizer's column output of the FP32 master copy provides,
because quantizing along the other axis is not the transpose of the row output. The weight
gradients take the activations and the output gradients quantized along the batch axis, again
from the column output. The vector unit also sums the bias gradients, and Adam updates W1, b1,
W2 and b2 in FP32 with m and v from DRAM, the bias-corrected step size and epsilon coming as job
parameters. The input LayerNorm needs no backward pass, because no gradient of the input is
taken.

Ring 0 loads, ring 1 holds the quantizer and GEMM jobs, ring 2 the vector jobs and ring 3 the
stores. Tokens on three semaphores pass each result from ring to ring, and a FENCE ahead of each
GEMM waits for the quantizer jobs before it. Every intermediate FP32 result, every quantized
operand with its scales, the gradients and the updated weights, m and v are stored to DRAM and
compared, together with the completion records.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Check
     - Expected values
   * - ``mlp_step``, ``mlp_step_large``
     - Whole DRAM image and records from the model, the same under 25 event orders. The small
       build also runs the case with a reset in mid-traffic first, after which the programs
       are loaded again.
   * - ``model-test``, ``test_mlp.py``
     - The model's step against NumPy float64 without quantization: every activation, gradient,
       and update step (new minus old weight) of each parameter group within 2^-2 of the
       reference in relative norm (twice the 2^-3 that one product of two E4M3 elements can
       carry), the updated weights within 2^-9, LayerNorm within 2^-16, and the loss of the
       batch lower after the step than before. Also GELU against float64 over a wide range and
       Adam where v is zero.

2:4 structured sparsity
-----------------------

The model implements the sparse block rule of the numerics specification on its own
per-position sums, not through the dense path, and its tests check it against an independent
reference: for metadata with two distinct positions per group, every sparse GEMM equals the
dense GEMM of the decompressed weights bit for bit, over all 36 format pairs, special values
included, with K of 1 to 130 and not a multiple of 32 or 4. Repeated positions are checked
against an exact-fraction evaluation of the rule.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Check
     - Content
   * - ``model-test``, ``test_sparse.py``, ``test_mlp_sparse.py``
     - The independent check above, compression round trips, the pruning rule (ties, NaN above
       infinity, -0 and +0, pad past N), every invalid metadata rule broken once and each
       boundary met, address aliasing at the end of each store, a pruning QUANT against the
       dense quantization of the pruned tile and a both-axes pass against its two single
       passes. The sparse training step against float64 with the pruned W1.
   * - ``dpe`` seed 101 (``vectors_sparse.hex``)
     - 406 sparse beats over all 36 pairs (E2M1 x E2M1 with the dual mode off, MXINT8 over its
       four phases), random metadata with repeated and unordered positions, NaN and infinities
       at kept and pruned positions, NaN scales on either half, zero blocks, partial blocks, and
       sparse and dense beats back to back both ways.
   * - ``opf``
     - Sparse jobs on both builds against the bench's own model of the layouts: compressed rows,
       metadata and both B scales on the buses, masking by position past K, columns past N,
       MAC counts, mode changes in consecutive slots, every invalid rule, aliased addresses,
       and the sparse rate (the grid busy in every cycle of a sparse MXFP8 job).
   * - ``acc``
     - Sparse tiles between dense and dual ones, partial tiles, bias and BF16 on all 4G columns,
       NaN and infinity on the second pipe, and the write-back time of a sparse tile.
   * - ``qnt``
     - Pruned tiles on rows, columns and both, all formats, ties, NaN, infinities, -0 and +0,
       M and N not multiples of 4 or 32, both-axes groups against the two single passes, the
       metadata rules, rows and metadata that wrap past the end of the element store, a reset
       in a pruned job, and the pruned rate.
   * - ``sparse_pairs_*``, ``sparse_edges``, ``sparse_mix``, ``sparse_invalid``,
       ``sparse_wrap``, ``sparse_prune_chain`` (and ``_large``)
     - Top-level sparse GEMMs over all 36 pairs with bias and BF16 output, N of 9, 33 and 40
       with several K blocks (R12), special values, sparse and dense GEMMs back to back on one
       ring, invalid metadata (a short stride, a base that is a multiple of 128 only, an odd
       stride), B rows and metadata across the end of the element store, and a pruning QUANT
       whose output feeds a sparse GEMM.
   * - ``quant_prune`` (and ``_large``)
     - Pruned QUANTs on rows, columns and both from FP32 and BF16 sources, each both-axes pass
       against its two single passes (R16), and four invalid descriptors that must leave a guard
       region untouched.
   * - ``mlp_sparse_step`` (and ``_large``)
     - The training step with a 2:4 sparse W1: a pruning QUANT writes the compressed rows and
       the dense pruned columns in one pass, the forward GEMM is sparse, the data gradient goes
       through the pruned columns, Adam updates the FP32 master and a second pruning QUANT
       prunes it again. Whole DRAM image and records from the model.
   * - ``make perf-dram-sparse``, ``make perf-spm-sparse``
     - The sparse utilization runs of the performance document.

The cover points of every sparse mode are listed in ``dv/coverage/cover_points``.

Large build
-----------

The large build is the one whose throughput the requirements state, so its 8 x 8 grid, its 32
banks and its 512-bit AXI port get the small build's top-level checks as well. The generators of
the small build's cases take the build as a parameter (``dv/model/czn_model/cases_large.py``
names them), and on the large build they use the large grid: M and N span several 16 x 16 tiles
(32 x 16 in the E2M1 dual mode) with partial tiles at the edges. The scratchpad buffers of the
GEMM, quantizer, job graph and Q-Channel cases start at 0x3E000 and their scales at 0x101F00,
just below the ends of the small build's stores, so they cross them and spread over all 32 banks.
Every expected value comes from the model, as on the small build.

``make test-top_large`` (and so ``make test``) runs ``dv/top_large/cases``. The remaining cases
are listed in ``dv/top_large/cases_release``, which ``make test-release`` runs before a release
to keep CI near its half hour. That target also regenerates the release cases from the model and
compares them with the committed copies, which ``make model-test`` does for the CI lists only.

A run of the large build takes from 6 to 85 seconds of processor time
(``make build/test/top_large/run_<case>.result``), and most of the time of ``make
test-release`` goes to the regeneration of its cases, which runs beside its runs. These times
were measured on a shared 8-core machine when both lists were shorter, and the whole targets
have not been timed with the lists as they stand.

.. list-table::
   :header-rows: 1
   :widths: 28 12 60

   * - Case
     - List
     - Content
   * - ``gemm_pairs_e2m1_large``
     - CI
     - E2M1 against every B format, with the dual mode on 40 x 24 (one whole 32 x 16 tile and
       partial ones), directed rows first, FP32 and BF16 output, with and without bias
   * - ``gemm_pairs_<format>_large``, the other five A formats
     - release
     - Every other format pair, E4M3 by E5M2 and MXINT8 included, on shapes from 24 x 48 to
       64 x 32 with K of 33, 45, 64, 70 and 96
   * - ``gemm_edges_large``
     - CI
     - The corner cases of ``gemm_edges`` (K of 1, 33 and 70, all-zero blocks, NaN scales,
       combined scales past the FP32 range, infinities and NaN elements), and the tile-buffer
       credit stress with 32 x 32 GEMMs of K = 32 and K = 1 under DMA traffic through every bank
   * - ``quant_axes_large``
     - CI
     - FP32 96 x 80 to E4M3, BF16 70 x 100 to E2M1 and FP32 64 x 48 to MXINT8, each along both
       axes in one pass and along rows and columns in two separate passes, with a zero tile, a
       NaN, an infinity and a value past the largest element. The generator checks that each axis
       of the single pass equals its separate pass byte for byte in the model, and the bench
       compares all of them with the model.
   * - ``graph_faults_large_1``, ``_2``, ``_3``
     - CI (seed 1 with ``reset_test``), release
     - Random job graphs of 48 jobs and SYNC pairs over the four rings, with GEMMs up to
       32 x 32 x 128 of random format pairs, under 30, 50 and 75% backpressure. Five loads or stores of each graph meet
       SLVERR or DECERR, in whole buffers and in parts of them. A FENCE behind each failing job
       holds its ring, and the host resumes the failed rings in the order in which the graph
       placed the failures. Every record, its status and the final DRAM image are compared.
   * - ``vector_fp32_large``, ``vector_bf16_large``
     - CI
     - The small build's FP32 and BF16 vector cases, unchanged but for the build
   * - ``vector_store_load_large``, ``vector_load_store_large``
     - CI
     - The vector unit's order cases (section "Vector unit order"), with their areas above the
       small build's element store and the streams in its top quarter
   * - ``vector_reduction_gaps_large``, ``gemm_bias_align_large``
     - CI
     - The small build's reduction gap and bias alignment cases, the first with its data above
       the small build's element store and the second at 24 x 40 x 70
   * - ``vector_functions_large``, ``vector_reductions_large``, ``vector_reset_large``
     - release (``vector_reset_large`` with ``reset_test``)
     - The small build's function, reduction and reset cases, unchanged but for the build
   * - ``mlp_step_large``
     - release, with ``reset_test``
     - The training step with a reset in mid-traffic first (the plain run is in CI)
   * - ``qch_gemm_deny_large``
     - CI
     - A Q-Channel request during a 64 x 64 x 256 GEMM is denied, and accepted once the queues
       have drained
   * - ``qch_reset_stopped_large``
     - CI
     - A reset while stopped, with a register access in the first cycle after it
   * - ``qch_doorbell_race_large``, ``qch_completion_pending_large``,
       ``qch_stopped_access_large``, ``ring_tail_back_large``
     - release
     - The small build's other Q-Channel cases and ring tails moved back, with their scratchpad
       buffers placed as above
   * - ``sem_race_tokens_large``, ``sem_race_limits_large``
     - release
     - The small build's semaphore race cases, unchanged but for the build
   * - ``irq_done_abort_large``, ``irq_done_fetch_large``, ``irq_done_reset_large``,
       ``dma_error_bursts_store_large``, ``dma_error_bursts_load_large``
     - release
     - The done-bit and late-burst cases (section "Done bits and failed DMA jobs"), the burst
       cases with three jobs each
   * - ``ring_dma_faults_large``, ``faults_<n>_large``
     - release
     - The small build's directed fault cases, unchanged but for the build. ``faults_3`` is not
       among them, because its completion-queue error range covers half of a 64-byte beat, so
       on the large build the model fails the records before the one it is placed for as well.
   * - ``store_pack_switch_large``, ``quant_queue_full_large``, ``engine_queues_full_large``
     - CI
     - The cases of section "Job queues and the store data path" on 512-bit beats and 32
       banks, with transposed STORE shapes cut for the large build's tiles, the long GEMM at
       64 x 64 x 2048 and the long LOAD and STORE twice as long
