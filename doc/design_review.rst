Design review
=============

Before design work started, the architecture plan was given to reviewers who had no part in
it, with only the requirements and the plan. They worked concrete cases through it (operations
meeting on the same state, full queues, errors and resets in mid-operation) and recomputed its
budgets. A second reading of the plan added the cases C1 to C6. Every finding below was checked
against the plan and fixed there, and the fix is part of the interface and numerics
specifications. The last column names the test or run that covers the case, or says that it
is not written yet.

.. list-table::
   :header-rows: 1
   :widths: 5 35 8 30 22

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - R1
     - A reset pulses while a store has sent 6 of 16 W beats and a descriptor read is
       outstanding. The DRAM side is not reset, so stale R data answers the next descriptor
       fetch and the first completion write's W beat joins the old burst.
     - high
     - One clock domain. ``rst_n`` resets the block and, as AXI requires, its AXI and
       AXI4-Lite peers.
     - ``make test-top`` run ``graph_random_1_reset``: reset with a write burst part-sent
       and reads outstanding, models reset too, then a register read and the case's first
       job in the first cycle after release. Reset in mid-traffic also in the ``cmd``,
       ``dma`` and ``spm`` benches.
   * - R2
     - Ring 0's load signals S4 and gets DECERR. Ring 1's GEMM waits on S4 forever, ring 1
       can be neither resumed nor aborted, and every Q-Channel request is denied.
     - high
     - The host can halt any ring before its next dispatch, then abort it.
     - ``cmd`` bench ``test_stranded_consumer``, top-level case ``faults_2``.
   * - R3
     - The synchronized Q-Channel request and a doorbell write land in the same cycle. Idle is
       judged from the old tail, the block accepts, and the posted job never runs.
     - high
     - On a request the register port closes to new transfers, part-way transfers finish, and
       idle is judged one cycle later.
     - ``pwr`` bench: ``qreq_n`` falling from four cycles before to two after a doorbell
       write, and between its AW and W. Top-level case ``qch_doorbell_race``: ``qreq_n``
       falling from four cycles before to three after a doorbell write and between its AW and
       a W six cycles later, each answer checked against the cycle the write was taken and
       the job checked to complete.
   * - R4
     - The top-priority scratchpad port finds its bank in the second cycle of another port's
       read-modify-write, loses its turn as the pointer rotates, and the pattern repeats. The
       wait is unbounded.
     - high
     - The top port's banks are reserved, no read-modify-write is granted on the banks of the
       next port in turn, and the pointer moves only on a grant or an idle top port. The rule
       on the next port's banks was dropped later, since the bound does not need it (P2): a
       turn holder refused in the first cycle of its turn is promoted and ranks first in the
       second. With the request queues and eleven ports the bound is 21 cycles at the queue
       head and 43 from a push.
     - ``spm`` bench worst-case phase, which holds one port exactly 21 cycles at its queue
       head (43 from its push) behind read-modify-writes and checks every grant of it, and
       ``make formal-spm_arb`` (both bounds proved by k-induction at 4, 20 and 36 banks).
   * - R5
     - S3 = 1 and a descriptor waits on (S3, 1) twice, or a dispatch and a host delta of -1 meet
       on S5 = 1. Each check passes alone and the counter wraps to 255.
     - high
     - A semaphore named twice makes the descriptor invalid. Each semaphore has one combined
       update per cycle, hardware first.
     - ``cmd`` bench ``test_sem_edges``, ``test_sem_dispatch_race``,
       ``test_sem_completion_race`` and ``test_duplicates``, top-level case ``faults_6``.
   * - R6
     - A GEMM with K = 32 on the small build finishes a tile every 4 cycles, but its write-back
       needs 8 grants, and the third tile overwrites the first.
     - high
     - acc returns a credit per free tile buffer, and opf starts a tile only against a credit.
     - ``acc`` bench one-block tiles under a slow scratchpad, top-level case ``gemm_edges``
       (14 back-to-back GEMMs of K = 32 and K = 1 against DMA traffic on the same banks).
   * - R7
     - In the E2M1 dual mode rows 0 and 16 share one A bus with one scale. Row 16 gets row 0's
       scale.
     - high
     - The A bus carries two scales, and the engine reports two results.
     - ``dpe`` bench dual mode with distinct scales, top-level cases ``gemm_pairs_e2m1`` and
       ``gemm_edges``, ``top_large`` case ``large_gemm``.
   * - R8
     - The vector unit stores to 0x4000 and then loads from 0x4000. The store loses its bank to
       DMA traffic, the load is granted first and returns old data.
     - medium
     - The vector unit holds a load while any earlier store awaits a grant.
     - ``vpu`` bench: a store then a load of the same words while the write port is held
       back, and a load then a store.
   * - R9
     - The quantizer writes 64 blocks and up to 64 partial scale words per 32 x 32 tile through
       a one-word port and runs at a quarter of its read rate.
     - medium
     - A wider write port and a K-block-major scale layout, so a tile's scales are whole words.
       C6 later split the port in two.
     - ``qnt`` bench throughput cases, one source pair per cycle with every request granted.
       ``make test-top`` cases ``quant_rate_fp32`` (0.997 sustained), ``quant_rate_e2m1``
       (0.501 against 0.5) and ``quant_rate_dma``. BF16 in a dense layout sustains 0.728 in
       ``quant_rate_bf16`` (known issues), and 1.000 with its banks apart.
   * - R10
     - A packed FP4 store whose row starts at bit 4 must write the whole first byte and
       destroys the other nibble.
     - medium
     - Packed stores must start every row on a byte boundary, else the descriptor is invalid.
       Loads accept any offset.
     - ``dma`` bench INVALID rules, including a packed FP4 store at nibble 4 checked to make
       no traffic.
   * - R11
     - Two rings fail close together and the second error code overwrites the first.
     - medium
     - Error registers per ring.
     - ``cmd`` bench ``test_two_ring_errors``, top-level case ``faults_3``.
   * - C1
     - A ring of 8 with an 8-record completion queue. The host posts 16 descriptors before it
       reads any record, and records 8 to 15 overwrite records 0 to 7.
     - high
     - The completion queue has a host read count (``CQ_HEAD``). A record slot is reserved
       before a descriptor is taken, and the ring waits while none is free.
     - ``cmd`` bench ``test_cq_full``, top-level cases ``faults_5`` and ``ring_sync_fence``.
   * - C2
     - D1 fails and halts the ring. The host decides to resume, but before its write arrives D2
       also fails. The resume releases the ring and a later load reads stale data.
     - high
     - A per-ring error count. A resume carries the count the host has seen and is refused
       with SLVERR if it differs.
     - ``cmd`` bench ``test_second_error``, top-level case ``faults_4``.
   * - C3
     - The prefetch of descriptor 6 gets DECERR while descriptor 5 waits on a semaphore. Where
       resume continues, and whether 6 ever completes, was not defined.
     - high
     - The fetch error stays with descriptor 6. It completes with FETCH_DECERR when it reaches
       the head, the ring halts, and resume continues with descriptor 7.
     - ``cmd`` bench ``test_fetch_error``, top-level case ``faults_4``.
   * - C4
     - The last descriptor is a SYNC with an interrupt. In the next cycle rings are empty and
       no AXI transaction is outstanding, but the record is still on its way to the DMA. A
       Q-Channel request is accepted and the record is never written.
     - high
     - Idle also requires that no completion is pending, from a job's end or a SYNC's dispatch
       until its record's response, signals and interrupt status are done.
     - ``pwr`` bench: a completion pending with everything else quiet is denied. Top-level
       case ``qch_completion_pending``: requests 0 to 24 cycles after a SYNC's descriptor
       arrives, several of them before its record's address goes out, all denied, with every
       record and interrupt delivered.
   * - C5
     - Only one aligned 512 x 512 x 512 GEMM runs on the large build, so two-word write-back
       with a partial mask, FP6 unpacking across 64-byte beats and the 32 x 16 E2M1 tile never
       run there.
     - medium
     - Unit benches of dma, acc and spm run at both builds, and a short top-level set runs on
       the large build.
     - ``dma``, ``acc``, ``spm``, ``opf`` and ``qnt`` benches run both builds. ``top_large``
       cases ``large_gemm`` and ``large_dma``, and the GEMM, quantizer and job graph cases of
       the test plan's section "Large build".
   * - C6
     - The quantizer sends a row block and a column block on one two-word write port with one
       address. On the large build with outputs at 0x0000 and 0x1000 both words always fall in
       the same bank, so the request can never be granted whole.
     - medium
     - Two one-word quantizer write ports, one for rows and one for columns, each with its own
       address and grant. The arbiter had ten ports, eleven since the operand fetch's scale
       port (R14).
     - ``spm`` bench (ten ports), ``qnt`` bench (two write ports), top-level case
       ``gemm_edges_quant``.
   * - R12
     - A pruning QUANT of a 1,000 x 512 weight writes its metadata K-block-major at a legal
       stride of 4,000 bytes. The last row tile (rows 992 to 1,023, pad from 1,000) writes four
       whole words per K block, 96 bytes of which belong to rows 0 to 23 of the next K block, and
       the next sparse GEMM pairs those rows' kept elements with the wrong A positions.
     - high
     - Metadata in groups of 32 rows with K inside each group. The stride is a multiple of 128
       bytes and at least 128 times the number of K blocks, or the descriptor is invalid (256
       bytes and an even number of 128-byte units since row M1).
     - Top-level cases ``sparse_pairs_*``, ``sparse_edges`` and ``sparse_prune_chain`` on both
       builds (``_large``), with N = 40, 9 and 33 and several K blocks, bit-exact against the
       model, and ``sparse_invalid`` with a stride below the limit. The model's
       ``test_sparse.py`` breaks each rule once.
   * - R13
     - ``VLD v2,[B]`` then ``VST v1,[B]``. With a request queue per port the load waits in the
       read queue behind a DMA turn, the store wins its banks first, and the load returns the
       new data.
     - high
     - The vector unit also holds a store while any of its earlier loads awaits its grant,
       counted with the read port's grant pulse.
     - ``vpu`` bench cases ``load_then_store_read_held`` (read grants held back while the write
       port is free) and ``store_then_load_write_held`` (R8 the same way), the vector unit
       checker's ``a_write_after_loads`` and ``a_read_after_stores``, and top-level cases
       ``vector_load_store`` and ``vector_store_load`` on both builds (``_large``), with DMA
       loads and stores streaming through the same banks.
   * - R14
     - A 512-cube sparse MXFP8 GEMM on the large build with 16 x 32 tiles puts 32 element, 16
       metadata and 16 scale requests on the B port in 64 grid cycles, so B is urgent most of
       the time and the DMA loses about one cycle in five.
     - high
     - The operand fetch reads every scale through a one-word port of its own (S), and the
       metadata of two K blocks is one 8-word read. The B port then needs 40 of 64 slots.
     - The S port: ``opf`` bench, ``spm`` bench (eleven ports), ``make formal-spm_arb`` and
       ``make formal-spm_queue`` with eleven ports, ``make perf-spm`` with the grid and DMA rates
       judged. The sparse half: the ``opf`` bench measures a sparse MXFP8 job at 1,023 grid
       issues in 1,023 cycles on both builds with compressed rows read 16 K blocks at a time,
       and ``make perf-dram-sparse`` and ``make perf-spm-sparse`` give the rates from DRAM and
       beside the DMA (performance document).
   * - R15
     - A request pushed just before its staging buffer becomes urgent stays non-urgent at the
       queue head and can wait the full bound while the urgent one behind it is invisible, so
       the grid stalls. A threshold large enough to prevent it makes the operand fetch urgent
       almost always.
     - medium
     - Urgency is a live registered level per operand fetch port, and the scratchpad applies it
       to whatever request of that port is at the queue head.
     - ``spm`` bench urgency rounds (a head that turns urgent while it waits, and one urgent
       from its push), the operand fetch checker's urgency properties, ``make perf-spm``.
   * - R16
     - A both-axes pruned pass writes columns from the pruned tile, but a column-only pass had no
       pruning, so a single pass could not equal two passes.
     - medium
     - Pruning is a property of the tile. With the flag, a column-only pass writes the dense
       quantization of the row-pruned tile.
     - Top-level cases ``quant_prune`` and ``quant_prune_large`` (each both-axes pass against
       its two single passes), the ``qnt`` bench's both-axes groups and the model's
       ``test_sparse.py``.

Budgets rechecked without a fault: MACs per cycle per format, fixed-point widths per format
pair, macro shapes, outstanding bursts against 80 cycles of latency, scratchpad bandwidth, the
four-cycle accumulate loop and the RTL size. The 80% utilization of a 512 x 512 x 512 GEMM fed
from DRAM holds only when loads, compute and stores overlap (strictly serial jobs reach about
72%), so the utilization test uses such a job graph. The MXFP4 energy target depends on the
accumulator's share of busy power, which has to be measured.

Ring tail, quantizer scale side and grid decode stage
-----------------------------------------------------

Three later changes had the same review: the rule that refuses a ring tail moved behind the
descriptors already fetched, the scale word that travels beside an element word on the
quantizer write ports (with the scratchpad capture registers loading on the request valid),
and the grid's decode and distribution stage.

.. list-table::
   :header-rows: 1
   :widths: 5 35 8 30 22

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - T1
     - Ring 1 is halted with head 13, tail 20 and an abort accepted up to 20. Once the abort
       has taken 13 to 15, the host writes ``RING_TAIL`` = 16, which passes the fetch-count
       check. The abort still runs to 20, so the head ends past the tail and the ring seems to
       hold 65,532 descriptors.
     - high
     - A tail write is refused with SLVERR while the ring is aborting.
     - ``cmd`` bench ``test_tail_abort`` (the abort is held part-way by a full completion
       queue while the tail is written).
   * - T2
     - The prefetch proof assumed a tail that only moves forward, so it said nothing about the
       new rule or the race between the tail check and a descriptor read.
     - medium
     - The proof harness moves the tail as the register rule allows, backwards included.
     - ``make formal-cmd_fetch`` proves by k-induction that no descriptor at or past the
       tail is read, with tail writes in either direction judged as the register rule does.
   * - T3
     - A QUANT with ``row_scale_addr`` = 0x020000 (element store) would now write its scale
       words into the scale store at 0x100000, over another matrix's scales, because the
       scale side always writes the scale store.
     - medium
     - A QUANT is invalid when an enabled element output starts in the scale store or a
       scale output starts in the element store. Each output then stays in its store.
     - ``qnt`` bench cases with the row elements in the scale store and the column scales in
       the element store (INVALID, no access).
   * - T4
     - E2M1 blocks are half words, so with a power-of-two row stride every block of a tile
       falls in one bank and each holds it a second cycle for the merge. The port then takes
       one block every two cycles, not one per cycle.
     - low
     - None in the design. The interface specification states the E2M1 rate.
     - ``make test-top`` case ``quant_rate_e2m1``: BF16 to E2M1 on both axes, every block of a
       tile on one bank of its port, 0.501 source pairs per cycle sustained against 0.5.
   * - T5
     - The row and column scale outputs of one QUANT name the same word, so which value
       survives depends on other traffic on that bank.
     - low
     - The outputs must not overlap each other or the source, and overlapping bytes are
       undefined.
     - Rule in the interface specification. Nothing to test, because the bytes are undefined.
   * - T6
     - The format and phase bits of the control word now reach every decoder lane in the
       decode cycle, about 512 loads a bit on the large build, against the 151-load path that
       missed by 205.5 ps before.
     - medium
     - None needed after measurement. The decoders and the per-row control registers meet the
       clock on both builds.
     - ``make synth-dpe`` (+321.1 ps) and ``make synth-dpe SYNTH_BUILD=large`` (+272.4 ps).
   * - T7
     - MXINT8 by E5M2 with +inf in phase 0 and -inf in phase 2 must give NaN, but the text did
       not say that the phases' special values are merged.
     - low
     - The numerics specification states the merge over the four phases.
     - ``dpe`` bench MXINT8 special beats: opposite infinities at elements 0, 16 and 31, an
       infinity times zero and a NaN, each in another phase, for MXINT8 against E4M3 and E5M2.

Vector unit redesign
--------------------

The change of the vector unit to BF16 at full rate, a function unit and a reduction unit of
their own, four register-file write ports and a separate scalar stage had the same review.

.. list-table::
   :header-rows: 1
   :widths: 5 35 8 30 22

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - V1
     - ``VLD v1`` is granted, the unit is reset before the data returns, and a job taken in the
       first cycle after the reset loads v1 again. The old response lands in v1 with no pending
       bit to guard it.
     - high
     - The unit has no reset of its own. ``rst_n`` also resets the scratchpad and the command
       unit, so no response is owed after it, and the unit's tag line is reset, so a response
       without a tag is never written. The checker asserts that every response matches a tag.
     - ``vpu`` bench cases ``reset_mid_run`` (resets 3, 40 and 150 cycles into a loop of
       ``VLD``, ``VEXP2``, ``VRCP`` and ``VST``) and ``reset_in_flight`` (resets with
       functions and reductions in flight), each followed by a program load in the first cycle
       the unit is ready.
   * - V2
     - 64 independent ``VEXP2`` measured from the first issue to the last write take
       256 + latency cycles, so 8 results per cycle can never be reached.
     - medium
     - The rate is taken between the first and the last write of the stream, and the latency
       is stated on its own (vector unit specification, Rate).
     - Not written yet: the unit bench does not measure the rate.
   * - V3
     - ``VLD v1, s3, ...`` with an address outside the element store, then ``VEXP2 v2, v4``. With
       the address check in the scalar stage, the ``VEXP2`` issues before the fault is known.
     - medium
     - The address is read and checked at issue. Only the increment moves to the scalar stage,
       and the drain before completion waits for that stage too.
     - ``vpu`` bench cases ``fault_address`` and ``fault_in_flight`` (a bad ``VLD`` behind a
       ``VEXP2`` and a ``VRSUM`` in flight, with a ``VST`` after it). The assertion
       ``a_nothing_after_fault`` of ``czn_vpu_chk`` runs in every case.
   * - V4
     - In BF16 a lane computes 0x7F00 x 0x3F00 + 0 in one half and 0x0080 x 0x3F00 + 0x8000 in
       the other. A split significand path alone cannot give both results, because each half
       needs its own exponent, alignment, normalization and special cases.
     - medium
     - Only the multiplier array is shared. The upper half uses the FP32 datapath rounded at
       eight bits, and the lower half has its own exponent, special-case, alignment, adder,
       normalization and rounding logic (``czn_vpu_fma_low``).
     - ``vpu`` bench cases ``bf16_vadd``, ``bf16_vsub``, ``bf16_vmul``, ``bf16_vfma`` and
       ``bf16_forms``.
   * - V5
     - ``VEXP2 v2, v1`` writes v2 in cycle W. If the pending bit clears in W, ``VADD v3, v2, v2``
       issues in W and reads the old v2.
     - low
     - The bit clears on the clock edge that writes the register, so the reader issues in
       W + 1. A set and a clear of one register never meet, because the destination of an
       issuing instruction must have no pending write.
     - Assertions ``a_write_pending``, ``a_set_apart_from_clear`` and ``a_set_only_when_clear``
       of ``czn_vpu_chk`` in every ``vpu`` bench case. The ``softmax`` case reads every
       function and reduction result right after it is written.
   * - V6
     - ``SLI s5, 0`` then ``LOOP s5`` around ``VEXP2``. If the zero test moves with the scalar
       adder to the next stage, the body's first instruction issues before the skip is known.
     - medium
     - The loop registers, the zero test and the back edge stay in the issue stage. ``LOOP``
       reads its count at issue and waits a cycle when the instruction before it writes that
       scalar register.
     - ``vpu`` bench case ``loops`` (zero-trip loops and nested loops with a shared end).
   * - V7
     - ``VCVTF`` with ``b`` set could be read as illegal, ignored, or a widening of BF16 lanes
       32 to 63. ``VMAX.b`` of 0x7FC0 and 0x3F80 could return either operand.
     - low
     - ``b`` set is illegal on every instruction without a BF16 form, ``VCVTF`` included.
       Min and max of a NaN give 0x7FC0 in BF16 as they give 0x7FC00000 in FP32.
     - ``vpu`` bench cases ``fault_address`` (``VEXP2`` and ``VRSUM`` with ``b`` set),
       ``fault_in_flight`` (``VRSQRT`` with ``b`` set), ``bf16_forms`` and ``convert_classes``
       (``VCVTF`` with ``b`` set).
   * - V8
     - The scoreboard invariant (one write per register in flight, no write without a pending
       bit, no two ports on one register) has no check.
     - low
     - Concurrent assertions in ``czn_vpu_chk`` for each of these, for the function and
       reduction unit handshakes and for a job that completes with work in flight, and a
       formal proof of the three at the issue stage, with the write units as a harness.
     - Every ``vpu`` bench case and every top-level case that runs a VECTOR job, and
       ``make formal-vpu_scoreboard``.
   * - V9
     - Level-1 ops of a reduction in cycles 0 to 7, each later op as soon as its pair is ready,
       adders of four stages. The unit shared by levels 4 and 5 is needed at offsets 15, 19
       and 23 by one reduction and at 23 by the next, taken 8 cycles later.
     - medium
     - A fixed slot table (levels at slots 0 to 7, 11 to 18, 22 to 25, 31 to 32 and 41, the
       write in slot 47, units of five stages behind an operand register). The shared unit's
       slots 31, 32 and 41 meet when two reductions are 1, 9 or 10 cycles apart, so issue is
       held 1 to 7, 9 and 10 cycles after a reduction, and the reduction checker asserts one
       op per unit per cycle.
     - The reduction stream of the ``vpu_func`` bench, ``vpu`` bench case
       ``rate_reductions``.
   * - V10
     - ``VRCP`` of 0x00400000 (2^-127) taken as m = 1.5 gives about 2^127 / 1.5 instead of
       2^127. ``E mod 2`` is -1 for E = -3 with a truncating mod.
     - medium
     - A subnormal input is normalized first (E = -127 - lz, with lz the leading zeros of its
       fraction field), and d is bit 0 of E in two's complement.
     - ``make model-test`` (``test_every_input_class_within_two_ulp`` against NumPy float64),
       the ``vpu_func`` bench (bit-exact against the model, subnormal inputs included), ``vpu``
       bench cases ``transcendental_vrcp`` and ``transcendental_vrsqrt``.
   * - V11
     - ``VEXP2`` of -2^-149 gives g = 1 - 2^-149, which needs about 158 bits of fixed point to
       be exact, and the plan left the handling of tiny inputs open.
     - medium
     - An input with magnitude below 2^-25 returns 1.0, which is the correctly rounded value.
       Otherwise g is formed from floor(x * 2^31) with the bits below 2^-31 dropped, and the
       specification states the error this adds.
     - ``make model-test`` (``test_exp2_within_two_ulp`` against NumPy float64), the
       ``vpu_func`` bench (bit-exact against the model), ``vpu`` bench case
       ``transcendental_vexp2``.
   * - V12
     - A quadratic fitted as a Taylor polynomial at each interval's left end errs by 7.9 ulp
       for ``VRCP`` and up to 19.7 ulp for ``VRSQRT`` before rounding.
     - low
     - Coefficients through three nodes near the Chebyshev nodes (1/16, 1/2 and 15/16 of each
       interval), generated by ``rtl/vpu/gen_func_tables.py``.
     - ``make model-test`` (``test_rcp_within_two_ulp`` and ``test_rsqrt_within_two_ulp``
       against NumPy float64).

Grid engine details
-------------------

The details of the grid change that the first reading did not see (per-side shift masking,
slices cleared when they fall out of use, MXINT8 phase sums in carry-save form) had a review of
their own. Every case below is a block the ``dpe`` bench drives with its result checked bit for
bit against the reference model, so the faults were found in the wording, not in the grid.

