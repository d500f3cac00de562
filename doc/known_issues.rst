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
     - A stream of 64 independent functions reaches 7.557 results per cycle, and of 64
       reductions 0.115 per cycle, against 8 and 0.125, when the rate is taken from the cycle
       the job is taken to its first write request, so that the latency of one instruction
       counts against it. The unit accepts a function every four cycles and a reduction every
       eight, so no window that includes the latency can reach the target. The sustained rates
       of the same streams (the difference of a 128- and a 64-instruction job) are 8.000 and
       0.125 and meet the target, which the architecture states as a sustained rate. The
       latency-inclusive checks were written before the design review showed that no such
       window can reach the target, and they stay in as known failures.
   * - ``make perf-spm``, 95% grid utilization with operands in the scratchpad
     - 84.93% at 256 x 256 x 512 when the DMA loads and stores at full rate at the same time.
       With loads alone (``make perf-spm-load``) the figure is 95.20%. The DMA ports rank ahead
       of the operand ports in most pointer positions of the scratchpad arbiter, so A and B
       lose most bank conflicts. Two rounds of fetch scheduling in opf were made. The 512-cube
       run of this measurement was not made because generating it takes the model too long.
   * - Synthesis at 400 MHz, ``make synth-vpu``
     - -47.5 ps on one endpoint inside the function unit (``u_func.g_lane[1].u_lane``, from
       ``reduce_q2`` to ``index_q3[43]``), with every other endpoint met (the next is at
       +8.4 ps). The function unit alone meets by 210 ps, so the miss comes from how the whole
       unit is mapped. Earlier runs of the redesigned unit stopped at -242.0 ps (an earlier
       function unit), -60.6 ps (the LOOP count's zero test behind the scalar register read,
       now a zero flag kept with each register), -108.5 ps and -69.3 ps (the scalar adder
       mapped as a ripple chain, now a carry-select adder with its operands chosen at issue)
       and -44.2 ps (the opcode decode in front of that adder).
   * - Whole-build synthesis, ``make synth-czn_npu_small``
     - -358.2 ps worst setup slack and -345,283.8 ps total at 400 MHz, with at least 2,000
       failing endpoints. Most start at the operand fetch's chunk FIFO read pointer and run
       through the scratchpad arbiter's same-cycle ready into the dma load engine (-358.2 ps),
       opf's own fetch addresses (-273.7 ps), the acc write-back (-170.1 ps) and the qnt reader
       (-80.2 ps). The fix lies in opf and the scratchpad clients, whose files were not part of
       this work. Inside units, the cmd semaphore update from the write address misses by
       237.1 ps (one attempt made the unit run miss and was taken back), vpu by 182.7 ps on
       the path listed above, and acc by 123.3 ps (one attempt, a tree of pairs for the
       leading-zero count, made the unit run miss by 120.2 ps and was taken back). A cmd fetch
       path (-166.2 ps) was changed after the run and has not been synthesized whole again.
       Synthesis's own layout estimate met the clock by 13 ps in this run, so it did not speed
       up the paths that the timer reports failing. Only one or no attempt was made on each
       open path, so this is not yet a listed miss.
   * - Whole-build synthesis, ``make synth-czn_npu_large_linked``
     - -2,605.3 ps worst setup slack and -33,750,082.7 ps total at 400 MHz. The worst path
       runs from the operand fetch's chunk FIFO read pointer through the scratchpad arbiter's
       same-cycle ready into the dma load engine. Every failing path across a boundary in
       its report starts in a scratchpad client or the arbiter and ends in another, but for
       one from cmd into qnt (-118.9 ps). This build links units synthesized
       on their own and optimizes nothing across a unit boundary, so it is not the flat run
       of the full-size design that a release asks for. The flat run
       (``make synth-czn_npu_large``) was killed when the machine ran out of memory, and the
       link alone peaks at 16.2 GB. Recovery checks are left out because the reset net
       from the top to the units is unbuffered until layout. With the large build's
       parameters, three units miss on their own: spm by 117.3 ps on the same ready path,
       vpu by 46.2 ps and cmd by 16.6 ps (``make synth-<unit> SYNTH_BUILD=large``). One
       run was made and no path was worked on yet, so this is not yet a listed miss.
   * - ``make coverage``
     - Passes (99.8% of lines, 99.9% of branches) with one cover point not reached and four
       runs that fail in Verilator only.
       The scratchpad's full wait of 19 cycles behind a read-modify-write (review R4) is not
       reached in simulation, where the spm bench waits at most 12 cycles. The bound is
       proved by ``make formal-spm_arb``, and no directed case has been written. The top-level
       runs with a reset in mid-traffic (``graph_random_1``, ``vector_reset`` and ``mlp_step``)
       trip FIFO, skid buffer, scratchpad, quantizer and vector function unit checkers in
       Verilator, and seed 2 of the acc bench fails at time 0 because Verilator also starts
       the testbench from random values. All pass in ``make test``. In the ``graph_random_1`` and
       ``mlp_step`` runs the FIFO and skid errors come in the cycle the reset asserts, from
       properties that began before it. The cause of the others was not found. The simulator
       starts the top-level design from unknown values and Verilator from random ones, so a
       control flop that lacks a reset and matters after a reset in mid-traffic would show
       in Verilator only. Until their cause is found these runs count as possible design
       faults, not as tool differences. On 2 cores
       the whole target is estimated at 35 minutes. They are
       listed in ``dv/coverage/known_failures`` and the miss in ``dv/coverage/known_misses``.
       With loops kept as loops (the coverage builds' option) the large grid of the dpe bench
       gives wrong sums in Verilator, so the dpe bench is built with Verilator's own unrolling.
       The cause was not found.
   * - ``make mutants``, row 11
     - Still waived on reasoning, not proved. The mutant feeds the AXI read data instead of
       zero into synthetic beats, which exist only after a job's read failed and are poisoned,
       and every poisoned word is dropped before the scratchpad. No test can kill the row
       through the scratchpad, because the specification leaves a failed job's destination
       undefined. A miter of the five data-path stages with free inputs is not enough for a
       proof: on the last chunk of a packed row the unpacker reads buffer bytes past those
       that arrived, left over from the row before, and only the decoder makes sure that
       those bytes lie past the row's last element and are cleared. The leftover bytes of a
       poisoned row differ between the original and the mutant, so the miter must include
       the load engine's control from the decoder on. A first run of such a stage miter with
       free inputs was stopped without a result, and it is not in the repository.
   * - ``make pnr``
     - dma, qnt and pwr pass (``make pnr-dma``, ``make pnr-qnt``, ``make pnr-pwr``) with the
       layout SDC that counts port delays from the unit's own tree. cmd passes on its RTL
       with clock gates (``make pnr-cmd``) and dpe passes (``make pnr-dpe``, 5.3 ps of hold
       left at BC on its result outputs), both laid out with the earlier SDC. spm is not
       routed, after two attempts. At 45% core utilization its macro pins all have access
       points, but global routing still overflowed by 874,005 tracks after 8 extra
       iterations and was stopped, because the bank crossbar does not fit the 50 um channels
       between the macro columns. At 30% (98 um channels) global routing still failed, with
       179,414 tracks over after 30 iterations, most of them on M6 over the macro columns,
       the only horizontal layer there. A taller core with fewer columns to cross, or
       routing on M8 and M9, was not tried. acc passes (``make pnr-acc``). opf routes clean
       and meets setup and hold at both corners (1.0 ps of hold at BC), but its equivalence
       check gave no answer within 1,800 s, having found no relation between the registers of
       the RTL and of the routed netlist, and a second check with the reset named gave none in
       900 s. opf and acc were laid out with the earlier SDC. vpu was not run.

Features and checks not yet done
--------------------------------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Item
     - State
   * - Vector unit cases at the top level
     - Six VECTOR cases (``vector_*``) run on the small build: FP32 and BF16 arithmetic, the
       three functions over every input class, reductions, a fault on one ring while another
       runs, and a reset during a VECTOR program. The training step of use case 2 runs as
       ``mlp_step`` and ``mlp_step_large``. On the large build, ``vector_large`` runs the
       functions above the small build's element store and a fault at the end of the large one.
       Not done: the other cases run on the small build only, and the reset case does not check
       that the vector unit is busy when the reset comes. This follows from the timing instead.
       The program starts when the short run before it completes, which also releases the DMA
       traffic that triggers the reset. It issues in order, and each of its 48 iterations waits
       at least 73 cycles for a reduction, a reciprocal and a multiply (48, 14 and 11 cycles of
       latency), so it runs for at least 3,500 cycles. The reset came 785 cycles after the start
       of the case.
   * - Quantizer throughput at the top level
     - Measured only in the ``qnt`` bench with an ideal scratchpad (review R9).
   * - Gate-level runs
     - ``make netlist-test`` and ``make netlist-reset`` pass on the synthesized netlist of the
       small build from the current RTL, without timing. The routed netlist of a whole build
       and the large build's netlist have not run, since neither exists.
   * - Utilization of the full 512 x 512 x 512 case in CI
     - ``make perf-dram PERF_SIZE="512 512 512"`` generates the case first, which takes the
       model about 20 minutes, so it runs outside CI. The committed reduced case
       (``make perf-dram``) reaches 80.30%, and its job graph limits it to about 81%.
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
   * - DMA transposes
     - Transposed jobs run far below half of the AXI data rate at 80 cycles of latency: 0.19
       of it for FP32 loads and stores and BF16 loads, and 0.094 for BF16 stores (3.00 bytes
       per cycle on the small build), measured by ``make test-dma`` on 32 KiB tiles. A layer
       that transposes FP32 or BF16 data through the DMA will be bound by it.
   * - Area
     - The quantizer's two 32 x 32 transpose buffers are about 41,000 flops, the operand fetch
       staging is in flops (33 kbit small, 131 kbit large), and the vector unit is about 597,000
       cells (``make synth-vpu``). None of these was optimized for area.
   * - DMA engine proofs without a bound
     - Load done after its last R beat, store done after its last B response, W beats per
       burst, burst shape and the busy flags are checked only to 26 steps
       (``make formal-dma_bursts_bmc``), with one job per engine at a time, each of one row of
       at most 64 bytes without transpose or packing. A job with bursts first finishes in step
       24, so no run checks two finished jobs with bursts. The outstanding limit and R and B
       balance are proved without a bound (``make formal-dma_ports``). Property-directed
       reachability did not converge on the engines within ten minutes, and induction lemmas
       for the data path were not written.
   * - Vector unit scoreboard proof
     - The pending-bit invariants of the vector unit (one write per register in flight, no
       write without a pending bit, no two ports on one register) are concurrent assertions in
       ``czn_vpu_chk`` and run in every simulation, but they have no formal proof yet.
   * - Vector unit rate at the ports
     - The unit bench times a job from the cycle it is taken to its first write request,
       because the register-file writes are not visible at the unit's ports. The rate between
       the first and the last write of a stream is measured only in the ``vpu_func`` bench.
   * - Top-level bench start state
     - The top-level bench starts the design from X rather than from random two-state values,
       because the reset synchronizer would otherwise start some runs with reset already low
       and no edge for the flops to see.
   * - Coverage merging
     - Coverage merges all instances of a module, which hides holes that depend on a parameter
       (for example the DMA decoder's STORE-only checks).
   * - Model skip
     - The model test that regenerates the utilization case is skipped unless
       ``CZN_PERF_CASES=1`` is set, because it takes several minutes.
   * - Scratchpad ready path
     - Each ``*_req_ready`` output is worked out in the same cycle from all ten ports'
       requests, write masks included, so a combinational path runs from port to port through
       the arbiter and carries both port budgets. Synthesis meets it by 82.4 ps and layout
       repair closed it, but at the top level it meets long wires.
   * - Layout port clock
     - The layout SDC takes the flop beyond each port to clock exactly when the first flop of
       the unit by name does, at each corner. In the assembled block the trees of two units
       will differ by the skew of the top-level tree, and the 50 ps minimum delays are then
       the only hold margin for it. The reference flop is not chosen by its place in the
       tree, so the skew inside the unit (49 ps in qnt at WC) moves every port check by up to
       that much. The cmd and dpe figures were measured with the earlier SDC, whose fixed 400 ps on
       ``clk_io`` padded their outputs for hold at BC.
   * - Layout hold margin
     - Hold is repaired to 60 ps, which pads nearly every path between registers at BC. In
       qnt 78,366 of the 323,541 cells are hold buffers, 45,765 chains of them in front of the
       transpose buffer, and in dma 18,281 of 124,517. The margin was raised from 20 ps for
       output nets that lost hold in detailed routing under the earlier SDC. With 20 ps and
       the new SDC, qnt passes with 89 hold buffers and 27.0 ps of hold slack at BC
       (``make pnr-qnt HOLD_SLACK_MARGIN=20``), and pwr with none, but dma was not laid out
       with it, so the config was not changed.
   * - Idle power margin
     - Idle power meets its target at 4.25% of busy MXFP8 power, measured on the synthesized
       netlist with an ideal clock and no wires. About 2,100 flops and 86 clock gates stay on
       the free-running clock, and the clock tree that will drive them in a layout is not in
       the figure, so the margin of 0.75 points may shrink. Macro leakage alone is 3.3%.
   * - Grid energy
     - Decoding once per row and column did not shrink the grid in synthesis (289,613 cells
       against 291,445, more registers), and its effect on toggling was not measured.
   * - ``VCVTF`` with ``b`` set
     - Not in any bench case.
