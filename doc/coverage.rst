Coverage
========

Line and branch coverage is measured in Verilator, because the simulator of ``make test``
counts neither. ``make coverage`` builds every bench under ``dv/`` in Verilator with line
coverage and the cover properties and covergroups switched on, runs each of its seeds or
top-level cases with the plusargs of ``make test``, and merges the databases with
``verilator_coverage``. A short script (``dv/coverage/coverage.py``) then counts the lines and
branches of the RTL, unit by unit, and checks them against the target.

Running it
----------

The builds take most of the time, so run it in parallel:

.. code-block:: sh

   make -j8 coverage

Each bench is built in ``build/coverage/<bench>/obj`` and each run leaves a log, a result line
and a database beside it. The merged results are placed in ``build/coverage``:

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - File
     - Contents
   * - ``report.txt``
     - The figures below, the cover points, the exclusions and the verdict of every run
   * - ``merged.dat``
     - All databases merged by ``verilator_coverage --write``
   * - ``merged.info``
     - The same in lcov format, for ``genhtml``
   * - ``annotated/``
     - Every source file with its counts in the margin (``verilator_coverage --annotate``)

A build has two steps. Verilator writes the C++ of the bench, and a sub-make compiles it, so
the compile jobs of all benches share the job slots of ``make -j``. Verilator's run-time
library (``verilated*.o``) is compiled with the same options for every bench, so it is compiled
once, in the ``fifo`` bench, and copied into the other builds before their sub-make. A
``ram`` bench linked with the copies was byte for byte the same program as one that compiled
its own. Every run of a bench reuses its one build, and ``verilator_coverage --write`` merges
the databases once at the end.

The Verilator options are ``--cc --exe --main --timing --assert --coverage-line
--coverage-user --x-initial unique``. With these alone the larger benches give far too much
C++ to compile (the dpe bench 110 MB, opf 345 MB, the top-level bench 94 MB), so the coverage
builds add the options below. None of them changes the design or what is counted.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Option
     - Reason
   * - ``-fno-inline``
     - Modules stay apart instead of being flattened into the top, so a module with many
       instances is compiled once.
   * - ``-fno-gate -fno-dfg``
     - These passes substitute a submodule's input ports with the signals that drive them in
       the parent. The code of that module then names the parent's signals, so Verilator
       writes it once per instance. The 80 engines of the dpe bench (both grids) each had
       their own copy. Without the two passes the dpe bench shrinks from 110 MB to 28 MB of
       C++, and its engine code from 35 MB to 3.9 MB. Either pass alone saved nothing.
   * - ``--unroll-count 4 --unroll-stmts 200``
     - Loops with constant bounds are kept as loops. Unrolled, the nested loops of the
       operand fetch bench's tasks became one function of 565,000 lines, and the opf bench
       had 345 MB of C++ (4.2 MB with the loops kept). It did not finish compiling.
       The dpe bench (``COVERAGE_UNROLLED``) keeps Verilator's own unrolling, because of a
       Verilator fault described below.
   * - ``--output-groups 60``
     - Each C++ file loads a precompiled header of about 100 MB, which costs about half a
       second, so the small files are concatenated into at most 60 per bench.
   * - ``OPT_FAST=-O0 OPT_SLOW=-O0``
     - The generated code is compiled without optimization. A file of 750 KB took 8 s at
       ``-O0`` and 10 s at ``-Os``, and one of 2.4 MB 13 s against 24 s. Runs are slower for
       it (a dma run took 20 s against 4 s at ``-Os``).
   * - ``OPT_FAST=-O1`` for the dma, cmd, vpu, spm and acc benches
     - These benches' runs are long, so their per-cycle code is compiled at ``-O1``. Their
       start-up code stays at ``-O0``. See the timings below.

``COVERAGE_GROUPS`` sets the group count and ``COVERAGE_OPT`` the level of the other
benches. ``COVERAGE_OPTIMIZED`` names the benches built with optimization, and
``COVERAGE_OPT_RUN`` their level. With these options the C++ of
the benches is: top_large 71 MB, top 42 MB, dpe 26 MB, dma 21 MB, acc 16 MB, cmd 14 MB, spm
13 MB, vpu 11 MB, opf 4.2 MB, qnt 3.3 MB and under 3 MB for each of the others. Verilator
itself takes up to 1.8 GB (top_large), and no compile job took more than about 1 GB.