.. list-table::
   :header-rows: 1
   :widths: 5 35 8 30 22

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - G1
     - The rule "every nonzero product of a one-slice pair has a shift below eight" is false
       for the product: E3M2 by E3M2 reaches 12. Masking the high bits after adding the two
       shifts would give 3.0625 for 0x1F times 0x1F instead of 784.
     - high
     - The specification states the rule per side (every element's shift is below eight) and
       that the product shift may reach 12. The engines mask each side.
     - ``dpe`` bench largest-magnitude beats of every format pair, E3M2 by E3M2 and MXINT8
       by MXINT8 included.
   * - G2
     - An E5M2 block of 57,344 times 57,344 followed with no idle cycle by an all-zero E2M3
       block: one set of live flags cannot clear the unused slices at both sum stages.
     - high
     - None in the grid, whose sums pass bit for bit at every change of pair.
     - ``dpe`` bench: every beat runs twice back to back with random pair changes, a reset in
       the traffic and random idle cycles, and each result is checked.
   * - G3
     - Unused slices held at zero would turn a negative narrow sum (E2M3 -1.0 times 1.0)
       into a large positive one if all 72 bits were read.
     - medium
     - The specification states that the sum is sign-extended from the top of the highest
       slice the pair uses.
     - ``dpe`` bench random and cancellation beats of the one-slice pairs.
   * - G4
     - MXINT8 by E5M2 with +inf in phase 0 and -inf in phase 2 must give NaN. Flags taken
       from phase 3 alone would give a finite value.
     - high
     - The specification states the merge of the four phases' special values. See T7.
     - ``dpe`` bench MXINT8 special beats (T7).
   * - G5
     - A bubble between MXINT8 phases could add a phase twice or drop the carried sum.
     - medium
     - None in the grid, whose phase registers load only on valid control words.
     - ``dpe`` bench: random idle cycles between MXINT8 phases (the bench fails unless at
       least one such bubble ran), each block checked.

Command unit clock gates
------------------------

The clock gates inside the command unit (descriptor slots, engine job queues, job tag table
and completion queues) were read as a diff by a reviewer who had no part in writing them,
looking for a write or a pop that could happen with a gate closed. The gates keep every flop's
own enable, so a gate can only lose an update, never make one.

.. list-table::
   :header-rows: 1
   :widths: 5 35 8 30 22

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - K1
     - An engine takes a job from its queue in a cycle with no push. A gate opened by pushes
       alone would leave the read pointer behind, and the engine would get the same job twice.
     - high
     - Each queue's gate opens on a push, on a pop (valid and ready), and in the first cycle
       after reset. The checkers assert in every cycle that a push or pop sees its gate open.
     - ``cmd`` bench and every top-level case (``queues_clocked`` in the dispatch and
       completion checkers, also proved in ``make formal-cmd_order``), and the shadow level
       of each queue.
   * - K2
     - The FIFO raises its accept flag in the first cycle after reset. With the gate closed
       in that cycle the queue would refuse every job after a reset.
     - high
     - The enable holds a term that is set until the first clock after reset
       (``queue_live_q`` in dispatch, ``cmd_live`` in the completion unit).
     - ``cmd`` bench reset in mid-traffic, top-level case ``graph_random_1_reset``.
   * - K3
     - The proofs take a pass-through model of the gate, because the solver does not take a
       clock made by logic, so no proof covers the gates themselves.
     - medium
     - None in the design. Shadow copies on the free-running clock (slots, tag table, queue
       levels) compare every read in simulation.
     - ``cmd`` bench and top-level cases. Planted gate faults on a slot, a table entry and a
       queue were each caught by its shadow check.
   * - K4
     - A gate enable that depends on an engine's ready input puts a path from another unit
       into the gate's latch.
     - low
     - None needed. ``make synth-cmd`` meets 400 MHz with 26.9 ps, and its worst path is a
       data path, not a gate enable.
     - ``make synth-cmd``. Not yet timed in a layout of cmd with the gates.

Scratchpad client request stages
--------------------------------

To take the scratchpad arbiter's same-cycle grant out of the whole-build critical paths, the
operand fetch (A and B), the DMA load writes, the acc write-back and the quantizer source reads
now drive their requests from flops. The operand fetch keeps a request register that is worked
out a cycle ahead and hands its staging buffer back four issues before the end of a chunk
instead of three. The other three clients send their requests through a ``czn_skid`` register
slice. A reviewer who had no part in the change read the diff of the six RTL files and their
checkers against the scratchpad and ordering rules of the interface specification, and worked
the cases below through it cycle by cycle. On the change, ``make test-opf``, ``test-dma``,
``test-acc`` and ``test-qnt`` (every seed) and thirteen top-level runs were run in the
simulator and passed: ``graph_random_1_reset``, ``mlp_step_reset``, ``vector_reset_reset``,
``faults_1``, ``faults_2``, ``gemm_edges``, ``gemm_edges_quant``, ``gemm_pairs_e2m1``,
``quant_source_align``, ``qch_gemm_deny`` and ``qch_completion_pending``, and on the large
build ``large_gemm`` and ``large_dma``. We read the logs of the unit and whole-build synthesis
runs made on the change, and ran ``make synth-czn_npu_small`` on this change and the command
unit change below merged together (two threads). Coverage, mutants, the utilization runs and
the DMA burst proof were not run for the review. Probes of the review were made on copies of
the change, are named in the rows, and are not part of the project. A later step, which keeps
the quantizer's walk position in a register and its head tag in a slice, was read and run
separately (S11). The operand fetch's last edits touch comments only.

The vector unit and the dma store engine later went the same way. The vector unit's load
and store queues each feed a ``czn_skid`` whose output drives the port, and a request in a
slice counts as waiting for the ordering hold at issue. The store engine's read request
leaves through a ``czn_skid`` whose grant starts the response tag, a skipped word of a failed
job waits until that slice is empty, and a second slice gives the burst splitter a registered
ready from the burst queue. A reviewer who had no part in these changes read the diffs of
``czn_vpu_lsu``, ``czn_dma_spm_rd`` and ``czn_dma_store`` and their checkers against the
Scratchpad arbitration, Ordering, Reset and LOAD and STORE sections of the interface
specification and the Memory access and Microarchitecture sections of the vector unit
specification, and worked the cases below through them cycle by cycle. Two timing changes of
the vector lanes made on the same branch were read as well (S18). On copies of the changes,
``make test-vpu`` (seeds 1 to 9) failed only the four rate checks of the known-issues list,
and ``make test-vpu_func`` (three seeds), ``make test-dma`` (seeds 1 to 8), ``make lint`` and
``make elab`` passed. So did the top-level runs ``vector_fp32``, ``vector_functions``,
``vector_bf16``, ``vector_reductions``, ``vector_faults``, ``vector_reset_reset`` and
``mlp_step_reset``, and on the large build ``vector_large``, on the vector unit change, and
``faults_1``, ``ring_dma_faults``, ``graph_random_1_reset`` and on the large build
``large_dma`` on the dma change. Synthesis, coverage, mutants and the formal targets were not
run for the review. Probes were made on copies of the changes, are named in the rows, and are
not part of the project. S23 is older than these changes and was found while working the
abort case.

.. list-table::
   :header-rows: 1
   :widths: 5 35 8 30 22

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - S1
     - B's request for rows 2 and 3 waits at the port behind a DMA write while A reloads, so
       B's preferred stream flips from even to odd rows in that cycle. If the new candidate
       reached the port, the grant would serve another address than the one whose response
       details enter the read pipe.
     - high
     - None needed. The fetch register loads only when it is empty or granted
       (``next_ready``), each ``czn_skid`` changes its output register only on a grant
       (``out_load``), and the response details are taken from the register at the grant.
     - ``a_a_request_held`` and ``a_b_request_held`` (``opf`` bench), ``a_spm_wr_held``
       (``dma`` bench, address only), ``a_request_held`` (``acc`` bench), and the
       scratchpad's ``a_valid_held`` on every port and field in the top-level runs.
   * - S2
     - A two-block MXFP8 chunk hands its staging buffer back at the issue of block 0, slot 3
       (cycle t, four issues left). The next chunk's first request enters the register in
       t + 1, is granted in t + 2 at the earliest, and its data is written at the end of
       t + 6. The old chunk's last read is at the end of t + 4.
     - high
     - None needed. A chunk never stalls once it has started (``running_q`` in
       ``head_ready``), so the margin is two cycles, as it was before the change. With the
       release seven issues ahead the ``opf`` bench fails on a wrong A scale, and with six it
       passes (probes repeated for the review).
     - ``make test-opf`` and the top-level GEMM runs listed above.
   * - S3
     - ``RELEASE_AHEAD`` is a fixed 4 and S2 holds only while it is at most
       ``SPM_RD_LATENCY`` + 2. A scratchpad read latency of 1 would let a new chunk's data
       land before the old chunk's last read.
     - low
     - None yet. A check at elaboration, or a release point worked out from
       ``SPM_RD_LATENCY``, would keep the rule when the latency changes.
     - Not yet covered. An overwrite shows as wrong data in the ``opf`` bench.
   * - S4
     - The quantizer's writer stalls with eight reads outstanding and a ninth read in the new
       slice. If its tag were queued at the grant, the data queue could be offered a word it
       has no room for, and read data cannot be refused.
     - high
     - None needed. The tag is queued when the read enters the slice (``issue``), and a read
       enters only while the tag queue has room, so reads in the slice and in flight never
       exceed its eight entries. The data queue is as deep.
     - ``outstanding`` bound in ``czn_qnt_chk`` and the ``qnt`` bench.
   * - S5
     - A load in slot 1 gets SLVERR. Its last good word waits in the write slice while the
       scratchpad serves the operand fetch, and the next word is poisoned and ends the job.
       Dropping it at once reports the job done before its last write is granted. The
       previous RTL could also drop a job's last word in the cycle of another job's final
       grant, which gave one done for two jobs.
     - high
     - Fixed in the change. A poisoned word is dropped only when the slice is empty
       (``slice_empty`` in ``czn_dma_spm_wr``), so no grant falls in the cycle of a drop.
     - ``dma`` bench ``test_error_tail``: a 17-burst load that gets SLVERR on its first
       beat, so that only its last one-beat burst is synthetic, with write grants at 15%. The
       case fails unless exactly 16 bursts issue. It had 18 bursts until the S23 fix, which
       also makes a 17th burst held in the splitter synthetic. ``czn_dma_spm_wr_chk`` asserts both rules
       in every run. With the drop made to ignore the slice in a copy of the RTL, the case
       fails on both builds with "failed load done with writes of its job still waiting".
   * - S6
     - Two single-tile jobs with one row each (M = 1) follow each other. Job 1's last row is
       granted and its done waits because the command unit holds ``cmd_acc_done_ready`` low.
       Job 2's last row is granted from the new stage w3 and overwrites the done tag, so job 1
       never completes.
     - high
     - None needed. ``last_pending_q`` is set when a job's last row leaves w2 and cleared when
       its done is taken, and another job's last row waits in w2 while it is set
       (``w2_hold``). With ``w2_hold`` forced low the ``acc`` bench fails on a done for the
       wrong job (probe repeated for the review).
     - ``a_done_held`` in ``czn_acc_chk``, ``make test-acc``.
   * - S7
     - A reset arrives while the DMA slice holds two words, the quantizer has a read in its
       slice and four in flight, and a job's last row waits in w3. A slice left full would
       present a stale request after the release, and a tag queue out of step with the data
       would pair a word with the wrong tile.
     - high
     - None needed. Every slice's valid flags, the fetch register's valid, ``part_q``,
       ``last_pending_q``, ``meta_valid_q`` and the quantizer's queues are reset, and the
       scratchpad drops its reads in flight in the same reset. ``czn_skid`` holds its ready
       low in the cycle the reset is released.
     - Top-level runs ``graph_random_1_reset`` and ``mlp_step_reset`` (a reset in
       mid-traffic, then a job in the first cycle after it). Their Verilator runs, known
       failures before the change, were not run for the review.
   * - S8
     - A quantizer job of 1,024 source pairs with its read port always granted. A slice
       whose ready waited on its own output would lose a cycle on every request.
     - medium
     - None needed. ``czn_skid`` passes a word every cycle with a registered ready, and the
       fetch register reloads in the cycle of its grant.
     - ``qnt`` bench (1,024 pairs in 1,024 cycles), ``opf`` bench.
   * - S9
     - B's grant reaches A through ``other_reload`` and picks A's stream, its next request and
       ``chunk_ready``, which pops A's chunk queue. A's chunk queue head also reaches B's
       stream choice through ``fetch_next_group``.
     - medium
     - None needed after measurement. After the grant there is one select for the stream and
       one for the request before the flops, and the second path does not pass the arbiter.
       ``make synth-opf`` on the change meets 400 MHz by 125.4 ps. In whole-build synthesis
       no failing path passes through these clients' ready, both on the change alone
       (worst -176.1 ps, inside cmd) and merged with the command unit change (worst
       -188.6 ps, inside qnt from the unpacker to the row maximum). The opf's own worst
       path meets by 222.4 ps in the merged run.
     - The logs and path reports of the designer's runs, and the merged
       ``make synth-czn_npu_small`` run for the review.
   * - S10
     - From idle, the matrix path's clock gate stays open after the GEMM job handshake
       (cycle t) only through the power unit's hold of ``HOLD_CYCLES`` (4), because no busy
       or pending term is set while the walk checks the job (t + 1) and pushes the first
       chunk (t + 2). The fetch register now loads at the end of t + 3, one cycle later than
       the old combinational request, so the hold must be at least 3 where 2 was enough.
     - medium
     - None yet. The design works with one cycle to spare, from a hold that was sized for the
       scratchpad read pipeline. Counting a walk that is not idle or a chunk queue that is not
       empty as matrix activity would take the start-up off the hold.
     - Top-level GEMM runs from idle. A probe of the review with ``HOLD_CYCLES`` at 2 hangs
       ``gemm_mxfp8_basic`` on the change and passes it on the previous RTL, and at 3 both
       pass. Not yet covered by a check of its own.
   * - S11
     - A later step of the change moves the quantizer's head tag into a ``czn_skid`` and cuts
       the tag queue to six entries. If a read's data reached the data queue's head before
       its tag reached the slice output, the pair would take the previous tile's tag, and if
       the queue and slice held fewer tags than reads in flight, a read could have no room.
     - high
     - None needed. A tag is queued when its read enters the request slice, at least five
       cycles before its data, and the tag slice passes one tag a cycle, so the tag always
       waits at the output first. Six queue entries and two slice entries match the eight
       data entries.
     - ``make test-qnt`` (1,024 pairs in 1,024 cycles, both seeds) and the top-level runs
       ``mlp_step_reset``, ``gemm_edges_quant`` and ``quant_source_align`` on the later step.
   * - S12
     - A ``VST`` of some words is followed by a ``VLD`` of the same words while the write
       port is granted in 8% of cycles (``store_then_load``). The store moves from the store
       queue into the write slice and waits there, so the queue is empty. If issue looked at
       the queue alone, the load would be sent, could be granted first, and would return the
       old data.
     - high
     - None needed. ``stores_waiting`` includes the slice's output valid, and a ``czn_skid``
       holds a word only while its output is valid, so the flag covers both entries. The load
       issues in the cycle after the store's last grant and reaches the port two cycles
       later. With the slice term taken out of ``stores_waiting`` in a probe,
       ``store_then_load`` read 25 to 29 wrong words on each of three seeds and
       ``a_read_after_stores``, ``a_write_after_loads`` and ``a_write_seen_waiting`` fired.
       ``a_memory_order`` did not, because it reads the same flags as issue.
     - ``vpu`` bench ``store_then_load`` and the port order assertions of ``czn_vpu_chk``.
   * - S13
     - A ``VLD`` waits in the read slice while the read port is granted in 8% of cycles
       (``load_then_store``), and a ``VST`` over the same words follows. If the store were
       sent while the load waits, the load could return the new data.
     - high
     - None needed. ``loads_waiting`` includes the read slice's output valid. A probe
       without that term failed ``load_then_store`` with 12 to 16 wrong words on each of
       three seeds, and ``a_read_after_stores``, ``a_write_after_loads`` and
       ``a_read_seen_waiting`` fired.
     - ``vpu`` bench ``load_then_store`` and the port order assertions of ``czn_vpu_chk``.
   * - S14
     - A load at an address that is not a multiple of 128 takes two requests. Its first
       half waits at the port for the longest wait while its second half sits in the skid
       register and the next load is in the queue. If the response tag were taken from the
       queue head, or at slice entry, the two halves and the next load would be paired with
       the wrong data or register.
     - high
     - None needed. The tag travels through the slice with its request and enters the delay
       line at the grant, ``load_part_q`` and the program counters move when the slice takes
       a request, and the slice changes its output only on a grant.
     - ``vpu`` bench ``unaligned_tails`` and every case's program load,
       ``a_response_expected``, ``a_read_held`` and ``a_write_held``.
   * - S15
     - A run's last ``VST`` is still in the write slice when ``END`` issues, or a program
       load has reads in the read slice. Reporting the job done before the last store is
       granted, or before the last program word is written, would let a job ordered behind
       it by a semaphore read stale data.
     - high
     - None needed. The drain waits for the memory side to be idle, which now includes both
       slice valids, and the done follows two cycles after the last grant, as it did before.
       A program load ends on the count of words written, which come four cycles after
       their grants.
     - ``a_idle_ports`` and ``a_busy_with_job``, the ``vpu`` bench, and the top-level
       ``vector_*`` runs, whose DMA STOREs wait on the vector jobs' semaphores.
   * - S16
     - A reset arrives with a request in each of the vector unit's slices and a job is
       offered in the first cycle after the release. A slice left valid would present a stale
       request, and a slice that accepted in the release cycle would break the reset rule.
     - high
     - None needed. ``czn_skid`` resets its valids and holds its ready low in the release
       cycle, the queues refuse pushes in that cycle, the job port is not ready then, and
       the scratchpad drops its reads in flight in the same reset.
     - ``vpu`` bench ``reset_mid_run`` and ``reset_in_flight``, and the top-level runs
       ``vector_reset_reset`` and ``mlp_step_reset``.
   * - S17
     - Streams of independent functions or reductions, each followed by stores, with the
       ports always granted. A slice whose ready waited on its own output would halve the
       port rate.
     - medium
     - None needed. The slice passes a request every cycle. The sustained rates stay at
       8.000 results and 0.125 reductions per cycle, and the latency-inclusive figures move
       from 271 to 272 and from 557 to 558 cycles, as the documents say. Every load's data
       and every turn between loads and stores now comes a cycle later, which no stated
       target covers. The whole ``vpu`` bench takes 39,377 cycles on seed 1 against 37,045
       on the previous RTL.
     - ``make test-vpu`` (rate cases).
   * - S18
     - The lane now registers operand classes and compare outcomes in stage 1 and picks the
       special or simple result in stage 2, and the function unit inverts a negative exp2
       operand in stage 2. A term registered under the wrong stage enable, or a sign taken
       from the wrong operand, would change result bits.
     - high
     - None needed. Read against the previous RTL, and compared with it in a probe that
       runs the old and new ``czn_vpu_lane`` and ``czn_vpu_func_lane`` side by side on
       random stage enables and inputs weighted to special values and exact exp2 operands:
       10 million cycles, no difference. Planted faults in the old copies (inf minus inf,
       ``VMAX`` of ordered pairs, the exp2 increment) showed in 26 to 5,360 cycles of
       200,000. A fourth, the infinite addend taken unmasked, did not show, because it
       changes only the low half, which the BF16 split mode takes from the low lane. The
       probe is not a proof.
     - ``make test-vpu_func``, the arithmetic cases of the ``vpu`` bench and the top-level
       ``vector_*`` runs.
   * - S19
     - A store's slot fails (scratchpad grants at 80%) while a read of its source waits in the
       request slice. If the skipped word entered the tag pipe in the cycle of that read's
       grant, the pipe would take one entry for two words, and the data path would run a word
       short, so the next job's first word would fill the failed job's last beat or the
       engine would hang.
     - high
     - None needed. A skipped word waits until the slice is empty (``slice_empty``), so no
       grant falls in its cycle. With that wait removed in a probe, ``a_skip_behind_reads``
       fired on all four seeds while the bench's own data and record checks still passed,
       so the assertion is what covers this case.
     - ``a_skip_behind_reads`` in ``czn_dma_spm_rd_chk``, ``dma`` bench ``test_errors``.
   * - S20
     - On the large build a scale-store word is read as two one-word requests, and the lower
       half waits in the slice while the upper half waits in the skid register. Split and
       upper flags taken at slice entry would pair halves wrongly once grants and skips mix.
     - high
     - None needed. Both flags travel with the request and enter the tag pipe at the grant,
       and a split read that has sent its lower half finishes before skipping starts.
     - ``dma`` bench ``test_scale_rows`` on the large build, ``a_rsp_expected``.
   * - S21
     - Contiguous store at full rate. Read credits are taken when a request enters the slice
       and come back when the response FIFO pops, so with the slice a credit is now held
       seven cycles where it was held six.
     - low
     - None yet. Eight credits leave one to spare. In probes the store ran at 1.000 beats
       per cycle with ``RSP_DEPTH`` at 7 and at 0.858 with 6, where the previous RTL still
       ran at 1.000 with 6. Working ``RSP_DEPTH`` out from ``SPM_RD_LATENCY`` (latency plus
       three, plus a spare) would keep the rate if the read latency grows.
     - ``dma`` bench ``test_full_rate`` (1.000 beats per cycle on both builds).
   * - S22
     - A reset arrives with a read in the store's slice and a burst in the splitter's slice,
       and jobs are offered in the first cycle after the release. A store job also reaches
       its last beat while a read of it is still in the slice.
     - high
     - None needed. Both slices reset their valids and refuse input in the release cycle,
       and ``slice_empty`` is low then, so no skipped word issues. The job's last beat needs
       the word still in the slice, and the done waits for the last beat and every B.
     - ``dma`` bench ``test_reset`` and top-level ``graph_random_1_reset``.
   * - S23
     - Older than these changes. A 40-burst store whose first burst gets SLVERR on B, with
       DRAM latency 80. When the error arrives, 16 writes are outstanding, two bursts wait in
       the store's AW slice, and the splitter's burst register holds a third, all marked real
       when they were loaded. All three go out after the error response (19 AW of the job in
       all), where the interface specification allows at most two. Only the failed job's own
       destination, which is undefined, is written.
     - medium
     - Fixed after the review. The splitter's burst register and its two-entry request
       slice turn a held burst synthetic in the cycle its slot's error flop is set, a burst's
       entry reaches the beat router or beat source only as its request leaves, and the write
       and read muxes hold job requests while a job's error response waits in their B or R
       slice, so only the two bursts in the mux's AW or AR slice can follow the error out, on
       the store and the load alike.
     - ``dma`` bench ``test_error_stop``: a 40-burst store and a 40-burst load whose first
       burst gets SLVERR, then the same with DECERR, at 80 cycles of latency and no
       backpressure. The case counts the job's AW (or AR) handshakes in the cycles after its
       first error response and fails above two. It gives none on the store and the load.
       ``test_error_stalls`` runs a failing store and a failing load of 16 to 28 rows of
       1 KiB at odd offsets with an error page, beside good jobs and command traffic, under
       AW, W and AR stalls of up to 8 cycles (30%) and random latency, and fails when either
       presents more than two bursts after the cycle following its first error response.

Semaphore decode and accumulator normalization
----------------------------------------------

Two timing changes had the same review. In the command unit the written semaphore is decoded
one-hot with the write address, and its count, signal and waits are picked by AND-OR, with a
one-hot select kept beside each ring's head waits. In the acc loop the stop at the smallest
normal exponent is read from a mask of the sum, and the sticky bit is formed from the leading
and trailing zero counts. A reviewer who had no part in them read the diffs of the register
file, the semaphore unit, the fetch and dispatch stages and the loop against the Semaphores and
Registers sections of the interface specification and the accumulation rules of the numerics
specification. ``make test-cmd`` (8 seeds), ``make test-acc`` (3 seeds), ``make
formal-cmd_regs`` and ``make formal-cmd_order`` were run on the change and passed. The new
misaligned-write check was also run against the previous RTL, where it fails. The ring decode
and the split descriptor and record address adds of the same change were read and found equal
to the old logic by hand, and have no row. NaN, infinity and the overflow to infinity are
decided outside the changed normalization, and the equivalence proof named in A1 covers them
too. The merged whole-build synthesis run named in S9 was also read for the paths of these two
changes. A later step that writes the completion table from a register was read and run
separately (K10). K5 is a fault that the designer found and fixed.

.. list-table::
   :header-rows: 1
   :widths: 5 35 8 30 22

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - K5
     - ``SEM[3]`` is 0 and the host writes 1 to 0x008E with every strobe set. The port
       answered SLVERR and the count still became 1, so a waiter could start early.
     - high
     - Fixed. The semaphore decode taken with the write address requires address bits [1:0]
       to be 0 (``aw_sem_q``), and the update requires that decode.
     - ``cmd`` bench ``test_registers`` (misaligned semaphore write, count read back). Run
       against the previous RTL it fails with the count at 1.
   * - K6
     - ``SEM[3]`` is 0 and the host writes 1 at byte offsets 1 and 3, then with ``wstrb``
       0111 and 0000. Each write must answer SLVERR and leave the count alone.
     - medium
     - None needed. ``aw_sem_q`` and the full-strobe term of ``regs_sem_write_valid`` refuse
       them.
     - Not yet covered by the bench, which tries offset 2 and a partial strobe on
       ``IRQ_ENABLE`` only. A probe with these four writes passed ``cmd`` seed 1 and was not
       kept.
   * - K7
     - The host writes ``SEM[1]`` (0x0084) and then ``RING_BASE_HI`` of ring 1 (0x0144). The
       write select decodes bits [5:2] of every address, so it points at semaphore 1 again.
       In another case a ring's head is reloaded and its wait select keeps the old head's
       semaphore, so a dispatch takes its wait from the wrong count.
     - high
     - None needed. Every use of the write select sits behind ``aw_sem_q``, which needs the
       semaphore page, and the head's selects load in the same cycle and from the same slot
       as its waits.
     - ``address_decode`` in ``czn_cmd_regs_chk`` (also proved in ``make formal-cmd_regs``)
       and the head select compare in ``czn_cmd_fetch_chk``, in every ``cmd`` seed.
   * - K8
     - ``SEM[4]`` is 0 and a completion signals 1 in the cycle the host writes -1, which must
       be accepted with the count left at 0. ``SEM[2]`` is 254 and a completion signals 1 in
       the cycle the host writes +1, which must be refused with the count still going to 255.
     - high
     - None needed. The host's sum takes the written semaphore's count, signal and waits by
       its select, and a refused write stores that semaphore's hardware result. Since the
       staged host write, each count picks its next value from its own candidates
       (``update``), the written one included.
     - ``cmd`` bench ``test_sem_race_limits`` and ``test_sem_completion_race``, whose offset
       sweeps fail unless both outcomes occur. ``make formal-cmd_order`` proves that the
       hardware result and every accepted host result stay within 0 to 255.
   * - K9
     - Whole-build synthesis of this change merged with the request stage change. The
       semaphore update from a ring's head waits to the counts misses 400 MHz by 152.6 ps
       (176.1 ps before this change), although ``make synth-cmd`` on the change meets by
       139.0 ps.
     - medium
     - None yet. The dma unit, whose RTL is the same in both whole-build runs, has its worst
       path at +112.2 ps in one and -79.2 ps in the other, so differences of this size
       between whole-build runs are not yet a measure of a fix.
     - ``make synth-czn_npu_small`` on the two changes merged, run for the review (worst
       -188.6 ps). Not yet met.
   * - K10
     - A later step of the change writes the completion table entry a cycle after dispatch
       from a register. A job dispatched in cycle t whose completion is granted in t + 1
       would read the table entry before it is written and report the tag's previous job.
     - high
     - None needed. A completion of the tag held in the allocation register reads that
       register instead of the table (``alloc_valid_q`` and ``alloc_tag_q`` in the completion
       unit), and the table has no other reader.
     - ``make test-cmd`` on the later step, 8 seeds. Whether a run reaches a completion in
       the cycle after its dispatch was not checked.
   * - A1
     - The accumulator is +0 and the block value is 3 x 2^-150. The result is subnormal, so
       the shift must stop at biased exponent 1 and rounding to nearest even gives
       0x00000002. A mask one bit off from the leading-zero count would shift one place too
       far or too short.
     - high
     - None needed. The stop applies exactly when the top exp + 1 bits are zero, which is the
       old test that exp is below the leading-zero count for every exponent, negative ones
       included, and the stopped shift is the same.
     - ``make test-acc``. For the review the new loop was also proved equal to the previous
       one with Yosys's equivalence passes (2,546 of 2,546 points). That proof is not part of
       the project.
   * - A2
     - Two sums after the shift: an exact tie (guard bit set, nothing below it), which
       rounds to even, and a tie plus one bit at the top sticky position, which rounds up. A
       sticky test one place high rounds the first up, one place low rounds the second to
       even. A zero sum must never set the sticky bit.
     - high
     - None needed. The lowest set bit lands in the sticky field exactly when the trailing
       zeros plus the shift are at most ``STICKY_TOP``, and a zero sum counts the whole
       window as trailing zeros.
     - ``make test-acc``. A probe with ``STICKY_TOP`` one higher fails all three seeds, and
       the equivalence proof of A1 finds it too.
   * - A3
     - In the same merged whole-build run, the normalization path from ``sum_l2`` to
       ``rounding_l3`` misses 400 MHz by 142.2 ps, against 135.5 ps without the change,
       although the designer's ``make synth-acc`` on the change meets by 215.9 ps.
     - medium
     - None yet. See K9 on the spread between whole-build runs.
     - ``make synth-czn_npu_small`` on the two changes merged, run for the review. Not yet
       met.

Staged semaphore increments
---------------------------

The completion unit registers a granted completion once more (``granted_q``) before its
issue stage, and the semaphore unit decodes that register's signals into one increment per
semaphore (``increment_q``), loaded with ``issue_q`` and held while it holds. A reviewer who
had no part in the change read the diff of ``czn_cmd_cpl``, ``czn_cmd_sem``, the checker and
the formal harnesses against the Semaphores, Completion, SYNC and FENCE, Errors and Reset
sections of the interface specification, and the command unit's idle judgment. On a copy of
the merged tree ``make test-cmd`` (8 seeds), ``make formal-cmd_order``, ``make
formal-cmd_tags`` and the top-level cases ``qch_completion_pending`` and
``graph_random_1_reset`` were run and passed. The copy was then given counters that change no
logic. One fault was planted in it and run with and without the new assertion, and the
formal copy of the assertion was renamed to try the fix of K11. Synthesis, the whole build,
the other formal configurations and the other top-level cases were not run for the review.

.. list-table::
   :header-rows: 1
   :widths: 5 35 8 30 22

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - K11
     - The record queue is full, so ``issue_q`` holds completion A while completion B waits
       in ``granted_q``. A copy of the completion unit that loads the increments whenever
       ``granted_q`` is valid (``cpl_sem_load = granted_valid_q``) would apply B's signals
       with A's record. ``make formal-cmd_order`` still passes on it, because the filter
       ``*tag*`` of both proof tasks also removes ``formal_staged_increments`` ("staged"
       contains "tag"), and no other harness instantiates the semaphore unit. The property
       is therefore proved nowhere.
     - low
     - The formal copy is renamed ``formal_increments_held``, so that no filter matches it.
       With that name the review's copy proved it by k-induction in both the ``sem`` and
       ``stable`` tasks, and the planted fault failed induction in both. Simulation already catches the fault:
       ``staged_increments`` fails ``cmd`` seeds 1 and 2, and with that assertion off the
       bench's end-of-test semaphore check fails seeds 1 to 4.
     - ``make formal-cmd_order`` once renamed. ``cmd`` bench in every seed, which holds an
       issued completion behind a full record queue with another one granted 212 to 442
       times per seed.
   * - K12
     - A SYNC is dispatched in cycle t. The interface specification says it completes with
       status OK in that cycle and its signals are applied then. The RTL adds them in the
       cycle its record is issued, which was t + 2 at the earliest before this change and is
       t + 3 now (the cmd seeds give 3 to 15 cycles). Nothing starts early, because
       dispatch only ever sees the counts after the issue, but the sentence cannot be
       verified as written. The change note in the results also says that the only change
       at the ports is one more cycle between an engine's done report and its record write,
       though SYNC, FENCE, head failures and aborts move by a cycle too.
     - low
     - The SYNC rule of the interface specification now says that a SYNC's signals, like
       every descriptor's, are added in the cycle its record is issued, three cycles after
       its dispatch at the earliest, and the results say that every record, direct ones
       included, is written a cycle later.
     - Not a test. Measured in the ``cmd`` bench on the review copy. The old figure of two
       cycles comes from reading the previous pipeline.
   * - K13
     - The test plan says ``test_alloc_bypass`` sees 16 to 18 completions per seed that are
       granted in the cycle after their dispatch. With the change the grant waits on room in
       ``granted_q`` instead of ``issue_q``, the grants shift, and seed 7 now gives 19 (18
       before) and seed 2 gives 18 (17 before). The test still passes, since it only needs
       one.
     - low
     - The test plan gives 16 to 19.
     - ``make test-cmd``, ``test_alloc_bypass`` log line.

Scratchpad operand precedence
-----------------------------

The bank arbiter was changed so that the operand fetch ports win their bank conflicts: a
non-operand port ranks ahead of them only in the second cycle of its own turn or after it has
waited two cycles, and the rule that kept read-modify-writes off the next turn holder's banks
was dropped to shorten the ready path. A reviewer who had no part in the change read the plan
against the requirements, the architecture, the scratchpad sections of the interface
specification and the arbiter, its proof and the worst-case phase of the ``spm`` bench. The
plan's cases (the review R4 trace of 19 cycles, a turn holder refused by an operand port, a
held bank and an operand claim in the same turn) were worked by hand against the rules. The
reviewer simulated, proved and synthesized nothing. The age limit was added after the review,
in answer to P1. A second reviewer, also with no part in it, then worked the age limit and
the pairwise ranking through cycle-by-cycle cases on a probe bench of the arbiter alone, ran
``make formal-spm_arb`` and ``make test-spm`` on a copy, and tried the fix of P5 and a planted
fault (P7) on copies (P5 to P7). The turn rule that the bound rests on did not change.

