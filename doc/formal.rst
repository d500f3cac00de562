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
     - Register port with every input free, but the semaphore unit's answer, which is the
       free decision of a check held from the next cycle until the next check.
   * - ``cmd_tags``
     - ``czn_cmd_tags_formal``
     - Tag allocation and release in the completion unit alone, with four tags. Dispatch
       allocates only while a tag is offered and hands the job to one engine, and engines
       behave as in ``cmd_order``.
   * - ``dma_bursts_bmc``
     - ``czn_dma_bursts_formal``
     - Whole DMA, small build, one direction per task. An AXI4 subordinate answers each ID in
       order with exactly ``len + 1`` R beats (the two IDs may interleave), and answers B in
       address order once the burst's last W beat is in. Ready signals and response codes are
       free. The scratchpad answers reads four cycles after the grant. Each engine gets one job
       at a time, of one row of at most 64 bytes (``COUNT_MAX`` 1, ``ROW_MAX`` 64), with no
       transpose and no packing. Data inputs are held at zero, since no burst decision depends
       on data. Descriptor reads and record writes are tied off (``FETCHES`` 0), and so is the
       other direction, so that synthesis removes their logic. The engines still see every
       delay that command traffic could cause, because AR, AW and W ready and the timing of R
       and B are free.
   * - ``dma_ports``
     - ``czn_dma_ports_formal``
     - The DMA's read and write muxes and the same AXI4 subordinate. The harness instantiates
       ``czn_dma_chk`` itself, since its bind names the whole DMA. The
       engine sides of both muxes and the command unit's descriptor reads and record writes
       are free in every cycle, so the results hold for any engine behaviour. No jobs are
       offered, and the checker's job properties are left to ``dma_bursts_bmc``.
   * - ``spm_arb``
     - ``czn_spm_queue_formal`` (tasks ``prove``, ``prove_small``, ``prove_large``,
       ``cover_queue``) and ``czn_spm_arb_formal`` (``cover``)
     - The eleven request queues, the registered urgency levels and the bank arbiter, wired as
       in ``czn_spm``. Pushes (banks, read-modify-write banks), urgency levels and reset are
       free in every cycle after a start in reset. Only the operand ports can be urgent, and
       they never ask for a read-modify-write, as in the scratchpad. The age limit is the
       scratchpad's 2. The capture stage, banks and grant pulses are not in the harness, which
       rebuilds the wiring of ``czn_spm`` because the scratchpad's memories are too large to
       include. The ``cover`` task keeps the older harness of the arbiter alone with requests
       that hold until granted.
   * - ``vpu_scoreboard``
     - ``czn_vpu_scoreboard_formal``
     - The vector unit's issue stage (``czn_vpu_issue``, with its fetch stage
       ``czn_vpu_fetch``) and its four register-file write ports. The harness instantiates ``czn_vpu_chk`` itself, since its bind names the whole
       unit. The program memory is replaced by ``formal/vpu/czn_ram_sp_free.sv``, whose read
       data is free in every cycle, so any instruction stream is issued. Job starts, program
       loads, scalar parameters and every ready and waiting input of the load, store, function
       and reduction paths are free. Each write port (lane pipe, loads, function unit,
       reduction unit) writes only a register that was issued to its own unit and not yet
       written, at most one per cycle, in any order and after any delay.
   * - ``dma_load_synthetic``
     - ``dma_load_synthetic_env``
     - The load engine, small build, beside its copy with mutant row 11 applied, which
       ``dv/mutants/mutant.py`` writes from the mutant table when the proof starts. Both
       copies share every input (job, R channel, ready signals, reset), free in every cycle,
       and start in one state, with the flops that reset leaves alone at zero. The
       reachability tasks limit jobs to four rows of 64 elements in the first 8 KiB.
       The configuration lives in ``dv/mutants/proof``.

Results
-------

