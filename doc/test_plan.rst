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
     - Every element code against ml-dtypes, block products of all 36 format pairs, FP32
       accumulation against exact rounding, the recursive-summation bound of GEMM outputs,
       quantization rules, DMA moves, job semantics under 25 event orders, the vector unit's
       instruction set.
   * - ``fifo``, ``skid``, ``ram``
     - Queue and memory models in the bench
     - Shared FIFO, register slice and RAM wrapper shapes, with backpressure and reset.
   * - ``cmd``
     - The bench's model of the ring, semaphore and completion rules
     - Registers, semaphores at 0, 1, 254 and 255 with host deltas in the cycle of a dispatch
       or completion, duplicate semaphores, fences, priorities, errors on two rings, stranded
       consumers cleared by halt and abort, stale resume, fetch errors, a full completion
       queue, record-write errors, power handshake, reset in mid-traffic, random job graphs
       with injected errors, ring tails moved back against the fetch pointer, with held
       descriptor reads and across the wrap of the 16-bit counters.
   * - ``dma``
     - The bench's byte model of LOAD and STORE
     - Full-rate contiguous moves, 4-D strides, unaligned rows, transposes of 1, 2 and 4-byte
       elements, FP6 and FP4 at every offset, every INVALID rule, SLVERR and DECERR in the
       middle of long jobs, 16 bursts in flight at 80 cycles of latency, reset in
       mid-traffic, read data of two IDs interleaved, the rate of transposed FP32 and BF16
       jobs. Both builds.
   * - ``spm``
     - The bench's memory model
     - Random traffic on all ten ports with partial writes and scale words, the wait bound,
       periodic read-modify-writes against a reader on the same banks, reset in mid-traffic.
       Both builds.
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
   * - ``qnt``
     - Quantized blocks from the model
     - Every format, FP32 and BF16, rows, columns and both, edge tiles, specials, throughput.
       Both builds.
   * - ``pwr``
     - The bench's cycle model of the Q-Channel rules
     - Accept, deny, the doorbell race, a pending completion, reset while stopped.
   * - ``tbenv``
     - Hand-written expectations
     - The testbench models against each other.
   * - ``top``
     - Whole cases from the model (``dv/top/cases``)
     - GEMMs over every format pair, edge shapes, random job graphs across four rings,
       injected faults, a reset in mid-traffic, Q-Channel requests during a GEMM, against a
       doorbell and against a pending completion, register access and reset while stopped,
       ring tails moved back, all with interleaved read data, on the small build.
   * - ``top_large``
     - Whole cases from the model (``dv/top_large/cases``)
     - Two-word write-back with partial masks, the 32 x 16 E2M1 tile, packed and unaligned
       DMA on 512-bit beats.

Cover points
------------

Each point must be seen at least once in ``make test``. The table names the run that reaches
it. ``make coverage`` measures the points through bench-side monitors
(``dv/coverage/czn_cover_points.sv``, mapped in ``dv/coverage/cover_points``) together with line
and branch coverage. Its first full run has not completed (see the known-issues list).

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
       dispatch at 255), ``top`` cases ``faults_*``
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
     - ``top`` case ``qch_gemm_deny``
   * - Register access and doorbell while stopped, reset while stopped with an access in the
       first cycle after it
     - ``pwr``, ``top`` cases ``qch_stopped_access`` and ``qch_reset_stopped``
   * - R beats of two IDs interleaved
     - ``dma``, every ``top`` case that has descriptor reads during job reads
   * - Scratchpad port waiting its full bound behind read-modify-writes (review R4)
     - ``spm``, ``make formal``
   * - Packed FP4 store at an odd nibble rejected (review R10)
     - ``dma``