.. list-table::
   :header-rows: 1
   :widths: 5 35 8 30 22

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - P1
     - The performance target holds while the DMA streams at full rate, but only the grid's
       utilization was measured. With the operand ports always ahead, a DMA port needing one
       grant a cycle loses every conflict outside its own turn, so the utilization could be
       met by dropping the target's condition.
     - medium
     - The utilization run now counts the job data beats on R and W over the span. The DMA
       fell from 0.906 to 0.627 beats per cycle each way. A non-operand port that has waited
       two cycles now ranks ahead of the operand ports, which gives 0.681 at 99.36%. Full
       rate is still not reached, which the known issues list.
     - ``make perf-spm`` (both figures), ``c_aged_over_operand`` and the ``spm`` bench's
       precedence phase, which checks every grant of A and the DMA write port against a model
       of the rules.
   * - P2
     - Pointer on the quantizer read port, which is granted, the DMA write port next with one
       of its banks held, and a vector store asking for a read-modify-write on the other. The
       old rule kept the store off the bank, and the DMA write port was granted in the first
       cycle of its turn. Without the rule the store is granted and the DMA port waits a
       cycle, so dropping the rule does not only add grants.
     - low
     - None in the design. The interface specification says that a read-modify-write of a
       later port can cost the next turn holder the first cycle of its turn. The bound does
       not need the rule.
     - A cover of ``make formal-spm_arb`` (a new turn holder that waited in the cycle before
       refused on a bank merged off turn in that cycle), reached in step 5 and unreachable in
       30 steps with the old rule put back in a copy of the arbiter. The wait bound of the same
       proof, and the random phases of the ``spm`` bench. No directed simulation case.
   * - P3
     - The bound was proved with 4 and 20 banks only, not with the 36 of the large build.
     - low
     - A third proof task with 36 banks.
     - ``make formal-spm_arb``, task ``prove_large``.
   * - P4
     - A GEMM with small K, where the accumulator's write-back now loses bank conflicts to its
       own job's operand reads.
     - low
     - None needed. The write-back ages after two cycles and keeps the bound of 19, and the
       credit rule of R6 keeps the tile buffers safe whatever the wait.
     - Top-level runs ``gemm_edges``, ``gemm_mxfp8_basic`` and ``graph_random_1_reset``.
   * - P5
     - Three ports on one bank rank in a cycle, so the bank stays idle although all three can
       use it. A asks for banks 0 to 7 every cycle, and the DMA write and DMA read ports each
       ask for bank 0 again in the cycle after each grant. With the pointer on an idle port,
       the fresh DMA write port is nearer than the aged DMA read port and ranks ahead of it,
       the aged DMA read port ranks ahead of A, and A ranks ahead of the fresh DMA write port.
       Each is blocked by the next, and nobody is granted on bank 0. In steady state every 11
       cycles give DMA write 4 grants, DMA read 1, A 1 and leave 5 idle. Over 220 cycles bank 0
       was idle in 100 cycles with a request waiting, and A was granted 21 times against 79
       for DMA write. No wait passed 11 cycles, so the bound of 19 holds.
     - medium
     - None yet. Ranking the non-operand ports by age before distance, with the turn holder
       still first, makes the ranking a total order outside the turn holder. On a copy it
       proved with 4 banks and cut the idle cycles of the case from 100 to 20, but its
       20-bank proof had not finished after 15 minutes, the worst-case schedule of the
       ``spm`` bench must be rebuilt for the new order, and its effect on ``make perf-spm``
       was not measured, so it was not taken. Listed in the known issues.
     - A probe bench of the arbiter alone and an extra bank assertion in a copy of the
       checker, which fails in the 4-bank proof at step 5. Not a committed test.
   * - P6
     - The interface specification gives A's share under the age limit only against one other
       port (2 of every 3 cycles). With a DMA write and a quantizer row write with a partial
       mask both streaming on A's bank, each ages within two cycles, and A is granted only on
       its own turn (20 grants in 220 cycles).
     - low
     - None in the arbiter. Giving A more than its turn against several aged ports would
       undo the age limit (P1). The shares are listed in the known issues.
     - Probe runs of the arbiter alone. No committed test.
   * - P7
     - The proof checks that no non-operand port is granted over an eligible operand port, but
       not why an operand port was refused. A copy of the arbiter in which every non-operand
       claim blocks A passes the 4-bank proof and every checker assertion, and only the
       precedence phase of the ``spm`` bench fails on it.
     - low
     - None yet. An assertion of the refusal reason (a claim by the turn holder, an aged port
       or the other operand port ranked ahead) would close it, with the bank assertion of P5.
       Listed in the known issues.
     - ``make test-spm``, precedence phase (all three seeds fail on the planted copy).

Double-buffered transposer
--------------------------

Transposed jobs ran at 0.19 of the AXI data rate, because the transpose buffer filled and
then drained, and every row segment went out as a one-beat burst. The redesign cuts a job into
tiles of four E x E element blocks (E elements to an AXI word), E rows of four words on a
LOAD and 4E rows of one word on a STORE, so every DRAM row or column segment is a four-beat
burst and every scratchpad access a whole word. Two tile buffers in RAM take turns, and a
corner turn in flops transposes one block at a time, after the RAM on a LOAD and before it on
a STORE. A reviewer who had no part in the plan read it against the requirements, the
architecture and the LOAD, STORE, error and ordering rules of the interface specification, and
read the transposer, decoder and engine RTL it replaces. The rates were recomputed from the
plan's own figures. Nothing was simulated, proved or synthesized for the review. No high fault
was found. The review also worked the corner turn with edge rows and edge columns, the read of
a buffer in the cycle before the fill writes it again, destination order, completion, the
early release of a job's settings, errors and reset, and found them sound. On the change,
``make test-dma`` (four seeds, both builds), ``make lint``, ``make elab``, ``make
formal-dma_bursts_bmc``, ``make formal-dma_ports``, the top-level runs ``ring_dma_faults``,
``faults_1`` to ``faults_6``, ``graph_random_1_reset`` and, on the large build,
``large_dma``, and ``make synth-dma`` on both builds were run and passed. Coverage, mutants,
``make pnr-dma`` and the load engine miter of mutant row 11 were not run.

.. list-table::
   :header-rows: 1
   :widths: 5 35 8 30 22

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - X1
     - Rows shorter than four AXI words stay far below half the AXI rate. A row-major
       scale table of 512 rows of 16 bytes is one short burst per row, and so is FP32 data
       with 64-byte rows on the large build. A LOAD whose scratchpad columns are not aligned
       to the AXI word needs two partial writes per word.
     - medium
     - None in this change. Coalescing contiguous DRAM rows into one run needs a second
       DRAM-side walk that cuts bursts across rows while the data path keeps its row
       framing. The interface specification states the shapes for which the rate holds, and
       the known issues list the others.
     - The scale-table figure printed by ``make test-dma`` (``transposed scale table
       load``). No target is checked for these shapes.
   * - X2
     - The 1-byte LOAD and STORE on the large build pass only because the measured job grew
       from 32 KiB to 64 KiB. At 32 KiB the first tile's fill and the last tile's drain
       (16 KiB each) bring the LOAD to about 0.497.
     - medium
     - The measure is fixed in the specification: a job of 64 KiB in 256 rows from hand-over
       to done, and the sustained rate (a 128 KiB job of 512 rows less the 64 KiB job), both
       checked against 0.5. A 32 KiB job of 128 rows is printed beside them, and the
       specification says that smaller jobs are slower.
     - ``make test-dma``, ``test_transpose_rate``, on both builds and every seed.
   * - X3
     - A transposed STORE issues the AWs of its first tile at once, and their W data exists
       only once the tile is full, up to 256 source rows later on the large build. All 16
       write slots and the W channel are then held, so a completion record waits some 340
       cycles. An untransposed LOAD behind a transposed one waits for the transposer to
       empty, and its R beats hold ``rready`` low for descriptor fetches too.
     - low
     - None in this change. Nothing hangs and no rule is broken. Holding a tile's AWs until
       the tile is full needs a credit per tile between the transposer and the AW path.
       Listed in the known issues.
     - Not covered by a check of its own.
   * - X4
     - The plan named no synthesis or layout run although the unit missed at the large size,
       and it adds eight macros and two wide gathers.
     - low
     - ``make synth-dma`` is run on both builds. The RAM output goes straight into a queue
       register on both sides (the turn queue on a LOAD, the output queue on a STORE), so no
       gather follows the macro in the same cycle. The small build's layout passes in its
       second run, with a macro column per engine, after the first failed global routing.
     - ``make synth-dma``, ``make synth-dma SYNTH_BUILD=large`` and ``make pnr-dma``
       (results document).

Quantizer write queues
----------------------

A BF16 tile to a whole-word format needs one read, one row write and one column write every
cycle, so each bank conflict among the quantizer's own three ports cost the job a cycle. The
change puts an out-of-order queue in front of each write port (32 slots for rows, 16 for
columns, each with an age matrix). Every cycle a queue picks its oldest block whose banks the
quantizer's reader will not use in the next cycle, and the column queue also keeps off the row
queue's pick. The pick goes through a ``czn_skid`` slice, so both write ports are driven from
flops. To meet 400 MHz the RTL then went beyond the plan in five places, which were not part of
the review. The writers keep off the bank pair of the walk's next read, which the reader keeps in
a register, whenever the reader may issue, so they guess that the read at the port now is
granted, where the plan also blocked the read at the port. The reader issues from a registered
copy of the tag queue's room. The column queue keeps a bit for each pair of its slots and the
row queue's slots that says whether their banks meet, so the row queue's pick is only looked up
at the end of the cycle. The order rules (job end, scale words) are worked out a cycle ahead,
which is safe because a slot's elders only leave, and a scale word leaves its queue a cycle after
its block is picked, which the one-cycle-old rules allow. A wrong guess costs a cycle only when
another client holds the reader back. Bound checkers compare the registered pair and room with
the values they stand for, and check every pick against the exact rules, in every simulation. The plan, with the bank pattern of the dense BF16 case worked cycle by cycle, was given to
a reviewer who had no part in it, together with the requirements. The reviewer read the
quantizer's RTL, ``czn_skid``, the arbiter and the model's QUANT, wrote two small cycle models of
the queues, and found no high or medium fault. The plan was fixed for both findings before the
RTL was written. ``make test-qnt`` (both seeds), the top-level runs ``quant_rate_fp32``,
``quant_rate_bf16``, ``quant_rate_e2m1``, ``quant_rate_dma``, ``gemm_edges_quant``,
``quant_source_align``, ``mlp_step``, ``mlp_step_reset``, ``graph_random_1`` to ``3``,
``graph_random_1_reset`` and, on the large build, ``mlp_step_large`` pass on the change.

The write queues as built, with the timing changes made after the plan's review, then had a
review of their own by a second reviewer with no part in them (Q3 to Q7). It read the diff of
the quantizer against the QUANT, scratchpad arbitration and ordering rules of the interface
specification, ran ``make test-qnt`` and the top-level ``quant_rate_bf16`` case on a copy, and
made three planted faults in the queue and a bench probe that resets with full queues, all on
copies. No synthesis, layout or formal run was made for it.

.. list-table::
   :header-rows: 1
   :widths: 5 35 8 30 22

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - Q1
     - Two dense BF16 jobs back to back, the second with its source at 0x1C0. Job A's last row
       blocks (bank 15) wait for the reader, which is already on banks 14 and 15 for job B's
       first tile, and job B's blocks wait behind A's last block. The row port idles for some
       20 to 30 cycles and job A completes about 25 cycles late. No data fault or hang.
     - low
     - Fixed in the plan. Every read tag and queued block carries the reader's job bit, and a
       block keeps off the reader's banks only while the reader reads its own job. Blocks of a
       job whose reads have all issued go to the arbiter at once.
     - The back-to-back batches of ``make test-qnt`` (random grants) and the assertion
       ``assert_pick_oldest`` in ``czn_qnt_wqueue_chk``. No top-level span times two jobs
       back to back, because no target covers it.
   * - Q2
     - The plan called two writes of one output "different words". E2M1 blocks of tiles 2c
       and 2c + 1 share a word, and an output with a zero stride, or larger than its store,
       writes one word several times, where the walk order used to decide which block stays.
     - low
     - The interface specification says that the order between writes of one output is free
       because their bytes are disjoint (E2M1 halves are merged in the bank), and that bytes
       one output writes more than once are undefined. The model marks them undefined.
     - Model test ``test_quant_output_over_itself_is_undefined`` (``make model-test``).
       ``quant_rate_e2m1`` runs E2M1 on both axes in a separate layout only.
   * - Q3
     - The scale word leaves its queue a cycle after its block is picked, so the word at the
       head is the picked block's own only because the next block with a scale word cannot be
       picked in the next cycle. No assertion states this. On a copy with the order rules
       taken from the same cycle, a block with a scale word went out with the previous tile's
       scale word, ``make test-qnt`` failed on data (512 and 448 errors), and no assertion
       fired.
     - low
     - ``assert_scale_apart`` in ``czn_qnt_wqueue_chk`` now checks that no block with a scale
       word is picked while a scale pop is pending. On a copy with the order rules taken from
       the same cycle it fired in both seeds of ``make test-qnt`` (and ``assert_stage_banks``
       with it, since the staged block then carried the wrong scale word).
     - ``assert_scale_apart`` in every run, the data compare of the ``qnt`` bench and the
       top-level quantizer cases.
   * - Q4
     - ``assert_pick_oldest`` checks the pick only when the oldest slot is itself free to go.
       On a copy whose queue only ever takes its oldest valid slot (in order), every assertion
       passed and only the rate cases of the ``qnt`` bench failed (0.878 to 0.985 pairs per
       cycle). A copy that takes the lowest free slot fires the assertion.
     - low
     - None yet. An assertion that the picked slot is the oldest free one, and that a free
       slot is picked whenever the slice can take it, would cover every run. Listed in the
       known issues.
     - ``make test-qnt`` rate cases, which grant every request at once.
   * - Q5
     - ``assert_scale_beside`` and ``assert_pick_when_ready`` in ``czn_qnt_wqueue_chk``
       restate how their signals are built and can never fire.
     - low
     - None yet. ``assert_scale_apart`` (Q3) checks the rule behind the first where it is
       made. Listed in the known issues.
     - None needed.
   * - Q6
     - A wrong guess of the reader's next bank pair also comes from the quantizer's own E2M1
       half-word blocks: a block granted as a read-modify-write holds its bank in the next
       cycle, when the read at the port may be on the pair that nothing kept the block off.
       Nothing is lost, and the rate is met with the outputs apart from the source.
     - low
     - None in the design. The known issue on the write queues beside other clients names
       this as a second way to lose a cycle.
     - ``quant_rate_e2m1_shared`` (known failure). No case times FP32 to E2M1 with its
       outputs on the source's banks.
   * - Q7
     - The span figures of ``quant_rate_bf16`` in the performance document were one cycle off
       on the merged RTL (1,674, 1,650, 1,669 and 642 cycles against 1,673, 1,649, 1,668 and
       641). The sustained figures matched and every span was within its allowance.
     - low
     - The performance document gives the figures of the merged RTL.
     - ``make build/test/top/run_quant_rate_bf16.result``.

Vector unit fetch queue
-----------------------

The vector unit's program memory address was formed in the cycle of the issue decision (the
branch to a loop start, the loop count, the sequential step and the restart behind a ``LOOP``
all hung on ``fire``), and in the whole small build that path missed the clock. The front end
is a stage of its own (``czn_vpu_fetch``). The macro address comes from a fetch address
register, and each read is decided from registers: a read is made while the issue register, a
two-entry fetch queue and the read in flight leave room for its instruction. Back edges are
taken at the read, as before. The loop registers are loaded by a narrow form of the ``LOOP``
issue, made of the same terms as ``fire`` for a ``LOOP``. The change moves cycles at the port
only around a ``LOOP``: a body entered with two or more instructions now starts in the cycle
after the ``LOOP`` (two cycles after it before), and the other entries start three cycles after
it. Job starts, back edges and the rate figures are unchanged.

The table lists the hazards worked through in its design, with the case that would fail
without each fix. The change then had a review by a reviewer with no part in it (next section).

.. list-table::
   :header-rows: 1
   :widths: 5 35 8 30 22

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - F1
     - A read is decided before the cycle's issue, so a stall at issue could leave an
       arriving instruction with no place to go.
     - high
     - The room counts the issue register, the two queue entries and the read in flight as
       they stand at the start of the cycle, three slots for one read a cycle.
     - Assertions ``queue_bound`` and ``room_for_reads`` in ``czn_vpu_fetch_chk``, every
       ``vpu`` case under random grants, ``loop_entries`` (functions holding issue).
   * - F2
     - The read made beside an arriving ``LOOP`` is of the next address. Had it advanced the
       fetch state, a back edge at that address would take a loop count before the ``LOOP``
       has issued.
     - high
     - A read beside an arriving ``LOOP`` or ``END`` changes neither the fetch address nor
       the loop registers.
     - ``vpu`` cases ``loops`` (shared ends, zero trips) and ``loop_entries``.
   * - F3
     - The word held on the macro output behind a ``LOOP`` is replaced by a later read, or is
       left over from a run that faulted, and the next job's first ``LOOP`` takes it.
     - high
     - The held flag clears when the run stops, on a program write, a job start and the
       ``LOOP``'s issue, and fetch makes no read while it is stopped.
     - Assertion ``body_word_kept``, ``vpu`` cases ``fault_*`` followed by further jobs.
   * - F4
     - A body that begins with ``LOOP`` or ``END``, taken straight to issue, would restart fetch
       behind an instruction that must stop it. A body of one instruction ends at its first
       instruction, so the read after it depends on the new count.
     - high
     - Only a body of two or more instructions whose first one is neither ``LOOP`` nor ``END``
       is taken from the held word. Every other entry reads again from the fetch address.
     - ``vpu`` case ``loop_entries`` (body beginning with ``LOOP``, with ``END``), ``loops``
       (bodies of one instruction), assertion ``loop_issue_alone``.
   * - F5
     - The narrow ``LOOP`` issue and ``fire`` disagree, so the loop registers change for a
       ``LOOP`` that faults or waits on a scalar write.
     - high
     - Both are formed from the same terms for a ``LOOP`` (no fault, no scalar hazard on the
       count register).
     - Assertion ``loop_issue_is_fire``, ``vpu`` cases ``fault_*`` (loop rule violations) and
       ``loops`` (a count written by the instruction before its ``LOOP``).
   * - F6
     - Fetch now runs up to three instructions ahead of issue, so it reads past entry 1,023 or
       past an ``END`` before issue gets there.
     - low
     - Such reads have no effect. The program counter keeps its top bit, so an instruction
       past entry 1,023 faults at issue as before, and an ``END`` stops fetch as it arrives.
     - ``vpu`` case ``fault_*`` (running off the program memory).
   * - F7
     - A reset with the queue full or a word held behind a ``LOOP``.
     - medium
     - Every control register of the stage is reset, and a job start empties the queue.
     - ``vpu`` cases ``reset_mid_run`` and ``reset_in_flight``, ``top`` case ``vector_reset``
       (run with ``reset_test``).

Vector unit fetch queue and staged ring heads, reviewed
-------------------------------------------------------

The fetch stage above and the staged ring heads of the command unit (each ring keeps its head
and the head plus one, a take copies the second into the first, and the upper half of the
sequence count is a lap count that steps a cycle after the head wraps, bypassed in that cycle)
were reviewed by a reviewer who had no part in either. The review read the diffs of
``rtl/vpu``, ``dv/vpu`` and ``rtl/cmd`` since the landing before them, ``czn_vpu_fetch`` and
``czn_cmd_dispatch`` with their checkers, the RAM wrapper, the project's fakeram7 model and the
platform's behavioural model of the same macro, the loop rules of the vector unit's
specification and the model's sequencer, and the cmd bench's ``test_tail_wrap``. Cases were
worked through by hand and written as bench cases where the existing ones missed them.
``make lint``, ``make elab``, ``make test-vpu`` (seeds 1 to 3), ``make test-vpu_func``,
``make test-cmd`` (seeds 1 to 8), ``make formal-vpu_scoreboard``, ``make formal-cmd_order``
and the top-level runs ``vector_fp32``, ``vector_functions``, ``vector_bf16``,
``vector_reductions``, ``vector_faults``, ``vector_reset`` (with ``reset_test``),
``ring_dma_faults``, ``ring_sync_fence``, ``ring_tail_back`` and ``faults_6`` pass on the
result, and ``make synth-vpu`` meets 400 MHz on it. No layout or coverage run was made for the
review, and of the mutants only row 31 was run.

