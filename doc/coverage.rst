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

``COVERAGE_CXX_JOBS`` (default 2) sets the compile jobs of each bench. The Verilator options are
``--binary --timing --assert --coverage-line --coverage-user --x-initial unique``, and the C++ is
built with Verilator's default flags (``-Os``, no ``-march``). Two more options keep the builds
of the larger benches within reach:

* ``--output-groups 200``. Verilator otherwise concatenates its C++ files into one file per
  compile job, so with two jobs the top-level bench became two files of about 80 MB and the
  accumulator bench, built with one job, a single file of about 45 MB. That file had not
  finished compiling after 20 minutes on a loaded machine, with the compiler at 2 GB. With
  the option, each file of about a megabyte is compiled on its own, and the accumulator
  bench built in about 9 minutes of one loaded core.
* ``-fno-inline``. Modules are kept apart rather than flattened into the top, which takes the
  top-level bench from 166 MB to 94 MB of C++. Verilator still copies a module's code for each
  instance whose port connections it folds in (the leading-zero counters of the accumulator,
  for example), so the saving is smaller than the instance counts suggest.

Every run of a bench reuses its one build, so the 22 top-level cases cost one build and 22
short runs. Each run writes its own database, and ``verilator_coverage --write`` merges them
once at the end.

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
* a cover property is never reached, or a test plan cover point is not measured or not reached

A run that ``make test`` reports as a known failure (``dv/known_failures``) keeps its
database. The one listed today (qnt) fails on a rate target, not on a data check.

The runs differ from ``make test`` in two ways. Verilator starts the whole bench, testbench
included, from random values (``+verilator+rand+reset+2`` with the run's seed), where the
simulator randomizes only the design. And a Verilator run ends at its first ``$error`` unless
told otherwise, so the error limit is raised to let a failing bench reach its own summary line.

Results
-------

The figures below come from ``make coverage`` on this branch with the options above, for the
benches whose builds had finished when the run was stopped on a loaded machine: acc, cmd,
dma, fifo, pwr and ram (25 runs, all passing). The dpe and opf builds were part-way, and the
qnt, skid, spm, tbenv, top, top_large and vpu benches had not been built. The figures are per
module with all instances merged, and the units without figures are not measured, not zero.
The target counts as failed until the whole run ends.

.. list-table:: Line and branch coverage, ``make coverage``, benches acc, cmd, dma, fifo, pwr and ram
   :header-rows: 1

   * - Unit
     - Lines hit
     - Lines
     - Branches hit
     - Branches
   * - acc
     - 250 of 254
     - 98.4%
     - 105 of 106
     - 99.1%
   * - cmd
     - 644 of 644
     - 100%
     - 168 of 168
     - 100%
   * - common
     - 52 of 52
     - 100%
     - 38 of 38
     - 100%
   * - dma
     - 729 of 729
     - 100%
     - 378 of 378
     - 100%
   * - pwr
     - 58 of 58
     - 100%
     - 18 of 18
     - 100%
   * - dpe, opf, qnt, spm, vpu, top
     - not measured
     -
     - not measured
     -

The misses of acc are four lines and one branch of ``czn_acc_norm``. Note that 100% here is
per module with all instances merged. The DMA's decoder, for example, rejects an unknown
packing code only in its STORE instance, and the merged figure does not show that the LOAD
instance never saw one.

The C++ of the benches, as compiled: acc 51 MB, cmd 14 MB, dma 23 MB, dpe 220 MB and opf
117 MB. The engine and decoder modules of dpe make up most of its size, because Verilator
copies them per instance. One C++ file of dma took 4.8 s at ``-O0`` and 7.7 s at ``-Os``, but
a dma run took 20 s at ``-O0`` against 4 s at ``-Os``, so the default ``-Os`` was kept.

Cover points
------------

The cover points of the test plan are cover properties and one covergroup in
``dv/coverage/czn_cover_points.sv``. The monitors there are bound into the design modules for
coverage builds only, and ``dv/coverage/cover_points`` maps each test plan point to the
properties or covergroup crosses that must all be reached. The accumulator's checker carries two
cover properties of its own, which are reported as well.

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
   * - Packed FP4 store at an odd nibble rejected (R10)
     - ``c_fp4_store_odd_nibble_rejected``

In the runs measured so far, C1, C2, C3, R1, R2, R10 and R11 and the semaphore point at all four
counts (0, 1, 254 and 255, in every cmd seed) were reached, as were R3 and C4 in the pwr
bench. The format, dual-mode, K, scale, quantizer and scratchpad points wait for the dpe, opf,
qnt, spm and top benches.

The semaphore point at counts 0 and 255 needs a host write in the cycle where a completion
signal lands on an empty semaphore, or a dispatch takes from a full one.
``test_sem_race_limits`` of the cmd bench sweeps a host delta over ten consecutive cycles
around each of these events and checks the outcome against the combined-result rule, so one
of the ten writes meets the event.

Uncovered areas
---------------

The areas that matter most, in order:

#. The top level (``rtl/top``) and the acc, dpe, opf, spm and vpu units are not measured yet,
   because their benches had not finished building. The top-level cases are the only runs that
   reach ``czn_npu``, the done merge and the engine refusal logic.
#. Package functions hold real logic (the FP32 and BF16 rounding of ``czn_acc_pkg``, the format
   tables of ``czn_pkg`` and ``czn_qnt_pkg``, the vector unit's helpers), and Verilator places no
   coverage point in them. Only the checked results of the benches speak for them.
#. A host delta in the cycle where dispatch or a completion moves the same semaphore was seen
   at counts 1 and 254 but never at 0 or 255 in the cmd bench (``c_sem_host_delta_at_0`` and
   ``c_sem_host_delta_at_255``). The top-level fault cases may reach them, but that is not
   measured yet.
#. NaN elements past K and a saturating quantizer block feeding a GEMM have no monitor yet.
#. Instance merging hides holes that depend on a parameter, such as the LOAD and STORE decoders
   of the DMA and the one-entry FIFOs.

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
   * - ``rtl/cmd/czn_cmd_sem.sv`` lines 46 and 47
     - Verilator counts neither arm of an ``if`` that returns from a function, so these two
       branches read as missed whatever the traffic.
   * - ``rtl/dma/czn_dma.sv``, ``rtl/dpe/czn_dpe_grid.sv``, ``rtl/top/czn_npu.sv``
     - Structural modules with instances and plain assignments only, in which Verilator places
       no coverage point. Their logic is counted in the modules they instantiate.