Every row below is one SymbiYosys task, as run by ``make formal`` or by probes of the same
configuration where the row says so. The ``cmd_order`` tasks were timed side by side in one run on a loaded machine, and the ``sem`` task in a run of its own. The time is the wall-clock time that SymbiYosys reports for
the task, with the CPU time of its processes in parentheses. The tasks of one configuration ran
side by side, and the machine was shared with other jobs, so the wall-clock times are upper
bounds. A k-induction depth is the number of steps of the induction (``depth`` in the
configuration), and such a proof is unbounded. ``make formal`` runs every configuration under
``formal/`` and the mutant proofs under ``dv/mutants/proof``, and fails when any task fails,
is undecided or times out. Each task is a make job of its own
(``build/formal/<configuration>.<task>.task``), and the nine longest start first, so
``make -j`` spreads the tasks of all configurations over the cores. The DMA rows come from one
run of ``make -j2 formal`` with one task of a configuration at a time, which passed all eight
configurations in 10 minutes of wall-clock time on the shared machine, except the four
``dma_bursts_bmc`` rows, which come from one run of ``make -j2 formal-dma_bursts_bmc
formal-dma_ports formal-dma_load_synthetic`` beside other jobs. The longest task,
``writes_bmc``, sets the time of ``make formal`` when every configuration runs at once. The
``spm_arb`` rows come from one run of ``make -j6 formal-spm_arb`` beside other jobs, 791 s of
CPU time in all.
Planted faults on copies of the queue, arbiter and checker (distance left out of a class, the
classes reordered, the claim rule of the first plan, held banks ignored, urgent heads that do
not block, a ready that is always high, a pop that does not move the read pointer, a wrong
reset count, promotion off) each failed their properties within 2 to 6 steps of a bounded check.
The bound properties themselves were not shown to fail, because a wait past 21 cycles needs
some 25 steps and a bounded run to step 22 did not finish in 28 minutes. That the push bound
of 43 is reached was shown by the ``spm`` bench, not by a cover.

The proofs have found no design fault. Every counterexample came from a harness rule or a
lemma that was missing.

The two cover tasks of ``dma_bursts_bmc`` run on btormc rather than smtbmc with bitwuzla,
because they took twice the CPU time there for the same answer. In one run of each task
beside the other on the shared machine (``sby -f dma_bursts_bmc.sby <task>``, timed with
``/usr/bin/time``), ``reads_cover`` took 397 s on smtbmc and 179 s on btormc, and
``writes_cover`` 297 s against 143 s. Both engines reached the cover statement in the same
step (24 and 25) at the same depth of 26, and a copy of ``reads_cover`` cut to a depth of 20
failed on btormc with the cover statement unreached, as it must. About 70 s of each btormc run is Yosys reading the
design. We kept ``abc bmc3`` for the bounded tasks. On ``writes_bmc`` btormc had spent more
than 500 s of CPU time by bound 22, against the 611 s that ``abc bmc3`` takes for all 26.

The arbiter's three proofs run at a depth of 4 on boolector. At depth 8 the induction of every
one of them closes when smtbmc tries step 5, that is on a window of four steps, so four more
steps would only lengthen the base case. At depth 4 each closes on the same window (step 1),
and the proof is the same unbounded k-induction. Timed one at a time with ``/usr/bin/time``, ``prove_large`` took
252 s of CPU time on yices at depth 8, 176 s on yices at depth 4, 166 s on boolector at
depth 8 and 80 s on boolector at depth 4. ``prove_small`` went from 47 s to 32 s. The cover
task keeps yices, since it takes only a few seconds.