.. list-table::
   :header-rows: 1
   :widths: 5 35 8 30 22

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - L1
     - ``LOOP s0, 3``, ``SADDI s8, s8, 1``, ``VBCS v0, s8``, ``LOOP s1, 2``, two ``VST``,
       ``END`` with s0 = 1 and s1 = 2. The second ``LOOP`` is the last instruction of the outer
       body and its body reaches past it, so the model ends the job with a fault (status 07)
       and no store. The unit completed with status 00 and wrote eight words. Fetch closes the
       outer loop as it reads its last instruction, so at issue the ``LOOP`` saw no open loop.
       A third ``LOOP`` at the end of an inner body with both loops on their last trip ran the
       same way. On a trip that turns round both fault correctly. The RTL before the fetch
       stage fails the same case, so the fault is older than the change.
     - medium
     - Each read carries a bit that marks it as made at the end of an open body, and a
       ``LOOP`` with that bit faults.
     - ``vpu`` case ``loop_at_body_end``, which failed on all three seeds before the fix, on
       the RTL before the fetch stage too, and passes after it.
   * - L2
     - A ``LOOP`` waits at issue behind a stream of ``VEXP2`` with its body word on the macro
       output and the macro not enabled. The project's fakeram7 model and the wrapper's flop
       form keep ``rdata``, but the platform's behavioural model of ``fakeram7_256x256`` drives
       ``rd_out`` to X in every cycle without ``ce_in``. The wrapper states no hold rule,
       though its select among stacked macros assumes one.
       With a model that changes its output in such cycles (a copy of the project's model),
       ``loops_random`` stores wrong words. The unit relied on the hold before the change as
       well, for the word that waited for a free issue register.
     - medium
     - None in the RTL. The hold is now asserted (``body_word_stable``), so a RAM model without
       it fails the bench, and the known issues list the rule. A macro that does not hold its
       output would need a capture register for the body word.
     - Assertion ``body_word_stable`` in ``czn_vpu_fetch_chk``, which fired 92 times in
       ``make test-vpu`` with the changed model on a copy.
   * - L3
     - A stall at issue of one, two or more cycles with the queue at every level, then a
       stream. The room counts the three slots as they stand at the start of the cycle, a
       stream keeps two in use and reads every cycle, and after a stall the queue drains
       with no lost cycle. A back edge is taken only at a read, which waits for room.
     - none
     - No fault found.
     - Assertions ``queue_bound`` and ``room_for_reads``, ``vpu`` cases ``loop_entries`` and
       ``loops_random``, the rate cases of ``make test-vpu_func``. None of the fetch checker's
       properties is in a proof.
   * - L4
     - The narrow ``LOOP`` issue against ``fire``, term by term. For a ``LOOP`` the fault terms
       are the program counter's top bit, ``b`` set and the loop rules, and the only hold is a
       scalar write of the count register, which is what the narrow signal uses.
     - none
     - No fault found.
     - Assertion ``loop_issue_is_fire`` in every ``vpu`` case.
   * - L5
     - A fault with a read in flight, a program load or job start after it, and a reset with a
       word held. The late arrival joins the queue, which the next job start empties before
       anything issues. A program write clears the read in flight and the held flag, and the
       flag also clears when the run stops. The unit has no job abort of its own, because a
       halted ring lets its dispatched jobs finish.
     - none
     - No fault found.
     - ``vpu`` cases ``fault_*`` followed by further jobs, ``reset_mid_run``,
       ``reset_in_flight``, ``loops_random`` (programs loaded over the same entries after
       each run).
   * - L6
     - A body of one, a count of zero, a nested ``LOOP`` or ``END`` as the first body word,
       and a ``LOOP`` at entry 1,023, whose body always reaches past the memory and faults. The
       read beside it wraps to word 0 and is dropped with the fault.
     - none
     - No fault found apart from L1.
     - ``vpu`` cases ``loops``, ``loop_entries``, ``fault_address`` and ``loops_random`` (24
       random programs with counts of 0 to 3, nested loops as first items and counts written
       just before their ``LOOP``). On a copy that takes a body of one from the held word,
       ``loops`` and ``loops_random`` fail.
   * - H1
     - Every ring size the registers allow, and a ring reconfigured, reset, resumed after an
       error or aborted. The head is a 16-bit count of takes that wraps at 2^16 whatever the
       size, and the size only masks the slot and the record room. Both head registers change
       only on a take (an abort's takes included) and on ``rst_n``, as the single count did
       before.
     - none
     - No fault found.
     - ``make formal-cmd_order`` (``formal_seq_kept`` and ``formal_next_head_kept``, proved by
       induction), ``make test-cmd``.
   * - H2
     - Takes at 0xFFFF and 0x10000 in consecutive cycles. The first loads head 0 and sets the
       wrap flag, and the second reads the lap through the bypass and loads it. The sequence
       count equals the number of takes in one induction step, given the staged head is the
       head plus one.
     - low
     - None needed in the RTL. No simulation took a descriptor in the bypass cycle or compared
       a record with a lap above 0, since ``test_tail_wrap`` withdraws 0x10000, so the cmd bench
       gained a test of it.
     - ``make formal-cmd_order``, ``cmd`` bench ``test_lap_bypass`` (seed 2), which fails on
       a copy without the bypass on the record of 0x10000 alone, and on a copy whose lap count
       ignores the wrap on the records of 0x10000 to 0x10002.
   * - H3
     - The wait check picks the count one-hot and compares once. This equals the old compare
       per semaphore whenever the select is one-hot, or zero with the wait disabled. Both come
       from the same slot entry.
     - none
     - No fault found.
     - Assertion ``head_selects`` in ``czn_cmd_fetch_chk``, ``formal_dispatch_waits_met``,
       ``make test-cmd``.
   * - H4
     - The ports and cycle timing. ``dispatch_ring_head`` is the head register, equal every
       cycle to the low half of the old count, and the job's sequence number equals the count
       of takes, so nothing changes at the ports or in cycle timing. The sequence number now
       passes a 16-bit increment and a select from registers before the winner's select.
     - none
     - No fault found.
     - ``make formal-cmd_order``, ``make test-cmd``.

Quantizer row queue stage
-------------------------

The designers' write-up comes first, and the review of the change by a reviewer with no part in
it follows, with its rows W1 to W5.

Before the change, both write queues picked in the same cycle and the column queue kept off the
row queue's pick, so the column queue's pick waited for the row queue's, and both waited for the
reader's bank pair. That chain was the worst path of the unit and failed in the whole build. Now
the row queue picks a cycle ahead of its port into a stage register (``g_stage.stage_q``) in
front of its request slice, and keeps the banks of the staged block in a register of their own.
Its pick keeps off the pair of the read that will be at the port when the staged block gets
there, which is the walk's read after next. Its banks reach the row queue in the registered bank
mask ``row_read_banks_q`` of ``czn_qnt``. The reader works
that pair out for each of the four ways its next read can step (half, row, tile column and tile
row), each from its registers alone, and picks by the step last, so the second step never waits
for the decode of the first. In the next cycle
the column queue picks as before, keeping off the reader's next pair and the registered banks
of the row queue's staged block, which enters the row port in the same cycle as the column pick
enters the column port. Neither pick waits on the other, and each depends on registers alone. The column queue's table of clashes between its slots and the row queue's slots
is gone. A row block now reaches its port one cycle later than before, so a job whose last block
is a row block completes a cycle later. Nothing else changes at the ports.

The hazards we considered, and what covers each:

* A staged block held while the row slice refuses it must not be lost or changed, and the row
  queue must not pick into a full stage. The stage takes a pick only when it is empty or moves
  on. ``assert_stage_hold`` checks that the staged block stays unchanged, and
  ``assert_stage_room`` counts the picks that the slice has not yet taken from the handshakes
  and checks that the stage holds exactly that many.
* The column queue must keep off exactly the banks of the staged block, its scale bank
  included. ``assert_stage_banks`` compares the registered banks with the banks worked out
  from the staged block's addresses in every cycle, and ``assert_pick_banks`` checks every
  column pick against them.
* A scale word travels with its block. It is read at the pick, as before, and waits in the
  stage beside its block, so the pop a cycle after the pick and the one-cycle-old order rules
  are unchanged. The job-end count is still taken at the port's grant, and the stage keeps the
  order of the picks.
* The pair after next must be the walk's read after next. ``assert_after_pair`` in
  ``czn_qnt_chk`` compares the register with the pair worked out from the walk registers in
  every cycle of a job but the first, in which it is stale by design. No block of a new job can
  be queued that early, and blocks of an older job do not steer around the reader.
* The stage holds one more block beside the queue's slots, so the row queue's room, which counts
  slots only, stays safe. A reset clears the stage's valid bit and its banks.

``make test-qnt`` (both seeds, both builds), the top-level runs ``quant_rate_fp32``,
``quant_rate_bf16``, ``quant_rate_e2m1``, ``quant_rate_e2m1_fp32``, ``quant_rate_e2m1_shared``
(a known failure, with the same figures as before), ``quant_rate_fp6``, ``quant_rate_int8``,
``quant_rate_dma``, ``gemm_edges_quant``, ``quant_source_align``, ``mlp_step`` and
``mlp_step_reset``, and on the large build ``quant_axes_large``, ``mlp_step_large`` and
``mlp_step_large_reset``, ``make lint`` and ``make elab`` pass on the change. The rates it gives
are in the performance document. No layout was run.

The row queue stage then had a review of its own by a reviewer with no part in it. It read the
diff of ``czn_qnt_wqueue``, ``czn_qnt_reader``, ``czn_qnt`` and their checkers with
``czn_skid``, the write-up above and the quantizer figures of the performance document, and
worked the stage through a refusal on either write port, a reader that is refused or out of tag
room, a job ending with a new one started behind it, and a reset. It found no fault that loses,
duplicates or reorders a block or its scale word. A block is copied into the stage with the scale
word at the head in the cycle of its pick, the stage and the slice keep the picks in order, the
job-end count is still taken at the port's grant, and the stage lies behind the slots that the
room counts, so it needs no room of its own. A reset clears the stage, and the slice refuses
everything in the cycle it is released. The large build's 32 banks change only the width of the
pair, which the checkers and the new bench check take from the build. The probes and planted
faults below were made on copies. With the checks below, ``make test-qnt``, ``make lint``,
``make elab`` and the top-level runs ``quant_rate_fp32``, ``quant_rate_bf16``, ``quant_rate_e2m1``,
``quant_rate_dma``, ``quant_rate_fp6``, ``quant_rate_int8``, ``quant_rate_e2m1_fp32``,
``gemm_edges_quant``, ``quant_source_align``, ``mlp_step``, ``mlp_step_reset`` and, on the
large build, ``quant_axes_large`` pass, and ``quant_rate_e2m1_shared`` remains a known failure
with the figures of the performance document. ``quant_rate_fp32``, ``quant_rate_bf16``,
``quant_rate_fp6`` and ``quant_rate_e2m1_fp32`` were also run on a copy with the quantizer as it
was just before the stage. No synthesis, layout, formal or coverage run was made for this
review.

.. list-table::
   :header-rows: 1
   :widths: 5 35 8 30 22

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - W1
     - Nothing checked that the staged row block, the column pick and the read really reach
       their ports apart. The ``qnt`` bench grants every request whatever its bank, and the
       checkers compare each pick with the pair it was given. On a copy whose row queue keeps
       off the reader's next pair instead of the pair after next, every assertion held and
       ``make test-qnt`` passed, with one pair per cycle in every rate case, while the row port
       met the read on its bank in 30 to 130 cycles of each rate case. The copy also passed
       ``quant_rate_bf16``, with the dense job 19 cycles longer (1,694) and a sustained rate
       of 0.983, inside its 2%.
     - low
     - The ``qnt`` bench counts, for each case, the cycles in which two of its three ports
       present requests on one bank (the read pair and a row or column word, or the row and
       column words and scale words), and requires none in the rate cases, where every
       request is granted at once. The RTL gives none in all six rate cases of both builds.
       The copy above fails the eight of them that write rows, in each seed.
     - ``make test-qnt`` rate cases, both builds. The counts of the other batches are printed.
   * - W2
     - A write meets the read when the guess behind a pick is wrong. After a write port is
       refused, the blocks in its stage and slice reach the port later than the reads they were
       picked against, after the reader is refused or out of tag room both pairs are a read
       ahead, and blocks of a job whose reads have all issued do not steer around the next
       job's reads. In the bench's batches two ports met on a bank in 0 to 29 cycles per batch
       and kind of meeting over both seeds and builds (0 to 32 on a copy with the quantizer as
       it was just before the stage), and in 0 to 9 in the batch of four FP32 jobs back to
       back at full grant (1 to 16 on that copy). The arbiter orders such requests, so a
       meeting costs a cycle and never a block.
     - low
     - None. The slice already held picks made a cycle or two early before the stage, which
       adds one block to them. The known issue on the write queues beside other clients now
       names a refused write port as well.
     - Data compare of every ``qnt`` batch and the top-level quantizer cases. No target covers
       the rate under refusals.
   * - W3
     - The pair after next is stale in the first cycle of a job. That is safe only if no row
       block of the reader's job is queued then. It holds because the job queue keeps two
       jobs, so every block of the job two back has been granted before a start, and the new
       job's first block is many cycles behind its first read. Nothing checked it.
     - low
     - ``assert_after_pair_unused`` in ``czn_qnt_chk`` checks that in that cycle no row slot
       holds a block with the reader's job bit. On a copy whose reader keeps its job bit
       across jobs it fired in both seeds.
     - ``make test-qnt`` (back-to-back batches) and every top-level quantizer case.
   * - W4
     - ``assert_stage_room`` restated how the pick's ready is made (the stage's ready) and
       could never fire.
     - low
     - It now counts the picks the slice has not taken from the handshakes and checks that
       the stage's valid bit equals the count, so a pick lost or made up in the stage fires
       it. On a copy whose row queue picks while its stage is held it fired in both seeds, as
       the old form would have too.
       ``assert_stage_hold`` still checks the staged block and scale address only, so a
       changed scale word in a held stage is caught by the data compare alone.
     - ``make test-qnt``, every top-level quantizer case.
   * - W5
     - In the performance document the sustained row of the separate BF16 to E2M3 and MXINT8
       jobs gave 768 pairs in 769 cycles (0.999), the figures of the dense FP32 row below it.
       ``quant_rate_fp6`` and ``quant_rate_int8`` give 384 pairs in 383 cycles (1.003), as the
       text says. The text's other claims against the RTL just before the stage held where
       they were run again (FP32 both axes 2,177 to 2,178 cycles and rows 2,144 to 2,145, dense
       BF16 1,674 to 1,675, FP32 to E3M2 1,153 to 1,154, FP32 to E2M1 927 to 928 and 288 to 289,
       separate BF16 to E2M3 sustained 384 to 383).
     - low
     - The row is corrected.
     - ``make build/test/top/run_quant_rate_fp6.result`` and ``run_quant_rate_int8``.

Quantizer block scale stage
---------------------------

The designers' write-up comes first, and the review of the change by a reviewer with no part in
it follows, with its rows B1 to B5.

The first stage of the block used to work out the block's scale from the row maximum and the
format, and then, for each of the 32 lanes, how far the element lies below the format's
smallest normal, its rounding shift with the clamp and its exponent field, all in one cycle.
That is three or four adds in series with the scale fanned out to every lane, and it failed by
-206.0 ps in ``make synth-czn_npu_small`` (``u_rows.r1_fmt_q`` to ``u_rows.u_block.a_elem_q``). We
register the scale, the scale plus the format's emin (``s_limit_q``) and the format's shift
constant once per block in a new first stage, beside the row's elements. The next stage has a
single subtract per lane from those registers, and its shift add is five bits wide because a
shift past ``SHIFT_MAX`` is clamped anyway. Every block now leaves the block one cycle later,
on both the row path and the column path (``czn_qnt_xpose`` uses the same block). The block
takes one input a cycle as before, and nothing changes at the unit's ports but that cycle.

The hazards we considered, and what covers each:

* The callers' room counts must cover the extra block in flight. Both ``czn_qnt_rows`` and
  ``czn_qnt_xpose`` count a block from the cycle it enters until the block's valid output, so
  the count grows to the new depth by itself and the queues cannot overflow.
* Every field of the new stage must load with the same valid as its elements, and the next
  stage must load on the new stage's valid. All of them load on ``in_valid`` and the following
  stage on ``s_valid_q``, and the valid chain is reset.
* The narrow shift add must give the old result. The old shift was the constant (1 to 6) plus
  the distance below the smallest normal when positive, clamped to 9. A distance over 9 now
  enters the add as 9, which still clamps, and the exponent field comes from the distance above
  the limit, which is at most 29 and fits its five bits as before.
* A rate case must not lose its sustained rate. The rate cases of ``make test-qnt`` keep one
  pair a cycle, no sustained rate of the ``quant_rate_*`` cases moves, and their spans take one
  or two cycles more, or 11 beside a LOAD (see the performance document).

``make test-qnt`` (both seeds), the top-level runs ``quant_rate_fp32``, ``quant_rate_bf16``,
``quant_rate_e2m1``, ``quant_rate_e2m1_fp32``, ``quant_rate_e2m1_shared`` (a known failure,
with its whole span one cycle longer), ``quant_rate_fp6``, ``quant_rate_int8``,
``quant_rate_dma``, ``gemm_edges_quant``, ``quant_source_align``, ``mlp_step`` and
``mlp_step_reset``, and on the large build ``quant_axes_large``, ``mlp_step_large`` and
``mlp_step_large_reset``, ``make lint`` and ``make elab`` pass on the change, and the mutants of
the block are still killed. The whole build was not synthesized on it.

The scale stage then had a review of its own by a reviewer with no part in it. It read the diff of
``czn_qnt_block``, the block's callers ``czn_qnt_rows`` and ``czn_qnt_xpose`` with their room
counts, the credit assertions of ``czn_qnt_chk``, the package functions ``scale_of``, ``fmt_emin``,
``fmt_mant_bits`` and ``normalize``, the write-up above and the quantizer figures of the performance
document. It found no fault. To check the narrowed shift arithmetic we drove the block as it was
just before the stage and the block with the stage side by side in one bench, outside the
repository, with every element format code (the six formats and the two unused codes), every row
maximum from 0 to 255 (the NaN scale and the scales clamped at zero among them) and every one of the
1,024 exponent codes with each, which covers zero elements, subnormals down to -22 and the clamp at
``SHIFT_MAX``. The lane stage registers (``a_elem_q``) and the outputs of the two blocks were equal,
one cycle apart, for all 65,536 blocks, sent with random idle cycles between them. On a copy of the
new block whose exponent field starts one binade late the bench reported 3,312 differences, and on a
copy that clamps the distance at 31 instead of 9 it reported 4,048. The two mutant rows of the block
name their lines as moved. The review added a checker of the lane stage (B5). With the stage and the
checker, ``make lint``, ``make test-qnt`` and the top-level runs ``quant_rate_bf16``,
``quant_rate_e2m1``, ``gemm_edges_quant`` and ``mlp_step`` pass, and the spans and sustained rates
of the first two equal those of the performance document. The small build has no ``quant_axes``
case, and ``quant_axes_large`` was not run. No synthesis, layout, formal, coverage or mutant run was
made for this review.

.. list-table::
   :header-rows: 1
   :widths: 5 35 8 30 22

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - B1
     - The narrow shift add for every format. The limit lies between -14 and 255 and the
       exponent between -23 (a zero) and 255, so the 11-bit distance never wraps. A distance
       over 9 enters the add as 9 and clamps, a distance up to 9 plus the constant (1 to 6)
       fits five bits, and the exponent field is the same difference negated. MXINT8, whose
       emin is 0 and constant 1, clamps at a distance of 8 as before. A block of zeros gives shift
       values that the zero flag later overrides, as before.
     - none
     - No fault found.
     - The side-by-side bench above (not in the repository), ``make test-qnt`` (zero, NaN,
       infinity, subnormal and clamp batches against the model), ``czn_qnt_block_chk``.
   * - B2
     - The room counts with the extra cycle. ``czn_qnt_rows`` counts a row from ``emit`` and
       ``czn_qnt_xpose`` a column from ``read_issue``, each until ``block_valid``, and the
       block turns every input into exactly one output whatever its depth. The counts can
       reach the queue depth (32 and 16) and their widths hold it, so one more block in
       flight only means the room check refuses one cycle earlier. No output can find a full
       queue, and the block never needs to stall.
     - none
     - No fault found.
     - ``assert_rows_credit``, ``assert_cols_credit`` and both scale credit assertions in
       ``czn_qnt_chk``, in ``make test-qnt`` and the four top-level runs.
   * - B3
     - Enables, valid and reset. Every field of the new stage loads on ``in_valid``, the lane
       stage loads on ``s_valid_q``, and ``s_valid_q`` is reset with the rest of the valid
       chain. A reset in mid-block drops the blocks in flight, and the callers' counts are
       reset in the same cycle, so no count is left holding a block that will never arrive.
     - none
     - No fault found.
     - ``make test-qnt``, ``make lint``.
   * - B4
     - The stage registers all 32 elements again (640 flops in each of the two blocks), though
       each caller already holds them in its own register (``r1_elem_q`` and ``c0_elem_q``).
       The unit grew by 1,598 registers in ``make synth-qnt``.
     - low
     - None. Keeping the callers' registers for a second cycle would need them to hold off
       their next block, which costs the rate, and moving the scale into the callers would
       lengthen the row maximum path that met only recently.
     - ``make synth-qnt`` figures in the results page.
   * - B5
     - Nothing checked the lane stage's shift and exponent field on their own. They were
       checked only through the rounded codes that the benches compare with the model, and
       the side-by-side bench of this review is not kept.
     - low
     - ``czn_qnt_block_chk``, bound to the block, works out both fields of every lane in
       integer arithmetic from the stage's format, scale and exponent (not from
       ``s_limit_q`` or ``s_shift_q``) and asserts them on every ``s_valid_q``. It held over
       the whole side-by-side sweep, and on the two copies of that sweep it fired in ``make
       test-qnt`` in both seeds.
     - ``assert_lane_shift`` and ``assert_lane_base``, in ``make test-qnt`` and the four
       top-level runs above.

Operand fetch stream choice from registers
------------------------------------------

The designers' write-up comes first, and a short review by a reader with no part in the change
follows it.

B picks the stream of its next row request so that it keeps off the bank group that A will
show in the next cycle. Before the change, A worked that group out from its request
candidates, which on a chunk's first request come from the head of A's chunk queue, and both
sides decided whether a stream was done by comparing its row with the row count at the queue
head. So the read pointer of A's chunk queue, through the queue's read multiplexer, reached
B's stream registers and B's chunk queue level in one cycle. Now the stream choice of each side
looks at registers only. A flag per stream (``stream_done_q``) holds whether the stream has
passed the chunk's last row, and is loaded with every request from the same compare that
advances the row. The bank groups compared against the other side come from the stream
address registers, and the group that A gives B (``fetch_next_group``) is the group of the
chosen stream's address register, one group on for the second part of a straddling row. A's
next group is now given only after a chunk's first request. That loses nothing, because A
starts every chunk with its scales, so its first request was never a row request. The ports
see the same requests in the same cycles as before.

The hazards we considered, and what covers each:

* A done flag that lags its row would send a request past the chunk's last row or end a stream
  early. The flag is loaded in every request cycle in which the row is, from the same row and
  the same chunk, and the chunk at the queue head changes only when the chunk's last request
  is taken. On a chunk's first request, where the flags still belong to the previous chunk,
  the stream is fixed to stream 0 and the flags are not read. Wrong rows show as wrong data or
  a hang in the ``opf`` bench and the top-level GEMM runs.
* On the first request the hit compares now see the previous chunk's addresses. They do not
  matter there, since the first request always takes stream 0.
* The group A gives B must equal the group of the request A would load. Both are taken from
  the same stream address register, and the second part of a row lies in the next word group,
  whose group field is one higher (modulo the number of groups). A wrong group only costs a
  bank conflict and shows in the rates, not in the data.
* A reset clears the done flags with the other stream state. They are not read before the
  first request of a chunk has loaded them.

``make test-opf`` (both seeds, both builds, whose logs match the previous RTL line for line,
grid busy counts included), the top-level runs ``gemm_mxfp8_basic``, the six ``gemm_pairs``
cases, ``gemm_edges``, ``gemm_edges_quant``, ``mlp_step``, ``mlp_step_reset``,
``graph_random_1`` to ``graph_random_3``, ``graph_random_1_reset``, ``faults_1`` to
``faults_6`` and ``qch_gemm_deny``, on the large build ``large_gemm``,
``gemm_pairs_e2m1_large``, ``gemm_edges_large`` and ``mlp_step_large``, ``make lint`` and
``make elab`` pass on the change. The bound checker ``czn_opf_fetch_chk`` asserts in every
cycle of a chunk that each done flag matches its row compare (``assert_stream_done``) and that
the next group given to the other side is the group of the request this side would load
(``assert_next_group``). With the flag's load on an advanced row left out and the second
part's group step left out, in a copy outside the repository, both fire in ``make test-opf``.
``make perf-dram PERF_SIZE="256 256 256"`` counts 11,802 cycles with the grid busy for 8,192
(69.41%) both on the change and on the RTL before it. That shape falls short of the 80% target
on both, which is set for the 512 x 512 x 512 GEMM, and the 512 run was not repeated. No layout
was run.

The review read the diff of ``czn_opf_fetch`` and its new checker ``czn_opf_fetch_chk``, and
worked the choice through a chunk's first request, the second part of a row that straddles two
word groups, a stream that finishes before the other and the group handed to the other side. A
chunk's first request fixes stream 0 and never reads the registered flags, and every later
choice reads flags that were loaded from the same row compare as the row registers, which
``assert_stream_done`` checks in every cycle of a chunk. The group handed to the other side now
comes from the stream address registers, with one group more for a second part, and
``assert_next_group`` compares it with the group this side loads on a reload. The valid of that
group now rises only after a chunk's first request, which on A changes nothing because A starts
every chunk with its scales, and on B only withholds a hint that A uses when it reloads. The
review found no fault. It ran nothing of its own and relies on the runs listed above, in which
``make test-opf`` gave the same logs as the RTL before, grid busy counts included.

Per-semaphore take selects
--------------------------

Each semaphore count picks its next value by its own four-bit take select, the dispatch
take ANDed with the rings whose registered head selects wait on that semaphore, and takes the
overflow decision only where its staged increment is nonzero. A reviewer who had no part in
the change read the diff of ``czn_cmd_sem``, its checker, the bind file and the order proof's
configuration, the head registers of ``czn_cmd_fetch``, the take of ``czn_cmd_dispatch`` and
the Dispatch, Semaphores and Errors sections of the interface specification, and worked the
cases below through the RTL. On the merged tree ``make test-cmd`` (8 seeds), the ``sem``,
``stable`` and ``cover`` jobs of ``make formal-cmd_order`` (run one at a time),
``make formal-cmd_fetch`` and the top-level cases ``sem_race_tokens``, ``sem_race_limits`` and
``graph_random_1_reset`` were run and passed. Outside the repository the review built a miter
of the semaphore unit before and after the change, with the staged increments brought out to a
port and every input free, the head
selects included and unrelated to the waits, both units started from reset, and equal counts,
staged increments, overflow report and host accept asserted in every cycle. The miter is not
kept in the repository. Planted faults
were run on copies of the tree. Synthesis, lint, the other formal configurations and the
other top-level cases were not run for the review.

.. list-table::
   :header-rows: 1
   :widths: 5 35 8 30 22

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - D1
     - A take from a ring that waits on semaphore s by wait0 only, by wait1 only, on other
       semaphores only, or with both waits disabled, and a ring whose two waits name two
       different semaphores. Where the ring does not wait on s, the old pick chose that ring's
       result, which subtracted a wait amount of zero, and the new select is zero and picks
       the count as it was. Both give the old value. Where it waits, both pick the same
       result. The wait amount still comes from the selects, as before.
     - none
     - No fault found.
     - The review's miter, proved by k-induction (depth 2) with a take that is one-hot or
       zero. ``formal_hardware_update`` in the ``sem`` task, ``make test-cmd``.
   * - D2
     - A completion whose staged increment for s is zero, with the overflow decision set by
       another semaphore or clear, an overflowing completion, and no completion. With a zero
       increment the signalled and plain results are equal, so the missing decision changes
       nothing. On an overflow every semaphore keeps the plain result, as before. The
       overflow compare itself is unchanged.
     - none
     - No fault found.
     - The review's miter. A copy whose counts take the signal without the overflow decision
       fails induction of the ``sem`` task at ``formal_hardware_update`` and
       ``formal_hardware_in_range``.
   * - D3
     - A take, a completion signal and a host write on the same semaphore in one cycle. The
       host's sum, its range check and its pick still use the plain take and the plain
       applied signal, and a refused write falls back to the written semaphore's hardware
       result, which equals the old one by D1 and D2.
     - none
     - No fault found.
     - The review's miter (host accept and counts), ``sem_race_tokens`` and
       ``sem_race_limits``.
   * - D4
     - The head selects against the wait fields after a head load, a take, a flush, a ring
       reconfigured or aborted, and a reset. A ring's waits and their selects are loaded in
       every cycle, without an enable, from the same slot entry (picked by ``head_slot_d``),
       and reset together to zero, which is the select of a disabled wait. A take, a flush
       or an abort's take only moves ``head_slot_d``, which picks the entry for both. So they
       agree in every cycle, the reset state included. The order proof
       derives its selects from its free waits, so it relies on this agreement, which the
       fetch proof shows.
     - none
     - No fault found. Note that the result does not depend on the agreement either,
       because the miter leaves the selects free.
     - ``formal_head_selects`` (``make formal-cmd_fetch``, k-induction), assertion
       ``head_selects`` in every ``cmd`` seed, ``graph_random_1_reset``.
   * - D5
     - Halt, abort, an INVALID descriptor (one semaphore in both waits, or a bad opcode) and a
       fetch error. The semaphore take needs a runnable ring and a kind other than a head
       failure, and a ring aborts only while halted, so none of these reach the counts. If a
       descriptor with one semaphore in both waits were taken, the RTL before and after and
       the checker would all subtract wait0 only.
     - none
     - No fault found.
     - ``formal_halted_ring_takes_nothing``, the review's miter (free takes and waits).
   * - D6
     - Two take bits in one cycle. The new select drops the rings that do not wait on s,
       while the old pick ORed in their results, so the two differ. The take comes from a
       priority pick and is one-hot or zero, which the ``sem`` task proves as part of
       ``formal_dispatch_waits_met``.
     - none
     - No fault found.
     - The review's miter without the one-hot assumption fails a bounded check in step 3, and
       passes with it.
   * - D7
     - Whether ``hardware_update`` can fail and is more than a restatement. It names the
       taken ring's waits by enable and index, not by the selects, and uses the plain take.
       A copy whose take selects leave out wait1 fails induction of the ``sem`` task at this
       assertion alone, and in ``cmd`` seed 1 the simulation assertion fires 440 times
       (first in ``test_sem_edges``) beside the bench's semaphore errors. A copy that takes
       each ring's selects from the next ring fails the ``sem`` task at this assertion alone.
       The checker takes whether the signals were applied from the unit's own overflow
       report, so it cannot see a wrong overflow decision.
     - low
     - The checker now recomputes the decision from the count at the start of the cycle and
       the staged increment (``completion_overflow``, and ``formal_completion_overflow`` in
       the ``sem`` task). On the copy that reports an overflow when a signal brings a count
       to exactly 255, the ``sem`` task fails induction at that assertion alone, and the
       ``cmd`` bench also catches it in seed 1 (``test_sem_edges`` sees status SEM_OVERFLOW
       where OK is expected).
     - ``make formal-cmd_order`` (``sem`` task), ``make test-cmd``.
   * - D8
     - The order proof's assertion lists, taken after each task's removals on the
       configuration before and after the change. The ``sem`` task gains
       ``formal_hardware_update`` and loses nothing. The ``stable`` task keeps the same 14
       named assertions, since ``*hardware_update*`` matches nothing else, and the ``cover``
       task removes every assertion as before. The ``sem`` task passes by k-induction in
       235 s and ``stable`` in 49 s.
     - none
     - No fault found.
     - ``make formal-cmd_order``.

