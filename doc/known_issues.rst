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
     - -161.6 ps worst setup slack and -7,059.9 ps total at 400 MHz, measured on the RTL
       before the grid and vector unit changes of the same landing. The failing paths lay
       inside units: qnt -161.6 ps (the unit alone meets by 38.2 ps), acc -152.7 ps, vpu
       -142.8 ps, dpe -140.9 ps and cmd -68.0 ps (semaphore host-delta path, which meets in
       the unit run). The grid broadcast, dpe to acc and acc to spm boundaries met. The
       cmd-to-engine and spm-to-client boundaries were not timed, because the path report run
       was killed when memory ran out. No fix of these paths was tried, and the whole build
       was not synthesized again on the current RTL.
   * - Whole-build synthesis, ``make synth-czn_npu_large``
     - Not completed. The run was killed by the kernel when the shared 24 GiB machine ran out
       of memory, after 35 minutes at 10.9 GB and still in the mapping step. The small build
       peaked at 9.6 GB, and the large one holds more than twice its cells.
   * - Energy (use case 6), ``make power``
     - Idle power is 7.49% of busy MXFP8 power against a target of at most 5% (10.91 mW
       against 145.68 mW, synthesized netlist of the small build before the grid and vector
       unit changes, typical corner). MXFP4 energy per MAC is 57.84% of MXFP8's and meets its
       target. The idle power is 6.0 mW of clock pins of the about 16,000 flops of the command
       unit and the power controller on the free-running clock, and 4.8 mW of SRAM macro
       leakage. One measurement was made. The second attempt, clock gates on the command
       unit's descriptor slots and queue storage driven by their write enables, was not made.
   * - ``make formal-dma_bursts_bmc``
     - Not decided, so ``make formal`` fails, and CI runs every other proof
       (``make formal-ci``). Burst balance is checked to 25 steps for reads and 28 for writes,
       because a load job with a read burst first finishes in step 24 and a store job later
       than step 23. On a loaded machine the read task passed steps 0 to 21 in 17 minutes and
       was stopped in step 22. The write tasks and the limit covers have not run to the end.
       The three burst properties (W beats per burst, load done after its last R beat, store
       done after its last B response) run as SVA in ``czn_dma_chk`` in every simulation, and
       a planted early done in the load or the store engine trips them.
   * - ``make coverage``
     - Not completed, and not run in CI. The builds finish (the C++ is compiled in files of
       about a megabyte instead of one file per compile job), but Verilator copies the engine
       code per instance, so the dpe and opf benches give 220 MB and 117 MB of C++. Their
       builds had not finished after 45 minutes on a loaded machine, and the whole target is
       estimated at about 120 CPU minutes, past CI's budget. The acc, cmd, dma, fifo, pwr and
       ram benches give 99.8% of lines and 99.9% of branches of the modules they reach. The
       grid, operand fetch, quantizer, scratchpad, vector unit and top-level runs were not
       measured.
   * - ``make mutants``, row 11
     - Still waived on reasoning, not proved. The mutant feeds the AXI read data instead of
       zero into synthetic beats, which exist only after a job's read failed and are poisoned,
       and every poisoned word is dropped before the scratchpad. A proof needs a miter of each
       data-path stage of the load engine (data may differ only where poison is set), which
       was not written. No test can kill the row through the scratchpad, because the
       specification leaves a failed job's destination undefined.
   * - ``make pnr``
     - dma passes (``make pnr-dma``). qnt routes clean and is proved equal to its RTL but
       misses hold at BC by 29.2 ps on its column write data outputs, whose detailed routes
       lost some 50 ps of hold against the global route estimate. The hold margin of the
       config was raised from 20 to 60 ps for this, and qnt has not been laid out again with
       it. pwr, laid out again on its current RTL with that margin, misses hold at BC by
       67.7 ps on its clock enable outputs, which got no hold buffer (cause not found). spm
       stopped at global routing because its macros were off the M4 track grid and 17,776
       macro pins had no access point. The macro script was fixed, but spm was not run again.
       cmd passed before its latest RTL change and was not laid out again. dpe and vpu were
       not run. opf routes clean and meets setup and hold at both corners (1.0 ps of hold at
       BC), but its equivalence check gave no answer within 1,800 s, having found no relation
       between the registers of the RTL and of the routed netlist. acc passes
       (``make pnr-acc``).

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
   * - Monitors for the new cover points
     - The test plan's points for a Q-Channel request during a GEMM, access and reset while
       stopped, and interleaved R beats have no monitor in ``dv/coverage`` yet. The runs that
       reach them print each Q-Channel answer with its cycle, and the number of interleaved
       beats, in their logs.
   * - Quantizer throughput at the top level
     - Measured only in the ``qnt`` bench with an ideal scratchpad (review R9).
   * - Gate-level runs
     - ``make netlist-test`` and ``make netlist-reset`` passed on the synthesized netlist of
       the small build, without timing, before the grid and vector unit changes of the same
       landing, and were not run again. The routed netlist of a whole build and the large
       build's netlist have not run, since neither exists.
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
   * - Layout clock latency at BC
     - The layout SDC gives ``clk_io`` a fixed 400 ps at both corners, while the real tree at
       BC is 190 to 260 ps, so most cells added to dma, cmd and qnt are hold buffers on
       outputs at BC.
   * - Grid energy
     - Decoding once per row and column did not shrink the grid in synthesis (289,613 cells
       against 291,445, more registers), and its effect on toggling was not measured.
   * - ``VCVTF`` with ``b`` set
     - Not in any bench case.