One more induction runs on boolector at its own depth, ``dma_ports`` ``prove`` (25 s of CPU
time, against 45 s on yices). ``cmd_order`` ``sem`` and ``stable`` run on yices. On boolector
``stable`` gave no answer within an hour on the engine job queues with head registers, and on
yices it takes 47 s beside the other tasks.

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
   * - ``formal_hardware_in_range``, ``formal_hardware_update``, ``formal_completion_overflow``,
       ``formal_host_in_range``, ``formal_dispatch_waits_met``, ``formal_one_dispatch``, ``formal_halted_ring_takes_nothing``,
       ``formal_queue_no_overflow``, ``formal_one_completion``, ``formal_record_no_overflow``,
       ``formal_seq_kept``, ``formal_next_head_kept``, ``formal_increments_held``,
       ``formal_bounds_held``
     - cmd
     - ``cmd_order`` ``sem``
     - smtbmc yices
     - unbounded (k-induction, 2)
     - 141
     - proved
   * - A staged host write of ``SEM[s]`` taken or refused against the combined sum of its
       cycle (``formal_host_write_decided``), its delta added to the written semaphore's
       hardware result when taken (``formal_host_write_applied``), and no other semaphore
       moved by it (``formal_host_write_elsewhere``). These check the next-value nets, and
       ``formal_count_stored`` in the ``sem`` task checks that every count stores them
     - cmd
     - ``cmd_order`` ``host_decided``, ``host_applied``, ``host_elsewhere``
     - smtbmc yices
     - unbounded (k-induction)
     - 20, 35 and 17
     - proved
   * - The answer that the B response of a host write of ``SEM[s]`` is formed from equals the
       decision of its check, from the cycle after the check until the next
       (``formal_host_write_answer``)
     - cmd
     - ``cmd_order`` ``host_answer``
     - smtbmc yices
     - unbounded (k-induction, 3)
     - 10
     - proved
   * - ``formal_jobs_stable``, ``formal_record_stable``, ``formal_response_in_order``,
       ``formal_seq_kept``, ``formal_next_head_kept``, ``formal_increments_held``,
       ``formal_bounds_held``, with the queue and record lemmas
     - cmd
     - ``cmd_order`` ``stable``
     - smtbmc yices
     - unbounded (k-induction, 3)
     - 47
     - proved
   * - Reachability of a wait, a signal and an accepted host delta on one semaphore in one
       cycle, and of a record response
     - cmd
     - ``cmd_order`` ``cover``
     - smtbmc yices
     - cover, 12
     - 50 (65)
     - both reached
   * - ``formal_prefetch_within_slots``, ``formal_prefetch_within_tail``,
       ``formal_prefetch_counts_agree``,
       ``formal_response_to_free_slot``, ``formal_request_stable``, ``formal_read_ok_kept``
       (each slot's and each head's read OK flag is set exactly when its descriptor's read
       returned without error), with the ring order lemma
     - cmd
     - ``cmd_fetch``
     - smtbmc yices
     - unbounded (k-induction, 3)
     - 13 (7)
     - proved
   * - ``formal_quiet_out_of_reset``, ``formal_responses_stable``, ``formal_address_decode``,
       and ``formal_sem_write_once`` (a staged write of ``SEM[s]`` is judged exactly once, in
       the cycle after the port performed it, with its own index and delta, counts as busy and
       is answered with the answer of that check), with the quiet flop lemma
     - cmd
     - ``cmd_regs``
     - smtbmc yices
     - unbounded (k-induction, 2)
     - 4 (1)
     - proved
   * - ``formal_tag_free_at_alloc``, ``formal_done_tag_in_flight``,
       ``tag_offered_while_free``, with the free list, tag partition and engine tag lemmas,
       four tags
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
   * - ``formal_reads_limit``, ``formal_writes_limit`` (16 bursts, the product's limit),
       ``formal_r_balanced``, ``formal_b_balanced``, ``formal_w_after_aw``,
       ``formal_idle_means_idle``, ``formal_outstanding_until_delivered``, with the burst
       count, ID and W order lemmas
     - dma
     - ``dma_ports`` ``prove``
     - smtbmc boolector
     - unbounded (k-induction, 3)
     - 23 (24)
     - proved
   * - 16 read bursts and 16 write bursts outstanding
     - dma
     - ``dma_ports`` ``cover``
     - smtbmc yices
     - cover, 24
     - 102 (76)
     - both reached in step 20
   * - ``czn_dma_chk`` read side (read limit, R balance, load done after its last R beat, AR
       within 16 beats and one 4 KiB page, busy and outstanding flags, jobs tracked), the
       load engine's ``formal_row_framing`` and ``czn_dma_unpack_chk`` (registered level
       after a step and emit test, empty between jobs, met trivially since no job is
       packed), loads only
     - dma
     - ``dma_bursts_bmc`` ``reads_bmc``
     - abc bmc3
     - bounded, 28
     - 235 (271)
     - passed
   * - ``czn_dma_chk`` write side (write limit, B balance, W after AW, W beats per burst,
       store done after its last B response, AW shape, busy and outstanding flags, jobs
       tracked), the store engine's ``formal_row_framing`` and ``czn_dma_spm_rd_chk`` (room
       for data, expected responses, credit bound), stores only
     - dma
     - ``dma_bursts_bmc`` ``writes_bmc``
     - abc bmc3
     - bounded, 28
     - 466 (497)
     - passed
   * - A load job that issued a read burst reports done
     - dma
     - ``dma_bursts_bmc`` ``reads_cover``
     - btor btormc
     - cover, 28
     - 135 (140)
     - reached in step 26
   * - A store job that issued a write burst reports done
     - dma
     - ``dma_bursts_bmc`` ``writes_cover``
     - btor btormc
     - cover, 28
     - 85 (89)
     - reached in step 26
   * - Queue and arbiter checks: no overlap, no grant without a head or on a held bank, one
       top port, the turn holder granted in its second cycle, a head granted within 21 cycles
       and a request within 43 of its push, queues that keep push order with nothing lost or
       duplicated and empty after a reset, ready as the queue's room, the ranking equal to
       class then distance and a strict total order, urgent precedence, the idle-bank rule
       and progress, 4 banks
     - spm
     - ``spm_arb`` ``prove``
     - smtbmc boolector
     - unbounded (k-induction, 4)
     - 199 (199)
     - proved
   * - The same checks but the three ranking ones, which take no bank input, 20 banks (the
       small build)
     - spm
     - ``spm_arb`` ``prove_small``
     - smtbmc boolector
     - unbounded (k-induction, 4)
     - 187 (186)
     - proved
   * - The same, 36 banks (the large build)
     - spm
     - ``spm_arb`` ``prove_large``
     - smtbmc boolector
     - unbounded (k-induction, 4)
     - 385 (384)
     - proved
   * - An urgent head refused by a promoted turn holder and granted over an unpromoted one, a
       port granted exactly at the head bound of 21 cycles
     - spm
     - ``spm_arb`` ``cover``
     - smtbmc yices
     - cover, 30
     - 14 (14)
     - reached in steps 3, 4 and 24
   * - A grant after a reset that found a full queue
     - spm
     - ``spm_arb`` ``cover_queue``
     - smtbmc yices
     - cover, 12
     - 8 (8)
     - reached in step 9
   * - ``formal_write_pending`` (each write port writes a register with its pending bit
       set), ``formal_one_writer`` (no two ports write one register in a cycle),
       ``formal_set_only_when_clear`` (one write in flight per register),
       ``formal_set_apart_from_clear``, with the lemma that the registers owed by the four
       units are apart and together are the pending bits
     - vpu
     - ``vpu_scoreboard`` ``prove``
     - smtbmc yices
     - unbounded (k-induction, 2)
     - 5 (7)
     - proved
   * - All four write ports writing in one cycle while an instruction issues with a
       destination
     - vpu
     - ``vpu_scoreboard`` ``cover``
     - smtbmc yices
     - cover, 16
     - 5 (6)
     - reached in step 7
   * - Every port of the load engine equal to its row 11 mutant's (ready signals, AR, write
       request with its data and mask, done with its status, busy)
     - dma
     - ``dma_load_synthetic`` ``bmc``
     - abc bmc3
     - bounded, 14
     - 282 (430)
     - passed
   * - A poisoned word whose data differs between the two reaches the write port's input
     - dma
     - ``dma_load_synthetic`` ``reach_offer``
     - abc bmc3
     - reach, 30
     - 261 (320)
     - reached in step 19
   * - A job completes with status OK after such a word was dropped
     - dma
     - ``dma_load_synthetic`` ``reach_ok``
     - abc bmc3
     - reach, 30
     - 297 (344)
     - reached in step 23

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
simulation. ``tag_offered_while_free`` says that dispatch is offered a tag whenever one of the
tags is not in flight, so a full free list cannot stall dispatch. The completion checker
asserts the same at 64 tags in every simulation, on the unit clock. The FIFO checker bound to
the free list cannot catch this, because it runs on the list's gated clock, which stays closed
while the full list is neither pushed nor popped. Nothing is dispatched before its
semaphores: that is ``formal_dispatch_waits_met`` of ``cmd_order``, proved with the 64 tags of
the product.
Every count's hardware update is recomputed in the semaphore checker from the waits of the
taken ring, named by index, and the applied increments (``formal_hardware_update``), and a
completion's overflow from the count at the start of the cycle and the staged increment
(``formal_completion_overflow``). The ``sem`` task proves both. The overflow is decided against a
bound staged beside each increment (``SEM_MAX`` less the increment), and the proof of
``formal_completion_overflow`` needs ``formal_bounds_held``, which states that relation, to
close its induction. The ``stable`` task leaves it out, because with it that task's
induction was stopped after some ten minutes of solver time without an answer, against 45
seconds without it.