Scratchpad request queues
-------------------------

Every scratchpad port enters through a two-entry request queue with a registered ready,
returns a grant pulse, and the arbiter ranks the queue heads in one total order in which the
operand fetch ports lead only while urgent. The operand fetch reads its scales through an
eleventh port. A reviewer who had no part in the change read the requirements, the
architecture's scratchpad, operand fetch and ordering sections, the plan review's R4, R8 and
R13 to R15, and the new "Scratchpad arbitration" section of the interface specification before
the RTL was merged. The reviewer worked the cases below by hand and on a small Python model of
the section's rules as written (kept outside the repository), over directed cases and 100
random runs of 4,000 cycles with random read-modify-writes and urgency. The reviewer read no
RTL and ran nothing of the project. Every finding was fixed in the specification, and the
design was brought to it. The request slices of rows S1 to S23 are gone wherever a client now
drives the queue straight from its request register (the vector unit's slices of S12 to S14
among them), and the vector unit's holds now count requests that are pushed and not yet
granted (R13). The dma keeps its slices. Those rows stand as the review of the design of
their time.

.. list-table::
   :header-rows: 1
   :widths: 5 35 8 30 22

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - Y1
     - Small build, pointer at B, A urgent with its head on banks 4 to 7, bank 4 held by a
       quantizer row write of E2M1 half-words. The row and column writers keep putting
       read-modify-writes on banks 4 and 5 in turn. In each cycle one of A's banks is held, so
       A claims nothing, and the other writer's merge is granted. A is granted only in the
       second cycle of its own turn, 11 cycles later, and this recurs as A sweeps the banks.
     - medium
     - An urgent operand head claims its banks even while one of them is held, as the turn
       holder does. Such a head can then leave the banks it meets idle for the one cycle of the
       hold, which the progress rule now allows.
     - The arbiter checker's ``a_urgent_precedence`` (no port of the aged or lowest class is
       granted on a bank that an urgent head wants, held or not, unless the head is behind the
       promoted holder) and ``a_progress``, in every simulation and in ``make
       formal-spm_arb``.
   * - Y2
     - Pointer at B, A and B both urgent on banks 0 to 3. B is both urgent and the unpromoted
       turn holder, so it could be in class 1 or 2, and the two readings grant A and B in
       opposite orders. The same holds for an urgent port that has aged.
     - medium
     - A port takes the first class of the table that applies to it.
     - ``a_rank_reference`` (the arbiter's ranking equals class then distance with that rule),
       ``a_rank_total`` and ``a_rank_cycle``, in simulation and ``make formal-spm_arb``.
   * - Y3
     - Only the S port and the quantizer writers had widths in the section, so a model could
       not tell whether a large-build DMA write at word 6 and an accumulator write at word 7
       meet.
     - medium
     - A table of the eleven ports with their turn, access, words on each build and store,
       and the rule that a request covers consecutive banks from its aligned first word.
     - ``spm`` bench, whose model decodes every port's banks from the table.
   * - Y4
     - The age limit no longer said when the count starts. A DMA write pushed in cycle 4
       reaches the head in cycle 5 and is refused in cycles 5 and 6. It joins class 3 in cycle
       6 or 7 depending on the reading, which flips cycle 6's winner against a nearer A.
     - low
     - The age counts the cycles in which the head is refused, clears on its grant, and a
       request joins class 3 in its third cycle at the head.
     - ``a_rank_reference`` and the ``spm`` bench's urgency rounds, where a non-urgent operand
       head is granted in its third cycle at the head.
   * - Y5
     - "Oldest outstanding request" was not defined, and ``URGENT_CYCLES`` had no value, unit or
       reference point, so a head could keep its port's urgency for up to five cycles after
       the request that raised it.
     - low
     - Outstanding means pushed and not yet granted. The section gives the definition against
       the issue stage's next buffer and issues left, the value (8), and that the level lags
       its cause by two cycles and can outlast a grant by as much.
     - The operand fetch checker's ``a_urgency_rises`` and ``a_urgency_falls`` against its own
       definition, and the scratchpad checker's registered urgency properties.
   * - Y6
     - The scope of a read-modify-write's hold, the reset values of the pointer, promotion,
       age and urgency, and what a read returns were not stated. A vector store with a partial
       mask on bank 11 only, and a DMA write on bank 8 in the next cycle, has no defined
       outcome.
     - low
     - Only the banks whose words have a partial mask are held, never a scale bank. After
       reset the pointer is at the DMA write port and nothing is promoted, aged or urgent. A
       read returns the word as it stood when it was granted.
     - ``spm`` bench (partial masks on single words, reset with full queues, data model
       performing each access at its grant).
   * - Y7
     - The formal notes, this table, the coverage notes and the known issues still gave a
       bound of 19 cycles for ten ports and aged ports ahead of the operand ports, and R4's
       fix no longer matched the rule.
     - low
     - Those documents were brought to the new rules in the same change.
     - This change's documents.

Checked without a fault: the bounds of 21 cycles at the head and 43 from a push with eleven
ports (the reviewer's random runs reached at most 20 and 39), the strict total order once each
port has one class, the removal of the old rank cycle, the idle-bank statement, no starvation,
one push per cycle sustained through a two-entry queue, the vector unit's order both ways,
job completion counted by grant pulses, and a reset with requests queued.

Staged semaphore host write
---------------------------

To take the host write's range check and the pick of the written count out of the cycle of the
dispatch take, a host write of ``SEM[s]`` is now checked and applied one cycle after the
register port performs it. A reviewer who had no part in the change read the requirements'
and architecture's command unit and power sections, the interface specification's semaphore,
register, power and ordering sections, and the change itself, worked the cases below through
the RTL cycle by cycle, and ran the ``cmd`` bench and planted faults on copies. The reviewer
ran no synthesis, top-level case or coverage.

.. list-table::
   :header-rows: 1
   :widths: 5 35 8 30 22

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - Z1
     - A copy that stores the hardware result instead of the update, so a host write answered
       OKAY is never stored, passes every task of ``cmd_order``, because the host properties
       look only at the next-value nets. Only the ``cmd`` bench caught it.
     - low
     - ``count_stored`` in the semaphore checker: every count holds the update of the cycle
       before. It is proved in the ``sem`` task as ``formal_count_stored``.
     - ``make formal-cmd_order`` (``sem``), every simulation. On that planted copy the
       ``sem`` task fails at this assertion.
   * - Z2
     - ``SEM[3]`` is 0, AW and W of +1 are taken in cycle 0 and an AR of ``SEM[3]`` in cycle 1.
       Before the change the read returned 1, now it returns 0, and the specification said
       nothing of a read that meets a write in flight.
     - low
     - The specification states that such a read may return the value before or after the
       write, in the semaphore section and the ordering table.
     - The specification. No test depends on either value.
   * - Z3
     - The formal notes named a property that does not exist and credited the once-only rule
       to the wrong task.
     - low
     - The notes give ``formal_host_write_decided`` and the others by their names, and
       ``formal_sem_write_once`` under ``cmd_regs``.
     - The formal notes.
   * - Z4
     - Row K8 named ``written_count``, which the change removed.
     - low
     - The row now describes the per-count candidates.
     - This table.

Checked without a fault: a staged write meeting a dispatch wait and a completion signal on the
same and on another semaphore, back-to-back writes (the port cannot perform a second one in the
staged cycle), partial strobes and byte offsets (refused at once, as before), a Q-Channel
request while a write is staged (it counts as part-way until its response is taken), a reset
while a write is staged, the SLVERR decision and its response one cycle later, and that the
host properties fail on planted copies.

2:4 structured sparsity
-----------------------

The sparse B operand of a GEMM, its metadata, the grid's sparse mode and the pruning quantizer
were specified from the architecture and review rows R12, R14 and R16, and the new sections of
the interface and numerics specifications went to a reviewer who had no part in them before any
RTL was merged. The reviewer read the requirements, the architecture and both specifications,
worked the cases below by hand, and read no RTL, model or test and ran nothing. Every finding
was fixed in the specification, and the design and the model were brought to it.

.. list-table::
   :header-rows: 1
   :widths: 5 35 8 30 22

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - M1
     - The large build reads the metadata of two K blocks with one eight-word request, and a
       request is aligned to its port's 256 bytes, but ``meta_addr`` had to be a multiple of
       128 only. With N = 40, K = 96, ``meta_addr`` 0x8000 and a stride of three units, group 1
       starts at 0x8180, so its K blocks 0 and 1 straddle two windows and an aligned read
       pairs them with the wrong blocks.
     - medium
     - ``meta_addr`` must be a multiple of 256 and ``meta_stride`` even, for a sparse GEMM and
       a pruning QUANT alike, so K blocks 2i and 2i + 1 of a group always share one window.
     - ``sparse_invalid`` (both builds): a stride below the limit, a base that is a multiple
       of 128 but not of 256, and an odd stride complete INVALID. The ``opf`` and ``qnt``
       benches and the model's ``test_sparse.py`` break each rule once and meet each boundary.
   * - M2
     - The quantizer's rate with pruning was not stated. A compressed block is half a word (a
       quarter in E2M1) and so a read-modify-write, and the metadata adds four words a tile,
       so a BF16 tile needs at least 36 row-port cycles against 32 read cycles.
     - medium
     - The performance document gives the read and write cycles per tile with pruning, and
       the case of every block of a tile on one bank.
     - ``make test-qnt`` measures the pruned BF16 rate (0.897 source pairs a cycle against
       36 row-port cycles a tile) and the FP32 rate (1.0).
   * - M3
     - "With bias[n] added to all 4G columns" reads as an add at write-back. For bias 1.0 and
       one block of value 2^-24 + 2^-60 the numerics give 0x3F800001, an add at write-back
       0x3F800000.
     - low
     - The accumulator of every column of a sparse tile starts at its bias, as in a dense
       GEMM.
     - ``acc`` bench sparse tiles with bias (FP32 and BF16) and the top-level
       ``sparse_pairs_*`` cases, whose jobs alternate bias and BF16 output.
   * - M4
     - ``PERF_MACS`` had no count for a sparse slot, and the sparse utilization target is
       read from it.
     - low
     - A sparse slot counts the MACs of the dense GEMM it stands for, 32 for each of its two
       block results.
     - The ``opf`` bench checks the MAC count of sparse slots, and ``make perf-dram-sparse``
       judges utilization from ``PERF_MACS``.
   * - M5
     - ``meta_addr`` 0x0FFF80 with K = 64 puts K block 1's words at 0x100000, in the scale
       store, and nothing said what a GEMM does with an address that crosses into the other
       store (the same held for A and B).
     - low
     - A GEMM reads A, B, the metadata and the bias in the element store and the scales in
       the scale store, and its addresses alias within that store.
     - ``sparse_wrap`` and ``sparse_wrap_large`` (dense and sparse B rows and metadata across
       the end of the element store), the ``opf`` bench's alias jobs and the model's alias
       tests.
   * - M6
     - With N = 64, K = 32, ``meta_addr`` 0x8000 and ``c_addr`` 0x8080, tile 0's first C row
       lands on metadata that tile 1 reads, and the outcome was not stated.
     - low
     - C must not overlap anything the same GEMM reads, and the outputs where it does are
       undefined.
     - The specification. No test depends on such outputs.

Checked without a fault: the metadata address formula and its example, the bit order of the
metadata words, the compressed layouts of every format, the numerics with repeated and out of
order positions, infinities and NaN at kept and pruned positions, masking by position past K,
the pruning example and its ties, pad rows of a last partial group, a single both-axes pass
against two single passes, the sparse MAC rates of every pair class, the B bus width, the
request budget of a large sparse tile, the DRAM traffic of a 512-cube sparse GEMM at 80% of
its peak, and sparse and dense slots back to back.

Reduction hold, head read flag, bias check and failed-job bursts
----------------------------------------------------------------

Four faults seen at the top level were mended in their units: the reduction unit holds
issue 9 and 10 cycles after another reduction, the command unit takes a completion's ``irq``
bit and signals only from a head whose read returned OKAY, the operand fetch walk refuses a
bias address that is not a multiple of 4 under either output type, and the DMA keeps the bursts
held in its request slices off AXI once their job has failed. A reviewer who had no part in the
mends read their diffs, the changed RTL and checkers, the Reductions section of the vector
unit's specification and the Completion, GEMM, LOAD and STORE, Dispatch and Errors sections of
the interface specification, and worked the cases below through the RTL. On the merged RTL
``make test-vpu`` (three seeds, which fail only at the rate targets the known issues list),
``make test-vpu_func``, ``make test-cmd`` (eight seeds), ``make test-opf``, ``make test-dma``
(four seeds), ``make formal-cmd_fetch`` and the top-level runs ``vector_reduction_gaps``,
``gemm_bias_align``, ``ring_dma_faults`` and ``faults_1`` passed. ``make formal-dma_ports``,
``make formal-dma_load_synthetic`` and ``make formal-dma_bursts_bmc`` passed on the DMA change
before its merge, whose RTL, proof and mutant files are the ones merged. The new tests named
in E1 to E4 were also run on copies with their mend taken out, and failed there. Synthesis,
lint, coverage, mutants, the other proofs and the large-build cases were not run for the
review, so the timing remarks below come from reading the RTL.

.. list-table::
   :header-rows: 1
   :widths: 5 35 8 30 22

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - E1
     - Two reductions taken d cycles apart, for every d from 1 to 48. Levels 1 and 2 meet in
       their units only for d below 8 and level 3 below 4, and the shared unit (slots 31, 32
       and 41) at d of 1, 9 and 10. The later reduction writes a level buffer only after the
       earlier one's last read of it once d is at least 5 for level 2, 3 for level 3 and 4
       for level 4, and the two level 1 banks serve reductions at least 16 cycles apart. A
       third reduction offered 9 cycles after the second of a pair 8 apart waits until 11
       and is then 19 cycles behind the first, which meets nothing. The capture register
       loads in every ready cycle, and its last reader is level 1 in slot 7, the first cycle
       in which issue is ready again. The ready stays a NOR of slot flops, nine of them now.
     - none
     - No fault found.
     - ``vpu`` bench case ``reduction_gaps``, the ``vpu_func`` reduction gap phase, the
       reduction checker's ``issue_meets_no_reduction``, and top-level cases
       ``vector_reduction_gaps`` and ``vector_reduction_gaps_large``. On a copy without the
       hold both benches fail every seed, with wrong sums and maxima and the checker's
       assertions.
   * - E2
     - Ring 0 is halted with seq 0 and 1 read (seq 1 with ``irq``) and seq 2 to 5 never
       read, then aborted. Seq 0 and 1 take their flags from their slots. Seq 2 and later are
       taken with nothing read ahead, so both slots are empty, the head flag is clear, and
       seq 1's ``irq`` bit left in the slot is masked. With the head's read still outstanding
       when the abort is accepted, the abort waits for the head to be valid and takes the
       flag of that response. Also worked: a response in the cycle the other slot is taken,
       SLVERR on one beat of a two-beat read (the worst response is kept), a reset with both
       slots full, and two rings ready in one cycle. Status, index and sequence number come
       from reset flops and counters, an engine job exists only after an OKAY read, and
       signals are added only with status OK, so no other field comes from a stale slot.
       An INVALID descriptor was read without error and keeps its ``irq`` bit, as the
       Completion section asks.
     - none
     - No fault found. The flag is a flop loaded beside the head's valid flop, and dispatch
       gains one AND behind the winner multiplexer.
     - ``cmd`` bench ``test_abort_stale_slot``, ``test_fetch_error_irq`` and
       ``test_abort_unread_reset``, and the completion checker's ``entry_from_read_slot``
       and ``done_only_when_owed`` in every seed. A copy without the ``irq`` mask fails all
       eight seeds.
   * - E3
     - A GEMM with ``bias_en`` and ``bias_addr`` at each residue modulo 4, with FP32 and BF16
       output, dense and sparse, a BF16 GEMM with the bias disabled at 4k + 2, and C address
       and stride at 4k + 2 under both output types. Every rule of the GEMM's invalid list
       was compared with the walk's checks and with the model's, and they agree. The check is
       still decided in the walk's check state from the job register.
     - none
     - No fault found.
     - ``opf`` bench tasks ``output_alignment`` and ``field_rules`` and the random jobs'
       bias breaks, top-level cases ``gemm_bias_align`` and ``gemm_bias_align_large``. With
       the walk before the mend, ``output_alignment`` fails both ``opf`` seeds at the BF16
       jobs with a bias at 4k + 2.
   * - E4
     - A 40-burst store with AWREADY held low, so that when its first error response is
       taken in cycle t, the mux's AW slice holds two of its bursts, the store's request
       slice two and the burst register one. The mux grants in cycle t only if its slice has
       room, and holds job requests from t + 1 until the response leaves its B slice, in the
       cycle in which the store's error flop is set and every held burst turns synthetic. Only
       the two in the mux's slice go out. The same with the error response queued behind a
       record's response in the B slice, and for a load with ARREADY low and its error beat
       behind a descriptor beat in the R slice. A synthetic request pushes its burst entry
       without AW or AR, so it sends no W beat and waits for no R beat, and the outstanding
       and B counts see only granted bursts. The error counts never pass two, the depth of
       their slice, and are reset with it. Another job's requests wait only while an error
       response is in a slice.
     - none
     - No fault found. Note that a load's AR grant now reaches its burst queue's push in the
       same cycle, where the store keeps a slice in front of its queue. That path was not
       timed for the review.
     - ``dma`` bench ``test_error_stop`` and ``test_error_stalls``, which fails all four
       seeds on the RTL before the mend, and the full-rate cases (1.000 beats per cycle on
       both builds). ``make formal-dma_ports``, ``make formal-dma_bursts_bmc`` and ``make
       formal-dma_load_synthetic``, top-level cases ``ring_dma_faults`` and ``faults_*``.
   * - E5
     - ``test_error_stalls`` counts a failed job's bursts only from the second cycle after its
       first error response. A burst first presented in the cycle right after the response
       was already queued when the response arrived, so it is one of the two that the
       interface specification allows, and a design that presented a third burst in that
       cycle would pass. Counted from the cycle after the response, no run of the four seeds
       presents more than one burst (35 of the 80 failed stores and 37 of the 80 failed loads
       present one), so the exemption only weakens the check.
     - low
     - The count starts in the cycle after the response, with the limit of two kept.
     - ``dma`` bench ``test_error_stalls``. With the count from the cycle after the response
       all four seeds pass, at most one burst after an error response.
   * - E6
     - On a copy of the command unit without the ``irq`` mask, ``entry_from_read_slot``
       fires as it should, but most of its messages show an entry equal to the expected one
       (seed 1 prints "entry irq 0 signals 00, from its read (ok 0) irq 0 signals 00" 105
       times for ring 0). The action block prints the values after the clock edge, not the
       sampled values that failed.
     - low
     - The messages print the sampled values. On the copy without the ``irq`` mask they now
       show the difference ("entry irq 1 signals 00, from its read (ok 0) irq 0 signals 00").
     - Not a test. Seen on the copy of E2.

Checked without a fault: the reduction unit's ready and the rest of its schedule against the
slot table, the level 1 banks across three reductions, a reset with reductions in flight, the
head flag across a ring flush, which needs a quiet ring, the GEMM field checks against the
model's, the DMA's request slice as a skid (full rate, no burst lost when both entries move),
its synthetic flags across slot reuse (two slots and at most two jobs pending), the rows of the
mutant table in the changed files, which all still find their lines, and the DMA's proof
harnesses, which needed no change.

Head-register job queues, store slice and quantizer job loads
-------------------------------------------------------------

The linked large build missed 400 MHz on paths through several nets of high fan-out in series,
and three mends followed, none meant to change what the ports see. The four engine job queues
of the command unit and the quantizer's job queue are now ``czn_head_fifo``, a FIFO with the
ports and cycle timing of ``czn_fifo`` whose head is a register, so the engine job ports and the
quantizer's done port leave their units from flops. Both uses have a depth of two, a head and
one word behind it. The DMA store engine had a register slice (``czn_skid``) between its packer
and its transposer, which added a cycle to a store's data path, and the load's unpacker keeps
the level after a step and its emit test in registers loaded with the level. The quantizer's
reader loads its job registers in every cycle in which a job is offered while it is idle, the
row queue's stage keeps the head scale word beside a flag of its own and zeroes the word on its
way out, and each write queue keeps off the reader's banks through a bank mask register that
the quantizer decodes from the reader's state a cycle ahead. The store's slice has since become
a ready slice (``czn_ready_slice``), which registers only the ready and passes valid and data
straight through while it holds no word, so a store's data path is as long as before the mends.

A reviewer who had no part in the mends read their diffs, the changed RTL and checkers
(``czn_head_fifo`` and its bench, ``czn_cmd_dispatch``, ``czn_qnt``, ``czn_qnt_reader``,
``czn_qnt_wqueue``, ``czn_dma_store``, ``czn_dma_unpack``, ``czn_skid``, the quantizer's and the
unpacker's checkers and the ordering proof's queue lemma) and the documents changed with them,
and worked the cases below through the RTL cycle by cycle. On the merged RTL ``make
test-head_fifo`` and ``make test-fifo`` (three seeds each), ``make test-qnt`` (two seeds),
``make test-cmd`` (eight seeds), ``make test-dma`` (four seeds), ``make lint``, ``make
formal-cmd_order``, ``make formal-cmd_fetch``, ``make formal-cmd_regs``, ``make
formal-cmd_tags``, ``make formal-dma_ports`` and ``make formal-dma_bursts_bmc`` (bound 28, a
load's done first reached in step 26 and a store's in step 27) passed. ``make test-top`` passed
68 runs, and its two known failures, ``dma_transpose_store`` and ``quant_rate_e2m1_shared``,
missed only the targets that the known-issues list names (see J3). The quantizer rate cases,
``quant_rate_dma``, ``dma_transpose_load`` and ``dma_transpose_store`` were also run on a copy
of the RTL just before the mends. Every span and sustained rate is the same, except that every
transposed store span is one cycle longer with the store slice. On the large
build ``quant_axes_large``, ``large_dma``, ``graph_faults_large_1_reset``, ``mlp_step_large``,
``quant_prune_large`` and ``qch_reset_stopped_large`` passed. Synthesis, layout, elab,
coverage, mutants, the other large-build cases and the proofs of the other units were not run,
so whether the mends close the linked build's paths is not known, and the timing remarks
below come from reading the RTL.

Four faults were planted on copies of the RTL. A head FIFO that sends a push beside the pop of
its only word into the storage fails all three ``head_fifo`` seeds, in the bench and in
``czn_fifo_chk``. A reader that loads its job registers on every offer, busy or not, fails both
``qnt`` seeds on the data compare and on ``assert_after_pair``, while ``assert_start_loads``
stays silent, since it checks only that a start loads. An unpacker whose level after a step is
worked out from the old level fails all four ``dma`` seeds on data and on
``a_level_shifted``. An unpacker whose emit test waits for one byte more than it needs fails
all four ``dma`` seeds on ``a_level_full`` alone, and the bench's data and rate checks pass on
it, so that assertion is the only check of the registered emit test.

.. list-table::
   :header-rows: 1
   :widths: 5 35 8 30 22

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - J1
     - The known issues' row on whole-build synthesis gives as next steps a register slice
       between the store's transposer and packer, a registered job intake in the quantizer
       and the quantizer's row queue stage, although ``czn_dma_store`` has the slice and the
       quantizer's mends are merged. The sentence saying that the row's figures come from the
       RTL before the store slice and the unpacker's registers was lost in the merge of the
       DMA mends. The implementation results ("Whole builds") and the README give the large
       build's -453.8 ps and the small build's +32.3 ps as figures of the RTL in the tree, and
       the implementation results name flops that it no longer has (the read pointer of cmd's
       quantizer job queue and the reader's ``stream_q``).
     - low
     - The known issues, the implementation results and the README give the figures of
       ``make synth-czn_npu_large_linked`` and ``make synth-czn_npu_small`` on the RTL in the
       tree, and name only its registers.
     - The known-issues list and the implementation results. Neither synthesis was run for
       this review.
   * - J2
     - Three texts describe the quantizer's bank steering by state that the registered masks
       removed. The row queue stage section above says that the row queue keeps off
       ``after_pair_q`` in the reader and that each pick depends on one register of the
       reader, the test plan says that ``czn_qnt_chk`` checks the reader's registered next
       pair and pair after next, and the reader's opening comment says that the write queues
       register the pairs. The registers are now ``row_read_banks_q`` and ``col_read_banks_q``
       in ``czn_qnt``, and ``czn_qnt_chk`` checks its own registered copy of the reader's
       next-cycle state against the walk and the two masks against that copy.
     - low
     - The three texts name the mask registers and the checker's copy.
     - The documents.
   * - J3
     - The known issues give ``quant_rate_e2m1_shared`` 0.414 source pairs per cycle over its
       span, the performance document's 1,854 cycles of an earlier RTL. On the RTL in the
       tree and on the RTL just before these mends the run takes 1,858 cycles (0.413), with
       the same sustained 0.445, so the figure is older than the mends and the list does not
       say so.
     - low
     - The list gives the span of the RTL in the tree, 1,858 cycles (0.413).
     - ``make build/test/top/run_quant_rate_e2m1_shared.result``, a known failure.

Checked without a fault: the head FIFO at depths 2, 3, 4 and 8 with a push and a pop in one
cycle at every level (the head taken by a push into an empty queue or beside the pop of its only
word, a refill from the storage beside a push into another slot, a push refused at full as in
``czn_fifo``), a reset with words held and the cycle it is released. Each engine queue's clock
gate stays open through reset and the first cycle after it, so the FIFO opens its input at the
first edge and is clocked afterwards only by a push or a pop, as before. The quantizer's done
word and valid come from the head register. The reader was worked through a job refused as
INVALID or with no axis and then a different job, a job offered while the reader is busy (no
load), a job offered to an idle reader while the job queue is full (the registers load in every
cycle and once more in the cycle of the start), and a start in the cycle after a job's last
read. The walk is read only through a read issue, which needs a busy reader. The pair after next
in the cycle of a start now comes from a refused job's or the old job's registers and is used
only against blocks with the new job bit, of which none is queued
(``assert_after_pair_unused``). The registered masks equal the old stream flag, pairs and
registered row wait in every cycle, including reset, an idle reader and a start, and the slot
compare against a mask matches the old pair compare because the masks cover element banks only.
The queues' valid from the eligible slots equals a pick, because a refilled slot is cleared from
every other slot's elders at its fill. The stage's scale flag is not reset, but it is read only
beside the stage's valid bit, which is. The store slice passes a word a cycle (contiguous stores
at 1.000 beats per cycle, transposed rates as in the specification). A job's last words can sit
in the slice while the packer takes the next job's settings, because the tags travel with the
words and the transposer takes its own settings from its own slice. A failed slot's synthetic
bursts still drain the slice, and the store's busy flag covers a job until its done is taken.
The unpacker's registered values match the old formulas at every update. A row that ends with
bytes left at any level clears the level and both registers with its last chunk, no input is
taken in that cycle, and the level is zero between a packed and a bypassed job and between an
FP6 and an FP4 job with another bit offset. A reset in mid-row clears all three. The mutant rows
in the changed files all still find their lines.

Staged semaphore overflow bound
-------------------------------

The completion's overflow decision no longer adds each count and its staged increment. Beside
every staged increment the semaphore unit registers a bound, SEM_MAX minus the increment
(``bound_q``, loaded with the increment and reset to SEM_MAX while the increment resets to
zero). A completion overflows when any count is greater than its bound, which the function
``exceeds`` works out as a prefix tree of greater and equal bits. The signal select of each
count's update is an AND-OR after the take picks instead of a mux. Nothing at the ports or
registers was meant to change. The semaphore checker asserts that every bound plus its increment
equals SEM_MAX (``staged_bounds``, and ``formal_bounds_held`` in the proofs).

A reviewer who had no part in the change read its two commits, the whole of ``czn_cmd_sem`` and
its checker, the issue stage of ``czn_cmd_cpl``, the Semaphores section of the interface
specification and the formal notes on the command unit, and worked the cases below through the
RTL cycle by cycle. On the merged RTL ``make test-cmd`` (eight seeds), ``make formal-cmd_order``
(all six tasks, the ``sem`` task in 198 s beside another job), ``make formal-cmd_regs`` (whose
harness holds the register unit alone) and the top-level cases ``sem_race_tokens``,
``sem_race_limits``, ``graph_random_1`` to ``graph_random_3`` and ``graph_random_1_reset``
(``make build/test/top/run_<case>.result``) passed. Lint, elab, coverage, mutants, synthesis,
the other formal configurations and the other top-level cases were not run, so whether the
prefix tree and the AND-OR select shorten any path is not known.

Three checks were run outside the repository and are not kept. A testbench compared ``exceeds``
with the plain compare for every pair of values at the widths 1 to 12, the 65,536 pairs of the
8-bit counts included, and checked that ``exceeds(count, 255 - increment)`` equals ``count +
increment > 255`` for every count and increment. Nothing differed, and a copy whose inner loop
stops one step early fails it. A SymbiYosys proof set the unit before the change beside the unit
after it, on the same free inputs. It proved by k-induction that the two staged increments are
equal and every bound plus its increment is 255 in every reachable state. From one shared count
and increment, with the bound at SEM_MAX minus the increment, it proved the per-semaphore
overflow bits, the overflow output, the host write's answer and all sixteen full-width updates
equal. Both units reset to the same counts and increments, so they agree at the ports in every
reachable state. A bound loaded from the old increment, an ``exceeds`` that counts equal values
as greater, and an AND-OR whose plain term is always on each fail these proofs on a copy. A
bench of the unit alone, with its checker bound and a model written from the Semaphores section,
ran the directed cases below and then 200,000 random cycles with reloads, held loads, resets,
dispatch waits and host writes. Seeds 1 to 3 each saw some 29,000 overflows and 37,000 applied
completions without a mismatch.

Faults were also planted on copies of the RTL. A bound that resets to 254 fails all eight
``cmd`` seeds on ``staged_bounds`` alone, and every other check of the bench passes on it. That
is expected, because ``issue_valid_q`` is set only in a cycle in which the issue register loads,
so no valid completion ever meets the reset values of the bound and the increment. A bound
loaded from the old increment instead of the next one fails all eight seeds on
``staged_bounds``, ``completion_overflow``, ``hardware_in_range`` and the bench's status checks,
and the ``sem`` task of ``make formal-cmd_order`` does not pass on it (its induction fails at
``formal_bounds_held``). A bound that is never loaded for semaphore 15 fails the unit bench on
``staged_bounds``, on ``completion_overflow`` and against its model. On a copy without
``formal_bounds_held`` the ``sem`` task does not pass either, its induction failing at
``formal_completion_overflow``, so the overflow proof needs the new property as an invariant.

.. list-table::
   :header-rows: 1
   :widths: 5 35 8 30 22

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - K1
     - The formal notes list the properties of the ``cmd_order`` ``sem`` task without
       ``formal_bounds_held`` or ``formal_increments_held``, and the ``stable`` row leaves both
       out too, although both tasks prove them. A reader cannot tell that the bound is proved,
       or that the proof of ``formal_completion_overflow`` rests on it. Without the property
       the ``sem`` task ends undecided at ``formal_completion_overflow``.
     - low
     - The formal notes name both properties in the rows of the two tasks and say that the
       overflow proof needs the bound to close its induction.
     - ``make formal-cmd_order`` (``sem`` and ``stable``).

Checked without a fault: reset, after which every bound is 255 and every increment 0, so no
count overflows. A load in the first cycle after reset, which the unit takes like any other (in
the product the first load comes a cycle later at the earliest, since ``granted_valid_q`` is
reset). The bound and the increment held together over five cycles with the load low while the
next signals change, a reset with an increment of 200 staged, and a load in the cycle of an
issue, where the issuing completion is judged on the old bound. Counts of 0, 254 and 255 against
increments of 0, 1 and 255, which overflow exactly at 254 + 255, 255 + 1 and 255 + 255. An
increment of 0 gives a bound of 255, which no count exceeds, and an increment of 255 gives a
bound of 0, which every count but 0 exceeds. A completion that signals ``SEM[3]`` at 255 by 1
and ``SEM[5]`` at 10 by 2, in either signal order, completes with SEM_OVERFLOW and applies
neither, while ``SEM[3]`` at 254 by 1 and ``SEM[5]`` at 10 by 245 both land on 255. ``SEM[3]``
at 254 with a signal of 1, a dispatch waiting 2 and a host write of +1 in one cycle ends at 254
with the write accepted. At 255 with a signal of 1, a wait of 1 and a write of -1 the completion
overflows and the count ends at 253, and with a wait of 5 and no write it overflows and ends at
250, since the decision leaves out the wait of its own cycle as the specification says. The
AND-OR select equals the mux for every two-state select, and the signal select is never unknown
after reset because all its sources are reset. The coverage exclusion moved to lines 82 and 83,
which hold the two returns of ``wait_amount``.

Store ready slice
-----------------

The slice between the DMA store engine's packer and its transposer (``u_packed_slice``) is now a
``czn_ready_slice`` instead of a ``czn_skid``. The new slice has one spare register. While the
spare is empty, valid and data pass straight through to the transposer, and a word that the
transposer refuses in the cycle it is accepted is parked in the spare and offered from there
until it is taken. ``in_ready`` is a flop loaded with the inverse of the next spare flag, so the
packer's ready still comes from a flop and a store's data path has no added cycle. The spare
data loads in every cycle in which the spare is empty and the packer offers a word, so the
transposer's ready reaches only the spare flag and ``in_ready``. ``czn_ready_slice_chk`` checks
the ports against a one-entry shadow register, and the ``ready_slice`` bench checks them against
a queue model.

A reviewer who had no part in the change read its four commits, ``czn_ready_slice`` with its
checker and bench, ``czn_skid``, the store engine, the packer, the transposer's input side with
the corner turn's ready, and the LOAD and STORE section of the interface specification, and
worked the cases below through the RTL cycle by cycle. On the merged RTL ``make
test-ready_slice`` (three seeds), ``make test-dma`` (four seeds) and the top-level cases
``store_pack_switch`` and ``large_dma`` (``make build/test/<bench>/run_<case>.result``) passed.
The four tasks of ``make formal-dma_bursts_bmc`` passed at their bound of 28, the two cover
tasks run as jobs of their own beside the bounded ones, and both a load's and a store's done
were first reached in step 26. The copy of the RTL that the formal notes say fails
``formal_store_done_after_writes`` in step 23 was not run. ``dma_transpose_store`` ended as its
known failure, with spans of 659, 967 and 1,639 cycles for 32 rows and 1,715, 1,751 and 1,831
for 128 rows of 4-, 2- and 1-byte elements, the figures of the performance document. Lint, elab,
coverage, mutants, synthesis, layout, the other formal configurations and the other top-level
cases were not run. The large dma unit's synthesis figures in the implementation results (186.0
ps, 523 registers fewer, the worst path in a DRAM walker) were therefore not checked, and
whether the linked build gains from the change is not known.

