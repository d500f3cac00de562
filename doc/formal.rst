Formal proofs
=============

A few properties are hard to hit in simulation because they depend on rare meetings of events:
a dispatch, a completion signal and a host write landing on one semaphore in one cycle, a job
tag coming back round the free list, or a read burst ending in the same cycle as the next one
is issued. We prove those with SymbiYosys on small harnesses, one folder per unit under
``formal/``. ``make formal`` runs every configuration it finds there, and ``make
formal-<name>`` runs one of them (``formal/<unit>/<name>.sby``). Logs and work folders go to
``build/formal/``.

Properties and harnesses
------------------------

Every property lives in the unit's bound checker module (``czn_<unit>_*_chk.sv``) twice. The
simulation copy is a concurrent SVA assertion, and it runs in every bench. The formal copy, under ```ifdef FORMAL``, is a clocked ``assert property`` of one
expression, because that is all the formal front end reads. Both copies test the same signals.

A harness module (``czn_<unit>_*_formal.sv``) instantiates the unit, or part of it, and stands
in for its neighbours. The neighbours are free inputs, restricted only by the rules the real
neighbour obeys. The harness starts in reset and may reset again at any time. Harness state
that models a neighbour (an engine's tags, the responses still owed by the DRAM side) is kept
in the harness and never in the design.

Where k-induction does not close on the properties alone, the harness adds induction lemmas:
invariants over design and harness state, such as FIFO pointers agreeing with the level, or
every job tag being exactly one of fresh, free or in flight. Lemmas are asserted like the
properties, so they are proved and never assumed. They are not repeated in the checkers,
because they name internal state of shared FIFOs that the checkers do not see.

.. list-table:: Harnesses
   :header-rows: 1
   :widths: 22 20 58

   * - Configuration
     - Harness
     - Environment
   * - ``cmd_order``
     - ``czn_cmd_order_formal``
     - Dispatch, semaphores and completions of the command unit. Ring heads, register state and
       host semaphore writes are free in every cycle. An engine reports only a tag that it has
       taken and not yet reported, and holds a report until it is taken. Record writes are
       answered in order, at most two at a time. A head of kind ENGINE names one of the five
       engines.
   * - ``cmd_fetch``
     - ``czn_cmd_fetch_formal``
     - Descriptor prefetch. Read responses come back in request order, at most three waiting.
       The tail changes only through writes judged as the register file judges them (within
       2^15 of the head, not behind the fetch count, not while aborting), so it may also move
       back, and the fetch unit sees the judge cycle. A head is taken only once
       it has arrived, or while aborting with nothing fetched ahead. A ring is flushed only
       while it is empty and idle.
   * - ``cmd_regs``
     - ``czn_cmd_regs_formal``
     - Register port with every input free.
   * - ``cmd_tags``
     - ``czn_cmd_tags_formal``
     - Tag allocation and release in the completion unit alone, with four tags. Dispatch
       allocates only while a tag is offered and hands the job to one engine, and engines
       behave as in ``cmd_order``.
   * - ``dma_bursts_bmc``
     - ``czn_dma_bursts_formal``
     - Whole DMA, small build. An AXI4 subordinate answers each ID in order with exactly
       ``len + 1`` R beats (the two IDs may interleave), and answers B in address order once
       the burst's last W beat is in. Ready signals and response codes are free. The scratchpad
       answers reads four cycles after the grant. Each engine gets one job at a time, with
       counts of at most 2, rows of at most 96 bytes, no transpose and no packing. Data inputs
       are held at zero, since no burst decision depends on data. The read tasks tie off the
       store and record-write inputs and the write tasks the load and descriptor-fetch
       inputs, so that synthesis removes the other direction's logic.
   * - ``spm_arb``
     - ``czn_spm_arb_formal``
     - Bank arbiter with free requests that hold until granted.

Results
-------

Every row below is one SymbiYosys task, as run by ``make formal`` or by probes of the same
configuration where the row says so. The ``cmd_order`` tasks were timed one at a time. The time is the wall-clock time that SymbiYosys reports for
the task, with the CPU time of its processes in parentheses. The tasks of one configuration run
side by side, and the machine was shared with other jobs, so the wall-clock times are upper
bounds. A k-induction depth is the number of steps of the induction (``depth`` in the
configuration), and such a proof is unbounded. ``make formal`` runs every configuration under
``formal/`` and the mutant proofs under ``dv/mutants/proof``, and fails when any task fails,
is undecided or times out.

No design fault has been found. Every counterexample so far came from a harness rule or a
lemma that was missing.

.. list-table:: Proofs
   :header-rows: 1
   :widths: 30 8 17 11 12 10 12

   * - Properties
     - Unit
     - Configuration
     - Engine
     - Depth
     - Time (s)
     - Result
   * - ``formal_hardware_in_range``, ``formal_host_in_range``, ``formal_dispatch_waits_met``,
       ``formal_one_dispatch``, ``formal_halted_ring_takes_nothing``,
       ``formal_queue_no_overflow``, ``formal_one_completion``, ``formal_record_no_overflow``
     - cmd
     - ``cmd_order`` ``sem``
     - smtbmc yices
     - unbounded (k-induction, 2)
     - 40 (33)
     - proved
   * - ``formal_jobs_stable``, ``formal_record_stable``, ``formal_response_in_order``, with the
       queue and record lemmas
     - cmd
     - ``cmd_order`` ``stable``
     - smtbmc yices
     - unbounded (k-induction, 3)
     - 79 (71)
     - proved
   * - Reachability of a wait, a signal and an accepted host delta on one semaphore in one
       cycle, and of a record response
     - cmd
     - ``cmd_order`` ``cover``
     - smtbmc yices
     - cover, 12
     - 94 (85)
     - both reached
   * - ``formal_prefetch_within_slots``, ``formal_prefetch_within_tail``,
       ``formal_prefetch_counts_agree``,
       ``formal_response_to_free_slot``, ``formal_request_stable``, with the ring order lemma
     - cmd
     - ``cmd_fetch``
     - smtbmc yices
     - unbounded (k-induction, 3)
     - 13 (7)
     - proved
   * - ``formal_quiet_out_of_reset``, ``formal_responses_stable``, with the quiet flop lemma
     - cmd
     - ``cmd_regs``
     - smtbmc yices
     - unbounded (k-induction, 2)
     - 4 (1)
     - proved
   * - ``formal_tag_free_at_alloc``, ``formal_done_tag_in_flight``, with the free list, tag
       partition and engine tag lemmas, four tags
     - cmd
     - ``cmd_tags`` ``prove``
     - smtbmc yices
     - unbounded (k-induction, 1)
     - 4 (3)
     - proved
   * - A tag taken from the free list and completed a second time (five completions with four
       tags)
     - cmd
     - ``cmd_tags`` ``cover``
     - smtbmc yices
     - cover, 20
     - 4 (3)
     - reached in step 8
   * - ``czn_dma_chk`` (limits, R and B balance, W after AW, W beats per burst, load done
       after its last R beat, AR and AW within 16 beats and one 4 KiB page, busy and
       outstanding flags), ``formal_row_framing``, ``czn_dma_spm_rd_chk`` (room for data,
       expected responses, credit bound), reads and descriptor fetches only
     - dma
     - ``dma_bursts_bmc`` ``reads_bmc``
     - btor btormc
     - bounded, 25
     - not finished
     - not decided. A run found no failure in steps 0 to 21 within 17 minutes on a loaded
       machine and was stopped in step 22.
   * - The same checker properties with store done after its last B response, stores and
       record writes only
     - dma
     - ``dma_bursts_bmc`` ``writes_bmc``
     - btor btormc
     - bounded, 28
     - not run
     - not decided
   * - A load job that issued a read burst reports done, and 16 read bursts outstanding
     - dma
     - ``dma_bursts_bmc`` ``reads_cover``
     - smtbmc bitwuzla
     - cover, 32
     - 74
     - the finished load job reached in step 24 (a probe with depth 32, before the write
       inputs were tied off). The limit cover was added later and has not run.
   * - A store job that issued a write burst reports done, and 16 write bursts outstanding
     - dma
     - ``dma_bursts_bmc`` ``writes_cover``
     - btor btormc
     - cover, 28
     - not finished
     - not reached up to step 23 (smtbmc, stopped) and up to step 20 (btormc, stopped)
   * - Bank arbiter checks (no overlap, no grant without request or on a held bank, one top
       port, wait bound of 19 cycles), 4 banks
     - spm
     - ``spm_arb`` ``prove``
     - smtbmc yices
     - unbounded (k-induction, 8)
     - 14 (8)
     - proved
   * - The same checks, 20 banks
     - spm
     - ``spm_arb`` ``prove_small``
     - smtbmc yices
     - unbounded (k-induction, 8)
     - 78 (61)
     - proved
   * - A port granted exactly at the wait bound
     - spm
     - ``spm_arb`` ``cover``
     - smtbmc yices
     - cover, 30
     - 37 (18)
     - reached

What is not proved
------------------

Job tags are proved with four tags, not with the block's 64. ``formal_tag_free_at_alloc``
and ``formal_done_tag_in_flight`` say that a tag is never handed out while in flight and that
an engine can only return a tag that is in flight, which together mean that no completion is
duplicated. The tag count is the parameter ``TAG_COUNT`` of ``czn_cmd_cpl``, which defaults
to the product's 64 (``JOB_TAG_W`` of the shared package) and is set only by the harness. It
sets the limit of the fresh-tag counter and the depth of the free list and nothing else, so
the logic proved is the product's logic with a smaller count. At 64 tags the same induction
did not finish within five minutes, and a bounded check could not have helped, because a tag
is first reused after 64 allocations. With four tags the cover task shows a tag coming round
the free list and completing again in step 8. Both properties run at 64 tags in every
simulation. Nothing is dispatched before its semaphores: that is
``formal_dispatch_waits_met`` of ``cmd_order``, proved with the 64 tags of the product.

The command unit is proved in pieces. ``cmd_order`` takes ring heads and register state as free
inputs, so its results hold for any prefetch and register behaviour. ``cmd_fetch`` and
``cmd_regs`` prove those units under the rules listed above, but the pieces are not proved
together. The engine job queues (``czn_fifo``) are covered only through their pointer lemmas
and the ``formal_jobs_stable`` property, not as a queue that keeps its tags in order.

The DMA proof is bounded and uses small jobs, one per engine at a time, without transpose or
packing, with reads and writes in separate runs. A load job that has issued a read burst
first reports done in step 24, and a store job with a write burst after step 23, because a
job passes the decoder, the walkers, the burst splitter, the AXI round trip and the data path
to the scratchpad before its done. The depths are therefore set past those steps (25 for
reads, 28 for writes), with cover tasks that must reach a finished job with bursts and the
outstanding limit of 16 bursts (``reads_at_limit``, ``writes_at_limit``, reached through
descriptor fetches and record writes, which the harness offers freely). None of the four
tasks has been run to its end at these depths. The checking time grows steeply past step 20:
on a loaded machine each further step of the read task took several minutes, and smaller jobs
(one row of at most 64 bytes) did not change that. Until the tasks finish within their
30-minute limit, ``make formal`` fails on them. The DMA's checker binds sit behind ```ifndef
SYNTHESIS``, so the configuration reads its sources without the implicit ``SYNTHESIS``
define.

W beats per burst, load done after its last R beat and store done after its last B response
are properties of ``czn_dma_chk``, both as SVA for the simulator and as one-expression copies
for the proof. The checker ties bursts to jobs by counting the job bursts issued before each
job is accepted. Bursts go out in job order and each ID is answered in order, so when a job
reports done, every burst issued before the next job was accepted must be answered. Planting
an early done in a copy of the load or store engine trips the simulation copies in the dma
bench.

Nothing here proves progress. A design that stops issuing bursts or never dispatches passes
every property above, and deadlock freedom is left to the benches.