Each ring's sequence count is proved equal to a plain count of the ring's takes kept in the
dispatch checker (``formal_seq_kept``, with ``formal_next_head_kept`` for the staged next head).
The induction covers the wrap of the 16-bit head into the lap count, which simulation reaches
in ``test_tail_wrap`` of the cmd bench (seed 1) and, with a take in the bypass cycle, in
``test_lap_bypass`` (seed 2), where the same assertions run. On a copy
whose lap count ignores the wrap, and on one that loads the next head with the head plus one,
the ``sem`` task does not pass (it ends undecided, naming the assertion).

The command unit is proved in pieces. ``cmd_order`` takes ring heads and register state as free
inputs, so its results hold for any prefetch and register behaviour. ``cmd_fetch`` and
``cmd_regs`` prove those units under the rules listed above, but the pieces are not proved
together. The engine job queues (``czn_head_fifo``) are covered only through their lemma that
ties the head's valid flag to the level and the ``formal_jobs_stable`` property, not as a queue
that keeps its tags in order.

The command unit's clock gates are not in these proofs. The solver does not take a clock made
by logic, so the cmd proofs and the completion response proof of mutant row 8 read
``formal/cmd/czn_clock_gate_pass.sv``, which passes the clock through. That is exact for the
values the flops take, because every gated flop keeps its own write enable, and the proofs do
show that every push and pop of a gated queue sees its gate open (``formal_queues_clocked``).