Six faults were planted on copies of the RTL and run against ``ready_slice`` seeds 1 and 2 (the
last one against seeds 1 to 3). Each fails every seed it ran, in the bench and in the checker's
own assertions. A spare that also loads while it is full fails on ``a_parked_offered`` and
``a_out_held``. On the same copy ``make test-dma`` seed 1 fails on ``a_parked_offered`` (117,447
times) and ends at its watchdog, ``dma_transpose_store`` finds 1,435 of 156,096 bytes wrong and
``store_pack_switch`` runs past its time-out, so the DMA benches park words in the slice. An
``in_ready`` loaded from the present spare flag instead of the next one fails on
``a_full_refuses``. A parked word that is dropped after one cycle fails on ``a_parked_offered``
and ``a_out_held``, an ``in_ready`` that resets high on ``a_quiet_in_reset``, and an output that
always takes the input's data on ``a_parked_offered``. An ``in_ready`` that drops for one cycle
after every accepted word fails on ``a_room_accepts`` and on the bench's rate check (748
transfers in 1,495 free-running cycles on seed 1, where at most 164 may be missed). The
unchanged slice misses 0 to 2 transfers in 693 to 1,501 such cycles.

.. list-table::
   :header-rows: 1
   :widths: 5 35 8 30 22

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - L1
     - The comment above ``spare_load`` says that the ready path drives one flop, and the
       commit that added the slice says that only the spare flag depends on ``out_ready``.
       ``out_ready`` reaches ``spare_valid_next``, which loads both ``spare_valid_q`` and
       ``in_ready_q``, so it drives two flops. The design is right and the comment is not.
     - low
     - The comment names both flags.
     - None, a comment.

Checked without a fault: a stall in the cycle a word arrives, where the word is accepted, offered
and loaded into the spare in one cycle, and ``in_ready`` drops a cycle later. Back-to-back
stalls, in which the spare keeps its word because its data enable needs an empty spare and
``in_ready`` stays low. A stall released in the cycle the spare is full, where the parked word
leaves, nothing is accepted in that cycle, and the packer's held word passes in the next one,
so the transposer sees no bubble while the packer has a word. ``in_ready_q`` and
``spare_valid_q`` are complements after the first edge after reset, so a word is never accepted
while the spare is full. Reset with the spare full clears both flags at once, and the parked
word is never offered after it. A probe on a copy of the bench found the spare full when reset
fell in every seed (from the random initial state in seeds 1 and 3, in traffic in seed 2). In
the first cycle after reset ``in_ready_q`` is low, so a word the packer offers then is neither
passed nor kept, although the spare data loads it. At a job boundary the packer's last word of
a job can wait in the spare while the packer takes the next job's settings, but not while the
transposer takes them, because the transposer takes its next settings only when it accepts the
word that carries ``job_last``, and the slice keeps word order. A failed slot's words are the
zeros of the scratchpad reader's skipped reads and pass the slice like any other word. With
both sides free the slice passes a word in every cycle (the bench's rate check, and the spans
above). Nothing of the transposer's settings or ready reaches a wide enable. ``spare_load`` is
made of the spare flag and the packer's valid, both flops, and the packer's buffer and output
selects see only ``in_ready_q``. A data enable that also waits for ``out_ready`` would behave
the same at the ports, so no test or assertion can tell it apart, and only reading and
synthesis can.

Descriptor pick
---------------

The descriptor fetch no longer feeds the unit's live flag (``cmd_live``) or the power stop
(``pwr_cmd_stop``) into its round-robin pick. Each ring's request flag (``want``) now holds only
the ring's own terms (not aborting, no tail write being judged, fewer than two descriptors
ahead, fetch count short of the tail), and the two flags gate ``load_request`` instead, which
loads the request register and moves the picked ring's fetch, ahead and pending counts. Each
ring's whole descriptor address is formed before the pick, with the add still split at the slot
offset, and the pick selects one of the four addresses with a one-hot AND-OR instead of an
indexed mux. Nothing at the ports or registers was meant to change. The change is aimed at the
flat small build's 31.2 ps miss from ``u_cmd.cmd_live_q`` into ``u_cmd.u_fetch.request_q``.

A reviewer who had no part in the change read its commit, the whole of ``czn_cmd_fetch`` and
``czn_cmd_fetch_chk``, the fetch proof harness, the places in ``czn_cmd``, ``czn_cmd_regs`` and
``czn_pwr`` that drive the live flag, the stop, the ring base, size and tail and the flush and
tail hold flags, and the Ring registers, Dispatch and Power control sections of the interface
specification, and worked the cases below through the RTL cycle by cycle. The equivalence
checker then compared the module before the change with the module after it, RTL against RTL
and in both directions. Each side was written as the word-level reference of the equivalence
flow. The checker does not take word-level cells in the design under check, so that side was
lowered to generic gates with Yosys (``techmap``, with its x constants tied to 0), while the x
values of the reference side stayed free. Both runs paired all 4,854 register bits one to one and
proved their next states and all 2,458 output bits equal, from any state, so the two modules
agree in every state, reachable or not. The same check found a difference on each of the
planted faults below. These checks and a probe bench were run outside the repository and are
not kept. On the RTL of the change ``make test-cmd`` (eight seeds), ``make formal-cmd_fetch``,
``make formal-cmd_order`` (all six tasks, although its harness holds the dispatch, semaphore and
completion units and no fetch unit) and the top-level cases ``qch_gemm_deny``,
``qch_doorbell_race``, ``qch_completion_pending``, ``qch_stopped_access``,
``qch_reset_stopped``, ``ring_tail_back``, ``ring_sync_fence``, ``irq_done_reset``,
``graph_random_1_reset``, ``qch_gemm_deny_large`` and ``qch_reset_stopped_large`` (``make
build/test/<bench>/run_<case>.result``) passed. No top-level case reprograms a drained ring
without a reset. ``ring_sync_fence`` has its base write refused while the ring is busy, and
``irq_done_reset`` sets its rings up again after a reset. ``make lint`` passed on both builds.
Elab, coverage, mutants, synthesis, layout, the other proofs and the other top-level cases were
not run on the change, so whether it closes the 31.2 ps miss is not known.

The probe was a copy of the ``cmd`` bench with two directed tests of its own. In the first,
rings 0 and 1 have four descriptors posted each and a read request is held with ready low when
the stop rises, and only the held request may be taken until the stop falls. In the second,
ring slot offsets carry into the upper base bits, across a change of ring 2's base and size
and with all four rings wanting. For example, ring 2 at 0x13_FFFF_FF00 with eight entries has
descriptor 4 at 0x14_0000_0000. The expected addresses come from the bench's own ring model
(base plus 64 times the count modulo the ring size). The probe passed seeds 1 to 3 on the RTL
before and after the change.

Four faults were planted on copies of ``czn_cmd_fetch.sv``. They are deliberate test bugs,
never applied to the product. Each copy ran ``make test-cmd`` (eight seeds), ``make
formal-cmd_fetch``, ``make formal-cmd_order``, the eleven top-level cases above, the probe
(seeds 1 to 3) and the equivalence check against the change.

.. list-table::
   :header-rows: 1
   :widths: 28 42 30

   * - Fault on a copy
     - Killed by
     - Survives
   * - The one-hot select takes the next ring's address (``pick == r + 1``)
     - All eight ``cmd`` seeds, on the bench's record checks (the first record completes
       INVALID from another ring's address, then "job carries the posted descriptor" and
       "started twice"). All eleven top-level cases: nine on the environment's checks (a done
       interrupt or a register value that never comes, and in six of them DRAM bytes that
       differ from the model's image), ``graph_random_1_reset`` on its check that the reset met
       a write burst part-sent, and ``ring_sync_fence`` at the testbench's cycle watchdog. The
       probe and the equivalence check.
     - Both proofs. The fetch proof checks no request address, and the ordering proof has no
       fetch unit. No checker assertion fires in the ``cmd`` bench.
   * - The load ignores the stop
     - The probe's stop test, on all three seeds (eight reads taken while stopped). The
       equivalence check.
     - Every check of the project that was run (M1).
   * - The load ignores the live flag
     - The equivalence check of the module alone, whose inputs are free.
     - Everything else, the probe included. This is expected, see below.
   * - The address ignores the offset carry (upper base bits always ``base_upper``)
     - The probe's carry test, on all three seeds (ring 2's descriptor 4 read from
       0x13_FFC0_0000 and completed INVALID). The equivalence check, at request address bit 22.
     - Every check of the project that was run, the whole of ``make test`` included (M2).

The live flag is low only in the cycle after reset is released. The register unit's tails and
the fetch counts are reset with it, so in that cycle every tail equals its fetch count and no
ring wants a read. A load that ignores the flag therefore cannot be told apart at the unit's
ports, and no test can kill it. The same holds for the stop at the top level, since the block
leaves reset stopped and the power unit stops it later only after judging every ring idle with
the register port closed, but not for the unit alone, whose stop is a free input.

.. list-table::
   :header-rows: 1
   :widths: 5 35 8 30 22

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - M1
     - Rings 0 and 1 have four descriptors posted each, and a read request is held with ready
       low when ``pwr_cmd_stop`` rises. Only the held request may be taken until the stop
       falls. A copy whose load ignores the stop takes all eight reads while stopped, and
       passed ``make test-cmd``, both proofs and the eleven top-level cases, because
       ``test_pwr`` raises the stop with no ring wanting and the fetch proof, which drives the
       stop freely, has no property on what the unit requests while stopped.
     - low
     - None in the RTL. The ``cmd`` bench test ``test_stop_fetch`` checks the rule of the
       interface specification's Power control section that a stopped unit fetches nothing.
       It raises the stop on this case, then at each of eight cycles after a pair of
       doorbells with the DRAM port always ready, and allows only the read offered when the
       stop rose.
     - ``cmd`` bench ``test_stop_fetch``, every seed of ``make test-cmd``.
   * - M2
     - Ring 2 has base 0x13_FFFF_FF00 and eight entries, so the slot offsets of descriptors 4
       to 7 carry into base bits [39:22] and descriptor 4 is at 0x14_0000_0000. A copy whose
       address ignores the carry reads it from 0x13_FFC0_0000 and the job completes INVALID.
       No bench or case placed a ring across a 4 MiB boundary. The ``cmd`` bench's rings start
       on 16 MiB boundaries, and no top-level case's ring base plus its size crosses one, so
       the copy passed ``make test-cmd``, both proofs and the whole of ``make test`` (156 runs
       pass, and the five known failures end as listed). By the same count no case's
       completion queue crossed a 512 KiB boundary, where the record address of the completion
       unit carries in the same way.
     - medium
     - None in the RTL, which is right (the probe and the equivalence check). The ``cmd``
       bench tests ``test_ring_carry`` and ``test_cq_carry`` place rings across 4 MiB
       boundaries and completion queues across 512 KiB boundaries, with a change of base and
       size in each. In ``test_ring_carry`` all four rings want reads at once, and every
       descriptor read is checked against the bench's ring model.
     - ``cmd`` bench ``test_ring_carry`` and ``test_cq_carry``, every seed of ``make
       test-cmd``.
   * - M3
     - The known issues say of the small build's miss that no attempt has been made at the
       fetch path itself and that the next step is its address adder and the fan-out of
       ``cmd_live_q``. The README, the implementation results and the known issues give
       -31.2 ps as the slack of the RTL in the tree. After this change neither holds until
       ``make synth-czn_npu_small`` has run on it.
     - low
     - The small build's synthesis was run on the change, and the README, the implementation
       results and the known issues give its figures.
     - ``make synth-czn_npu_small``.
   * - M4
     - The comment on ring eligibility and the commit say that the live flag and the stop gate
       only the load of the request register. They gate ``load_request``, which also moves the
       picked ring's fetch count, its count ahead and its pending count (``load``). The design
       is right, as it was before the change, and the comment is not.
     - low
     - The comment names the counts too.
     - None, a comment.

Checked without a fault: the live flag low with rings wanting, which only the proof harness and
the equivalence check can drive. Before the change every request flag was low, the pick fell
back to ``last_ring_q`` and nothing loaded. Now the pick goes to the nearest wanting ring, but
``load_request`` is low, so the request register, ``last_ring_q`` and the counts hold, and the
next cycle picks from the same ``last_ring_q`` and request flags as the old RTL. Nothing else
reads ``want`` or ``pick``, the checkers and the proof harness included. The stop rising in the
cycle a request would load, where nothing loads and the first cycle after the stop falls loads
the same pick as before. A request held with ready low while the stop rises, which stays valid
and unchanged, is taken when ready comes, and then drops because nothing loads behind it. The
live flag falls only with reset, which clears the request valid flag and ``last_ring_q`` at
once. A slot offset that carries: at base 0x13_FFFF_FF00 and count 4 the offset field gives
0xFFFC + 4 = 0x10000, its carry picks the upper bits 0x4FFF + 1, and the address is
0x14_0000_0000, the base plus 256. The per-ring expression is the old one, moved in front of the
pick. A change of ring size or base, allowed only on a quiet ring with nothing pending, so no
held request carries an address of the old setting, and the flush sets the fetch count to the
head, whose next address uses the new mask. A base written while another ring's request is
held leaves that request alone. All four rings wanting, which are served in turn from
``last_ring_q`` + 1, and the pick wrapping from ring 3 to ring 0 (rings 0 and 1 wanting after
ring 3 gives ring 0). With four rings and a two-bit pick, the one-hot select has exactly one bit
set for every pick, so the AND-OR equals the old indexed mux. No coverage exclusion or mutant
row points into the changed file. By reading, ``cmd_live_q`` now reaches the enables of the
request register and of the ring counts through one AND with the request flags and the ready
term, and no longer reaches the pick or the address select. Because the flag is redundant at
the unit's ports (see above), dropping it from ``load_request`` would take it off the path
altogether, at the cost of resting on the register unit's reset.

The new ``cmd`` bench tests were run against the two fetch faults of M1 and M2 and a third
fault on the completion unit, each planted on a copy of the repository. These are
deliberate test bugs, never applied to the product. Each copy ran ``make test-cmd`` (eight
seeds). Every seed failed on the bench's own checks with no time-out, and only in the test named
below.

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Fault on a copy
     - Killed by
   * - ``czn_cmd_fetch.sv``, the load ignores the stop (M1)
     - ``test_stop_fetch`` on all eight seeds. With the read held, all eight reads are taken
       while stopped, and on every seed four to seven stops of the sweep take reads as well.
   * - ``czn_cmd_fetch.sv``, the address ignores the offset carry (M2)
     - ``test_ring_carry`` on all eight seeds. Ring 2's descriptor 4 is read at 0x13_FFC0_0000
       against 0x14_0000_0000 in the model, and the job completes INVALID.
   * - ``czn_cmd_cpl.sv``, the record address drops the carry out of the queue offset (upper
       base bits always taken from ``regs_ring_cq_base``)
     - ``test_cq_carry`` on all eight seeds. Ring 1's record 1 is written at 0x21_0000_0000
       against 0x21_0008_0000 in the model, and every other record past a boundary is misplaced
       in the same way.

Head FIFO data loads
--------------------

