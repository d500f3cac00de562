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
       The tail only moves forward and stays within 2^15 of the head. A head is taken only once
       it has arrived, or while aborting with nothing fetched ahead. A ring is flushed only
       while it is empty and idle.
   * - ``cmd_regs``
     - ``czn_cmd_regs_formal``
     - Register port with every input free.
   * - ``cmd_tags``
     - ``czn_cmd_tags_formal``
     - Tag allocation and release in the completion unit alone. Dispatch allocates only while
       a tag is offered and hands the job to one engine, and engines behave as in
       ``cmd_order``.
   * - ``dma_bursts_bmc``
     - ``czn_dma_bursts_formal``
     - Whole DMA, small build. An AXI4 subordinate answers each ID in order with exactly
       ``len + 1`` R beats (the two IDs may interleave), and answers B in address order once
       the burst's last W beat is in. Ready signals and response codes are free. The scratchpad
       answers reads four cycles after the grant. Each engine gets one job at a time, with
       counts of at most 2, rows of at most 96 bytes, no transpose and no packing. Data inputs
       are held at zero, since no burst decision depends on data.
   * - ``spm_arb``
     - ``czn_spm_arb_formal``
     - Bank arbiter with free requests that hold until granted.

Results
-------

Every row below is one SymbiYosys task, as run by ``make -k formal`` (the ``dma`` rows by
``make formal-dma_bursts_bmc``). The time is the wall-clock time that SymbiYosys reports for
the task, with the CPU time of its processes in parentheses. The tasks of one configuration run
side by side, and the machine was shared with other jobs, so the wall-clock times are upper
bounds. A k-induction depth is the number of steps of the induction (``depth`` in the
configuration), and such a proof is unbounded. ``make formal`` fails as long as ``cmd_tags``
and the two DMA cover tasks fail.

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
     - 236 (58)
     - proved
   * - ``formal_jobs_stable``, ``formal_record_stable``, ``formal_response_in_order``, with the
       queue and record lemmas
     - cmd
     - ``cmd_order`` ``stable``
     - smtbmc yices
     - unbounded (k-induction, 3)
     - 370 (120)
     - proved
   * - Reachability of a wait, a signal and an accepted host delta on one semaphore in one
       cycle, and of a record response
     - cmd
     - ``cmd_order`` ``cover``
     - smtbmc yices
     - cover, 12
     - 285 (78)
     - both reached
   * - ``formal_prefetch_within_slots``, ``formal_prefetch_counts_agree``,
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
       partition and engine tag lemmas
     - cmd
     - ``cmd_tags``
     - smtbmc yices
     - k-induction, 1
     - 304 (9)
     - not decided (time-out at 300 s), failure
   * - ``czn_dma_chk`` (limits, R and B balance, W after AW, AR and AW within 16 beats and one
       4 KiB page, busy and outstanding flags), ``formal_row_framing``, ``czn_dma_spm_rd_chk``
       (room for data, expected responses, credit bound), harness ``w_beats_match_awlen`` and
       ``load_done_after_reads``, reads and descriptor fetches only
     - dma
     - ``dma_bursts_bmc`` ``reads_bmc18``
     - smtbmc bitwuzla
     - bounded, 18
     - 169 (162)
     - no failure within 18 cycles
   * - The same checker properties, harness ``w_beats_match_awlen`` and
       ``store_done_after_writes``, stores and record writes only
     - dma
     - ``dma_bursts_bmc`` ``writes_bmc15``
     - smtbmc bitwuzla
     - bounded, 15
     - 184 (231)
     - no failure within 15 cycles
   * - A load job that issued a read burst reports done
     - dma
     - ``dma_bursts_bmc`` ``reads_cover``
     - smtbmc bitwuzla
     - cover, 18
     - 141 (107)
     - not reached, failure
   * - A store job that issued a write burst reports done
     - dma
     - ``dma_bursts_bmc`` ``writes_cover``
     - smtbmc bitwuzla
     - cover, 15
     - 125 (79)
     - not reached, failure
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

Job tags are not proved. ``formal_tag_free_at_alloc`` and ``formal_done_tag_in_flight`` say
that a tag is never handed out while in flight and that an engine can only return a tag that
is in flight, which together mean that no completion is duplicated. At the block's 64 tags,
k-induction with the lemmas of ``czn_cmd_tags_formal`` (the free list as a set, every tag
exactly one of fresh, free or in flight, engines holding exactly the tags in flight) does not
finish within its five-minute limit, and a PDR run without lemmas did not close either. A
bounded check is no substitute, because a tag is first reused after 64
allocations. The tag count comes from ``JOB_TAG_W`` in the shared package, so the harness
cannot shrink it. Both properties run in every simulation. ``make formal-cmd_tags`` therefore
fails with a time-out.

The command unit is proved in pieces. ``cmd_order`` takes ring heads and register state as free
inputs, so its results hold for any prefetch and register behaviour. ``cmd_fetch`` and
``cmd_regs`` prove those units under the rules listed above, but the pieces are not proved
together. The engine job queues (``czn_fifo``) are covered only through their pointer lemmas
and the ``formal_jobs_stable`` property, not as a queue that keeps its tags in order.

The DMA proof is bounded and uses small jobs, one per engine at a time, without transpose or
packing, with reads and writes in separate runs. The depths (18 cycles for reads, 15 for
writes) are what finishes in about three minutes. They are too short for a job that has issued
a burst to finish, which the two ``cover`` tasks show by failing. Within these depths
``load_done_after_reads`` and ``store_done_after_writes`` therefore only see jobs without
bursts, and ``w_beats_match_awlen`` only sees the first bursts of a job. The limit of 16
outstanding bursts per direction needs at least 16 accepted bursts and is not reached either. The DMA's
checker binds sit behind ```ifndef SYNTHESIS``, so the configuration reads its sources without
the implicit ``SYNTHESIS`` define.

Three DMA properties are written only in the harness so far: W beats per burst, loads done
after their reads and stores done after their B responses. Their simulation copies belong in
``czn_dma_chk``.

Nothing here proves progress. A design that stops issuing bursts or never dispatches passes
every property above, and deadlock freedom is left to the benches.
