Known issues
============

This is the one list of failing tests, missed targets, unfinished checks and features not yet
built. Each line gives the reason. A run listed in ``dv/known_failures`` is reported by ``make
test`` as a known failure as long as every error it prints matches the listed pattern, so any
other error in the same run still fails the suite.

Failing tests and missed targets
--------------------------------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Test or target
     - Reason
   * - ``make test-vpu``, rate checks ``exp2_64``, ``rcp_64``, ``rsqrt_64`` and
       ``reductions_64``
     - A stream of 64 independent functions reaches 7.529 results per cycle, and of 64
       reductions 0.115 per cycle, against 8 and 0.125, when the rate is taken from the cycle
       the job is taken to its first write request, so that the latency of one instruction
       counts against it. The unit accepts a function every four cycles and a reduction every
       eight, so no window that includes the latency can reach the target. The sustained rates
       of the same streams (the difference of a 128- and a 64-instruction job) are 8.000 and
       0.125 and meet the target, which the architecture states as a sustained rate. The
       latency-inclusive checks stay in as known failures.
   * - ``make test-top``, case ``quant_rate_e2m1_shared``
     - A BF16 source quantized to E2M1 on both axes, with the row and column lines written to the
       banks that the source is read from (192 x 128), reaches 0.413 source pairs per cycle over
       its span (1,858 cycles) and 0.445 sustained, against 0.5. The same job with the source and
       the outputs on separate banks sustains 0.501 (``quant_rate_e2m1``). Each half-word block
       holds its bank for two cycles (interface specification, "Scratchpad arbitration"), and here
       those banks also hold the source. The quantizer's rates hold only while no port, the
       quantizer's own included, meets one of its ports on its banks (performance document,
       "Quantizer"), so this is a weakness of the layout rather than a broken rule. The run passes
       its data checks and is listed in ``dv/known_failures``.
   * - ``make test-top``, case ``dma_transpose_store``, 32-row tiles of 2- and 1-byte elements
     - The 128-row tiles of every element size and the 32-row tiles of 4-byte elements meet
       their limits on loads and stores, and ``dma_transpose_load`` passes. A transposed STORE
       of 32 rows of 2-byte elements takes 967 cycles against a limit of 816 (0.265 beats per
       cycle), and one of 1-byte elements 1,639 (0.156), because a STORE tile holds 4E source
       rows (64 and 128 on the small build), so a job of 32 rows never fills one and pays the
       whole fill and drain (review X1). The sustained figures of these two sizes come from the
       difference of a slow short job and a full one, so they say nothing here. The run passes
       its data checks and is listed in ``dv/known_failures``.
   * - ``make perf-spm``, 95% grid utilization with operands in the scratchpad while the DMA
       keeps 95% of the rate that the same streams reach with the grid idle
     - Listed as a miss after more than two attempts. The grid reaches 99.32% at
       256 x 256 x 512, but the DMA moves 0.758 beats per cycle each way against 0.992
       with the grid idle, 82.7% of its rate, and at 512 x 512 x 512 (``make perf-spm
       PERF_SIZE="512 512 512"``) the grid reaches 99.69% and the DMA 0.819 against 0.992,
       82.6% of its rate. Seven other rules were measured on copies of the design
       (performance document, "How the grid is kept busy"): an urgency distance of 19, 8 or 3
       issues gave the DMA 76.4%, 82.7% and 83.9% with the grid at 99.4% to 99.0%; ranking the
       operand ports below every other port while they are not urgent gave 83.3% to 91.8% but
       took the grid down to 97.7%, 91.5% and 88.4%; an age limit of one cycle gave 75.6% and
       78.7%. The design keeps a distance of 8. The DMA cannot make up a refused cycle, since it
       moves one beat a cycle at most, and every operand request covers eight banks, so about
       half of them meet a DMA request. Steering the operand streams off the DMA's banks would
       need the queue heads' banks at the operand fetch, which is not built. The written
       figure includes the GEMM's own C tile stores, which the grid-idle run lacks.
   * - ``make perf-spm-sparse``, a sparse MXFP8 GEMM with operands in the scratchpad while the
       DMA streams
     - The feature sets no target for this run and asks for its figures only, so it is judged
       against the dense run's 95% grid and 95% DMA share for reference and fails on both. The
       grid is busy 85.07% of the span at 256 x 256 x 512 and 82.35% at 512 x 512 x 512, and
       the DMA keeps about 82% of its grid-idle rate each way (performance document, "Sparse
       GEMM"). Without the DMA streams the same sparse job keeps the grid 97.90% busy, so the
       cycles go to meetings with the DMA's banks: a sparse tile needs 40 of every 64 B-port
       slots against 32 for a dense one. Which of the compressed rows and the metadata reads
       loses most was not measured. ``make perf`` runs it and so fails on it.
   * - ``make perf-dram-sparse`` at its default size
     - The 80% target of the sparse peak holds for the 512 x 512 x 512 GEMM of ``make
       perf-release``, which reaches 88.53%. The quick default run (256 x 256 x 512) reaches
       69.19%, because its 8,192 busy cycles carry the same first loads (about 3,000 cycles) and
       last store.
   * - Whole-build timing margins
     - The small build meets 400 MHz by 6.8 ps (``make synth-czn_npu_small``), on the adder of
       dma's load source walk, which synthesis maps as a ripple chain because its own estimate
       leaves time there. The large build meets by 43.7 ps (``make
       synth-czn_npu_large_linked``), on dma's store packer, and cmd's worst path in it (a
       semaphore wait select through the dispatch decision into an engine job queue's head
       register) meets by 47.4 ps. Synthesis trades what its own estimate of the layout leaves
       over for area, so many paths of a whole build end near zero by the timer, and runs of
       identical RTL can differ by up to some 190 ps on one path (Implementation results,
       "Whole builds"). A change elsewhere in the block can make a build miss again. The block
       has not been laid out whole.
   * - ``make coverage``
     - Passes with every cover point reached, at 99.8% of lines and 99.8% of branches
       (Implementation results, "Tests and coverage"). The scratchpad's full wait of 21
       cycles at a queue head behind a read-modify-write (review R4) is reached by a directed
       phase of the spm bench. On 2 cores the whole target is estimated at 35 minutes. The
       dpe bench is built with Verilator's own unrolling, because Verilator 5.052 loses
       nonblocking writes to the elements of a packed array made in a loop that it keeps as a
       loop inside a process with timing controls, and the bench drives the large grid's
       operand buses in such a loop (see the coverage document).
   * - ``make mutants``, row 11
     - Waived, not proved. The mutant feeds the AXI read data instead of zero into
       synthetic beats, which exist only after a job's read failed and are poisoned, and
       every poisoned word is dropped before the scratchpad. No test can kill the row
       through the scratchpad, because the specification leaves a failed job's destination
       undefined. The miter of the load engine and its mutant (``make
       formal-dma_load_synthetic``, task ``bmc``) finds every port equal for 14 steps from
       reset with every input free. That bound ends before the fault can show, because a
       poisoned word first reaches the write port in step 19 (task ``reach_offer``). In a
       probe with a larger depth, step 14 took another 5 minutes and step 15 had not
       finished after 22 more. An unbounded proof needs induction lemmas that carry the
       decoder's row lengths through the row queue to the unpacker. After a reset in
       mid-row the unpacker's buffer can hold poisoned bytes past those that arrived, and
       only the element limit, set from the row length, clears them on the next row. The
       miter reads the transposer's RAM macros as empty shells whose outputs are cut
       separately in the two copies, so a transposed job whose drain reached the write port
       inside the bound would show a false difference.

Features and checks not yet done
--------------------------------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Item
     - State
   * - Operand fetch staging for sparse chunks
     - A sparse GEMM is fetched in chunks of twice the dense K blocks, so that every compressed
       B row is one full-width read. The staging buffers are sized for those chunks and a dense
       job uses half of them, which nearly doubles the unit (``make synth-opf SYNTH_BUILD=large``
       184,405.5 um2 against 94,334.3 with 8-block sparse chunks, ``make synth-opf`` 47,984.6
       against 25,859.0). The bench measures the sparse rate with prompt grants and A rows
       aligned to a word group only, not A rows that need three requests or refused grants.
   * - Grid area for sparse slots
     - Each engine's tree sums two 16-product halves, with a second final adder, and every
       lane selects its A element from four. The MXINT8 lane order of the sparse mode puts a
       lane's four candidates elsewhere than in the other pairs, so each lane has a 9-input A
       multiplexer rather than a 5-input one. The sparse slots cost the grid about a quarter of
       its cells (``make synth-dpe`` gives 358,751 cells and ``make synth-dpe
       SYNTH_BUILD=large`` 1,367,158). A lane order shared by all pairs would save most of the
       multiplexer but changes the specification's lane table.
   * - Quantizer latency and pruned BF16 rate
     - The pruning rank stage adds one cycle of latency to every QUANT, dense ones included.
       With ``prune`` and the row output, a BF16 source runs at 0.89 source pairs a cycle,
       because the four metadata words cost the row port four cycles a tile (performance
       document, "Quantizer").
   * - Unwritten scratchpad bytes in the model
     - The model takes a scratchpad byte that nothing wrote as zero, while the simulated
       scratchpad holds whatever an earlier case or job left there. A case that stores such a
       gap fails for that reason alone, so the generators keep stored ranges free of gaps.
   * - Vector unit cases at the top level
     - The VECTOR cases (``vector_*``) of the small build run FP32 and BF16 arithmetic, the
       three functions over every input class, reductions, a fault on one ring while another
       runs, a reset during a VECTOR program, loads and stores of the same words, and pairs of
       reductions at every gap up to 17 cycles. The training step of use case 2 runs as
       ``mlp_step`` and ``mlp_step_large``. On the large build, ``vector_large`` runs the
       functions above the small build's element store and a fault at the end of the large one,
       and ``vector_fp32_large`` and ``vector_bf16_large`` run the FP32 and BF16 cases with
       their data below it. The function, reduction and reset cases and the training step with
       a reset in mid-traffic run on the large build before a release (``make test-release``).
       ``vector_faults`` runs on the small build only, because its out-of-range load is in
       range on the large build.
       The reset case reads ``STATUS`` and expects the vector unit busy, four times before the
       host releases the stores of ring 1 by a semaphore write and 24 times after it. The reset
       waits for a store burst, so the first four reads always come before it, and reads cut off
       by the reset are not judged. A probe with the expected bit inverted failed on six reads
       before the reset (``make test-top``, run ``vector_reset_reset``), the last of them four
       cycles before it.
   * - Top-level cases on the large build
     - 29 runs of the large build are part of ``make test-top_large`` and 29 more run only
       before a release (``make test-release``, list ``dv/top_large/cases_release``), because
       CI must stay near half an hour (test plan, section "Large build"). These run on the
       small build only: ``faults_3``, whose completion-queue error range is placed for
       32-byte beats, ``ring_sync_fence``, ``gemm_edges_quant``, ``quant_source_align``,
       ``vector_faults`` and the quantizer rate cases.
   * - Quantizer throughput at the top level
     - Measured by the ``quant_rate_*`` cases of ``make test-top`` for every element format
       from BF16 and from FP32, E2M1 with its source on the banks of the write ports included
       (review R9). Not measured at the top level: the large build. Beside a DMA load the rate
       is only reported, because the specification gives none.
   * - Gate-level runs
     - ``make netlist-test`` and ``make netlist-reset`` pass on the synthesized netlist of the
       small build, without timing, and ``make power`` meets both targets on
       it (idle at 4.07% of busy, MXFP4 at 51.01% of MXFP8 energy per MAC). The routed netlist of
       a whole build and the large build's netlist have not run, since neither exists.
   * - Utilization of the full 512 x 512 x 512 case in CI
     - ``make perf-release`` generates both 512-cube cases first, which takes the model several
       minutes (performance document, "Results"), so the runs stay outside CI. Both 512-cube
       cases are played under two event orders besides the priority order, not 24. The
       committed reduced DRAM case has the same job graph and is played under all 24, and the
       scratchpad case's streams move the same bytes every time. Most of the scratchpad case's
       time goes to the job model's byte-by-byte moves of its DMA streams. The committed
       reduced case (``make perf-dram``) reaches 80.33%, and its job graph limits it to about
       81%.
   * - Utilization runs on the RTL in the tree
     - ``make perf-release`` was run on the RTL in the tree. The other runs of ``make perf``
       (the 256-cube runs, ``make perf-spm-load`` and ``make perf-spm-sparse``) run outside CI and
       were last made on earlier RTL (performance document, "Results" and "Sparse GEMM"), and
       their figures, the misses above included, have not been taken again.
   * - Review of the vector programs
     - LayerNorm in the training step normalizes with a fixed gain and shift, so it has no
       backward pass, and no BF16 form of the step was written.

Weaknesses found by review and analysis
---------------------------------------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Area
     - Weakness
   * - Proof tasks run side by side
     - The tasks of one proof configuration share the status database of the proof tool. One
       run of ``make -j2 formal-cmd_tags`` stopped with a disk I/O error of that database, and
       the same run one task at a time passed. The task rule does not keep the tasks of one
       configuration apart, so a parallel ``make formal`` can fail this way without a fault.
   * - Head failures that meet at dispatch
     - ``test_failed_heads_meet`` in the ``cmd`` bench reaches its cases at few points of its
       sweep: on every seed, ring 1 loses to ring 0's LOAD in one run, two failed heads are
       ready together in three and three in one. It finds them from ring 1's landing on
       ``irq_error`` against the landing of a lone head failure, so it assumes that a head
       failure lands a fixed number of cycles after its read on every ring. If the dispatch
       latency changes, the cases can leave the sweep, and the test then fails its coverage
       checks. The random job graphs check each ring's final error count, but not its halted
       bit or ``RING_ERROR``.
   * - Checker messages
     - The FIFO checker prints the sampled values that failed. Some 66 ``$error`` messages with
       values in 14 other checkers were not checked for the same slip, so the values they print
       may be those after the clock edge rather than those that failed. The checks themselves
       are not affected.
   * - DMA transposes of short rows
     - A transposed job reaches half of the AXI data rate only when it fills its tiles: LOAD
       rows of at least four AXI words, STORE jobs of at least 4E rows, and a scratchpad side
       aligned to the AXI word (review X1). A row-major scale table (512 rows of 16 bytes
       into the scale store) moves at 0.092 of the AXI rate on the small build and 0.045 on
       the large one, because every row is one short burst, and a LOAD with unaligned
       scratchpad columns writes each word in two partial halves. A 32 KiB job is slower than
       the 64 KiB job of the measurement, down to 0.466 for a 1-byte load and 0.316 for a
       1-byte store of 128 rows on the large build (review X2). Contiguous rows could be read
       or written as one run, which is not built.
   * - DMA transposes and other traffic
     - A transposed STORE issues the AWs of its first tile before the tile is full, so all 16
       write slots and the W channel wait on the tile's fill, up to 256 source rows on the
       large build, and a completion record waits with them. An untransposed LOAD behind a
       transposed one waits until the transposer is empty, and meanwhile its R beats hold
       ``rready`` low for descriptor fetches as well (review X3). Nothing hangs.
   * - DMA transposer area
     - Each engine has its own transposer: two tile buffers in four RAM macros
       (``fakeram7_64x256`` on the small build, ``fakeram7_256x256`` on the large one) and a
       corner turn of BYTES x BYTES bytes in flops (8 kbit small, 32 kbit large) with two
       gathers as wide as the AXI word. In the layout (``make pnr-dma``) the unit needs a core
       of 96,661.9 um2 at 40% utilization. With the shared 45% and the shared macro columns
       global routing fails, and 45% with a column per engine was not tried.
   * - Area
     - The quantizer's two 32 x 32 transpose buffers are about 41,000 flops and its two write
       queues about 14,000 more (``make synth-qnt`` gives 77,178 registers in all), the operand
       fetch staging is in flops (33 kbit small, 131 kbit large), and the vector unit is about
       600,000 cells (``make synth-vpu``). None of these was optimized for area.
   * - DMA engine proofs without a bound
     - Load done after its last R beat, store done after its last B response, W beats per
       burst, burst shape and the busy flags are checked only to 28 steps
       (``make formal-dma_bursts_bmc``), with one job per engine at a time, each of one row of
       at most 64 bytes without transpose or packing. A job with bursts first finishes in step
       26, so no run checks two finished jobs with bursts. The outstanding limit and R and B
       balance are proved without a bound (``make formal-dma_ports``). Property-directed
       reachability did not converge on the engines within ten minutes, and induction lemmas
       for the data path were not written.
   * - Vector unit scoreboard proof
     - The pending-bit invariants of the vector unit (one write per register in flight, no
       write without a pending bit, no two ports on one register) are proved without a bound
       at the issue stage (``make formal-vpu_scoreboard``), with the four write units replaced
       by a harness that writes back only registers issued to each. That the lane pipe, load
       path, function unit and reduction unit obey this is checked only in simulation.
   * - Vector unit rate at the ports
     - The unit bench times a job from the cycle it is taken to its first write request,
       because the register-file writes are not visible at the unit's ports. The rate between
       the first and the last write of a stream is measured only in the ``vpu_func`` bench.
   * - Quantizer rate windows
     - A span runs from the host's counter clear to its counter read after the interrupt, so it
       holds a descriptor fetch, a completion record and the host's register accesses besides the
       job, which the allowance of each span covers. The sustained rate is the difference of a
       full job and one of 32 rows, and for the separate-bank jobs (384 and 640 pairs) it resolves
       about a cycle a tile. The rate cases therefore run the host without its random delays and
       the DRAM model without its reordering delay. With both, the separate BF16 job ranged from
       0.930 to 1.024 sustained over seeds 1 to 6, so these cases check the rate of an idle
       system with fixed DRAM latency only.
   * - Quantizer write queues beside other clients
     - The column queue keeps off the bank pair of the reader's next read on the guess that the
       read at the port now is pushed into the scratchpad's queue, so a read and a write pushed
       together reach their queue heads together. This holds only while the queues drain every
       cycle. The row queue, which picks a cycle ahead, keeps off the read after that on the
       guess that the next one is issued and granted too. When another client holds the reader
       back, a block can meet the held read and the arbiter decides between them, which costs a
       cycle. The same happens when a write port is refused, because the blocks in its stage
       and slice then reach the port later than the reads they were picked against (design
       review, W2). Beside a DMA load only ``quant_rate_dma`` measures the rate, and it is
       reported, not judged. The queues steer only around the quantizer's own reads, never
       around other clients.
   * - Quantizer write queue timing
     - The row queue picks a cycle ahead into a stage register, and the column queue keeps off
       that stage's registered banks, so neither pick waits on the other (design review,
       "Quantizer row queue stage"). Each queue's path still runs from a reader register
       through one pick whose select fans out to some 580 flops. The unit meets alone with the
       parameters of both builds.
   * - Quantizer rates with the row queue's stage
     - The row queue's stage and the block's scale stage each add a cycle to a row block's way
       to its port. Every span of the ``quant_rate_*`` cases is within its allowance and every
       sustained rate within 2% of its target (performance document, "Quantizer"), but the
       spans carry those cycles.
   * - Top-level bench start state
     - The top-level bench starts the design from X rather than from random two-state values,
       because the reset synchronizer would otherwise start some runs with reset already low
       and no edge for the flops to see.
   * - Checkers after a reset
     - The multi-cycle properties of the FIFO, skid buffer, ready slice, scratchpad,
       quantizer, vector unit, DMA, accumulator and operand fetch checkers (a request or output held until it is
       taken, a response or write a fixed number of cycles after its cause) are off at the
       first clock edge after a reset, so an attempt that would begin in that cycle is not
       checked. Nothing is accepted in that cycle, so only a request or output already offered
       then escapes its hold check, and only for that one cycle.
   * - Coverage merging
     - Coverage merges all instances of a module, which hides holes that depend on a parameter
       (for example the DMA decoder's STORE-only checks).
   * - Model skip
     - The model test that regenerates the utilization case is skipped unless
       ``CZN_PERF_CASES=1`` is set, because it takes several minutes.
   * - Scratchpad request queues
     - Every scratchpad output comes from a flop, so no path runs from one client through the
       arbiter into another. The queue's ready reaches the load enables of the client's
       request register: the acc row sequencer, the qnt reader's walk, pick and row stage
       through two or three gates, and about 1,180 flops of the vector unit's write request.
       The dma keeps its request slices so that the ready reaches no data path. A store that
       follows a load of the vector unit, or the reverse, waits for the grant pulse, at least
       two cycles.
   * - Vector unit fetch stage
     - The fetch queue and the body word held behind a ``LOOP`` (design review, "Vector unit
       fetch queue") have had one review, which found the fault fixed as L1. None of the
       properties of ``czn_vpu_fetch_chk`` is in a proof. After a ``LOOP`` with a count of
       zero, a body of one instruction, a body that begins with ``LOOP`` or ``END``, or one
       read while the fetch queue is full, the next instruction issues three cycles after the
       ``LOOP`` (vector unit specification, "Microarchitecture").
   * - RAM read data hold
     - The vector unit's fetch stage keeps a loop body's first word on the program memory's
       output for as long as the ``LOOP`` waits at issue, so the macro must hold its read data
       in cycles without an access (design review L2). The project's fakeram7 model does, the
       platform's behavioural model does not, and the RAM wrapper does not state the rule.
       ``body_word_stable`` checks the hold against the model in use in simulation only.
   * - CI time
     - CI runs its six steps as one make run (``make ci``), so that their jobs share the
       cores, the longest chains first. A whole ``.ci/run`` on a clean checkout passed in
       1,744 s of wall time for the checks (29 minutes with the installs), with 12,831 s of
       processor time, on 8 cores. On 2 cores only the processor time counts, which puts it at
       about 107 minutes, well past the half hour and close to a limit of two hours. A run
       without the last two ``cmd`` bench tests took 11,604 s of processor time. To shorten it, the dma, cmd, vpu, spm and acc
       coverage benches are compiled at ``-O1`` (coverage document, "Optimized benches"), the
       DMA cover tasks run on btormc, the arbiter proofs (at depth 4) and ``dma_ports``
       ``prove`` on boolector (formal proofs document,
       "Results"), and a mutant row stops at its first failing seed. The largest items are the
       C++ compile of the coverage builds, the coverage runs of the top-level benches, which
       are compiled without optimization, the ``dma`` mutant rows, the DMA burst tasks and the
       arbiter proofs.
   * - Quantizer write queue checker
     - The checker of the write queues does not assert that a pick is the oldest free slot and
       that a free slot is always picked (review Q4), and two of its assertions restate how
       their signals are built (Q5). Faults of those kinds are caught only by the data compare
       and the rate cases of the ``qnt`` bench. That a block with a scale word is never picked
       while the previous scale word is still to leave (Q3) is asserted.
   * - Request stage margins
     - The matrix path's clock gate stays open from a GEMM job's handshake until opf's first
       request only through the power unit's hold of four cycles (design review, S3). The
       operand fetch releases a staging buffer ``RELEASE_AHEAD`` (7) issues before a chunk ends,
       derived from the scratchpad's read latency and the queue's cycle, and
       ``a_release_ahead`` fails any response that lands in a buffer the issue stage still
       reads.
   * - Layout settings per unit
     - Not every unit passes ``make pnr-<unit>`` with the shared settings. dma has a block of
       its own (a macro column per engine, a 40% core, a placement density of 0.45), because
       with the shared settings global routing fails next to its macro columns. spm has a core
       twice as tall as wide, routes up to M8 and M8 held to right-way wires before detailed
       routing. vpu has a block like dma's, and the shared settings were never tried on it.
       The equivalence checks of dma, opf, acc, qnt and vpu take an x of their reference (a FIFO
       read past its last entry, a case with no matching item) as don't care, a weaker claim
       than for the other units.
   * - Layout port clock
     - The layout SDC takes the flop beyond each port to clock exactly when the first flop of
       the unit by name does, at each corner. In the assembled block the trees of two units
       will differ by the skew of the top-level tree, and the 50 ps minimum delays are then
       the only hold margin for it. The reference flop is not chosen by its place in the
       tree, so the skew inside the unit, tens of picoseconds at WC, moves every port check by
       up to that much.
   * - Scratchpad layout rule on M8
     - The sign-off DRC report of spm comes from the router's own check, which runs with
       the M8 rule that the config adds (right-way wires on the tracks, rectangles only).
       The rule can only add findings. A check with the rule taken off again was run by hand
       once, on a layout of an earlier spm RTL, and found no violation, but it is not part of
       ``make pnr-spm``. M9 lacks the rule in the kit as well, and routes up to M9 were not
       tried with it.
   * - Layout hold margin
     - Hold is repaired to 60 ps, which pads nearly every path between registers at BC and puts
       tens of thousands of hold buffers into the larger units. Detailed routes can take some
       50 ps of hold off an output against the global route estimate, which the margin covers.
       pwr passes with 20 ps as well (``make pnr-pwr HOLD_SLACK_MARGIN=20``), but the larger
       units have not been laid out with it, so the config keeps 60 ps. spm alone is repaired
       to 20 ps, because at 60 ps some 25,000 hold buffers crowd its routing channels.
   * - Layout memory of vpu
     - The equivalence check of vpu (``make equiv-vpu``) peaks at some 13.6 GB in one process,
       and its detailed routing at some 8.8 GB, so ``make pnr`` should not share a machine of
       24 GiB with another large job while it checks vpu.
   * - Idle power margin
     - Idle power meets its target at 4.07% of busy MXFP8 power (``make power``), measured on
       the synthesized netlist with an ideal clock and no wires. Some 2,100 flops and 86 clock
       gates stay on the free-running clock, and the clock tree that will drive them in a
       layout is not in the figure, so the margin may be lost in a layout of the whole block.
   * - Grid energy
     - The grid decodes its operands once per row and column. The effect of that on toggling,
       against a decode in every engine, was not measured.
   * - Semaphore races at the top level
     - The cases ``sem_race_tokens`` and ``sem_race_limits`` only use host writes of ``SEM[s]``
       whose answer is the same in every order of events, because the model cannot tell the
       cycle in which a write lands. Such a write is also judged the same by a check that
       leaves out the dispatch wait and completion signal of its own cycle, so these cases
       catch a lost, doubled or truncated update and a wrong overflow status, but not that
       omission, which is left to the ``cmd`` bench (``test_sem_race_limits`` in the test plan).
       The cases also cannot show which writes met a dispatch or completion in the same cycle.
       Seen at the ports in one run of each (seed 3), 38 of their 44 writes during the traffic
       came within 10 cycles of a completion record's address.
   * - Scratchpad queue proofs
     - ``make formal-spm_arb`` proves the queues and the arbiter through a harness that rebuilds
       the scratchpad's wiring, because its memories are too large to include, so the capture
       stage, the banks and the grant pulses are checked in simulation only. The wait-bound
       properties were not shown to fail on a planted copy (a wait past 21 cycles needs some
       25 steps, and a bounded run to step 22 did not finish in 28 minutes), and the push bound
       of 43 is shown reached by the ``spm`` bench, not by a cover. The ranking properties are
       proved at 4 banks only, since the ranking takes no bank input.
   * - Client queues sized by the scratchpad's limits
     - The dma's grant queue (4 entries) and tag queue (8), the vector unit's tag queue (4) and
       the operand fetch's request facts (4) are sized by the scratchpad's limits of two queued
       requests and four cycles from grant to data. Their room is asserted in simulation and in
       the DMA's bounded runs, but not proved against the scratchpad. The DMA store's 8 read
       credits just cover the round trip at one grant per cycle, so any refused cycle lowers
       its read rate.
   * - Vector unit order proof
     - The holds of a load behind the vector unit's own ungranted stores and of a store behind
       its ungranted loads (review R8, R13) are checked by assertions and the bench and
       top-level cases only. The top-level cases ``vector_store_load`` and
       ``vector_load_store`` cannot see whether a request really waited behind the other port,
       and no planted fault was run against them, while the ``vpu``
       bench cases were shown to fail with either hold removed.
   * - Operand fetch stream choice
     - Each operand side keeps off the bank group of the other side's request register,
       which can differ from the request at the scratchpad's queue head. Its effect on the
       grid was not measured on its own.
   * - DMA requests beside a failed job
     - While a job's error response waits in the read or write mux's response slice, the mux
       grants no job request in that direction, so that no burst of the failed job is granted
       before its engine sees the error. Every other job of that engine waits too, for a load
       until the error beat leaves the slice, which can take many cycles while the scratchpad
       refuses the load's writes. This costs time only around an error and was not measured.
   * - Top-level cases of late bursts
     - ``dma_error_bursts_store`` and ``dma_error_bursts_load`` pin their own seeds, because
       whether a third burst follows an error depends on the timing of the stalls. On a DMA
       without the mend of review row S23 the small-build store case failed at 6 of 6 seeds
       tried, the load case at 3 of 14 and each large-build case at 1 of 2, so a pass at one
       seed shows less than the count suggests. The ``dma`` bench's stalled error test counts
       every burst from the cycle after the error response and failed every seed there.
   * - Done bits after a reset at the top level
     - ``irq_done_reset`` aborts a ring while a long LOAD keeps 16 reads outstanding, so that
       the aborted descriptors should not have been read. The case cannot see whether they
       were, and its part from power-up would also pass if a prefetch slot read as zero. The
       ``cmd`` bench test ``test_abort_unread_reset`` covers unread slots with random power-up
       values and with descriptors left from before a reset.
   * - Completion entry checker
     - ``czn_cmd_chk``, which compares each completion entry's ``irq`` bit and signals with
       the read of its descriptor, runs in simulation only, because no proof harness holds the
       whole command unit, and its ``done_only_when_owed`` bounds done bits from above only. A
       missing done bit is caught by the benches' models.
   * - Reduction checker slot numbers
     - The reduction checker's properties that no reduction meets another in a unit take the
       slot numbers of the package that the RTL uses, so a wrong slot number would agree in
       both, and only the benches' data checks (``reduction_gaps`` and the ``vpu_func`` gap
       phase, with expected values from the model) would catch it.
   * - Job boundaries at the top level
     - ``store_pack_switch``, ``quant_queue_full`` and ``engine_queues_full`` build full queues,
       completions held behind late record responses and STOREs that change mode under W and
       AW stalls, and compare every result and record with the model. From the ports they
       cannot see whether a given completion waited, for how long, or which STORE boundary met
       a stall inside the DMA, and no planted fault of the RTL was run against them.