The data registers of ``czn_head_fifo`` no longer wait for the push. The head register loads
whenever the head is empty or its word leaves (``head_open``), from the storage when words are
stored and from ``push_data`` otherwise, and the storage slot at the write pointer loads
whenever the queue is not full (``store_open``). A word that was not pushed therefore lands
only where no valid word is, and the valid flag, the level and the pointers still follow the
push as before. ``push_ready``, ``pop_valid`` and ``level`` were meant to be unchanged in every
cycle and ``pop_data`` in every cycle in which ``pop_valid`` is high, while ``pop_data`` is now
undefined while ``pop_valid`` is low. The aim is timing, because the push is decided late in
cmd (a semaphore count through the dispatch decision) and reached the enables of the 500-bit
head register of each engine job queue through nets of high fan-out. The module holds cmd's
five engine job queues, each on a clock gate that opens on a push, a pop and before
``queue_live_q`` is set, and the quantizer's job queue (``u_jobs``). Both have a depth of two on
both builds (``ENGINE_QUEUE_DEPTH`` and the quantizer's ``JOBS``).

A reviewer who had no part in the change read its commit, the whole of ``czn_head_fifo``,
``czn_fifo_chk`` and the ``head_fifo`` bench, the queues and their gates in
``czn_cmd_dispatch`` with its checker, the job ports of the engines that take them (the DMA
load and store engines, the operand fetch walk, the vector unit and the quantizer), the
quantizer's use of its head (``head_job``) and the completion unit's grant of the done ports,
and worked the cases below through the RTL cycle by cycle. On the change ``make
test-head_fifo`` (three seeds), ``make test-cmd`` (eight seeds), ``make test-qnt`` (two seeds),
``make formal-cmd_fetch``, ``make lint`` and sixteen top-level runs (``make
build/test/<bench>/run_<case>.result``) passed: ``engine_queues_full``, ``quant_queue_full``,
``graph_random_1`` to ``graph_random_3``, ``graph_random_1_reset``, ``faults_1``, ``mlp_step``,
``mlp_step_reset``, ``store_pack_switch``, ``quant_rate_dma``, ``vector_reset_reset`` and
``irq_done_reset``, and on the large build ``engine_queues_full_large``,
``quant_queue_full_large`` and ``graph_faults_large_1_reset``. ``make formal-cmd_order`` passed
five of its six tasks, and its ``stable`` task gave no answer (N1). Synthesis, layout, elab,
coverage, mutants, the netlist and energy runs, the other proofs and the other top-level cases
were not run, so whether the change closes the timing it aims at is not known. No mutant row or
coverage exclusion points into the changed file.

The change was also proved outside the repository, and the files are not kept. A SymbiYosys
miter set the module before the change (a renamed copy) beside the module after it, with one
clock, a free reset that is asserted in the first step and free ``push_valid``, ``push_data``
and ``pop_ready``. It asserts equal ``push_ready``, ``pop_valid`` and ``level`` in every step and
equal ``pop_data`` whenever ``pop_valid`` is high. Induction needs lemmas that tie the copies'
state together, so these are asserted too: equal levels, valid flags, accept flags and
pointers, a level of at most the depth with the head valid exactly when the level is not zero,
the write pointer at the read pointer plus the stored count, equal heads while valid and equal
storage in every slot that holds a word. At a width of 3 bits and depths 2, 3, 4, 5 and 8 the
proof closed by k-induction at a depth of 4. Without the lemmas it stays undecided at depths 2
to 4, even at an induction depth of 20. Cover traces at depths 2, 3 and 4 reach a push into an
empty queue, a push beside the pop of the only word, a pop of a full queue and (from depth 3) a
push beside a refill. Every output of the module comes from a flop, so the result also holds
under cmd's clock gates, which only remove clock edges from the sequence that both copies see.

Five faults were planted on copies of ``czn_head_fifo.sv``. They are deliberate test bugs,
never applied to the product. Each copy ran the miter (bounded to 16 steps at depths 2, 3 and
4, with only the port assertions, and in prove mode with the lemmas), ``make test-head_fifo``,
``make test-cmd``, ``make test-qnt``, ``make formal-cmd_fetch``, ``make formal-cmd_order`` (with
its ``stable`` task on yices, see N1) and the top-level cases ``engine_queues_full``,
``quant_queue_full``, ``graph_random_1`` and ``mlp_step``. No run ended at a wall-clock time-out.

.. list-table::
   :header-rows: 1
   :widths: 28 42 30

   * - Fault on a copy
     - Killed by
     - Survives
   * - The storage slot loads in every cycle, full or not (``store_open`` tied high)
     - The miter, on ``pop_data`` in step 6, 7 and 8 at depths 2, 3 and 4. All three
       ``head_fifo`` seeds at every depth, in the bench and on ``a_order``. Both ``qnt`` seeds
       (first the bench's done tag compare, then ``a_order`` and four assertions of
       ``czn_qnt_chk``). ``engine_queues_full``, ``quant_queue_full`` and ``mlp_step``, each on
       ``a_order`` of the quantizer's ``u_jobs`` alone.
     - All eight ``cmd`` seeds, both proofs and ``graph_random_1``. In cmd this copy cannot be
       told apart, see below.
   * - The head loads ``push_data`` even when words are stored
     - The miter, on ``pop_data`` in step 5. All three ``head_fifo`` seeds, all eight ``cmd``
       seeds (``a_order`` first, then "started twice", "completes twice" and "never
       completed", and the bench's cycle watchdog), both ``qnt`` seeds, ``engine_queues_full``,
       ``quant_queue_full`` and ``mlp_step`` (``a_order`` in cmd's queues and the quantizer's).
     - Both proofs and ``graph_random_1``, which never refills a head from the storage.
   * - The head opens only while empty, not when its word leaves (``head_open`` without the
       pop)
     - The miter, on ``pop_data`` in step 4. All three ``head_fifo`` seeds, all eight ``cmd``
       seeds (first "tag issued while in flight", then ``a_order`` and
       ``done_tag_in_flight``, and the cycle watchdog), both ``qnt`` seeds and all four
       top-level cases.
     - Both proofs.
   * - The head takes the storage whenever it is valid, not when words are stored (a push
       beside the pop of the only word takes the empty slot)
     - The miter, on ``pop_data`` in step 4. All three ``head_fifo`` seeds, all eight ``cmd``
       seeds (as the fault above), both ``qnt`` seeds (``a_order`` and four assertions of
       ``czn_qnt_chk``) and all four top-level cases.
     - Both proofs.
   * - The storage also opens at full when the head leaves
     - Nothing. The miter proves it equal to the module before the change at every depth,
       because the slot written is the one the head empties in that cycle.
     - Expected, it is an equivalent copy.

The proofs of cmd kill none of the four faults, as the formal notes say, since they check the
queues only through the head's valid flag, the level and ``formal_jobs_stable``, and not the
order of the words. The first fault needs a full queue that is clocked without a pop. cmd's
queues are full only when their push is refused, and then their gate opens only on a pop, in
which the extra write lands in the slot being emptied, so in cmd the fault is equal to the
product. The quantizer's queue runs on the unit clock and shows it.

.. list-table::
   :header-rows: 1
   :widths: 5 35 8 30 22

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - N1
     - ``make formal-cmd_order``, task ``stable`` (boolector, induction depth 3). On the RTL
       just before the change it passes in 14 s. On the change the base case passes, and the
       induction at step 3 gave no answer in 60 minutes, when it was stopped. The same task
       on yices passes on the change in 22 s, and taking ``formal_jobs_stable`` out does not
       bring boolector back within 5 minutes. The make rule of a proof task has no time
       limit, so ``make formal`` and ``make ci`` wait on it.
     - medium
     - The ``stable`` task runs on yices, and the formal notes give its engine and time.
     - ``make formal-cmd_order`` (``stable`` proved in 47 s).
   * - N2
     - The implementation results, the README and the known issues give the synthesis,
       layout, equivalence and energy results of cmd, qnt and both whole builds as the
       design's present results. All of them were made before this change, which alters both
       units, and none of the documents says so. The commit gives the -82.8 ps that motivated it, but
       no figure after it.
     - low
     - Synthesis, the cmd and qnt layouts, the netlist and the energy runs were repeated on the
       change, and the documents give those figures.
     - The runs named in the implementation results.

Checked without a fault: a push into an empty queue, where the old RTL loaded the head on the
push and the new one loads it in every such cycle, so both hold the pushed word and the head
stays invalid without a push. A push beside the pop of the only word, which both put into the
head, while the new RTL also writes the empty slot at the write pointer without moving it. A
pop with one or more words stored, with or without a push, where both refill the head from the
read pointer, and the slot at the write pointer, written by the new RTL in every cycle below
full, is never the read slot, because the stored count is then below the storage depth. A full
queue, which refuses the push, writes no slot and refills the head only on a pop. Depth 2 with
its one slot and both pointers tied to zero, and depths 3, 4, 5 and 8, the last two with
storage depths that are not a power of two. A reset, which clears the valid flag, the level,
the pointers and the accept flag but no data register, and its release cycle, in which the
push is still refused and the head may load unused data. The gate of each cmd queue, which
opens before ``queue_live_q`` is set, so the accept flag rises as before, and afterwards only on
a push or a pop. The extra loads happen only on edges that the gate passes, and an edge that it
holds back would have written only unused registers. A queue whose last job leaves without a
push now shows the dispatch's current descriptor on its job port while the valid is low.
Every engine takes its job port only on valid and ready (``job_q`` of the DMA engines,
``tag_q`` and ``body_q`` of the operand fetch walk and the vector unit), the quantizer's job
checks lead to a start or a push only through ``job_fire``, and the dispatch checker, the
vector unit's checker and ``czn_fifo_chk`` compare job data only while it is valid. The
quantizer reads ``head_job`` in its done valid and its end counts only with ``head_valid`` or
``done_fire``, and cmd's completion unit registers a done word only on a grant, which needs
the valid. The ``qnt`` bench drives its job port to unknown values between offers, so the
quantizer's empty head takes them, and both seeds pass. By reading, ``push_valid`` now reaches
the valid flag, the level, the pointers and, in cmd, the enable of each queue's clock gate (one
gate per queue, as before), while the data enables are made of ``head_valid_q``, the level and
the pop. The pop still reaches the head's enable, as it did through the refill. In idle both
the cmd queues' gates and the quantizer's unit clock are closed, so the extra loads add no idle
clock power, but a busy queue now writes its storage slot in every clocked cycle below full,
and an emptied cmd queue's head toggles with the dispatch's descriptor. ``make power`` was not
run, so their cost is not known.


After this review the storage slot went back to loading on its push (``store_push``), and only
the head register keeps the open enable. The linked large build had missed by 164.8 ps inside
cmd on that RTL: the storage enable taken from the level joined the full test behind
``push_ready``, so the test drove some 520 storage enables through two heavy nets before it
reached the dispatch decision. The review's miter was run again on the module as it now
stands, against the same copy of the module before the change (``sby`` in prove mode, the same
lemmas). It proved the ports equal at depths 2, 3, 4, 5 and 8 by k-induction, and its covers
passed at depths 2 to 4. ``make test-head_fifo``, ``make test-cmd``, ``make test-qnt``, ``make
formal-cmd_order``, ``make formal-cmd_tags``, ``make formal-cmd_fetch`` and ``make
formal-cmd_regs`` passed on it. The planted faults that write the storage while it is full or
open it on a pop no longer apply, and were not run again.

Accumulator normalization terms
-------------------------------

Stage n2 of ``czn_acc_norm`` no longer forms the block exponent and the three alignment bounds
by subtracting the leading-zero count from the exponent and then adding each bound's offset, two
14-bit adds in series. It now forms from the n1 flops alone the exponent of the unshifted sum
(``exp_top_n1``, the block exponent plus 196) and, for each bound, tests of its range against
every count from 0 to 127 (``bound_base``). The count then meets only 7-bit compares and a 7-bit
subtract whose borrow picks either the upper bits or those bits minus one (``bound_after``).
For example, a bound whose base is 128 at a count of 5 takes 0 - 5 in the low bits, which
borrows, so the upper bits 1 become 0 and the bound is 123. With a base of 384 the upper test is
set for every count, because even 384 - 127 is past 256. Stage n1 also registers whether the
block sum is zero (the new ``zero`` field of ``acc_magnitude_t``) where n2 used to test the
magnitude. Nothing at the module's ports was meant to change. The change is aimed at the
normalization, the worst path of both whole builds.

A reviewer who had no part in the change read its commit, the whole of ``czn_acc_norm`` and
``czn_acc_pkg``, the alignment stage of ``czn_acc_loop``, which is the only reader of the
bounds, the Block products and Accumulation sections of the numerics specification and the GEMM
section of the interface specification, and worked the edge values below through the RTL. On
the change ``make test-acc`` (three seeds, each running both builds), ``make test-dpe`` (three
seeds) and ``make lint`` (both builds) passed, and so did the whole of ``make test``, in which
156 runs pass and the five known failures end as listed. The dpe bench's file list holds no acc
RTL, so it says nothing about this change. The top-level cases ``gemm_edges``,
``gemm_pairs_e5m2``, ``gemm_pairs_int8``, ``gemm_mxfp8_basic``, ``sparse_edges``,
``gemm_edges_large``, ``large_gemm`` and ``sparse_edges_large`` (``make
build/test/<bench>/run_<case>.result``), which hold all-zero blocks, cancelling blocks, NaN
scales, combined scales past the FP32 range and the widest E5M2 sums, passed on the change and
on a copy with the RTL before it, as did ``make test-acc``. Elab, mutants, the proofs,
``make test-release``, synthesis and layout were not run, and coverage only for the acc bench
(P2). Whether the change shortens the path is therefore not known (P3).

Three checks were run outside the repository and are not kept. A bench set the module before
the change (a renamed copy with its own package) beside the module after it on the same inputs
and compared both outputs with four-state equality in every cycle. It also checked every
operand against one worked out in the bench from the block sum and exponent alone (leading and
trailing zeros, the clamp of each bound to 0 to 256, the bias picked as the block leaves n1).
It drives every block exponent from -512 to 511 with every leading-zero count from 0 to 70.
Count 0 comes only from the most negative sum, -2^69, and count 70 only from zero. Each count
from 1 to 69 is driven with the smallest, the largest and a random magnitude of both signs. Slot,
first, last, tile, the NaN and infinity flags and the bias words are random, about one vector
in eight follows an idle cycle with random data, and a reset in mid-traffic comes every 97
exponents, with vectors offered while it is low and in the first cycle after it. Seeds 1 to 3
each drove 425,984 vectors in some 487,000 cycles. No cycle differed, no operand differed from
the expected one, and all 72,704 pairs of exponent and count were reached, both signs for counts
1 to 69. A second bench swept the two new functions, copied word for word from the RTL, against a
plain clamp of base minus count for every 14-bit base and every count from 0 to 127 (2,097,152
pairs, of which the bases -443 to 835 are reachable). None differed.

The equivalence checker then compared the two versions, RTL against RTL, as the review of the
descriptor pick did. Each side was written as the word-level reference of the equivalence flow,
and the side under check was lowered to generic gates with Yosys (``techmap``, its x constants
tied to 0). The new zero flag is a register with no partner in the old module, so the results
are these:

.. list-table::
   :header-rows: 1
   :widths: 45 55

   * - Run, in both directions unless named
     - Result
   * - Registers paired one to one (mode ``strict``)
     - No answer, because the zero register has no partner. Not a pass.
   * - Both modules started by one clock with ``rst_n`` low, registers free (mode ``reset``)
     - Equivalent. All 171 output bits agree in every cycle (268 register bits against 269).
   * - One module's runs from that reset taken as runs of the other, with the other's unreset
       data registers starting wherever serves (mode ``replace`` with the reset)
     - Equivalent, so every run of either module from reset is a run of the other.
   * - The same without a reset
     - No answer.
   * - The module after the change from any power-up against the module before it from reset
       (mode ``twoway``)
     - A difference, with no trace that reaches it. The other direction gave no answer.

What is proved is that the outputs agree in every cycle for every input sequence that begins
with a reset. They do not agree from every power-up. A power-up with ``valid_n1`` set and a zero
flag that disagrees with the magnitude gives an operand that the old module cannot give. No
such state follows a reset, because the flag and the magnitude load under the same enable, and
``valid_n1`` is set only in the cycle after such a load.

Seven faults were planted on copies of ``czn_acc_norm.sv``. They are deliberate test bugs, never
applied to the product. Each copy ran the side-by-side bench, the function sweep where the
fault is in the two functions, and the equivalence check against the module before the change
(mode ``replace`` with the reset). All but the equal copy then ran ``make test-acc`` (three
seeds). The two copies that passed it ran the whole of ``make test``, and the others the eight
top-level cases above.

.. list-table::
   :header-rows: 1
   :widths: 28 42 30

   * - Fault on a copy
     - Killed by
     - Survives
   * - The upper test of a bound at base 257 is left out (``high_never`` at ``over <= 0``)
     - The side-by-side bench (exponents -67, 61 and 188 at count 0, where one bound is 257),
       the function sweep (base 257 at count 0) and the equivalence check, at bit 0 of
       ``acc_larger``.
     - The whole of ``make test``. The loop compares every bound with an 8-bit exponent, so
       256 and 257 act alike, and count 0 needs the most negative sum. See below.
   * - The borrow does not reach the upper bits (``value_less`` not used)
     - Everything that was run: both benches, the equivalence check, all three acc seeds on
       the bench's byte checks (243 errors on seed 1) and all eight top-level cases on their
       DRAM images.
     - None.
   * - The zero flag taken from the sign of the block sum
     - Everything that was run: the side-by-side bench, the equivalence check, all three acc
       seeds and all eight top-level cases.
     - None.
   * - The lower test of a bound at base 128 is left out (``low_never`` at ``base >
       COUNT_SPAN``)
     - Both benches (base 128 at every count from 1), the equivalence check and all three acc
       seeds (8 errors on seed 1).
     - All eight top-level cases.
   * - The block exponent loses its borrow (``exp_top_less_n1`` not used)
     - The side-by-side bench, the equivalence check, all three acc seeds and six of the eight
       top-level cases.
     - ``gemm_mxfp8_basic`` and ``sparse_edges``.
   * - The upper test always set from ``over >= 128`` instead of 127
     - Nothing. The bound at ``over`` = 127 is 256 for every count either way, and the
       equivalence check proves the copy equal, so this copy only shows that the checks call
       equal what is equal.
     - Both benches and the equivalence check, as it should. It ran nothing else.
   * - The upper test of a bound at base 256 is always set (``high_never`` at ``over < -1``)
     - Both benches (base 256 at every count from 1) and the equivalence check.
     - The whole of ``make test`` (P1).

The fault at base 257 is harmless at the acc unit's ports. The bounds reach only the loop's
three compares against the accumulator's 8-bit exponent, which is at most 255, and a bound of
256 acts there like 257. Count 0 also needs a block sum of -2^69, which no format pair can give
at the top level, since the largest E5M2 by E5M2 sum is 3.0625 x 2^67 in magnitude. Nothing
checks, though, that the bounds stay within 0 to 256, as the package comment says they do.

.. list-table::
   :header-rows: 1
   :widths: 5 35 8 30 22

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - P1
     - The accumulator is 2^89 (0x6C000000) and the block is (2^29 + 1) x 2^-68, which must
       leave it at 0x6C000000. In a second output the accumulator is 2^61 (0x5E000000) and the
       block 2^60, which must give 0x5E400000. A copy whose upper test at base 256 is always
       set gives 0x6C800000 and 0x5D800000, and passed the whole of ``make test``. The fault
       acts only at the block exponents -68, 60 and 187, and only beside an accumulator of
       2^60 or more. The acc bench's random finite biases are below 2^28, and its directed
       cases with larger accumulators have their blocks at other exponents. The RTL under
       review is right (the benches and the equivalence check above).
     - medium
     - None in the RTL. The two cases above are directed cases of the acc bench's generator,
       and its vector files are written again from it. On a copy with the fault every seed of
       the acc bench fails on both builds, and the product passes. A block at every exponent
       that puts a base on 0, 127, 128, 256, 257, 383 and 384, at several counts, is not in
       the bench.
     - ``acc`` bench, every seed of ``make test-acc``.
   * - P2
     - The coverage notes say under Uncovered areas that the clamp of ``exp_bound`` to 0 and
       to 256 in ``czn_acc_norm`` (lines 103 to 106) never ran. Those are the line numbers of
       Verilator's annotated copy, which has one line more at the top. After the change the
       lines hold the new localparams, ``exp_bound`` (lines 117 to 124) takes only the
       zero-sum constants, and a coverage run of the acc bench also reports the two early
       returns of ``bound_after`` (lines 150 to 153) as missed. Both clamps run all the time.
       Over the 57,099 nonzero block sums of the acc bench's vectors a bound clamps to 0 some
       30,000 times and to 256 some 29,000 times, and the side-by-side bench reaches both
       returns of every bound. These are the lines of an ``if`` that returns from a function,
       which Verilator never counts, the reason already given for the exclusion in
       ``czn_cmd_sem``.
     - low
     - The coverage notes drop the item, and the exclusions list the returning lines of
       ``czn_acc_norm`` (118 to 121 and 150 to 153) with that reason.
     - ``make coverage``.
   * - P3
     - The README, the implementation results and the known issues give the whole builds'
       slacks of +6.9 ps and +2.6 ps on the normalization, and the known issues say that the
       normalization has not been given more margin. These are figures of the RTL before this
       change, as is the large acc unit's 21.3 ps, and the sentence no longer holds. The
       commit's figure of -49.5 ps after a change elsewhere in the block is in no document,
       and this review could not check it.
     - low
     - Synthesis of acc and of both whole builds was run on the change, and the documents give
       its figures.
     - ``make synth-acc``, ``make synth-czn_npu_small`` and ``make
       synth-czn_npu_large_linked``.

Checked without a fault: a bound base below 0 gives 0 at every count, and base 0 gives 0 at every
count, through the subtract at count 0 and through the lower test above it. Base 127 at count 127
gives 0 through the subtract with no borrow, and base 128 at count 127 gives 1, with the borrow
taking the upper bits from 1 to 0. Base 256 at count 0 gives 256 through the subtract (``over`` is
-1, so the upper test is off), and at count 1 gives 255 with a borrow. Base 257 gives 256 at count
0 through the upper test and at count 1 through the subtract. Base 383 at count 127 gives 256
through the subtract, and base 384 gives 256 at every count through the upper test. The bases that
occur run from -443 (the accumulator's bound at exponent -512) to 835 (the block's bound at 511),
and the subtract is used only up to base 383, so the 9-bit ``value`` is never cut. Counts 71 to 127
never come from the counter, whose largest count is 70 for zero, but the functions are exact there
too. At exponent -512 every bound is 0 and the block exponent is -316 minus the count, and at 511
every bound is 256 and the block exponent is 707 minus the count, which fits 13 bits.
``exp_negated`` is the count minus ``exp_top_n1`` in seven bits, the same as minus the old block
exponent in seven bits. The most negative sum negates to 2^69 through the carry-select adder, so
its count is 0, its sign set and its zero flag clear, as the old test of the magnitude gave. The
magnitude is zero exactly when the sum is, so the new flag equals the old test whenever n2 reads
it. A zero sum takes the same constants as before: block exponent -1024, all three bounds 0,
``exp_negated`` 0 and trailing count 127. The ``always_comb`` that replaces the exponent and the
terms for a zero sum assigns both on every path, so it holds no latch (by reading, since elab was
not run). No mutant row or coverage exclusion points into the changed file, and no checker
assertion reads the module's operand.

FIFO fill state
---------------

cmd's free tag list (``u_free_tags`` in ``czn_cmd_cpl``) is now a ``czn_lap_fifo`` instead of a
``czn_fifo``. The new module has the ports and the cycle behaviour of ``czn_fifo``, but keeps no
level counter. Each pointer has a lap flag that toggles when the pointer wraps from the last
slot to 0. The queue is empty when the pointers are equal and the laps agree, and full when the
pointers are equal and the laps differ. The ``level`` output is the write pointer minus the read
pointer, plus the depth while the laps differ, all taken from flops. A push or pop therefore only
enables its own pointer and lap flop. For example, at a depth of 5 with the write pointer at 1,
the read pointer at 3 and the laps differing, the level is 1 - 3 + 5 = 3 (slots 3, 4 and 0).
The aim is timing. The pop of the free list is the dispatch decision, and synthesis had shared
the counter's increment and decrement into one adder whose input that pop selected. The list
starts empty and is never preloaded, because the first 64 tags come from the fresh-tag counter. Its ``push_ready`` and ``level`` are left open in cmd,
and it runs on its own clock gate, which opens on a push, a pop and before ``cmd_live`` is set.
``czn_fifo`` keeps its counter and serves every other queue.

A reviewer who had no part in the change read the commits that added the module and took it out
of ``czn_fifo`` again, the whole of ``czn_lap_fifo`` and ``czn_fifo``, ``czn_fifo_chk`` and its
bind, the ``lap_fifo`` bench, the free list in ``czn_cmd_cpl`` (fresh-tag counter, push from the
grant, pop from the dispatch, clock gate), ``czn_cmd_cpl_chk``, the tags harness
``czn_cmd_tags_formal`` with the internal state that its lemmas read (``write_ptr_q``,
``read_ptr_q``, ``accept_q``, ``storage_q`` and ``level``) and the response proof of the mutant
table, and worked the cases below through the RTL cycle by cycle. On the current RTL, ``make
test-lap_fifo`` (three seeds), ``make test-cmd`` (eight seeds), ``make formal-cmd_tags`` (both
tasks), ``make formal-cmd_cpl_response`` and ``make lint`` (both builds) passed. Synthesis,
layout, elab, coverage, ``make mutants``, the ``fifo`` bench, the other cmd proofs, the
top-level cases, ``make test-release`` and the energy runs were not run. Whether the change
closes the timing it aims at is therefore not known from this review.

The module was also proved equal to ``czn_fifo`` outside the repository, and the files are not
kept in it. A SymbiYosys miter set both modules side by side with one clock, a free reset that
is asserted in the first step, and free ``push_valid``, ``push_data`` and ``pop_ready``. It
asserts equal ``push_ready``, ``pop_valid`` and ``level`` in every step, and equal ``pop_data``
whenever ``pop_valid`` is high. The induction lemmas are asserted as well: equal accept flags and
pointers, both pointers below the depth, a level of at most the depth, the write pointer at the
read pointer plus the level modulo the depth, laps that differ exactly when the write pointer is
below the read pointer or equal to it at full, and equal storage in every slot that holds a word.
At a width of 3 bits the results are these (wall-clock times of the whole run):

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Run
     - Result
   * - Proof with the lemmas, depths 1 to 9, 16, 17, 33, 63, 64 and 65
     - Proved by k-induction at an induction depth of 1 at every depth. Each run up to depth 17
       took at most 1.2 s, depth 33 took 2.8 s, 63 took 16.1 s, 64 took 10.9 s and 65 took
       20.3 s.
   * - The same without the lemmas, depths 2, 3, 4, 5 and 8, 12 steps
     - No proof. The induction fails on ``pop_data`` from a state in which slots that hold a
       word disagree, which no reset reaches.
   * - Bounded check of the port assertions alone, 2 x depth + 8 steps
     - Passed at depths 1 to 9 (at most 42.3 s) and at depth 16 (40 steps, 238.3 s). At depth 17
       (42 steps) it gave no answer in 1,100 s and was stopped, so it is not a pass.
   * - Covers at depths 1 to 5, 8 and 9, 2 x depth + 6 steps
     - All reached: a push refused at full, a pop at full, empty again after full, a wrap of
       either pointer, a push beside the pop of the only word, a push beside a pop while the
       laps differ and a reset while a word is held. The two covers of a push beside a pop are
       left out at depth 1, where a queue of one word can never do both.

Every output of the module comes from flops, with no path from an input, so the result also holds
under cmd's clock gate, which only removes edges that both modules would see.

Eight faults were planted on copies of ``czn_lap_fifo.sv``. They are deliberate test bugs, never
applied to the product. Each copy ran the miter (the bounded port check at depths 1 to 9 and the
proof with the lemmas at all fifteen depths), ``make test-lap_fifo``, ``make test-cmd``, ``make
formal-cmd_tags`` and ``make formal-cmd_cpl_response``. Every copy built, and no run ended at a
wall-clock time-out. The watchdogs named below count cycles.

.. list-table::
   :header-rows: 1
   :widths: 28 42 30

   * - Fault on a copy
     - Killed by
     - Survives
   * - The level leaves out the depth while the laps differ
     - The miter, on ``level`` in step depth + 2 at depths 1 to 9. All three ``lap_fifo`` seeds
       at every depth, in the bench and on ``a_level_tracks``. All eight ``cmd`` seeds, but only
       on ``a_level_bound`` and ``a_level_tracks`` of the checker on ``u_free_tags``, because
       nothing in cmd reads the level and the bench's own checks pass. ``formal-cmd_tags``, whose
       induction no longer closes (``formal_tag_free_at_alloc``), since its free list lemma
       reads the level.
     - ``formal-cmd_cpl_response``.
   * - ``pop_valid`` is low while full (``!same_slot``)
     - The miter, on ``pop_valid`` in step depth + 2 at depths 1 to 9. All three ``lap_fifo``
       seeds (the bench, ``a_fall_through`` and the watchdog in the drain). All eight ``cmd``
       seeds, on the bench's record counts (first between cycles 30,132 and 31,046) and its
       watchdog. No
       assertion fires in cmd (U3).
     - ``formal-cmd_tags`` (U3) and ``formal-cmd_cpl_response``.
   * - The write pointer wraps only by overflow (``write_ptr_q + 1'b1``)
     - The miter at depths 1, 3, 5, 6, 7 and 9, on ``level`` in step depth + 2. All three
       ``lap_fifo`` seeds, at depths 1 and 5 only.
     - The miter proves the copy equal at depths 2, 4, 8, 16 and 64, so it is equal in the
       product. All ``cmd`` seeds and both proofs, which run only power-of-two depths (64 and 4).
   * - ``FULL_LEVEL`` cut to the pointer width (``LEVEL_W'(PTR_W'(DEPTH))``)
     - The miter at depths 2, 4 and 8, on ``level`` in step depth + 2. All three ``lap_fifo``
       seeds at depths 2, 8 and 64. All eight ``cmd`` seeds, on the checker alone as in the
       first row. ``formal-cmd_tags``, as in the first row.
     - The miter proves the copy equal at depths 1, 3, 5, 6, 7, 9, 17, 33, 63 and 65.
       ``formal-cmd_cpl_response``.
   * - ``push_ready`` without ``accept_q``
     - The miter, on ``push_ready`` in step 0 at every depth. All three ``lap_fifo`` seeds (the
       bench's check in reset and ``a_quiet_in_reset``). All eight ``cmd`` seeds, on
       ``a_quiet_in_reset`` of ``u_free_tags`` alone.
     - ``formal-cmd_tags`` and ``formal-cmd_cpl_response``. By reading, cmd never pushes the
       list in reset or in the cycle it is released.
   * - The push fires without ``accept_q`` (``push_valid && !(same_slot && lapped)``)
     - The miter alone, in step 2 at every depth from 1 to 9 (U1). Since the fix of U1, all
       three ``lap_fifo`` seeds too.
     - All eight ``cmd`` seeds and both proofs.
   * - The read lap toggles when the write pointer is at the last slot
     - The miter at depths 2 to 9, on ``level`` in step depth + 2. All three ``lap_fifo`` seeds
       at depths 2, 5, 8 and 64. All eight ``cmd`` seeds (``a_level_bound`` of ``u_free_tags``,
       then the watchdog, and the record counts on seeds 3 and 7). ``formal-cmd_tags``, whose
       induction breaks ``lemma_free_list``.
     - Depth 1, where both pointers stay on the last slot and the miter proves the copy equal.
       ``formal-cmd_cpl_response``.
   * - The write pointer wraps at or past the last slot (``>=``)
     - Nothing. The miter proves the copy equal at all fifteen depths.
     - Everything, as it should, since the copy is equivalent.

``formal-cmd_cpl_response`` kills none of the faults. It reads the new file, but its one
assertion is that every write response is taken, which the free list does not reach. Three of
the seven real faults are seen in cmd only through the bound FIFO checker, because cmd leaves the
list's ``level`` and ``push_ready`` open, and a wrong level or an early ready changes nothing that
cmd does. Two are not seen in cmd at all. One of them is equal to the product at 64 tags, and the
other needs a push in the cycle after a reset, which cmd never makes.

.. list-table::
   :header-rows: 1
   :widths: 5 35 8 30 22

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - U1
     - A push offered in the cycle a reset is released. At depth 2 the reset is asserted in
       step 0, and in step 1 ``push_valid`` is high with ``push_data`` 0 and ``pop_ready`` low.
       ``push_ready`` is low in step 1, and in step 2 the queue must still be empty (level 0,
       ``pop_valid`` low). The copy whose push fires without ``accept_q`` stores the refused
       word and shows level 1 with ``pop_valid`` high. It passes all three ``lap_fifo`` seeds,
       because the bench's stimulus process holds ``push_valid`` low through the reset and the
       cycle after it, so a push is first offered once ``accept_q`` is set. The requirements
       ask for an access in the first cycle after each reset. The ``fifo`` bench has the same
       stimulus code (by reading). The RTL under review is right (the miter).
     - medium
     - Fixed in the benches. The ``lap_fifo`` and ``fifo`` benches offer a push and a pop
       throughout every reset, so both meet the release cycle, and expect ``push_ready`` high
       exactly when the queue has settled and is not full. A refused word shows up in the next
       cycle, where the level and ``pop_valid`` are compared with the model, and every depth
       must see the offer in every release cycle. The ``head_fifo`` bench already did this and
       is unchanged. On a copy, the push that fires without ``accept_q`` now fails all three
       ``lap_fifo`` seeds at time 45 (level 1 while the model is empty), and the same fault on a
       copy of ``czn_fifo`` fails all three ``fifo`` seeds. It still passes ``make test-cmd``
       and ``make formal-cmd_tags``, because cmd never pushes the list in the release cycle.
     - ``lap_fifo`` and ``fifo`` benches, release cycle checks (``make test-lap_fifo``,
       ``make test-fifo``).
   * - U2
     - The bench's drain waits for ``all_empty()``, which tests configurations 0 to 3 only, so
       it ends once the queues of depths 1, 2, 5 and 8 are empty. On a copy of the bench that
       printed each model's size at the end, the depth-64 queue still held 0, 55 and 41 words
       on seeds 1, 2 and 3. Those words are never popped or compared, and nothing checks that
       every model is empty at the end.
     - low
     - Fixed in the bench. ``all_empty()`` tests every configuration, the drain waits for at
       most 200 cycles, and the run fails for any depth that still holds a word after it. The
       depth-64 queue held 0, 10 and 64 words at the start of the drain on seeds 1, 2 and 3,
       and every word was popped and compared. The change exposed no fault in the bench or the
       RTL. On a copy of the bench that stops popping the depth-64 queue in the drain, seeds 2
       and 3 fail with 9 and 64 words left, and seed 1, whose queue was already empty, passes.
     - ``lap_fifo`` bench, drain check of every depth (``make test-lap_fifo``). The ``fifo``
       bench runs the same drain.
   * - U3
     - Nothing checks that the free list offers a tag while one is free. With the tags
       harness's four tags, once all four have been dispatched, completed and returned, the
       fresh-tag counter is spent and the list is full. Dispatch must then be offered the
       oldest returned tag. The copy whose ``pop_valid`` is low while full offers none, and
       cmd hangs. ``make formal-cmd_tags`` passes on it. In the cmd bench no assertion fires,
       because ``czn_fifo_chk`` runs on the list's gated clock, which stays closed while
       nothing is pushed or popped, so it never samples the full state. The bench sees only
       missing records and its watchdog. As a probe on a copy of the harness, the assertion
       that a tag is offered whenever one of the ``TAG_COUNT`` tags is not in flight proved on
       the product in the ``prove`` task, and a 16-step bounded run of the faulty copy failed
       it in step 6.
     - low
     - Fixed in the checks. ``tag_offered_while_free`` (``cpl_dispatch_tag_valid`` unless all
       ``TAG_COUNT`` tags are in flight) is asserted in the tags harness and, as concurrent SVA
       on the unit clock, in ``czn_cmd_cpl_chk``, which now takes ``TAG_COUNT`` from its bind.
       The ``prove`` task proves it on the product by k-induction at depth 1. On the copy whose
       ``pop_valid`` is low while full, the ``prove`` task fails on it in the induction step, a
       16-step bounded run of the harness fails it in step 6, and all eight ``cmd`` seeds fail
       on the checker's assertion before any other error.
     - ``tag_offered_while_free`` (``make formal-cmd_tags``, ``prove`` task, and ``make
       test-cmd``, eight seeds).
   * - U4
     - ``czn_fifo_chk`` prints values from after the edge, not the sampled ones that failed.
       On the copy without the lap term, ``a_level_tracks`` reported "czn_fifo: level 0,
       expected 0" (``lap_fifo`` seed 1, depth 1, time 55), and on the read lap copy
       ``a_level_bound`` reported "level 62 above depth 64" (``cmd`` seed 1). Both messages
       contradict the failure they report.
     - low
     - Fixed in the checker. The messages of ``a_level_bound`` and ``a_level_tracks`` print
       ``$sampled`` values, and the checks are unchanged. On the copy without the lap term,
       ``lap_fifo`` seed 1 now reports "level 0, expected 1" at depth 1 and time 55. On the
       read lap copy, seed 2 reports "level 3 above depth 2".
     - ``czn_fifo_chk`` messages, read in ``make test-lap_fifo`` runs of both copies. No test
       checks the message text.
   * - U5
     - The known issues list "Review of the FIFO with lap flags" as missing, and say that the
       whole CI run passes on the module. The first no longer holds once this section is
       merged, and this review did not run CI.
     - low
     - Fixed. The row is dropped with this section.
     - None needed.

Checked without a fault: an empty queue, in which ``pop_valid`` is low, a push and a pop offered
together fire only the push, and the word appears at the port in the next cycle, as in
``czn_fifo``. A full queue, in which ``push_ready`` is low, so a pop beside an offered push
frees a slot that is refilled one cycle later at the earliest. A push beside the pop of the only
word, which writes the slot at the write pointer and reads the one behind it, so both pointers
move, each lap toggles only on its own wrap, and the level stays 1. At depth 3 with the write
pointer at 0, the read pointer at 2 and the laps differing, for example, the push goes to slot 0,
the pop reads slot 2, the read pointer wraps to 0, the laps agree again and the level is 1 - 0 =
1. A wrap at depths that are not a power of two (5 has 3-bit pointers and a 3-bit level, and the
codes 5 to 7 are never reached from reset) and at powers of two (8 has a 4-bit level, and 64 a
7-bit one, with ``FULL_LEVEL`` 64). The level is formed modulo 2 to the power ``LEVEL_W``, and
its true value lies between 0 and the depth, which always fits, so the result is exact at every
depth, 3, 7 and 63 included, where level and pointers have the same width. Depth 1, where both
pointers stay at 0, the laps alone tell empty from full and a push never meets a pop. A reset in
mid-traffic, which clears the pointers, the laps and ``accept_q`` but no storage, and its release
cycle, in which the push is still refused. In cmd the list's gate opens while ``cmd_live`` is
low, so ``accept_q`` rises in the first cycle after reset, and by reading, no push reaches the
list before ``cmd_live`` is set, because engine reports are masked until then and the direct
completion queue is empty. The list never overflows with ``push_ready`` open, because it holds
only returned tags, and the tags proof counts a push as done only when ``push_ready`` is high.
The harness's lemmas read only state that the new module still has, and the lap flags through
``level``. By reading, the pop reaches only the enables of ``read_ptr_q`` and ``read_lap_q``
(and the gate enable, as before), and ``push_ready`` and ``pop_valid`` are a pointer compare
and the lap flags, so no adder follows the pop. The subtract and add of ``level`` feed only the
checker and the tags harness in cmd, neither of which is synthesized. No mutant row or coverage
exclusion points into ``czn_lap_fifo.sv``.

Work behind the dispatch decision
---------------------------------

Three pieces of logic that waited on cmd's dispatch decision were restructured, for timing
only. First, the B response of a host write of ``SEM[s]`` is no longer loaded into
``b_resp_q`` from the acceptance of the check. In the cycle of the check ``czn_cmd_sem`` now
registers the dispatch take (``answer_take_q``) beside the range result of each ring and of no
take (``answer_ring_ok_q``, ``answer_idle_ok_q``), and drives ``sem_regs_answer_ok`` from those
registers. ``czn_cmd_regs`` records that the response belongs to a semaphore write
(``b_sem_q``) and forms ``s_axil_bresp`` from the answer while the response is offered. The old
output became the internal ``host_accept``, which ``czn_cmd_sem_chk`` reads, and the new
assertion ``host_write_answer`` (proof task ``host_answer`` of ``cmd_order``) ties the answer to
the decision of the check. Second, the storage slot of ``czn_head_fifo`` loads whenever the
queue is not full (``store_open``), and ``push_ready`` comes from a flop of its own
(``ready_q``), so the wide storage enable no longer loads the net that the dispatch decision
reads. Third, ``czn_cmd_dispatch`` picks the winner's descriptor, read flag, abort flag and
status with the one-hot take (AND-OR), forms the allocation, immediate and queue push valids
one AND-OR behind the take, and reports a head failure as one bit per ring
(``dispatch_regs_fail``) with each head's status. The register unit takes the failing index from
``dispatch_ring_head`` and picks between two error counts by the late failure bit. Nothing at
any port was meant to change in any cycle. The change is aimed at the small build's 64.9 ps
miss from ``u_cmd.u_sem.count_q`` to ``u_cmd.u_regs.b_resp_q`` and at the engine job queue
storage, which met by 2.6 ps.

A reviewer who had no part in the change read its commit, the whole of ``czn_cmd_sem``,
``czn_cmd_regs``, ``czn_cmd_dispatch``, ``czn_head_fifo``, ``czn_cmd_sem_chk`` and
``czn_cmd_regs_chk``, the ``cmd_order`` and ``cmd_regs`` harnesses, the places in
``czn_cmd_cpl``, ``czn_cmd_chk`` and ``czn_cmd_cpl_chk`` that read the dispatch entries, the
quantizer's job queue and its clock gate in the top level, and the sections Registers,
Semaphores, Dispatch, Completion, and Errors, halt, resume and abort of the interface
specification, and worked the cases below through the RTL before and after the change. On the
change ``make test-cmd`` (eight seeds), ``make test-head_fifo`` (three seeds), ``make test-qnt``
(two seeds), ``make formal-cmd_order`` (all seven tasks, 302 s, ``host_answer`` in 9 s), ``make
formal-cmd_regs``, ``make formal-cmd_tags``, ``make formal-cmd_fetch`` and ``make lint`` (both
builds) passed, and so did twelve top-level cases (``make build/test/top/run_<case>.result``):
``sem_race_tokens``, ``sem_race_limits``, ``ring_dma_faults``, ``faults_1``, ``faults_4``,
``irq_done_abort``, ``irq_done_fetch``, ``engine_queues_full``, ``quant_queue_full``,
``graph_random_1_reset``, ``ring_sync_fence`` and ``qch_doorbell_race``. A coverage run of the
``cmd`` bench alone (seeds 1 and 2) was made on the change and on the commit before it (AD4).
Elab, the whole of ``make test`` and ``make coverage``, mutants, the other proofs, the large
build's cases, synthesis, layout, the netlist runs and ``make power`` were not run, so whether
the change closes the miss is not known (AD5, AD7).

The change was also proved outside the repository with SymbiYosys miters, and the files are not
kept. Each miter sets the modules before the change (renamed copies) beside the modules after it
on the same free inputs, with a reset asserted in the first step and free after it, so a reset
can fall anywhere, between a check and its response included. Ports are compared in every cycle,
except that a port formed from registers without reset is compared from the first load of
those registers on, and the dispatch entries and job words only while their valid is high. The
lemmas that induction needs are asserted, never assumed. They tie the state of the two sides
together (equal control registers, equal data registers once loaded, the level, valid flag,
pointers and stored words of each queue), and they relate the new registers to the old ones:
``ready_q`` equals the old accept flag and a level below full, and while ``b_sem_q`` is set
the old ``b_resp_q`` equals the response formed from the semaphore unit's answer.

.. list-table::
   :header-rows: 1
   :widths: 45 55

   * - Miter (smtbmc with yices unless named)
     - Result
   * - ``czn_head_fifo``, width 3 at depths 2, 3, 4, 5 and 8, width 1 at depth 2, width 8 at
       depths 2 and 5
     - Proved by k-induction at depth 4, each in under a second. Without the lemmas, a
       bounded run of 16 steps with the port assertions alone passes at depths 2, 3 and 4.
       Covers reach a push into an empty queue, a push beside the pop of the only word and a
       push offered beside the pop of a full queue, and at depth 4 a push beside a refill.
   * - ``czn_cmd_regs``, with the semaphore answer modelled as a register that takes the free
       decision of each check, as ``host_write_answer`` states it. The old side takes the same
       decision in the check cycle. The old head failure port is driven from the same free ring,
       with that ring's head as its index and its status
     - Proved by k-induction at depth 2 in 186 s (44 assertions, ``s_axil_bresp`` in every
       cycle). Covers reach a semaphore response held three cycles while a take moves the
       counts, a second semaphore write checked right behind the first response, and a head
       failure beside a completion error and a record error on its ring.
   * - ``czn_cmd_sem``, with the answer compared in every cycle to the old acceptance registered
       at each check
     - Proved by k-induction at depth 1 in 102 s, with the counts and the overflow.
   * - ``czn_cmd_sem`` and ``czn_cmd_regs`` together
     - No answer. The induction at depth 3 was stopped after 25 minutes with its base case
       passed, ``abc pdr`` gave no answer in 25 minutes, and a bounded run with the port
       assertions alone passed steps 0 to 3 and gave no answer on step 4 in 25 minutes. The two
       rows above cover the pair between them. Not a pass on its own.
   * - ``czn_cmd_dispatch`` with its five queues, the clock gates passed through as in the
       project's proofs
     - Proved by k-induction at depth 2 in 572 s. The valids, takes, heads and
       ``dispatch_cmd_queues_empty`` agree in every cycle, the entries and job words whenever
       their valid is high, and a head failure gives the old ring, index and status. Covers
       show entries and job words that differ while their valid is low (AD1).

The queue proofs clock every flop on every cycle. Every output of ``czn_head_fifo`` comes from
a flop, and the FIFO miter holds for any input sequence on its own clock edges, so it also
holds when a gate removes edges, because both sides see the same edges. The gate enables of
cmd's queues are formed from signals that the dispatch miter proves equal, and the quantizer's
queue is clocked by its unit's gate, which the change does not touch.

Ten faults were planted on a copy of the repository at the change, each on one changed line.
They are deliberate test bugs, never applied to the product. Each copy ran ``make test-cmd``,
``make test-head_fifo``, ``make test-qnt``, the four cmd proofs and the twelve top-level cases
above, and the miter of its module in a bounded run with the port assertions alone (16 steps
for the FIFO, 20 for the register unit, 12 for the semaphore unit and the dispatch). The steps
in the table are those of these runs. No run ended at a wall-clock time-out.

.. list-table::
   :header-rows: 1
   :widths: 28 42 30

   * - Fault on a copy
     - Killed by
     - Survives
   * - The no-take answer ignores the signal (``answer_idle_ok_q`` always from
       ``host_plain_ok``)
     - All eight ``cmd`` seeds (``host_write_answer``, then the bench's response check), the
       ``host_answer`` task of ``make formal-cmd_order``, and the semaphore miter in step 3.
     - All twelve top-level cases, which leave same-cycle answers to the ``cmd`` bench, as the
       test plan says. ``make formal-cmd_regs``, whose answer is its own register.
   * - The answer registers load in every cycle, not only at a check
     - All eight ``cmd`` seeds, ``faults_4`` (the host's response check and ``b_stable``),
       ``ring_sync_fence``, ``sem_race_limits`` and ``sem_race_tokens``
       (``host_write_answer``), the ``host_answer`` task, and the semaphore miter in step 3.
     - The other eight top-level cases and ``make formal-cmd_regs``.
   * - ``b_sem_q`` is never set, so every semaphore write answers SLVERR
     - All eight ``cmd`` seeds (``sem_write_once`` and the bench's response check), the same
       four top-level cases on the host's response checks, ``make formal-cmd_regs``, and the
       register miter on ``s_axil_bresp`` in step 4.
     - ``make formal-cmd_order``, whose harness has no register unit, and the other eight
       top-level cases.
   * - A failed head's count leaves out the completion errors of its cycle (``count_failed``
       from ``error_count_q``)
     - The register miter, on ``s_axil_bresp`` and ``regs_ring_halted`` in step 3, through the
       count that a resume must name.
     - Every check of the project that was run (AD2).
   * - The failing index is ring 0's head (``dispatch_ring_head[0]``)
     - ``irq_done_fetch`` (``RING_ERROR`` of ring 1 reads index 1 against 0), and the register
       miter on ``s_axil_rdata`` in step 3.
     - All eight ``cmd`` seeds, the proofs and the other eleven top-level cases.
   * - ``ready_q`` from the level before the push (``level_q`` for ``level_next``)
     - The FIFO miter on ``push_ready`` in steps 4, 5 and 6 at depths 2, 3 and 4. Every
       ``head_fifo``, ``cmd`` and ``qnt`` seed (``czn_fifo_chk`` "push accepted while full"),
       ``engine_queues_full``, ``faults_1``, ``quant_queue_full``, ``sem_race_tokens``, and
       the ``stable`` task of ``make formal-cmd_order``.
     - The other eight top-level cases and the other proofs.
   * - ``ready_q`` set while reset is asserted
     - The FIFO miter in step 0. Every seed of the three benches and all twelve top-level
       cases (``czn_fifo_chk`` "handshake active in reset or in the cycle it is released").
     - All four proofs, whose properties hold only out of reset.
   * - The winner's status ORs the status of every ring that can go (``take`` for ``taken``)
     - The dispatch miter, on the immediate entry in step 0.
     - Every check of the project that was run (AD3).
   * - An aborted ENGINE head counts as an engine job (``!abort[r]`` left out of
       ``engine_job``)
     - All eight ``cmd`` seeds (aborted heads reach the engines), ``ring_dma_faults`` on its
       DRAM image, the ``sem`` task of ``make formal-cmd_order``, and the dispatch miter in
       step 0.
     - The other eleven top-level cases, ``irq_done_abort`` among them.
   * - A head failure is reported for every ring that can go (``take`` for ``taken`` in
       ``dispatch_regs_fail``)
     - The dispatch miter, on ``dispatch_regs_fail`` and the immediate entry in step 0.
     - Every check of the project that was run (AD3).

A probe was also run outside the repository. It binds counters into the register and dispatch
units of a copy and ran the eight ``cmd`` seeds and nineteen top-level cases (the twelve above
and ``faults_2``, ``faults_3``, ``faults_5``, ``faults_6``, ``graph_random_1`` to
``graph_random_3``). No run had a head failure in the same cycle as a completion error or a
record error of its ring. Only ``cmd`` seed 5 had a failed head on a ring that lost the
arbitration (twice), and no run had two failed heads able to go in one cycle. The ``cmd`` bench
never held the B response of a semaphore write with ``bready`` low, and the top-level cases
held one for a single cycle at most (AD6). With the last fault of the table applied, seed 5
reports one failure of a ring that was not taken, ends with error counts 1, 4, 2 and 4 against
1, 2, 1 and 4, and passes.

.. list-table::
   :header-rows: 1
   :widths: 5 35 8 30 22

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - AD1
     - The change was meant to leave every port unchanged in every cycle. The dispatch entries
       and the engine job ports are unchanged only while their valid is high. With no take, the
       old dispatch showed the irq bit, the signals and the status of ring 0's head in
       ``dispatch_cpl_alloc_entry`` and ``dispatch_cpl_imm_entry``, and the new one shows
       zeros there. An engine queue whose last job leaves without a push, and every queue in
       reset and in the first cycle after it, loads the descriptor word into its head, so ``cmd_load_job`` and the
       other job ports show it while their valid is low. The miter's covers reach both in step
       1.
     - low
     - None in the RTL. ``czn_cmd_cpl``, ``czn_cmd_chk`` and ``czn_cmd_cpl_chk`` take the
       entries only with their valids, and the engines take a job only on valid and ready, as
       the review of the head FIFO data loads found. The data is unchanged only where its
       valid is high.
     - Dispatch miter above.
   * - AD2
     - Ring 1 takes a head whose fetch got SLVERR in the same cycle as a job of ring 1
       completes with SLVERR and a record write of ring 1 gets DECERR. Its error count must go
       up by 3. A copy whose ``count_failed`` leaves out the completion errors adds 1, and a
       resume naming the right count is refused. It passed every check of the project that was
       run, because no bench or case lands a head failure beside a completion error of its
       ring (probe above). The RTL is right (register miter).
     - medium
     - Fixed in the bench. ``test_fail_and_resume`` lands a head failure, a job error and a
       record write error on one ring in one cycle, and each pair of them, and checks the count,
       ``RING_ERROR`` and resumes around that cycle. The planted copy fails all eight ``cmd``
       seeds on the count of the triple.
     - ``cmd`` bench ``test_fail_and_resume`` (``make test-cmd``), register miter.
   * - AD3
     - Rings 0 and 1 can both go in one cycle, and ring 1's head failed its fetch. Ring 0 wins,
       and ring 1 must neither halt nor count until its head is taken. A copy that reports the
       failure of every ring that can go halts ring 1 a cycle early and counts its failure
       twice, and a copy that ORs the statuses of every ring that can go gives ring 0's record
       FETCH_DECERR (0x05) when ring 0 fails with FETCH_SLVERR beside ring 1 failing
       INVALID. Both passed
       every check that was run. The random traffic of the ``cmd`` bench reaches the first case
       in seed 5 only and checks no error count there, and nothing reaches the second. The RTL
       is right (dispatch miter).
     - medium
     - Fixed in the bench. ``test_failed_heads_meet`` makes failed heads of rings 1 to 3, with
       three different statuses, ready in one cycle and beside a LOAD of ring 0 that wins, and
       checks each ring's records, count, halt and ``RING_ERROR``. The random job graphs check
       each ring's final error count. The copy that reports failures from ``take`` and the copy
       that ORs the statuses fail all eight ``cmd`` seeds.
     - ``cmd`` bench ``test_failed_heads_meet`` and ``test_random`` (``make test-cmd``), dispatch
       miter.
   * - AD4
     - The coverage exclusion of ``czn_cmd_sem`` names lines 82 and 83, the two ``if``
       statements of ``wait_amount`` that return from a function. The change adds four lines
       above them, so they are now lines 86 and 87 and lines 82 and 83 are a comment. A
       coverage run of the ``cmd`` bench (seeds 1 and 2) on the change reports two missed lines
       and two missed branches in ``czn_cmd_sem`` and "exclusion rtl/cmd/czn_cmd_sem.sv matches
       nothing", which fails ``make coverage``. On the commit before the change the same run
       uses the exclusion and misses nothing there.
     - medium
     - Fixed. The exclusion and the coverage notes give lines 86 and 87.
     - ``make coverage``.
   * - AD5
     - The late head failure bit still reaches ``b_resp_q``. ``dispatch_regs_fail`` sets
       ``error_now``, which clears ``resume_ok`` and so ``write_ok`` of a RING_CTRL resume, so a
       path runs from ``u_cmd.u_sem.count_q`` through the wait checks, the take and
       ``resume_ok`` into the response register, the endpoint of the miss before the change.
       This was found by reading.
     - low
     - Not changed. On the netlist of ``make synth-czn_npu_small`` after the change, the timer
       gives the worst path into ``b_resp_q`` 386.9 ps of slack, from a wait select through
       the take and ``resume_ok``, so the path has the margin of a short one. A head failure is
       taken only from a ring that is not halted and a resume is accepted only on a halted one
       (a bounded run of three steps of the dispatch miter also asserts that
       ``dispatch_regs_fail`` never names a halted ring), so ``resume_ok`` could use the
       completion and record errors alone with no change at the ports, if the path ever needs
       it.
     - ``make synth-czn_npu_small``.
   * - AD6
     - A semaphore write whose B response waits for ``bready`` while dispatches and
       completions move the semaphore must keep its answer. The answer now sits in the
       semaphore unit's registers for that time, and no simulation holds such a response for
       more than one cycle (probe above). The RTL is right. The register miter, the
       ``cmd_regs`` proof (``formal_responses_stable``) and the ``host_answer`` task cover it.
     - low
     - Fixed in the bench. ``test_sem_answer_hold`` holds ``bready`` low for 32 cycles after
       refused and accepted semaphore writes while completions and dispatches move the
       semaphore, and checks the response in every cycle. A copy whose answer registers load
       in every cycle fails it on all eight seeds.
     - ``cmd`` bench ``test_sem_answer_hold``, register miter, ``make formal-cmd_regs`` and
       ``make formal-cmd_order``.
   * - AD7
     - The formal notes have no row for the new ``host_answer`` task. The README, the
       implementation results and the known issues give the -64.9 ps miss and the 2.6 ps of the
       queue storage as figures of the RTL in the tree, and the known issues say that only a
       later response for semaphore writes would take the endpoint off the path. All of these
       predate the change, and the commit gives no figure after it.
     - low
     - Fixed. The formal notes have a row for ``host_answer``. ``make synth-czn_npu_small`` on
       the change meets 400 MHz by 6.8 ps, and its figures replace the old ones in the README,
       the implementation results and the known issues.
     - ``make formal-cmd_order``, ``make synth-czn_npu_small``.

Checked without a fault: a semaphore write whose response waits many cycles for ``bready``,
while dispatches and completions move the counts. The answer registers load only in a cycle
with ``regs_sem_write_valid``, and the port performs the next write only when the B slot is
free or freed, so the next check comes at the earliest in the cycle after the response is taken,
and the answer holds until then. Two semaphore writes back to back. The second is performed in
the cycle its predecessor's response is taken, is checked in the next cycle with ``bvalid``
low, when both versions still show the first answer on ``s_axil_bresp``, and is answered in the
cycle after. A write with a partial ``wstrb`` or at a byte offset in the semaphore range is not
staged, so ``b_sem_q`` loads 0 and SLVERR comes from ``b_resp_q`` without the delay, as before.
A reset between the check and the response clears ``b_valid_q``, ``b_sem_q`` and the answer
registers at once, and both versions show OKAY with ``bvalid`` low from then on. A head failure
in the same cycle as a completion error and a record error on its ring counts 3 in both
versions, and ``RING_ERROR`` takes the record error first. A head failure beside a resume write
can only meet a resume of another ring, since the failing ring is not halted, and that resume is
judged by its own ring's events alone. An abort that takes a failed head clears ``head_fail``,
so the record is ABORTED, not counted and halts nothing, as before. A full queue refuses the
push in the cycle of a pop, because ``ready_q`` was loaded from the level of the cycle before,
exactly as the old ready was worked out from it, and takes a push in the next cycle. After
reset ``ready_q`` is low while reset is asserted and in the release cycle, and rises on the
first clock edge, which cmd's gates pass before ``queue_live_q`` is set and the quantizer's unit
gate passes when the power controller opens it, as the old accept flag did. By reading,
``s_axil_bresp`` is now formed from flops through a few gates instead of coming straight from
``b_resp_q``. The ports of the block have 500 ps of output delay. The reviewer did not time
this. ``make synth-czn_npu_small`` and ``make pnr-cmd`` on the change time the port against
that budget and meet.

After the review, the ``cmd`` bench gained ``test_sem_answer_hold``, ``test_fail_and_resume`` and
``test_failed_heads_meet``, written from the interface specification. Of the four planted faults
above that passed every check of the project, the count that leaves out the completion errors
(AD2) and both dispatch faults (AD3) now fail all eight ``cmd`` seeds, and so does the copy whose
failing index is ring 0's head.