The DMA is proved in two parts. ``dma_ports`` proves the port properties that the muxes alone
decide (the outstanding limit of 16 bursts in each direction, R and B balance, W after AW, the
idle and outstanding flags) without a bound and for any behaviour of the engines and the
command unit, at the product's limit. The engine properties (load done after its last R beat,
store done after its last B response, W beats per burst, burst shape, busy flags and row
framing) are checked by ``dma_bursts_bmc`` to a bound of 28 steps, with small jobs, one per
engine at a time, and reads and writes in separate runs. A job passes the decoder, the walkers,
the burst splitter, the AXI round trip and the data path to the scratchpad before its done, so
a load job that issued a burst and a store job that issued one both first report done in
step 26, as the cover tasks show. Each bounded run therefore checks one whole job with bursts, but never two finished jobs
with bursts, and no job with more than one row, a transpose or packing. Because no job is
transposed, the transposer's RAM macros are read as empty shells
(``formal/dma/fakeram7_64x256_box.sv``) whose outputs are cut, so the proofs say nothing about
data read from them. ``ROW_MAX`` and ``COUNT_MAX`` are parameters of the harness alone, and
the DMA is built with the product's values. The bound is not vacuous. In a copy of the RTL whose load engine reports done without
waiting for the scratchpad, ``reads_bmc`` fails ``formal_load_done_after_reads`` in step 14,
and in one whose store engine leaves the count of outstanding write responses out of its
completion test, ``writes_bmc`` fails ``formal_store_done_after_writes`` in step 23.

``abc pdr`` does not remove the bound. On the read side it proved 3 of its 9 properties in six
minutes and none of the done, balance, limit or shape properties. On the harness's own form of
"load done after its last R beat" (no job read burst owed by the subordinate while a load done
is pending) it did not converge within ten minutes, with larger jobs (counts of at most 2, rows
of at most 96 bytes) and with one-row jobs. We did not
write induction lemmas for the engines, because the done properties depend on every data-path
stage between the R channel and the scratchpad. The DMA's checker binds sit behind ```ifndef
SYNTHESIS``, so both configurations read their sources without the implicit ``SYNTHESIS``
define.

W beats per burst, load done after its last R beat and store done after its last B response
are properties of ``czn_dma_chk``, both as SVA for the simulator and as one-expression copies
for the proof. The checker ties bursts to jobs by counting the job bursts issued before each
job is accepted. Bursts go out in job order and each ID is answered in order, so when a job
reports done, every burst issued before the next job was accepted must be answered. Planting
an early done in a copy of the load or store engine trips the simulation copies in the dma
bench.

The vector unit's scoreboard is proved at the issue stage. The harness stands in for the
lane pipe, the load path, the function unit and the reduction unit, so the proof shows that
the pending bits keep one write in flight per register and that every write finds its bit
set, provided each unit writes back only the registers issued to it. That rule is not proved
for the units themselves. It rests on the same properties running in every simulation of the
unit, where the checker is bound to the whole unit. The proof holds for any instruction
stream, any scalar values and any timing of the scratchpad side, because all of them are free.
It is not vacuous. A copy of the issue stage that leaves the destination out of its hazard
check fails ``formal_set_only_when_clear`` in step 5 of a bounded run, and with the lemmas
and the other scoreboard properties taken out, ``formal_one_writer`` in step 6. A copy that sets no pending bit for
a load fails the lemma in step 4, and without the lemmas ``formal_write_pending`` of the load
port in step 5.

The miter of mutant row 11 is not a property of the design, so it has no SVA copy. Its rows
come from one run of ``make formal-dma_load_synthetic``, except the ``bmc`` time, which comes
from another run of the task, because in the first the task was paused for part of its run
(508 s of CPU). Its ``bmc`` task stops at 14 steps, before a poisoned word can reach the
write port (step 19), so it does not settle the row, which stays waived
(``dv/mutants/README.rst``). A reachability task asserts that its event never happens and
expects that assertion to fail, because ``abc bmc3`` runs only in bmc mode. It fails the
configuration if the event is not reached within its depth.

Nothing here proves progress. A design that stops issuing bursts or never dispatches passes
every property above, and deadlock freedom is left to the benches.
