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
   * - ``make perf-spm``, 95% grid utilization with operands in the scratchpad
     - 84.93% at 256 x 256 x 512 when the DMA loads and stores at full rate at the same time.
       With loads alone (``make perf-spm-load``) the figure is 95.20%. The DMA ports rank ahead
       of the operand ports in most pointer positions of the scratchpad arbiter, so A and B
       lose most bank conflicts. Two rounds of fetch scheduling in opf were made. The 512-cube
       run of this measurement was not made because generating it takes the model too long.
   * - Synthesis at 400 MHz, ``make synth-dpe``
     - -205.5 ps on the grid, from the shared control input ``opf_dpe_ctrl`` that fans out to
       every engine (151 loads in one buffer tree) to the stage-1 products. Registering the
       control per grid row would remove it but changes the grid latency. One engine alone
       (``make synth-dpe SYNTH_TOP=czn_dpe_engine``) misses by 10.8 ps on the same input.
   * - Synthesis at 400 MHz, ``make synth-vpu``
     - -117.5 ps on the scalar ALU path from ``instr_q`` to ``sreg_q`` in ``czn_vpu_issue``,
       and -8.2 ps on the 50-bit increment in lane stage 6. Two rounds of changes took the
       unit from -251.2 ps to this figure.
   * - ``make formal-cmd_tags``
     - The proof that each job tag completes at most once is undecided after 300 s (64 tags
       from the package, so the harness cannot shrink them). Undecided counts as failed. Both
       properties run as SVA in every simulation.
   * - ``make formal-dma_bursts_bmc``
     - A bounded check only (18 cycles for reads, 15 for writes), and its cover tasks show that
       no job with a burst finishes within those depths, so the done-after-responses
       properties are checked only on jobs without bursts. Three DMA properties (W beats per
       burst, load done after its reads, store done after its B responses) exist only in the
       formal harness, not yet as SVA in the DMA checker.
   * - ``make coverage``
     - Not completed. The Verilator builds of the larger benches did not finish on the shared
       machine, and the dpe and large top-level builds failed there. Only the cmd, dma, pwr,
       qnt and common modules were measured (100% of their lines and branches, runs started
       by hand). Two cover points of the test plan have no monitor yet (NaN codes past K, a
       saturating quantizer block feeding a GEMM), and the semaphore host-write race at counts
       0 and 255 was not reached in the cmd bench.
   * - ``make pnr``
     - dma passes (``make pnr-dma``). qnt routes clean and is proved equal to its RTL but
       misses hold at BC by 29.2 ps on its column write data outputs, whose detailed routes
       lost some 50 ps of hold against the global route estimate. The hold margin of the
       config was raised from 20 to 60 ps for this, and qnt has not been laid out again with
       it. pwr, laid out again on its current RTL with that margin, misses hold at BC by
       67.7 ps on its clock enable outputs, which got no hold buffer (cause not found). spm
       stopped at global routing because its macros were off the M4 track grid and 17,776
       macro pins had no access point. The macro script was fixed, but spm was not run again.
       cmd passed before its latest RTL change and was not laid out again. opf, dpe, acc and
       vpu were not run, because their RTL is being changed.

Features and checks not yet done
--------------------------------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Item
     - State
   * - Vector unit at the top level
     - The vector unit is in the top and its own bench passes, but no top-level case runs a
       VECTOR job yet, so the training step of use case 2 (a two-layer MLP with Adam) and the
       top-level vector math of use case 4 have not run. Coverage, formal and the full mutant
       set therefore do not yet run in CI.
   * - Q-Channel at the top level
     - The doorbell race (review R3) and the pending completion (case C4) are tested in the
       ``pwr`` bench only. The top-level case format has no Q-Channel operation yet.
   * - Quantizer throughput at the top level
     - Measured only in the ``qnt`` bench with an ideal scratchpad (review R9).
   * - Energy (use case 6)
     - The idle and MXFP4 energy measurements from an Icarus run of the small build's netlist
       were not made.
   * - Gate-level runs
     - The synthesized netlist has not run a top-level test, and its start from X has not been
       checked. ``make synth`` of the whole builds was not run.
   * - Utilization of the full 512 x 512 x 512 case in CI
     - ``make perf-dram PERF_SIZE="512 512 512"`` generates the case first, which takes the
       model about 20 minutes, so it runs outside CI. The committed reduced case
       (``make perf-dram``) reaches 80.18%, and its job graph limits it to about 81%.

Weaknesses found by review and analysis
---------------------------------------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Area
     - Weakness
   * - Interleaved read data
     - The DRAM model never interleaves R beats of different IDs, so the DMA's handling of
       interleaved read data is untested.
   * - DMA transposes
     - Each row segment of a transposed job goes out as a one- or two-beat burst, and the
       throughput of transposed jobs has not been measured.
   * - Area
     - The quantizer's two 32 x 32 transpose buffers are about 41,000 flops, the operand fetch
       staging is in flops (33 kbit small, 131 kbit large), and the vector unit is about 423,000
       cells. None of these was optimized for area.
   * - Vector unit rate
     - BF16 instructions use the 32 lanes in two beats, so 64 BF16 lanes run at half rate, and
       exp2, reciprocal, reciprocal square root and reductions hold issue while they run.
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