Loops kept as loops
-------------------

Verilator 5.052 loses nonblocking writes to the elements of a packed array when they are made
in a loop that it keeps as a loop, inside a process with timing controls (an ``initial`` block
or a task that waits on a clock). Only the last iteration's write lands. This module shows it:

.. code-block:: systemverilog

   module t;
     logic [7:0][31:0] a;
     initial begin
       for (int i = 0; i < 8; i++) a[i] <= 32'(i + 1);
       #1;
       for (int i = 0; i < 8; i++) if (a[i] != 32'(i + 1)) $display("a[%0d] = %0d", i, a[i]);
     end
   endmodule

Built with ``--binary --timing --unroll-count 4`` it prints ``a[0]`` to ``a[6]`` as 0, and
without ``--unroll-count`` it prints nothing. The same loop in an ``always_ff`` block and the
same writes to an unpacked array came out right, so the design's own loops are not affected.
The dpe bench's driver task writes the grid's operand buses (packed arrays of
``opnd_bus_t``) in such loops. The small grid's loops have four iterations and are unrolled,
but the large grid's have eight, so with the loops kept the large grid computes on stale
operands. Built so, the bench fails both seeds on the large grid from its first beat, and the
small grid has no error. A copy of the bench that builds each set of buses in a variable with
blocking assignments and then writes it with one nonblocking assignment passed both seeds in a
coverage build with the loops kept. That change to the bench would let it drop
``COVERAGE_UNROLLED``.

What is counted
---------------

We count the files under ``rtl/`` except the checker modules (``*_chk.sv``) and the macro
models in ``rtl/common/sim``. Testbench code is left out. The counts of every instance of a
module are merged, so a branch counts as reached when any instance reached it.

Branches are the points that Verilator marks as branches: the two arms of an ``if`` and the two
sides of a ``?:``. Verilator counts ``case`` items and ``else if`` chains under lines instead,
so they show in the line figure. A line counts as reached when a statement on it ran at least
once. The target is 90% of the lines and 90% of the branches, on the totals over all units.

``make coverage`` fails when any of the following holds:

* a bench does not build, a run fails as it would in ``make test``, or a run leaves no database
* the merge fails, or a line of the merged database cannot be parsed
* an RTL file is read by no bench and no exclusion says why (a file that a bench reads but that
  holds no point, such as a module of instances and continuous assignments only, is listed in
  the report instead, so new modules need no new exclusion)
* an exclusion has no written reason, or matches nothing
* the line or branch total is below 90%
* a cover property is never reached, or a test plan cover point is not measured or not
  reached, unless it is listed in ``dv/coverage/known_misses`` with a reason
* a known miss is reached, or names no cover property

A run that ``make test`` reports as a known failure (``dv/known_failures``) keeps its
database. Each one listed (the vpu bench, ``quant_rate_e2m1_shared`` and
``dma_transpose_store``) fails on a rate target, not on a data check.

The runs differ from ``make test`` in two ways:

* A bench with a ``dut`` file starts from random values (``+verilator+rand+reset+2`` with the
  run's seed), testbench included, where the simulator randomizes only the design. The
  top-level benches start from ones (``+verilator+rand+reset+1``). The simulator starts them
  from unknown values, and the bench's first reset is then a falling edge. From random values
  the reset synchronizer can start low, so that the first edge trips the reset checks, and
  from zeros the units behind a clock gate see no clock edge in reset and keep a pointer of
  all zeros.
* A Verilator run ends at its first ``$error`` unless told otherwise, so the error limit is
  raised to let a failing bench reach its own summary line.

A run that passes in ``make test`` but fails in Verilator for a listed reason can be waived in
``dv/coverage/known_failures`` (bench, seed, the pattern that every error must match, and the
reason). The list is empty today.

Verilator also differs from the simulator in how a property ends at a reset. A unit behind a
clock gate gets no clock edge while reset is asserted, so a property attempt begun before a
reset in mid-traffic (a request held until its grant, a read response four cycles after its
grant) is next evaluated at the unit's first edge after the release. The simulator ends the
attempt when ``rst_n`` falls, as ``disable iff`` asks, but Verilator tests the condition only
at clock edges, where ``rst_n`` is high again, and would fail the attempt. The FIFO, skid
buffer, ready slice, scratchpad, quantizer, vector unit, function unit and reduction unit
checkers therefore keep a flop that is cleared by the reset and set at the first clock edge after it, and their
multi-cycle properties are also disabled while that flop is low. The DMA, accumulator and
operand fetch checkers do the same for their hold properties. The properties still catch a
fault after a reset. A copy of the FIFO whose read pointer moves on a stalled pop and a copy of
the skid buffer that reloads its output while stalled, each behind a clock gate that closes for
a reset in mid-traffic, failed their hold properties after the reset, as did a withheld read
response, request change, function unit write and reduction write driven into the other
checkers, in both simulators.

The 14 hold properties of ``czn_dma_chk`` (6), ``czn_acc_chk`` (3) and ``czn_opf_chk`` (5)
were checked the same way, with a small bench outside the repository that drives each
checker alone on a clock that stops for the reset. It first stalls every offer at a clock
edge and resets in mid-stall, then, from the fourth cycle after the release, stalls one offer
at a time and withdraws it a cycle later. Without the flop, Verilator fails every one of the 14
stale attempts at the first edge after the release, and with it none, while the simulator
fails none either way. Each withdrawn offer fails its own hold property in both simulators,
with the flop and without it. In the unit benches (seed 1, the simulator), copies of the units
with one planted fault each failed the properties too: a load engine whose done register
reloads while the command unit stalls it failed ``a_done_load_held``, an accumulator
write-back that drops its done after one cycle ``a_done_held``, and an operand fetch whose
request register reloads while the arbiter stalls it ``a_a_request_held`` and
``a_b_request_held``. The top-level runs with a reset in mid-traffic pass in their coverage
builds (``make build/coverage/top/run_<case>_reset.result``) as they do in the simulator.

Results
-------

The CI run of the RTL in the tree (Implementation results, "Tests and coverage") reached
99.8% of lines and 99.8% of branches and every cover point of the test plan, over 163 merged
runs from a clean checkout with the CI script. The five known failures of ``make test`` are
among them (the vector unit's three rate seeds and the top-level cases
``quant_rate_e2m1_shared`` and ``dma_transpose_store``), and every other run passes. The
figures are per module with all instances merged. The files with missed lines and branches are
listed in the report (``build/coverage/report.txt``), and the misses were not looked at line by
line.

.. list-table:: Line and branch coverage, ``make coverage``
   :header-rows: 1

   * - Unit
     - Lines hit
     - Lines
     - Branches hit
     - Branches
   * - acc
     - 315 of 315
     - 100%
     - 118 of 118
     - 100%
   * - cmd
     - 778 of 778
     - 100%
     - 196 of 198
     - 99.0%
   * - common
     - 111 of 111
     - 100%
     - 82 of 82
     - 100%
   * - dma
     - 899 of 899
     - 100%
     - 478 of 478
     - 100%
   * - dpe
     - 305 of 305
     - 100%
     - 106 of 106
     - 100%
   * - opf
     - 588 of 593
     - 99.2%
     - 240 of 242
     - 99.2%
   * - pwr
     - 58 of 58
     - 100%
     - 18 of 18
     - 100%
   * - qnt
     - 763 of 763
     - 100%
     - 226 of 226
     - 100%
   * - spm
     - 175 of 175
     - 100%
     - 68 of 68
     - 100%
   * - top
     - 1 of 1
     - 100%
     - 2 of 2
     - 100%
   * - vpu
     - 1,896 of 1,900
     - 99.8%
     - 386 of 386
     - 100%
   * - Total
     - 5,889 of 5,898
     - 99.8%
     - 1,920 of 1,924
     - 99.8%

Note that 100% here is per module with all instances merged. The DMA's decoder, for example,
rejects an unknown packing code only in its STORE instance, and the merged figure does not
show that the LOAD instance never saw one.

Time
----

The measurements below were taken on an earlier RTL with fewer runs, on a shared machine of 8
cores with other jobs running (load average 9 to 19), so the CPU times are high. The build and run steps were timed
separately: first every build with ``make -j2``, then every run and the report with
``make -j3`` and the builds up to date.

.. list-table::
   :header-rows: 1
   :widths: 40 30 30

   * - Step
     - CPU time
     - Wall time
   * - Verilator and the C++ compiles of all 16 benches
     - about 45 minutes (estimate)
     - 23 minutes at ``-j2``
   * - 90 runs, merge and report
     - 23.4 minutes
     - 9.3 minutes at ``-j3``
   * - Whole target
     - about 68 minutes
     -

The build figure is the CPU time of the timed build step less the runs it also started (the
top-level runs and two top_large runs cut short), so it is an estimate. From these figures the
whole target should take about 35 minutes on 2 cores. On 8 cores it should take 10 to 12
minutes, bounded by the top_large bench: its Verilator step takes about 1.5 minutes, then its
71 MB of C++, then its longest run. A timed run of the whole target on 8 free cores has not
been made.

Optimized benches
~~~~~~~~~~~~~~~~~

The coverage builds are compiled at ``-O0`` to keep the compile short. The dma, cmd, vpu,
spm and acc benches are the exception (``COVERAGE_OPTIMIZED``). Their runs are long enough
that we compile their per-cycle code (Verilator's ``OPT_FAST``) at ``-O1``, which takes up
to twice as long but makes each run three to six times faster. Their start-up code stays at
``-O0``. Each build and each seed was timed at both levels on the same shared machine with
``/usr/bin/time`` (user plus system time), the build as
``make build/coverage/<bench>/build.done`` and each seed as the run of ``make coverage``.
The table gives the CPU seconds:

.. list-table::
   :header-rows: 1
   :widths: 14 14 14 14 14 14 16

   * - Bench
     - Build ``-O0``
     - Build ``-O1``
     - Runs ``-O0``
     - Runs ``-O1``
     - Total ``-O0``
     - Total ``-O1``
   * - dma (4 seeds)
     - 526
     - 1,019
     - 1,242
     - 244
     - 1,768
     - 1,263
   * - cmd (8 seeds)
     - 227
     - 419
     - 329
     - 72
     - 557
     - 491
   * - vpu (3 seeds)
     - 149
     - 169
     - 140
     - 39
     - 289
     - 208
   * - spm (3 seeds)
     - 164
     - 182
     - 101
     - 16
     - 264
     - 198
   * - acc (3 seeds)
     - 167
     - 196
     - 162
     - 35
     - 329
     - 231
   * - vpu_func (3 seeds)
     - 64
     - 70
     - 2
     - 1
     - 66
     - 71

Every seed's database was byte for byte the same at both levels, and so was the report of
each bench (for dma, 829 of 829 lines and 442 of 442 branches of the unit, for cmd 732 of
732 lines and 184 of 186 branches, for vpu 1,866 of 1,876 lines and 373 of 374 branches, for
spm 140 of 140 lines and 54 of 54 branches, for acc 265 of 269 lines and 111 of 112
branches). The vpu_func bench stays at ``-O0``, because its runs take under a second. Any
bench can be moved into ``COVERAGE_OPTIMIZED`` when its runs outweigh its compile. The
top-level benches have not been measured this way.

Cover points
------------

The cover points of the test plan are cover properties and one covergroup in
``dv/coverage/czn_cover_points.sv``. The monitors there are bound into the design modules for
coverage builds only, and ``dv/coverage/cover_points`` maps each test plan point to the
properties or covergroup crosses that must all be reached. The accumulator's checker carries two
cover properties of its own, and the command unit's completion checker one
(``c_completion_after_alloc``, a completion granted in the cycle after its dispatch), which are
reported as well.

.. list-table::
   :header-rows: 1
   :widths: 45 55

   * - Test plan point
     - Measured by
   * - Each of the 36 format pairs in a GEMM
     - Cross ``x_format_pair`` of ``gemm_cg``, sampled when the operand-fetch walker checks a
       job (``czn_opf_walk``)
   * - FP32 and BF16 output, with and without bias
     - Cross ``x_output_bias`` of ``gemm_cg``
   * - E2M1 dual mode with a distinct scale per row (R7)
     - ``c_dual_distinct_scales`` on every dot-product engine
   * - K of 1, 33 and 32 with back-to-back tiles (R6)
     - ``c_gemm_k1``, ``c_gemm_k32``, ``c_gemm_k33`` and ``c_gemm_k1_back_to_back`` (a second
       job checked within 64 cycles of a K = 1 job)
   * - Combined scale beyond FP32 range, NaN scale
     - ``c_scale_above_fp32``, ``c_scale_below_fp32`` and ``c_nan_scale`` on the engine inputs
   * - NaN elements past K
     - ``c_nan_code_past_k``, bound to ``czn_opf_fetch``: a code of 0x7F or 0xFF (NaN in both
       E4M3 and E5M2, since the fetch does not know the format) in a byte that the last block
       of a K chunk masks
   * - Quantizer block saturating past the largest element, feeding a GEMM
     - ``c_qnt_block_saturates``, bound to ``czn_qnt_block``, which redoes the rounding of the
       first stage without the clamp and fires when a lane's magnitude passes the format's
       largest code, and ``c_gemm_after_qnt_saturation``, a GEMM job that starts after such a
       block in the same run (through a flag in the monitors' package). The case orders the
       GEMM after the quantizer with a semaphore; the monitor does not compare addresses.
   * - Semaphore at 0, 1, 254 and 255 with same-cycle host delta (R5)
     - ``c_sem_host_delta_at_0`` to ``c_sem_host_delta_at_255``, a host write accepted or
       refused in a cycle where dispatch or a completion also moves that semaphore
   * - Completion queue full, ring waiting on ``CQ_HEAD`` (C1)
     - ``c_cq_full_wait`` and ``c_cq_full_release``
   * - Second error before resume (C2)
     - ``c_second_error_before_resume``, an error on a ring that is already halted
   * - Fetch error behind a waiting descriptor (C3)
     - ``c_fetch_error_behind_wait``, a failed descriptor read for a ring whose head is held
   * - SLVERR and DECERR on job data while other rings finish (R2, R11)
     - ``c_job_slverr``, ``c_job_decerr`` and ``c_other_ring_finishes_after_error``
   * - Reset with a write burst part-sent and reads outstanding (R1)
     - ``c_reset_write_open_reads_out`` on the DMA's AXI port
   * - Q-Channel request meeting a register access (R3)
     - ``c_qreq_meets_register_access``
   * - Pending completion at the Q-Channel judgement (C4)
     - ``c_deny_pending_completion``
   * - Scratchpad port waiting its full bound behind read-modify-writes (R4)
     - ``c_full_wait_behind_rmw``, a grant after exactly 2 x PORTS - 1 cycles of waiting with a
       held bank seen in that time
   * - Urgent operand head refused by a promoted turn holder, and granted over an unpromoted
       one
     - ``c_turn_over_urgent`` and ``c_urgent_over_turn`` in the arbiter's checker
   * - Scratchpad request queue full while its head is granted, and an operand head that turns
       urgent while it waits (R15)
     - ``c_full`` in the queue's checker, and ``c_head_turns_urgent`` in the scratchpad's
       checker, a head that is refused in one cycle while not urgent and is urgent in the next
   * - Packed FP4 store at an odd nibble rejected (R10)
     - ``c_fp4_store_odd_nibble_rejected``
   * - Q-Channel request during a GEMM, denied, then accepted once drained
     - ``c_qreq_gemm_denied``, a judgement that denies while the matrix unit is busy or has
       work pending, and ``c_qreq_accept_after_gemm_deny``, a later judgement that accepts
       (both bound to ``czn_pwr``)
   * - Register access while stopped, reset while stopped with an access in the first cycle
       after it
     - ``c_access_while_stopped`` (a register request while stopped after a run, since the
       block also leaves reset stopped), ``c_reset_while_stopped`` and
       ``c_access_first_cycle_after_stopped_reset``, a register request in the first cycle out
       of such a reset
   * - R beats of two IDs interleaved
     - ``c_r_beats_interleaved``, an R beat accepted by the DMA while a burst of another ID is
       part-way

The random traffic of the spm bench waits at most 17 cycles at a queue head, so the
scratchpad's full wait of 21 cycles behind a read-modify-write (R4) comes from a directed phase
of that bench. It builds the worst case from the arbitration rules, with each of the ten other
ports keeping the pointer two cycles and the quantizer writers holding one of the target's
banks, checks every grant of it, and reaches 21 cycles at the head and 43 from the push on each
build and
seed. A point that no run reaches yet can be listed in ``dv/coverage/known_misses`` with its
reason, so that the report shows it as ``KNOWN`` and does not fail on it. A known miss that is
reached, or that names no cover property, fails the report, so the list cannot go stale. The
list is empty.

The semaphore point at counts 0 and 255 needs a host write in the cycle where a completion
signal lands on an empty semaphore, or a dispatch takes from a full one.
``test_sem_race_limits`` of the cmd bench sweeps a host delta over ten consecutive cycles
around each of these events and checks the outcome against the combined-result rule, so one
of the ten writes meets the event.

Uncovered areas
---------------

The areas that matter most, in order:

#. Package functions hold real logic (the FP32 and BF16 rounding of ``czn_acc_pkg``, the format
   tables of ``czn_pkg`` and ``czn_qnt_pkg``, the vector unit's helpers), and Verilator places no
   coverage point in them. Only the checked results of the benches speak for them.
#. Instance merging hides holes that depend on a parameter, such as the LOAD and STORE decoders
   of the DMA and the one-entry FIFOs.
#. The scratchpad's full wait behind a read-modify-write is reached only by a directed phase
   of the spm bench, not by its random traffic (see above).
#. The missed lines. In ``czn_vpu_lane`` the BF16 compares less-than, less-or-equal and equal
   of the lane's order function (lines 57 to 59) were never reached. The default arms of the
   operand walker's state case (``czn_opf_walk`` line 176) and of the function unit's
   coefficient table (``czn_vpu_func_table`` line 525) are unreachable by design.
#. The missed branches are one each in ``czn_cmd_cpl`` and ``czn_cmd_fetch``, which have not
   been examined.

Exclusions
----------

Every exclusion is a line of ``dv/coverage/exclusions``: a file pattern, an optional line range
and the reason.

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - Excluded
     - Reason
   * - ``rtl/*/czn_*_bind.sv``
     - Bind statements of the checker modules, with no logic of their own.
   * - ``rtl/*/czn_*pkg.sv``
     - Verilator places no coverage point in a package function, so the functions of the
       packages are measured only through the values the benches check.
   * - ``rtl/cmd/czn_cmd_sem.sv`` lines 86 and 87, ``rtl/acc/czn_acc_norm.sv`` lines 118 to 121
       and 150 to 153
     - Verilator counts neither arm of an ``if`` that returns from a function, so these lines
       and branches read as missed whatever the traffic. In ``czn_acc_norm`` they are the
       clamps of the alignment bounds, which the acc bench reaches tens of thousands of times.
   * - ``rtl/dma/czn_dma.sv``, ``rtl/top/czn_npu.sv``
     - Structural modules with instances and plain assignments only, in which Verilator places
       no coverage point. Their logic is counted in the modules they instantiate.
   * - ``rtl/spm/czn_spm.sv`` lines 132 to 175, ``rtl/spm/czn_spm_arb.sv`` lines 58 to 63,
       ``rtl/dpe/czn_dpe_tree.sv`` lines 12 to 28, ``rtl/vpu/czn_vpu_func_product.sv`` and
       ``rtl/vpu/czn_vpu_product_tree.sv`` lines 17 to 33
     - Functions that only compute localparams (words per port, port masks, the arbiter's
       ordering masks, the levels of the carry-save trees). They run while the design is
       elaborated and never in simulation, so Verilator reports their lines as missed.
