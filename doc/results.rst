Implementation results
======================

We implement the block in ASAP7 at one 400 MHz clock (2.5 ns). Synthesis maps
every unit on its own onto the RVT cells of the slow corner (SS) and the
fakeram7 SRAM macros, against ``syn/czn_npu.sdc``. Each unit is built with the
parameters of the small build, which is the default of its top. The two builds
are also synthesized whole. The tools behind each step are listed in
``tools/README.rst``.

Synthesis
---------

The slack is the synthesis estimate at the slow corner with an ideal clock.
Cells count every standard cell and macro, and the area includes the macros.

=====  ================  ========================================  ==========  =========  =========  ===========
Unit   Top               Make target                               Slack (ps)  Cells      Registers  Area (um2)
=====  ================  ========================================  ==========  =========  =========  ===========
cmd    ``czn_cmd``       ``make synth-cmd``                        140.5       63,289     16,774     10,106.6
dma    ``czn_dma``       ``make synth-dma``                        87.5        182,467    39,063     38,427.9
spm    ``czn_spm``       ``make synth-spm``                        106.6       116,822    26,059     111,554.5
opf    ``czn_opf``       ``make synth-opf``                        492.3       314,883    83,864     48,006.3
dpe    ``czn_dpe_grid``  ``make synth-dpe``                        79.4        358,751    25,673     44,959.3
acc    ``czn_acc``       ``make synth-acc``                        262.7       209,567    33,410     27,246.1
qnt    ``czn_qnt``       ``make synth-qnt``                        128.1       290,816    77,178     43,023.1
vpu    ``czn_vpu``       ``make synth-vpu``                        97.4        599,384    98,666     84,582.5
pwr    ``czn_pwr``       ``make synth-pwr``                        1,277.4     113        23         15.7
=====  ================  ========================================  ==========  =========  =========  ===========

Every unit meets 400 MHz in synthesis. The rows of cmd, dma, opf and vpu come from the
current RTL, with the head read flag of the command unit, the request slice of the DMA's burst
splitter, the operand fetch's bias check and the vector unit's reduction hold, on two threads,
as the first step of their layout runs (``make pnr-<unit>``). The rows of dpe, acc and qnt
come from the RTL with 2:4 sparsity, spm from the RTL with the scratchpad's request queues,
and none of these three has changed since, nor has pwr. The dma unit's worst path runs
through the source walk's address adder (``u_load.u_src_walk.base2_q`` to ``addr_q``), logic
that did not change, and it met by 207.9 ps in the run before, so that input of the adder
moves with the run. In cmd the worst path ends in a dispatch queue's storage, and in vpu it
is a lane's multiply-add (``s4_sum`` to ``s5_magnitude_low``). In dpe the worst path runs
from the control word's format bits into a row decode, which also moves with the run.
qnt's worst path runs from the pruning stage into the unpacker. The spm area is mostly its 36
macros (32 of ``fakeram7_256x256`` and 4 of ``fakeram7_64x256``), and its worst path runs
from a queue's read pointer through the arbiter into the turn pointer. Every output of spm
comes from a flop (checked with the timer on the netlists of both builds), so no path
crosses the scratchpad from one client to another. The top of dpe is ``czn_dpe_grid``
(``SYNTH_UNIT_TOPS`` in the Makefile).

Units of the large build
~~~~~~~~~~~~~~~~~~~~~~~~

``SYNTH_BUILD=large`` synthesizes a unit with the large build's parameters (the
top's ``BUILD`` parameter) into ``build/synth/<unit>_large``. These are the
netlists that the linked large build below is made of. The cmd, dma, opf and vpu rows come
from the current RTL, and the others from the same RTL as their small-build rows, each on two
threads. The large dma unit meets by 106.5 ps (``u_load.u_burst.beats_left_q`` to
``beat_addr_q``), against 119.7 ps before its request slice, on a path in which we found no
changed logic. The large opf holds staging for sparse chunks of twice the K blocks, and acc's
worst path is its normalization.

=====  ================  ========================================  ==========  =========  =========  ===========
Unit   Top               Make target                               Slack (ps)  Cells      Registers  Area (um2)
=====  ================  ========================================  ==========  =========  =========  ===========
cmd    ``czn_cmd``       ``make synth-cmd SYNTH_BUILD=large``      128.8       63,221     16,774     10,104.2
dma    ``czn_dma``       ``make synth-dma SYNTH_BUILD=large``      106.5       502,692    101,610    94,338.7
spm    ``czn_spm``       ``make synth-spm SYNTH_BUILD=large``      198.1       210,175    40,731     393,295.4
opf    ``czn_opf``       ``make synth-opf SYNTH_BUILD=large``      258.1       1,224,182  320,895    184,300.9
dpe    ``czn_dpe_grid``  ``make synth-dpe SYNTH_BUILD=large``      172.4       1,367,158  93,666     171,874.5
acc    ``czn_acc``       ``make synth-acc SYNTH_BUILD=large``      21.3        814,242    127,970    105,619.5
qnt    ``czn_qnt``       ``make synth-qnt SYNTH_BUILD=large``      317.2       289,315    77,964     43,361.2
vpu    ``czn_vpu``       ``make synth-vpu SYNTH_BUILD=large``      98.3        599,574    98,666     84,581.6
pwr    ``czn_pwr``       ``make synth-pwr SYNTH_BUILD=large``      1,277.4     113        23         15.7
=====  ================  ========================================  ==========  =========  =========  ===========

Every unit meets 400 MHz with the large parameters. The notes below are from runs on the
RTL before the request queues. Earlier runs of four units missed:

dma missed by 9.6 ps in the store engine, from the burst FIFO's level
(``u_store.u_burst_fifo.level_q[2]``) through the burst splitter's reload to
its beat address (``u_store.u_burst.beat_addr_q[10]``). A register slice
between the splitter and the burst FIFO now gives the splitter a registered
ready, and the unit met by 101.2 ps. With the double-buffered transposer the
unit grew to 514,199 cells, and the first run missed by 49.2 ps, from the load
engine's settings queue (``u_load.u_unpack_fifo.read_ptr_q``) into the
unpacker's buffer and from the store's destination row queue into the
realigner's byte mask. Both queues now have a registered head
(``u_unpack_skid``, ``u_out_row_skid``), and the unit meets by 124.6 ps, with
its worst path in the load engine's burst splitter.

spm missed by 117.3 ps on the RTL before, on the same-cycle ready path from
``qnt_row_wr_spm_req_wmask[11]`` to ``spm_dma_wr_req_ready``. The arbiter no
longer forms the next turn holder's banks and tests every read-modify-write
against them, which took the longest chain off that path, and it now meets by
346.1 ps from ``dma_wr_spm_req_wmask[11]`` to the same output.

cmd missed by 16.6 ps before this landing, from the completion issue register
to the completion record store, and meets by 127.7 ps with its registered
table allocation. vpu missed by 46.2 ps, from ``u_exec.pipe_a_q[191]`` into the
special-value flags of one lane's fused multiply-add
(``u_fma.s1_special_value[28]``), with the loop count of the issue stage next
at -35.6 ps. It met by 96.3 ps with the changes of the timing cases below, and
by 70.3 ps with its fetch stage, its worst path now in a lane's multiply-add
(``s4_sum`` to ``s5_magnitude_low``). Its ``endpoints.txt`` gives +1,790.1 ps
into the program memory's address pins, +1,956.6 ps into its enable and
+726.2 ps into the loop registers. With the loop-end mark of design review L1 it meets by
96.1 ps, with +1,806.0 ps into the address pins, +1,978.8 ps into the enable and +719.7 ps
into the loop registers.

pwr has no ``BUILD`` parameter, so it gives the same figures as in the small
build. qnt uses its own only for the bank count that its write queues steer
around. In vpu the parameter sets only the
highest element-store address that a vector access may reach.

Whole builds
~~~~~~~~~~~~

``make synth-czn_npu_small`` maps the small build flat, with the same script,
libraries and constraints as the units. It then writes
``build/synth/czn_npu_small/paths.txt`` with the worst path inside each unit,
the worst path across each boundary where units meet, and the failing endpoints
with their start points. That list stops at 2,000 endpoints. A pair of units
that the timer leaves unanswered fails the run. Whole builds write no inner
stages, since only units are checked for equivalence.

The flat run of the large build (``make synth-czn_npu_large``) was killed
when the machine ran out of memory, so ``make synth-czn_npu_large_linked``
builds it in parts. Every unit is synthesized on its own with the large build's
parameters (the runs in the table above), the top-level logic is synthesized
with the units as black boxes, and the netlists are then linked and timed as a
whole against the same constraints, boundaries included. No logic is optimized
across a unit boundary in this build, so it is not the flat synthesis of the
full-size design that the release check asks for. Each side of a boundary was
mapped against its own 500 ps port budget, and the timer then adds the two
halves up. Nets of high fan-out that synthesis leaves to the layout are timed
unbuffered inside the units, as in the unit runs. ``make synth`` therefore
synthesizes the small build flat and the large build linked, and that linked
run is the large build's synthesis for a release. ``make synth-czn_npu_large``
stays the flat run for a machine with more memory.

=========  ===================================  ==========  =========  =========  ===========
Build      Make target                          Slack (ps)  Cells      Registers  Area (um2)
=========  ===================================  ==========  =========  =========  ===========
small      ``make synth-czn_npu_small``         32.3        2,120,879  396,342    406,334.7
large      ``make synth-czn_npu_large_linked``  -453.8      5,070,819  878,332    1,087,513.4
=========  ===================================  ==========  =========  =========  ===========

The small build meets on the current RTL by 32.3 ps, with its worst path inside the command
unit, from the fetch count into the descriptor read request
(``u_cmd.u_fetch.fetch_count_q`` to ``u_cmd.u_fetch.request_q``), which met by 81.1 ps in the
run before and by 42.3 ps on the request queue RTL. Inside the other units the smallest
margins are a vector lane's multiply-add (+88.4 ps), the dma load engine's source address
(+92.7 ps) and the accumulator's normalization (+125.0 ps), and every path across a unit
boundary meets by at least 473.4 ps (dpe into acc), the grid broadcast from opf into a column
decode by 800.7 ps. The run took 8 minutes 17 seconds on three threads beside other jobs
(``make synth-czn_npu_small SYNTH_THREADS=3``). The run before, on the RTL with 2:4 sparsity
before the four mends of the cmd, dma, opf and vpu rows above, met by 58.8 ps with its worst
path inside the quantizer, which now meets by 210.5 ps.

The large build, linked from the unit netlists of the large-build table above (``make
synth-czn_npu_large_linked LINK_SYNTH_UNITS= SYNTH_THREADS=6``, 8 minutes 49 seconds for the
top and the link, alone on the machine at a peak of some 22 GB), misses by -453.8 ps on 1,620
endpoints. Four groups fail:

* inside the dma store engine, from the transposer's settings slice into the packer's buffer
  (``u_dma.u_store.u_xpose_skid.out_data_q`` to ``u_dma.u_store.u_pack.buffer_q``, -453.8 ps,
  1,138 endpoints), a path that the second dma attempt had cleared;
* across the boundary from cmd's quantizer dispatch queue into the quantizer's job registers
  (``u_cmd.u_dispatch.g_queue[3].u_queue.read_ptr_q`` to ``u_qnt.u_reader.meta_tile_q``,
  -307.7 ps, 216 endpoints), which met by at least 247 ps in the run before and meets by
  613.0 ps in the flat small build;
* inside the quantizer, from the reader's stream flag into the row queue's stage
  (``u_qnt.u_reader.stream_q`` to ``u_row_queue.g_stage.stage_q``, -26.3 ps, 43 endpoints),
  as in the run before;
* from the quantizer's job queue into cmd's completion grant (-1.1 ps, one endpoint).

The dma load engine's path of the run before (-324.7 ps) now misses by only 0.1 ps on two
endpoints, and acc's normalization meets by 2.6 ps. Every other path across a unit boundary
meets by at least 247 ps. The units alone meet (dma by 106.5 ps, cmd by 128.8 ps and qnt by
317.2 ps with the large parameters), so these misses come from nets that the unit runs time
far more kindly, heavily loaded nets timed unbuffered and port drivers sized for the budget's
load rather than the neighbour's pins. The cmd-to-quantizer path was not examined cell by
cell, because that needs another link run of 22 GB. The best linked figure is still -41.4 ps,
on the request queue RTL before the third dma attempt, when every miss was inside the dma
store engine. The misses are listed in the known issues.

The row of the small build at release 1.0 came from its run on that RTL, with the
command unit's per-semaphore take selects. It took 959 s of processor time on
four threads and 13 minutes 44 seconds on a shared machine, with a peak of
5.9 GB. Its only failing group is the command unit's semaphore update (16
endpoints, -733.2 ps in all). The run before, on the same RTL without the take
selects, missed by -142.2 ps over 128 endpoints (-10,235.6 ps), and the first
run on that RTL, before the quantizer's block scale stage, opf's stream choice
from registers and the vector unit's loop-end mark, by -206.0 ps over 243
(-25,083.0 ps). The large build was linked from unit netlists of the final
RTL, as described below.

Like every slack on this page, these come from the timer with ideal clocks and
wires by fan-out alone, before any repair. Synthesis itself builds against its
own estimate of the layout (wires of a rough placement, a clock tree, buffers
at the ports), and trades every picosecond that estimate leaves over for area.
The timer charges every sink of a net a wire that grows with the size of the
design and leaves nets of high fan-out unbuffered. In the whole build the cmd
semaphore path cost some 620 ps of wire against some 440 ps in the unit run, so
a path inside a unit needs a few hundred picoseconds of unit slack to meet in
the whole build, and a smaller fan-out helps more than fewer gates. Whole runs
of identical RTL can also differ by up to some 190 ps on one path (the dma unit
gave +112.2 ps in one run and -79.2 ps in another), so a single run's figure
for a path near zero says little. Where synthesis sees slack by its own
estimate it also maps adders as ripple chains of full adders, which is how the
qnt path below went from more than 460 ps in the unit run to -206.0 ps here.

The worst path inside each unit of the small build in the run on the final RTL, from
``paths.txt``:

====  ===========================================================  ==================================================================  ==========
Unit  Start point                                                  End point                                                           Slack (ps)
====  ===========================================================  ==================================================================  ==========
cmd   ``u_sem.count_q[56]``                                        ``u_sem.count_q[47]``                                               -50.0
vpu   ``u_fma.s7_shift[10]`` (lane 5)                              ``u_fma.s8_exponent[0]``                                            14.7
acc   ``u_norm.magnitude_n1[82]`` (row 1, column 1)                ``u_norm.operand_n2[130]``                                          51.0
dma   ``u_store.u_dst_walk.walk_q[152]``                           ``u_store.u_dst_walk.addr_q[39]``                                   148.6
qnt   ``u_rows.u_block.a_fmt_q[2]``                                ``u_rows.u_block.b_code_q[116]``                                    162.6
opf   ``g_chunk_queue[0].u_chunk_fifo.read_ptr_q``                 ``u_fetch_a.request[37]``                                           332.2
dpe   ``g_row[0].g_col[1].u_engine.sum_s2[48]``                    ``g_row[0].g_col[1].u_engine.sum_s3[69]``                           427.8
spm   ``u_arb.held_q[4]``                                          ``u_arb.top_q[3]``                                                  1,218.0
pwr   ``state_q[1]``                                               ``qaccept_n_q``                                                     1,890.1
====  ===========================================================  ==================================================================  ==========

The worst path across each boundary where units meet, between the registers
of the two units alone. The scratchpad arbiter to its banks lies inside spm,
and cmd hands acc no signal.

==================================  ==================================================================  ==========
Boundary                            Worst endpoint                                                      Slack (ps)
==================================  ==================================================================  ==========
grid broadcast, opf to dpe          ``u_dpe.g_decode[1].u_col_decode.col_engine_b_d[184]``              860.2
dpe to acc                          ``u_acc...u_norm.magnitude_n1[82]``                                 830.0
accumulator write-back, acc to spm  ``u_spm.u_arb.top_q[2]``                                            1,022.1
spm to opf                          ``u_opf.u_fetch_b.block_q[0]``                                      741.6
spm to acc                          ``u_acc.u_writeback.u_request.out_data_q[264]``                     948.6
spm to dma                          ``u_dma.u_store.u_spm_rd.u_request.out_data_q[6]``                  1,336.5
dma to spm                          ``u_spm.u_arb.top_q[3]``                                            1,007.3
cmd to dma                          ``u_dma.u_store.u_aw_skid.out_data_q[4]``                           717.8
cmd to opf                          ``u_opf.u_walk.body_q[256]``                                        1,459.1
cmd to qnt                          ``u_qnt.u_reader.col_tile_row_q[4]``                                639.4
cmd to vpu                          ``u_vpu.state_q[2]``                                                1,239.1
dma to cmd                          ``u_cmd.u_cpl.granted_q[9]``                                        577.3
opf to cmd                          ``u_cmd.u_dispatch.g_queue[2].u_queue.read_ptr_q``                  1,615.4
acc to cmd                          ``u_cmd.u_regs.r_data_q[9]``                                        1,816.7
==================================  ==================================================================  ==========

Every boundary between two units' registers meets, and no failing path crosses
one. The only failing group runs from a semaphore count through the wait check
of a ring's head and the take into the host write's sum, its range check and
the pick of the written semaphore's count, whose select reaches the top bit of
all 16 counts. In the run before the take selects the take itself reached all
128 count bits over nets of 127, 108, 113 and 153 loads, which the timer
leaves unbuffered and which cost some 970 ps of the path. The tightest other
paths are in vpu (+14.7 ps, a lane's multiply-add from its shift stage into its
exponent) and acc (+51.0 ps, in the normalization), where the unit runs meet by
73.9 and 241.2 ps. The vpu program memory address meets by 1,583.0 ps, its
enable by 1,885.3 ps and the loop registers by 383.4 ps (``endpoints.txt``).

The linked large build was made from the unit runs of the large build's
table above, all on the final RTL. Linking and timing
(``make synth-czn_npu_large_linked LINK_SYNTH_UNITS= SYNTH_THREADS=3``) took
291 s of processor time in the timer and 15 minutes 44 seconds of wall time,
with a peak of 18.5 GB, so this step must run alone on a machine of 24 GB. A
first try with the layout of vpu beside it was stopped by the machine at
16.9 GB. The build has 4,069,677 cells, 674,055 registers and 943,206.5 um2.
The worst slack is -731.6 ps and the total -704,126.2 ps, and the failing
endpoint list stops at its 2,000 entries. The run before, on unit netlists
made before opf's stream choice from registers and the command unit's take
selects, gave the same worst slack, and the unit netlists of an earlier RTL
gave -1,734.4 ps.

A first link run showed a recovery miss of about -41,000 ps at the reset pins.
The top's reset synchronizer drives the reset ports of all units through one
``INVx1`` onto a net of 4,252 pins, which synthesis leaves to the layout. The
link step therefore leaves recovery checks out and times data pins only, as is
usual before placement.

Most failing paths run from one scratchpad client's registered request
through the arbiter's same-cycle ready into another client's request register.
The valid of the vector unit's write slice reaches the dma load engine's
request slice (892 of the 2,000 endpoints listed, -731.6 ps) and the acc
write-back's (603, -624.5 ps), after some 1,100 ps in the arbiter and a ready that fans out to
some 540 flops in the client. In the flat small build the same paths meet by
some 500 to 970 ps. Each unit here was mapped on its own against 500 ps port
budgets, which assume a ready that arrives 500 ps into the cycle, and a path
that passes through spm from one unit to a third meets none of these budgets.
The dma unit also misses inside (505 endpoints, -183.6 ps at worst), from its
write mux's order FIFO into the store engine's realigner, paths that meet in
its unit run (+40.9 ps for the unit) but not with the wires of a design of four
million cells.

``build/synth/czn_npu_large_linked/paths.txt`` gives the worst path inside each
unit. For dma and acc the worst pair of a unit's own registers is a round trip
through the arbiter (a request register out, the ready back), which the report
lists under the unit itself.

====  ============================================  ===================================================  ==========
Unit  Start point                                   End point                                            Slack (ps)
====  ============================================  ===================================================  ==========
dma   ``u_load.u_spm_wr.u_request.out_valid_q``     ``u_load.u_spm_wr.u_request.out_data_q[75]``         -556.1
acc   ``u_writeback.u_request.out_valid_q``         ``u_writeback.u_request.out_data_q[16]``             -353.1
cmd   ``u_dispatch.head_q[9]``                      ``u_dispatch.g_queue[3].u_queue.storage_q[0][8]``    76.7
vpu   ``u_fma.s4_sum[0]`` (lane 12)                 ``u_fma.s5_magnitude_low[50]``                       76.8
qnt   ``u_reader.after_pair_q[2]``                  ``u_row_queue.g_stage.stage_q[9]``                   197.4
dpe   ``g_row[5].g_col[2].u_engine.sum_s2[48]``     ``g_row[5].g_col[2].u_engine.sum_s3[69]``            272.4
opf   ``u_fetch_a.request_valid``                   ``g_chunk_queue[0].u_chunk_fifo.level_q[1]``         330.8
spm   ``valid_s1[6]``                               ``g_bank[33].u_bank.wdata_s2[161]``                  670.7
pwr   ``state_q[1]``                                ``qdeny_q``                                          1,965.5
====  ============================================  ===================================================  ==========

Between two units' registers alone, the grid broadcast from opf to dpe meets by
657.6 ps, dpe to acc by 488.9 ps, acc and dma to spm by 673.6 and 669.1 ps, and
spm to opf by 638.6 ps, and cmd to qnt by 297.1 ps. spm to acc (-72.1 ps) and
spm to dma (-277.0 ps) miss, on the arbiter's ready into the clients' request
slices.


Layout
------

The small build is far past 40,000 cells as a whole, and so is every unit but
pwr, so ``make pnr`` lays the block out unit by unit (``PNR_UNITS``). No unit
is cut down below its small-build size. Each layout runs the stock
OpenROAD-flow-scripts from ``$FLOW_HOME`` on the synthesized netlist, with one
config (``syn/pnr/config.mk``) and one SDC (``syn/pnr/layout.sdc``) for all
units. The flow's own synthesis is skipped.

The layout is timed at two corners:

======  ======================  =======================
Corner  Cells                   Use
======  ======================  =======================
WC      SS, 0.63 V, 100 C       setup and hold
BC      FF, 0.77 V, 25 C        setup and hold
======  ======================  =======================

Every port but the clock has a maximum delay of 500 ps and a minimum delay of
50 ps, on inputs and outputs alike, as in synthesis. The flops beyond a port
sit on the same clock tree as the flops inside the unit, so
``syn/pnr/layout.sdc`` counts every port delay from the clock's arrival at one
flop of the unit (``-reference_pin``, the first flop by name) rather than from
the clock source. Before the clock tree is built that arrival is the ideal
clock edge, so the port budgets are those of synthesis. After it, the arrival
is the propagated one at each corner, so a neighbour's flop is taken to clock
as early or as late as the unit's own tree, at WC and at BC alike. For example,
the tree of pwr reaches its flops in 14 to 17 ps at BC, so an output launched
there is checked for hold against a capture at about 15 ps less the 50 ps
minimum delay.

The cmd clock gate run described below was measured with the earlier SDC, which timed
the ports against a virtual clock (``clk_io``) with a fixed source latency of
400 ps at both corners and gave ``clk`` the same 400 ps as an ideal latency
before the tree. The router builds the tree to wait for such a latency, so
the trees came out near 400 ps at WC (dma 385 to 406 ps, pwr a chain of 16
buffers at 392 ps) and 190 to 260 ps at BC. At BC every output then needed up
to some 200 ps of hold buffers, and every input was timed for hold as if the
neighbour clocked some 200 ps after the flop that takes the input, which would
hide a real hold miss there.

A unit passes when every signal net with two or more pins has a wire, the
router's DRC report lists no violation, no setup or hold slack is negative at
either corner, and the equivalence check proves the routed netlist equal to the
RTL. The check also reads back the SDC written with the routed design and
fails if a port but the clock lacks a minimum or a maximum delay, or if the
constraint check of the timer finds an untimed end. ``make layout-<unit>``
runs the layout and these checks and writes ``build/pnr/<unit>/layout.txt``.
``make equiv-<unit>`` proves the routed netlist against the RTL, and
``make pnr-<unit>`` does both. ``make pnr`` does all units in ``PNR_UNITS``. ``PNR_SDC=syn/czn_npu.sdc`` runs the layout
against the synthesis constraints instead, where the ports are timed against
the ideal clock.

Slacks are in picoseconds. Cells count every cell but tap and fill cells, so
they include the buffers that the router adds for hold.

The qnt and opf rows come from the final RTL of this release, qnt with its
write queues, row queue stage and block scale stage, opf with its stream
choice from registers, both on two threads with the shared settings, each in
its first run. ``make synth-qnt`` took 1 minute 49 seconds at 1.5 GB, the
layout (``make layout-qnt NUM_CORES=2 PNR_RESYNTH=no``) 23 minutes 48 seconds
at a peak of 5.0 GB in detailed routing and ``make equiv-qnt`` 4 minutes 47
seconds at 7.7 GB. For opf the three steps took 31 seconds at 0.9 GB, 12
minutes 39 seconds at 2.8 GB and 3 minutes 7 seconds at 4.6 GB. Before these
changes qnt was laid out with 323,541 cells in a core of 73,850.8 um2 (443.9
and 1,410.7 ps of setup, 51.3 and 49.4 ps of hold at WC and BC), and with a
20 ps hold margin with 245,264 cells. Of the 407,712 cells of qnt now, 97,790
are hold buffers, and of the 216,043 of opf 54,983. In both units hold repair
after the clock tree stopped at its buffer limit, and the pass after global
routing closed hold. The acc and dma rows were laid out on RTL that has not
changed for those units since, with the current layout SDC on two threads (``make pnr-acc`` took about 20 minutes,
and ``make pnr-dma`` is described below). The cmd row comes from the final RTL with the
per-semaphore take selects, in its first run on two threads (``make pnr-cmd
NUM_CORES=2 PNR_RESYNTH=no`` took 8 minutes 14 seconds at a peak of 1.8 GB,
20,426 of its cells hold buffers). The vpu row comes from the final RTL and is
described below. The last two spm rows come from the RTL with the arbiter of
operand precedence, which has not changed since. dpe and pwr have not changed
since their runs.

====  ========================================  =======  ==========  =========  ===  ========  =======  ========  =========  ===========
Unit  Make target                               Cells    Core (um2)  Open nets  DRC  Setup WC  Hold WC  Setup BC  Hold BC    Equivalence
====  ========================================  =======  ==========  =========  ===  ========  =======  ========  =========  ===========
dma   ``make pnr-dma``                          --       85,093.5    --         --   --        --       --        --         not run
dma   ``make pnr-dma``                          240,337  95,774.2    0          0    468.3     83.9     1,272.1   47.1       proved   
qnt   ``make pnr-qnt``                          407,712  93,020.1    0          0    1,042.8   82.5     1,551.7   49.2       proved
pwr   ``make pnr-pwr``                          166      33.1        0          0    1,268.2   73.8     1,391.8   60.4       proved
pwr   ``make pnr-pwr HOLD_SLACK_MARGIN=20``     143      33.1        0          0    1,268.2   47.6     1,391.7   30.3       proved
cmd   ``make pnr-cmd``                          90,545   22,020.2    0          0    752.3     73.9     1,166.0   56.7       proved
dpe   ``make pnr-dpe``                          340,038  81,339.6    0          0    612.4     80.6     1,185.6   54.7       proved
opf   ``make pnr-opf``                          216,043  48,220.2    0          0    907.1     82.8     1,477.4   53.4       proved
acc   ``make pnr-acc``                          246,468  58,839.2    0          0    852.0     67.1     1,450.6   56.1       proved
vpu   ``make pnr-vpu``                          768,701  212,793.1   0          0    387.0     79.2     1,432.2   42.1       proved
spm   ``make pnr-spm``                          --       243,148.6   --         --   --        --       --        --         not run
spm   ``make pnr-spm``                          149,921  364,735.7   0          291  429.3     3.2      886.5     19.6       proved
spm   ``make pnr-spm``                          158,066  364,735.7   0          16   372.1     45.8     559.9     19.2       proved
spm   ``make pnr-spm``                          152,933  364,735.7   0          6    545.6     45.1     788.9     22.6       proved
spm   ``make pnr-spm``                          152,933  364,735.7   0          0    547.3     43.3     769.8     22.5       proved
spm   ``make pnr-spm``                          176,915  376,567.9   0          0    533.2     27.9     765.9     14.9       proved
cmd   ``make pnr-cmd``                          92,815   22,341.9    0          0    739.5     65.6     1,157.6   50.0       proved
dma   ``make pnr-dma``                          233,338  96,661.9    0          0    624.3     54.6     1,223.0   46.0       proved
opf   ``make pnr-opf``                          215,893  48,338.9    0          0    1,005.3   81.8     1,556.8   52.2       proved
acc   ``make pnr-acc``                          244,124  58,173.1    0          0    897.9     59.0     1,468.5   55.5       proved
qnt   ``make pnr-qnt``                          399,252  91,707.2    0          0    1,078.8   74.7     1,566.9   52.7       proved
vpu   ``make pnr-vpu``                          762,255  211,301.1   0          0    395.6     85.5     1,418.7   53.2       proved
acc   ``make pnr-acc``                          257,246  60,434.8    0          0    923.2     64.9     1,473.3   55.0       proved
qnt   ``make pnr-qnt``                          415,006  95,490.3    0          0    914.2     61.3     1,487.1   53.8       proved
opf   ``make pnr-opf``                          471,387  106,468.4   0          0    917.8     72.1     1,460.2   52.2       proved
dpe   ``make pnr-dpe``                          419,063  99,826.9    0          0    723.9     75.7     1,152.1   56.7       proved
cmd   ``make pnr-cmd``                          92,624   22,406.5    0          0    756.5     69.6     1,153.9   57.7       proved
dma   ``make pnr-dma``                          237,171  96,661.9    0          0    305.0     72.1     1,310.5   48.5       proved
opf   ``make pnr-opf``                          482,252  106,486.0   0          0    776.7     74.6     1,415.0   49.1       proved
vpu   ``make pnr-vpu``                          752,606  211,325.9   0          0    471.4     97.7     1,432.0   54.1       proved
====  ========================================  =======  ==========  =========  ===  ========  =======  ========  =========  ===========

The last seven rows are the layouts of the RTL with the scratchpad's request queues, before
2:4 sparsity: spm with its queues and eleventh port, cmd with the staged semaphore write, dma
with its store and load path changes, opf, acc, qnt and vpu with the request protocol. Each ran
on two threads with the committed config and SDC, in its first run (``make pnr-<unit>
NUM_CORES=2``), and each passes. The vpu equivalence check ran on its own after the layout
(``make equiv-vpu``) because it needs some 13.6 GB. The spm layout took about 5 minutes, cmd
4, acc 15, qnt 13, opf 5, dma 22 and vpu 31 with 10 more for its equivalence check, on a
machine shared with other jobs. The rows after them are the layouts of the RTL with 2:4
sparsity, on two threads in their first runs, with their equivalence proofs. The first dpe
run stopped in detailed routing when the disk ran full (the router could not write its
database), and it was run again.

The last four rows are the layouts of the current RTL, the units changed since 2:4 sparsity:
cmd with its head read flag, dma with its burst splitter's request slice and the muxes' error
hold, opf with its bias check and vpu with its reduction hold. Each passed in its first run
with the committed config and SDC, with its equivalence proof, on a machine shared with other
jobs. ``make pnr-cmd NUM_CORES=2`` took 7 minutes, ``make pnr-dma NUM_CORES=2`` 13, ``make
pnr-opf NUM_CORES=2`` 16 and ``make pnr-vpu NUM_CORES=3 EQUIV_BUDGET=4200`` 27, each with its
synthesis and equivalence check. These are the layouts of record for the four units, and
spm, acc, dpe, qnt and pwr stand on their rows above.

The spm rows are the first run, at 45% core utilization, the fourth run, with
its own floorplan and routes up to M9, and the fifth, which routes up to M8,
all three on the earlier RTL. The sixth run repeats the fifth on the RTL of
this landing, and the seventh adds a rule for M8 and is the config committed.
The first three runs failed global routing, the next three left minimum step
faults on M8, and the seventh passes, as described below.

An earlier run laid cmd out on the RTL with the command unit's clock
gates, with the 60 ps hold margin (``make pnr-cmd``), but with the earlier layout SDC, whose virtual
clock ``clk_io`` has a fixed 400 ps at both corners. Synthesis maps its 81 gates onto the ASAP7
integrated clock gate (``ICGx1_ASAP7_75t_R``), and 14,227 of its 16,287 flops
sit behind one. The clock tree is built through the gates. Each gate drives one
buffer, which feeds a subtree of its own, and after routing the tree reaches
every flop, gated or not, in 326 to 375 ps at WC and in 172 to 204 ps at BC.
The gates themselves are tapped 160 to 230 ps into the tree at WC, so their
enables are checked against that earlier edge. Every one of the 81 enables is
timed by a clock gating check, and the worst is met with 870.5 ps of setup at
WC and 163.6 ps of hold at BC.

After the clock tree 18,240 endpoints of cmd were inside the 60 ps hold margin.
The worst were outputs such as ``cmd_store_job[214]`` at -95.7 ps, because at
BC the tree is faster than the fixed 400 ps of ``clk_io``. Hold repair stopped
at its buffer limit after the tree and again after global routing, with the
worst end at 37.6 ps on the global route estimate, and the routed unit holds
24.7 ps at BC. 31,493 of its 100,637 cells are hold buffers, and the unit has
some 11,000 cells more than in its layout before the clock gates, which used a
20 ps margin. On 3 cores the layout took 4 minutes 48 seconds, and its
stages took these times:

=========================  ========  =================
Stage                      Time (s)  Peak memory (MiB)
=========================  ========  =================
Netlist read, floorplan    15.6      606
Placement                  80.0      744
Clock tree                 51.6      878
Global route               29.5      1,114
Detailed route             38.3      1,365
Fill, GDS and reports      30.5      963
Equivalence                52        1,982
=========================  ========  =================

The peak of the equivalence check was measured in a second run of
``make equiv-cmd`` on the same routed netlist, which also proved it equal.

Against the synthesis constraints (``PNR_SDC=syn/czn_npu.sdc``) cmd passes as
well, with almost the same cell count. There the worst hold end after the
clock tree was a register input at -239.5 ps (``u_perf.macs_q[14]``), and hold
repair again stopped at its buffer limit in both passes.

acc was laid out with the earlier layout SDC (``clk_io`` fixed at 400 ps),
like cmd and the first layouts of dpe and opf.

The first opf layout routed clean and met setup and hold at both corners, but
the equivalence check of that layout gave no answer within its budget of 1,800 s.
The checker reported that it had found no relation between the registers of
the RTL (40,647 bits) and those of the routed netlist (39,015), and a second
check, run by hand with the reset named (``rst_n`` low for two cycles), gave
none in 900 s either.

The routed netlist was not the cause. With the same job, the synthesized
netlist (``make equiv-synth-opf``) gave no answer within 1,200 s either, with
240,204 compare points undecided. When the check builds its reference from the
RTL, it lists two places where the RTL leaves a value unknown (x): the read of
the three-entry chunk FIFO in front of the issue stage
(``g_chunk_queue[2].u_chunk_fifo``) at a read pointer of 3, past its last
entry, and the default of case statements in the tile walker that no item
matches. Neither can be reached after reset, and synthesis fills both with
whatever value is cheapest. The job required the netlist to match every value
that such an x might take, while the check lets the registers power up in any
state, so it had to decide those unreachable states as well. With the x taken
as don't care and nothing else changed, the check proved the same synthesized
netlist equal in 3 minutes 41 seconds, at a peak of 4.6 GB on two threads. The
proof covers the 1,068 register bits that synthesis made constant (most of
them the A side's bias staging, which only the B side fills) and the six
registers that it merged, which the first check had pointed at.

The check now takes an x of the reference as don't care when, and only when,
the reference lists an x, an undriven net or a full or parallel case, and it
prints that list in its log (see ``tools/README.rst``). The references of dma,
acc, vpu and opf hold such an x, so their checks now make this weaker claim.
dma and acc had been proved with the stricter one before the change.
``make equiv-synth-opf`` passes with the new job in 2 minutes 16 seconds at
4.6 GB on two threads. These opf figures are for its RTL as it stood before
the operand fetch changes of this landing.

With the new job and the current layout SDC, ``make pnr-opf`` passes. The
layout routes clean with 214,354 cells, 55,310 of them hold buffers (32,785
inserted after the clock tree and 22,525 after global routing), and meets
setup and hold with 560.7 ps and 81.7 ps at WC and 1,304.3 ps and 50.9 ps at
BC. The tree reaches the registers in 377 to 381 ps at WC. The flow took 12
minutes on two threads, with a peak of 2.8 GB in detailed routing, and the
check proved the routed netlist equal to the RTL in 97 s at 4.6 GB.

In the first opf layout, with the earlier SDC, most of the cells were added
for hold. After the clock tree 40,451 ends
were under the 60 ps margin, more than the unit has registers, and hold repair
inserted 32,748 buffers before it stopped at the flow's buffer limit, with every
end at least 38.8 ps clear. After global routing the worst end was 31.9 ps
clear, and repair inserted 39,281 more buffers to reach the margin, so the
routed netlist has 230,892 cells against 142,316 from synthesis. The tightest
hold end after detailed routing is the output ``opf_dpe_b_bus[841]`` at 1.0 ps
at BC, behind four hold buffers. The tree reaches its register in 194 ps at BC,
and ``clk_io`` captures at 350 ps (400 ps less the 50 ps minimum output delay).
That end had been repaired to 60 ps on the global route estimate, and the
detailed routes took some 59 ps of it off again, as they did on the qnt
outputs. The worst setup end is the output ``opf_b_spm_req_word_en[2]`` with
528.6 ps at WC.

That flow took 620 s from floorplan to the final report, with a peak of
2.8 GB in detailed routing. Synthesis took about a minute and the
equivalence check 31 minutes at about 4.5 GB, so that ``make pnr-opf`` took 43
minutes in all.

acc routes clean, meets setup and hold at both corners, and its routed netlist
is proved equal to the RTL, so the unit passes. After the clock tree 25,226 ends
were under the 60 ps hold margin, the worst at -63.6 ps on the output
``acc_wr_spm_req_wmask[27]``, and hold repair inserted 33,756 buffers. It inserted only 274 more after global
routing, so the routed netlist has 245,532 cells against 200,116 from synthesis. The tightest hold end
after detailed routing is the output ``acc_opf_credit`` at 18.2 ps at BC,
behind seven hold buffers, and the tree reaches its register in 199 ps at BC.
The worst setup end is the normalizer register ``u_norm.magnitude_n1[83]`` of
one engine pipe, with 849.5 ps at WC from the input ``dpe_acc_result[2147]``.
The acc flow took 589 s from floorplan to the final report, with a peak of
3.1 GB in detailed routing. Synthesis took about a minute and the equivalence
check 3 minutes at 4.6 GB, so ``make pnr-acc`` took about 16 minutes in all.

The two dma rows are the first and second run on the RTL of this landing, in
which each engine has a double-buffered transposer with four
``fakeram7_64x256`` macros. Synthesis gives 180,003 cells, eight of them
macros. The first run used the shared settings, and ``syn/pnr/macros.tcl``
stacked the macros to the height of a 291 um core as it does for spm. That made
a column of five and one of three, back to back in the middle, so one store
buffer stood among the load's four, and the left column came within 20 um of
the bottom of the core. Global routing failed. The first routes overflowed by
373,929 tracks, and after the extra iterations 12,660 were still over. About
80% of the congestion in the router's last report lay within 30 um of the pin
edge of the left column's two lowest macros and in the gap below them. The
router reported that 6,203 nets had to cross the edge
of the area between the core's lower left corner and that macro, which had
room for 6,284 tracks.

The config now gives dma a block of its own. ``MACRO_COLUMN_LIMIT = 4`` makes
``macros.tcl`` put each engine's four macros in a column of their own (the
script reads it only where a unit sets it, so spm keeps its columns), and the
core utilization of 40% and placement density of 0.45 spread the cells. The
core is then 309 um square, the load's column faces the left channel and the
store's the right, both channels are 119.5 um wide, and each column leaves
about 54 um free above and below. The pin placer put the scratchpad write port
on the left edge and the read port on the right, and the AXI read and write
data on the bottom edge, each below its own engine's side. Global routing
converged after 14 extra iterations, from 364,997 tracks over in the first
routes to 12,555 gcell edges over the derated capacity of global routing, all
of them with tracks left. Detailed routing reached no violation in its eighth
iteration. The second run passes with the 60 ps hold margin, and its routed
netlist is proved equal to the RTL, with the x of its reference taken as
don't care and the eight macros compared at their pins.

Of the 240,337 routed cells, 36,905 are hold buffers (35,483 after the clock
tree and 1,422 after global routing). Hold repair after the clock tree started
from a worst end of -1.9 ps by its own estimate, on a data pin of a transposer
macro, so nearly all of these buffers pad paths that met, up to the margin. The worst setup path
is the load's source walk (``walk_q`` to ``addr_q``), as in synthesis, with
468.3 ps at WC, and the worst hold end is in the store's packer
(``u_pack.buffer_q`` to ``out_data``) with 47.1 ps at BC. The tree reaches the
registers in 323 to 408 ps at WC, with 84.5 ps of skew, and in 190 to 239 ps at
BC, the latest at both corners being a register of the load's corner turn. The ports count
from ``u_load.beat_count_q[0]``.

``make synth-dma`` took 1 minute 8 seconds at 1.2 GB on two threads, and then
``make pnr-dma NUM_CORES=2 PNR_RESYNTH=no`` took 29 minutes 42 seconds for the
second run, at a peak of 5.7 GB in one process (the equivalence check). The
first run took 29 minutes 33 seconds to its failure. The stages took these
times, in minutes and seconds of wall clock on two threads, with the peak
memory of each stage:

================================  ========================  =============
dma stage                         First run                 Second run
================================  ========================  =============
Floorplan, macros and power grid  1:32, 1.35 GB             1:20, 1.35 GB
Global placement                  6:47, 1.83 GB             4:41, 1.89 GB
Resizing and detailed placement   2:45, 1.34 GB             2:28, 1.36 GB
Clock tree and repair             5:11, 2.29 GB             3:58, 2.37 GB
Global routing                    failed at 12:30, 1.83 GB  4:13, 2.51 GB
Detailed routing                  --                        4:56, 4.06 GB
Fill, GDS and reports             --                        2:49, 2.55 GB
Checks                            --                        0:32
Equivalence                       --                        3:31, 5.7 GB
================================  ========================  =============

On the RTL before this landing, without the transposer macros, dma passed with
124,517 cells on a core of 31,601.5 um2, 68.4 ps of hold at WC and 55.7 ps at
BC, and 18,281 hold buffers. With the earlier SDC and a 20 ps margin dma had
116,366 cells and passed by 0.8 ps at BC. Its tree was then built out to 385
to 406 ps at WC, and after the tree 1,252 endpoints, nearly all outputs at BC,
missed hold by up to 81.6 ps, for which the router added 9,635 hold buffers.

pwr passes with 166 cells, 23 of them hold buffers, and ``make pnr-pwr``
took 73 seconds at a peak of 0.4 GB. Its earlier miss of -67.7 ps at BC on the
clock enable outputs (``pwr_dma_clock_enable``) had two causes. Under the old
SDC those outputs were captured at 400 ps less the 50 ps minimum delay, while
the tree reached the registers in 191 ps at BC, so each needed some 130 ps of
buffers. Hold repair then stopped at its limit of added buffers, which is 100
for a netlist this small, after 96 buffers with 36 ends still short. With the
port delays counted from the unit's own tree the outputs need no buffers, and
the 23 that remain sit in front of register data pins and on ``rst_n``.

qnt passes with the new SDC and the 60 ps hold margin. ``make pnr-qnt`` took
15 minutes for the layout and 2 for the equivalence check on three cores, at a
peak of 4.6 GB (global routing took 3.9 GB of it). The tree reaches the flops
in 318 to 367 ps at WC and 178 to 218 ps at BC, with 40 to 49 ps of skew, and
the ports count from ``col_ends_q[0]``. The cost is area. Of the 323,541
cells, 78,366 are hold buffers (50,445 after the clock tree and 27,921 after
global routing), and the chains end at register data pins, 45,765 of them in
the transpose buffer (``u_xpose``) and none at a port. Many paths between
registers take less than the 60 ps margin at BC, so nearly every one is
padded. Hold repair after the clock tree stopped at its limit of added buffers
with the worst end at 45.2 ps, still clear of zero.

With the margin at 20 ps (``make pnr-qnt HOLD_SLACK_MARGIN=20``) qnt passes as
well, with 89 hold buffers instead of 78,366, and its worst hold slack after
detailed routing is 27.0 ps at BC. The layout took 11 minutes at a peak of
3.5 GB. With the new SDC the outputs no longer need long hold chains, which is
where the earlier run lost hold in detailed routing, so the 60 ps margin now
costs area without a clear gain. pwr passes with 20 ps too, with no hold
buffer. The config keeps 60 ps because dma was measured with it and was not
laid out with 20 ps, on the earlier RTL or on this landing's.

The earlier qnt layout, with the old SDC and a 20 ps margin, routed clean and
was proved equal but missed hold at BC by 29.2 ps on the column write data
outputs (``qnt_col_wr_spm_req_wdata``). The tree reached those registers in
212 ps at BC, while ``clk_io`` captured at 400 ps less the 50 ps minimum delay,
and the detailed routes of the hold buffers on these outputs took some 50 ps
more off than the global route estimate. That is why the margin was raised to
60 ps. Against the synthesis constraints, an earlier qnt run was at -316 ps of
hold over 5,552 endpoints (mostly inputs) after the clock tree when it was
stopped, because the inputs were timed from the ideal clock edge while the
registers behind them sat about 400 ps down the tree.

dpe passes with the shared config, no setting of its own and the current
layout SDC. ``make pnr-dpe`` took 24 minutes on two threads: synthesis 2.5
minutes, the layout flow 17, the checks half a minute and the equivalence
check 4.3 minutes at 5.8 GB. Within the flow, global placement took 2.9
minutes, the clock tree step 3.1, global routing 2.1, detailed routing 2.7 and
the final reports with the GDS merge 2.4, and the flow peaked at 4.7 GB in
detailed routing. The tree reaches the registers in 383 to 394 ps at WC, with
11.6 ps of skew. After the clock tree 12,558 ends were short of the 60 ps hold
margin and repair added 14,718 buffers, then 62 more after global routing, so
the routed unit has 340,038 cells, 14,780 of them hold buffers. Its worst hold
slack is 54.7 ps at BC.

The first dpe layout, with the earlier SDC, took 32 minutes on three cores with
up to 7.1 GB in one process. Its routed netlist held some 61,000 cells more
than the synthesized one, and most of them were hold buffers. The tree reached
the flops in 350 to 387 ps at WC and in about 216 ps at BC, so the outputs were
padded for hold at BC against the fixed 400 ps of ``clk_io``. After the clock tree 14,616 ends were short of the 60 ps hold
margin (the worst at -58.4 ps on ``dpe_acc_result[2409]``), and repair added
25,131 buffers, then 588 more after global routing. The worst hold end at BC was
``dpe_acc_result[1524]`` with 5.3 ps, launched by
``g_row[2].g_col[0].u_engine.meta_s3[20]`` through one NOR gate and the output
buffer. The worst setup path at WC was the final add inside an engine
(``sum_s2`` to ``sum_s3``), with 629.2 ps.

vpu passes on its final RTL, with the fetch stage and the loop-end mark that
the review of the fetch stage added. Its first layout, on the RTL before the
mark, passed as well, and most figures below are from that run, with the
final run's figures in the table and the last paragraph of this part.
Synthesis gave 601,506 cells and 99,700 registers then, and gives 600,338 and
99,704 on the final RTL (``make synth-vpu``, as in
the synthesis table), and the one macro is the program memory, a
``fakeram7_256x256`` in ``u_issue.u_fetch``. The register file and every other
store of the unit are flops. The config gives vpu a block of its own, set
before this run: a core of 40% and a placement density of 0.45, as for dma.
With one macro no column limit is needed, and ``macros.tcl`` puts it alone in
the middle of the core, with its 523 signal pins on its left edge.
The shared settings (45% and 0.60) were not tried on vpu, so we do not know
whether the unit needs its block.

The core is 461 um square (212,818 um2), with channels of 214.1 um on either
side of the macro. Global routing converged after six extra iterations, from
24,867 tracks over in the first routes to 65 on edges that are over the
derated capacity but still have tracks left. Its final report has 29.3% of
the tracks in use and the tightest gcell at 103% of what detailed routing can
fill. Detailed routing went from 56,521 violations after its first iteration
to none after its sixth. A last pass found one M2 spacing fault and cleared
it, and the report of the final rule check is empty.

No end failed hold after the clock tree, where the worst was 11.1 ps clear,
but 72,502 ends lay inside the 60 ps margin. Hold repair inserted 98,104
buffers to reach it, 8.6% more cell area. After global routing the worst end
was 21.1 ps clear, and repair added 2,184 more, so 100,288 of the 768,492 routed cells are hold buffers and every
one of them pads a path that met. The worst setup path is the one of
synthesis, in the lower BF16 half of a lane's multiply-add (``u_low.s3_subtract``
to ``u_low.s4_sum[38]`` in lane 31), with 386.7 ps at WC. The worst hold end is
in the multiply-add of lane 4 (``u_fma.s6_magnitude[73]`` to
``s7_magnitude[73]``), with 50.5 ps at BC. The tree has 5,203 buffers in up
to ten levels. It reaches the latest register at 519.6 ps at WC and 305.6 ps
at BC, but the program memory's clock pin at 174.8 ps and 105.7 ps, so the
paths into the macro are timed against an edge up to 345 ps earlier than the
latest register. They meet all the same, with at least the 386.7 ps of
the worst path. The ports count from ``body_q[0]``.

The equivalence check proves the routed netlist equal to the RTL, with the x
of its reference taken as don't care and the macro compared at its pins.

``make layout-vpu PNR_RESYNTH=no NUM_CORES=3`` took 39 minutes 46 seconds on
three threads, at a peak of 8.7 GB in detailed routing. ``EQUIV_THREADS=3 make
equiv-vpu EQUIV_BUDGET=4200`` then took 16 minutes 29 seconds, at a peak of
13.5 GB in one process. We raised
the budget from the default of 1,800 s before the run, because a check that
runs out of it gives no answer, but the check answered within the default.
``make synth-vpu`` took 5 minutes 41 seconds at 3.8 GB on two threads, so
``make pnr-vpu`` takes about an hour in all.

On the final RTL ``make synth-vpu`` took 7 minutes 11 seconds at 3.7 GB on two
threads, ``make layout-vpu NUM_CORES=3 PNR_RESYNTH=no`` 36 minutes 9 seconds at
8.8 GB in detailed routing, and ``EQUIV_THREADS=3 make equiv-vpu`` with the
default budget 9 minutes 58 seconds at 13.6 GB, and it proved the routed
netlist equal with the x of its reference taken as don't care. Global routing
ended 6 tracks over on 6 gcell edges, and detailed routing went from 58,867
violations after its first pass to none. 99,856 of the 768,701 cells are hold
buffers. The worst setup path is again the lower half of a lane's
multiply-add (lane 20, 387.0 ps at WC), and the worst hold end is at BC in the
function unit (``u_func.g_lane[6].u_lane.shift_q9[56]`` to ``result_q10``,
42.1 ps). The tree reaches the latest register at 557.5 ps at WC and 334.2 ps
at BC, and the program memory's clock pin at 231.4 ps and 149.9 ps. The stages
of the first run took these times, in minutes and seconds of wall clock, with
the peak memory of each, and those of the final run were within a few minutes
of them (clock tree 6:50, detailed routing 4:07 at 8.8 GB):

================================  =============
vpu stage                         First run
================================  =============
Netlist read, floorplan, macros   2:04, 3.68 GB
Global placement                  5:35, 4.97 GB
Resizing and detailed placement   3:50, 3.62 GB
Clock tree and repair             11:02, 6.36 GB
Global routing                    4:21, 6.76 GB
Detailed routing                  4:26, 8.73 GB
Fill, GDS and reports             5:10, 6.50 GB
Checks                            1:25, 3.48 GB
Equivalence                       16:29, 13.5 GB
================================  =============

The 36 spm macros (32 ``fakeram7_256x256`` for the element banks, 4
``fakeram7_64x256`` for the scale banks) are placed by ``syn/pnr/macros.tcl``
rather than by the automatic macro placer, which had taken 19 minutes on them.
The script stacks the macros in columns, tallest first and banks in name order,
and sets the columns in back-to-back pairs, the left one as is and the right
one mirrored. Every fakeram pin sits on the macro's left edge, so each pin then
faces a channel of cells rather than another macro. Each macro goes on the
2.16 um grid that the 270 nm rows share with the 48 nm M4 tracks of its pins.
A pin access run on the floorplan found an access point on every one of the
18,820 macro pins. Placing the macros takes about 6 seconds.

The first run of ``make pnr-spm`` used the 45% core utilization of every other
unit. Its core was 493 um wide, with 7 macro columns and channels of 49.7 um,
and it stopped in global routing. The first routes overflowed by 2,294,237
tracks, and after 8 of the 30 extra iterations 874,005 were still over. The
last five iterations took off 0.6 to 2.4% each, so we stopped the run there.
The cause is the crossbar. Every element bank takes data from all five write
ports (2,816 data and mask bits in all) and returns data to all five read ports
(3,840 bits), so these buses run along every channel and across every column,
and over a macro only M5 to M7 are free, with M6 the only horizontal layer. A
separate global route of the same placement without the clock tree put 36% of
the die over capacity, with 263,565 tracks over 115% and 77,163 gcell edges
short of tracks, up to 273% next to the pin edge of the fourth column.

The config therefore gives spm a core utilization of 30% (an spm block in
``syn/pnr/config.mk``). The core is then 604 um wide (364,673 um2), the macros
stand in 6 columns and the channels are 98.1 um wide. A global route of the
placement alone left 52,964 tracks over 115% on 285 short gcell edges, but the
second run of ``make pnr-spm``, with the clock tree and 25,751 hold buffers,
still failed global routing. After all 30 extra iterations 179,414 tracks were
over, and M6 held 132,561 of the 186,694 tracks of congestion in the final
report. The tightest areas lie over the macro columns, where M6 is the only
horizontal layer, so wider channels alone will not route spm. The next step
would be more room over the macros (a taller core with fewer columns to cross,
or M8 and M9 with their wire RC in the layout), or a bank order that keeps each
port's words within fewer columns.

The third run of ``make pnr-spm`` took the first two of these. The spm block
of the config now sets a core twice as tall as it is wide
(``CORE_ASPECT_RATIO = 2``, still at 30%), signal routes up to M9, and a hold
margin of 20 ps. The core is then 427 um wide and 854 um tall, and the macros
stand in four columns of up to nine, two back-to-back pairs with channels of
95.4 um. The power grid uses M1, M2, M5 and M6 only, so M8 and M9 are free for
signals, and M8 is a second horizontal layer over the macros. The platform
gives no wire RC for them, which the estimates before extraction would take as
free, so ``syn/pnr/layer_rc.tcl`` adds it: the resistance from the platform's
extraction rules and M7's capacitance. The routed timing uses the extracted
values either way. With the 20 ps margin, hold repair after the clock tree
inserted 203 buffers where the 30% run had inserted 25,751.

Global routing still did not converge. The first routes overflowed by
1,950,150 tracks, the 30 extra iterations brought that down to 30,425, and
seven more left 28,569 tracks over, falling by about 450 an iteration, so we
stopped the run. Of the overflow in the last congestion report, 23,249 tracks
lay on horizontal gcell edges and 2,515 on vertical ones. Nearly all of the
horizontal overflow sat within 12 um of the pin edges of three macro columns,
the two that face the middle channel and the one that faces the right edge,
between 250 and 550 um up the core. That band is where global placement had
packed the cells. Standard cells fill only 7% of the room that the macros
leave (17,878 um2 of 267,830 um2), and at the placement density of 0.6 used by
every unit they crowded the middle of the middle channel, while the top and
bottom of every channel stayed almost empty. After the clock tree the worst
setup end was again a ready output (``spm_vpu_wr_req_ready``, -122.7 ps at
WC), which repair took to +208.9 ps. The tree reaches the registers in 492 to
514 ps with 21.5 ps of skew.

The fourth run kept these settings and spread the cells of spm at a placement
density of 0.2. Global placement then filled the outer channels too and most
of the height of the middle one, with at most 344 cells in a 12 um square where
the third run had 704. Global routing converged in 80 s. The first routes
overflowed by 1,265,183 tracks, and 11 extra iterations left 830 on edges that
are over the derated capacity of global routing but still have tracks left.
Detailed routing took 5 minutes 48 seconds and ended with 291 violations, all of them minimum
step faults on M8, so the unit still fails. Every one lies at a short
wrong-way jog on M8, 238 of them next to a via up to M9. There the router has
landed the M9 via one M8 track away from the M7 via below and padded the short
piece of M8 to its minimum area, and the pad steps 7 to 35 nm past the jog.
The optimization passes of detailed routing counted no violation, and only
its final rule check found these. Everything else passed. No net is open,
setup and hold slack are 429.3 ps and 3.2 ps at WC and 886.5 ps and 19.6 ps at
BC, and the routed netlist of 149,921 cells was proved equal to the RTL in
98 s at 1.9 GB. The tree reaches the registers in 561 to 625 ps at WC, with
63.9 ps of skew. Hold repair inserted 50 buffers after the clock tree and
1,436 after global routing.

The fifth run keeps the fourth run's settings but routes signals up to M8
only, so no M7 to M9 transition needs a short piece of M8. Global routing
converged as before (1,323,265 tracks over in the first routes, 1,187 after 11
extra iterations, all on edges with free tracks), and detailed routing ended
with 16 minimum step faults on M8, two on each of 8 nets. Each pair sits on the
two sides of a wrong-way M8 jog of one track, which the router draws 54 nm
wide, so that it steps 7 nm past the 40 nm wires on either side. Every other
check passed. No net is open, setup and hold slack are 372.1 ps and 45.8 ps at
WC and 559.9 ps and 19.2 ps at BC, and the routed netlist of 158,066 cells
(1,841 of them hold buffers) was proved equal to the RTL in 51 s at 1.9 GB.
The tree reaches the registers in 608 to 634 ps at WC with 25.5 ps of skew.

The sixth run has the fifth run's config and the RTL of this landing, whose
arbiter gives the operand fetch precedence. Synthesis gives 95,034 cells and
19,275 registers with +496.2 ps of setup slack. Global routing converged
(1,490,396 tracks over in the first routes, 4,073 after 14 extra iterations,
all on edges with free tracks), and detailed routing left 6 minimum step
faults on M8, two on each of three nets. Two of the three places lie some
3 um outside the pin edge of a mirrored macro column (at x = 170.9 um and
336.6 um), and one in the right channel. All three have the same shape. An M7
wire ends one M8 track away from the M8 wire that it joins, and the router
closes the gap with a wrong-way piece of M8, 120 nm long and 40 nm wide, with
the via from M7 on its far end. The via's M8 enclosure is 54 nm wide, so it
steps 7 nm past the piece on each side, and the minimum step of M8 is 40 nm.
The router's passes saw these pieces as too short, mended them and drew them
again at each new start, and only its last check reported them as steps. Every
other check passed (545.6 ps and 45.1 ps of setup and hold at WC, 788.9 ps and
22.6 ps at BC, proved equal).

The kit's LEF marks M2 to M7 as layers of right-way wires on their tracks and
of plain rectangles, but not M8 and M9, so M8 was the only layer of spm on
which the router could draw a wrong-way piece. The spm block of the config
therefore sets the same two rules on M8 before detailed routing
(``PRE_DETAIL_ROUTE_TCL``, ``syn/pnr/route_rules.tcl``). The rules only take
a freedom away from the router, and no other unit is affected, because only
spm routes above M7. A detailed route alone, run by hand on the sixth run's
global route with this rule, left no violation. The fourth run's faults, at short M8 pieces under
M9 vias, may have the same cause, but routes up to M9 were not tried with the
rule.

The seventh run, with the rule, passes. It has the same placement, tree and
cells as the sixth (152,933, of which 1,215 are hold buffers, 161 inserted
after the clock tree and 1,054 after global routing), every net is routed and
the router's DRC report is empty. Setup and hold slack are 547.3 ps and
43.3 ps at WC and 769.8 ps and 22.5 ps at BC, and the routed netlist is proved
equal to the RTL. The worst setup path runs from the input
``dma_wr_spm_req_wmask[27]`` through the arbiter to the output
``spm_dma_wr_req_ready``, and the worst hold end is a data pin of a scale bank
macro at BC. The tree reaches the macros' clock pins from 506.7 ps and the
registers by 616.4 ps at WC (109.7 ps of skew across both). We also checked
the final layout, with its fill, by hand against the kit's own rules, with
the M8 rules taken off again. The router's rule check found no violation
there, while the same check found the 6 faults in the sixth run's route.

In the first run the worst setup path after the clock tree ran from a port
through the bank arbiter to ``spm_opf_b_req_ready``, at -130.7 ps at WC, and
repair took it to +226.1 ps on the placement estimate. Each ready output is a
grant that the arbiter works out in the same cycle from the requests of all ten
ports, so this path carries both port budgets (1,000 ps of the 2,500 ps
period). It did not keep spm from meeting setup before routing, but it has not
been timed on routed wires. At 30% the same kind of path, to
``spm_acc_wr_req_ready``, stood at -90.4 ps after the clock tree, and repair
took it to +225.5 ps.

Hold repair after the clock tree took 19,791 ends to the 60 ps margin with
23,740 buffers, but only 151 of those ends failed hold before repair. The tree
reaches the registers in 540 to 555 ps at WC (skew 15 ps) and in about 340 ps
at BC, against the fixed 400 ps of ``clk_io``. At WC the inputs therefore reach
the capture registers (``wdata_s1``, ``scale_wdata_s1``, ``wmask_s1``) up to
45.7 ps too early. At BC no end failed, but 19,013 lay inside the margin: the
bank's data and mask registers (``wdata_s2`` to ``wdata_s3`` have no logic
between them), the macro data pins and the 2,132 read data outputs. Most hold
buffers therefore pad register-to-register paths that met, which is the price
of the 60 ps margin rather than of the port budgets. At 30% the tree reaches
the registers in 580 to 603 ps at WC (skew 22.7 ps), the inputs failed by up to
75.8 ps before repair, and 17,663 ends took 25,751 hold buffers.

Earlier spm and qnt runs against the synthesis constraints failed hold after
the clock tree at thousands of endpoints, mostly inputs (spm -394 ps over
3,399 endpoints). There the inputs are timed from the ideal clock edge with a
50 ps minimum delay, while the registers that take them are some 400 ps down
the unit's own tree. The layout SDC now counts the ports from that tree. Both
spm runs used the earlier model, a virtual clock ``clk_io`` with a fixed
400 ps, and with it the worst spm hold end before repair was the -45.7 ps above.

================================  ========================  ========================  ========================  =============  =============  =============  =============
spm stage                         45%                       30%                       Third run                 Fourth run     Fifth run      Sixth run      Seventh run
================================  ========================  ========================  ========================  =============  =============  =============  =============
Synthesis (``make synth-spm``)    0:34, 0.62 GB             same netlist              same netlist              same netlist   same netlist   1:20, 0.55 GB  same netlist
Floorplan, macros and power grid  0:41, 0.73 GB             0:18, 0.73 GB             0:33, 0.77 GB             0:32, 0.77 GB  0:25, 0.77 GB  0:31, 0.75 GB  0:32, 0.76 GB
Global placement                  9:17, 1.66 GB             4:46, 1.75 GB             7:21, 1.90 GB             4:40, 1.83 GB  4:12, 1.82 GB  5:01, 1.80 GB  5:25, 1.77 GB
Resizing and detailed placement   0:55, 0.99 GB             1:03, 1.04 GB             2:24, 1.05 GB             1:28, 1.11 GB  1:47, 1.09 GB  1:54, 1.09 GB  1:44, 1.13 GB
Clock tree and repair             1:43, 1.93 GB             1:56, 2.42 GB             4:25, 2.46 GB             3:19, 2.52 GB  3:12, 2.40 GB  4:07, 2.20 GB  2:37, 2.21 GB
Global routing                    stopped at 5:19, 1.29 GB  failed at 12:23, 2.22 GB  stopped at 13:30, 1.4 GB  3:04, 3.02 GB  4:50, 3.07 GB  5:38, 2.95 GB  3:56, 2.96 GB
Detailed routing                  --                        --                        --                        5:48, 4.98 GB  5:20, 5.02 GB  9:09, 4.92 GB  5:02, 4.90 GB
Fill, GDS and reports             --                        --                        --                        3:44, 2.82 GB  3:06, 2.97 GB  5:31, 2.86 GB  3:45, 2.85 GB
Equivalence                       --                        --                        --                        1:38, 1.88 GB  0:51, 1.86 GB  1:32           1:03, 2.14 GB
================================  ========================  ========================  ========================  =============  =============  =============  =============

Times are minutes and seconds of wall clock, on three threads for the first
two runs and on two for the others, and memory is the peak of each stage.
Synthesis gives 94,692 cells, 19,258 registers and +82.4 ps of setup slack at
the slow corner for the RTL of the first five runs. The last two runs were
``make synth-spm`` followed by ``make pnr-spm NUM_CORES=2 PNR_RESYNTH=no``,
on a machine shared with other jobs. ``make pnr-spm`` took 35:23 and 26:06 in
all (layout, checks and equivalence), with a peak of 5.0 GB in detailed
routing, and the layout checks took about a minute of that. The sixth run's detailed routing took
longer because it started over several times on the M8 faults. The memory of
its equivalence check was not measured, and that of the seventh was sampled
every two seconds. A second ``make pnr-spm NUM_CORES=2 PNR_RESYNTH=no`` on the
committed config gave the seventh run's figures to the last digit, in 26:33 at
the same peak.

Timing cases
------------

A failing path is reported to the unit's designer with its ends and slack, and
is mended in the RTL. The clock is not relaxed for it, and no timing exception
is used. The slack column gives the figure of the run that first reported the
path, and the state column its figure in the whole run above, made on the RTL
of this landing.

====  ============================  ============================================  ====================================  ==========  ===================================================================================
Unit  Make target                   Start point                                   End point                             Slack (ps)  State
====  ============================  ============================================  ====================================  ==========  ===================================================================================
qnt   ``make synth-czn_npu_small``  ``u_unpack.biased_q``                         ``u_rows.r1_max_q``                   -230.7      fixed in the second attempt
qnt   ``make synth-czn_npu_small``  ``u_reader.u_tags.read_ptr_q``                ``u_unpack.elem_q``                   -47.8       fixed, the head tag comes from a register
cmd   ``make synth-czn_npu_small``  ``u_regs.aw_addr_q``                          ``u_fetch.request_q``                 -166.2      fixed
cmd   ``make synth-czn_npu_small``  ``u_regs.aw_addr_q``                          ``u_sem.count_q``                     -237.1      fixed in the second attempt, +23.3
cmd   ``make synth-czn_npu_small``  ``u_fetch.head_wait1_q``                      ``u_cpl.g_entry[61].entry_q``         -153.2      fixed
cmd   ``make synth-czn_npu_small``  ``u_cpl.issue_q``                             ``u_sem.count_q``                     -78.5       fixed
cmd   ``make synth-czn_npu_small``  ``u_fetch.head_wait1_q``                      ``u_dispatch.seq_q``                  -150.3      fixed, head staged
acc   ``make synth-czn_npu_small``  ``u_loop.sum_l2``                             ``u_loop.rounding_l3``                -123.3      fixed in the second attempt
opf   ``make synth-czn_npu_small``  ``g_chunk_queue[1].u_chunk_fifo.read_ptr_q``  clients of the scratchpad ready       -417.1      fixed
vpu   ``make synth-czn_npu_small``  ``u_lsu.u_load_queue.read_ptr_q``             opf and dma store, through the ready  -265.3      fixed, requests from register slices
vpu   ``make synth-vpu``            ``u_func.g_lane[1].u_lane.reduce_q2``         ``u_func.g_lane[1].u_lane.index_q3``  -47.5       fixed in the sixth attempt, +38.2 in the unit run
vpu   ``make synth-czn_npu_small``  ``u_exec.pipe_a_q``                           ``u_fma.s1_special_value``            -151.3      fixed, picked in stage 2
vpu   ``make synth-czn_npu_small``  ``u_issue.instr_q``                           program memory macro ``addr_in``      -44.0       fixed, address from a register, +1,677.0
vpu   ``make synth-vpu``            ``u_issue.u_fetch.instr_q``                   ``u_issue.u_fetch.loop_q``            -35.7       first attempt at the above, fixed in the second, +412.8
qnt   ``make synth-czn_npu_small``  ``u_reader.next_pair_q``                      ``u_col_queue.u_request.out_data_q``      -114.4  fixed, the row queue picks a cycle ahead
qnt   ``make synth-czn_npu_small``  ``u_rows.r1_fmt_q``                           ``u_rows.u_block.a_elem_q``               -206.0  fixed, scale stage a cycle ahead
cmd   ``make synth-czn_npu_small``  ``u_sem.count_q``                             ``u_sem.count_q``                         -105.3  -50.0 after the second attempt, listed (see below)
cmd   ``make synth-czn_npu_small``  ``cmd_live_q``                                ``u_fetch.request_q``                      -72.2  one attempt, not taken (see below)
cmd   ``make synth-czn_npu_small``  ``u_sem.count_q``                             ``u_cpl.u_imm.storage_q``                  -45.1  one attempt, not taken (see below)
opf   ``make synth-czn_npu_small``  ``g_chunk_queue[0].u_chunk_fifo.read_ptr_q``  ``u_fetch_b.stream_row_q``                 -33.8  fixed, choice from registers
spm   ``make synth-spm``            ``qnt_row_wr_spm_req_wmask[11]``              ``spm_dma_wr_req_ready``              -117.3      fixed, next holder's banks off the ready (large build's parameters)
dma   large linked build            vector unit write slice valid                 dma load request slice                -731.6      listed after two attempts at the same-cycle ready (known issues)
====  ============================  ============================================  ====================================  ==========  ===================================================================================

The quantizer found the largest exponent of a row with a running maximum, one
compare and select per lane, so 32 of them stood in series between
``biased_q`` and ``r1_max_q``. ``czn_qnt_rows`` now takes each half of the row
through a tree of pairs and compares the two halves at the end, five levels in
all. The unit bench, ``gemm_edges_quant``, ``quant_source_align`` and
``mlp_step`` pass on it. The whole build still missed by 153.5 ps on that
change, so in a second attempt the unpacker registers the largest exponent of
each group of four lanes beside ``biased_q``, and the row stage needs only
three compare levels from those registers. On that change alone ``make
synth-qnt`` met by 451.4 ps, with the worst path in the unpacker's
normalization and no row maximum endpoint among the five worst. The whole
build has not been synthesized on it.

The semaphore paths of the command unit that the first whole run of this
landing reported had one attempt. Each ring's wait check was made a cycle ahead into a register,
dropped when a take, a flush or a host write touched the semaphores the head
waits on, and the fetch pick got a live flag of its own. It passed the cmd
bench, the cmd proofs and every top-level case, but ``make synth-cmd`` then met
by 99.0 ps (190.5 ps before), with the worst path moved to the overflow check of
a host write into the counts, and the take still drove the update of all 16
counts on the large build (+77.4 ps). It also delayed the dispatch of every head
with a wait by a cycle. The change was therefore not taken, and the next
attempt must cut the take's fan-out into the counts, for example with
registered ready terms per ring.

In the second whole run the same group of 128 count endpoints failed by
142.2 ps, with the four take nets at 127, 108, 113 and 153 loads. The second
attempt leaves the dispatch decision where it was and cuts what the take
drives. Each count used to pick its next value among the four rings' results
by the one-hot take itself, so every take bit reached all 128 count bits, and
synthesis merged it with the overflow decision into nets of 43 to 78 loads
that feed only the counts. ``czn_cmd_sem`` now ANDs the take with the rings
whose registered head selects wait on each semaphore, and each count picks by
its own four-bit take select. A ring that does not wait on a semaphore leaves
it unchanged, so the result is the same. The host's sum, which covers one
semaphore, still picks by the take. The same cut was then made for the
overflow decision, the other late signal in front of every count. A count
whose staged increment is zero ends the same with or without the signal, so
each count takes the decision ANDed with its own nonzero increment. Nothing
changes at the ports or in the cycle timing, and no state was added.

The checker assertion ``hardware_update`` recomputes every count's hardware
update from the old value, the applied increments and the waits of the taken
ring, named by index rather than by the selects, and ``make formal-cmd_order``
proves it in the ``sem`` task. A copy of the semaphore unit whose take selects
leave out the second wait fails it in cmd seed 1. The cmd bench (8 seeds),
``make formal-cmd_order``, ``formal-cmd_tags``, ``formal-cmd_fetch``,
``formal-cmd_regs`` and ``formal-cmd_cpl_response``, and the top-level cases
``graph_random_1`` to ``graph_random_3``, ``faults_1`` to ``faults_6``,
``ring_sync_fence``, ``ring_tail_back``, ``qch_doorbell_race`` and
``mlp_step`` pass on it. In ``make synth-czn_npu_small`` the group now fails
by -50.0 ps over 16 endpoints (-142.2 ps over 128 before), on the host write's
path, which still picks by the take, and it is listed as a miss after these two
attempts.

The figures below come from ``make synth-cmd SYNTH_REPORT_TO='*u_sem.count_q*/D'``
and the same with ``SYNTH_BUILD=large``, before the change, with the take
selects alone, and with both cuts. The loads were counted in the unit's
netlist with a short script that is not kept in the repository, which finds
each take net as the input that the gates joining a ring's two wait selects
for a semaphore share.

============================================================  ==========  ===========  ==========
Figure                                                        Before      Take only    Both cuts
============================================================  ==========  ===========  ==========
Unit worst slack (ps)                                         190.5       202.5        195.9
Worst path into ``u_sem.count_q`` (ps)                        190.5       224.1        195.9
Large build, unit worst slack (ps)                            130.2       214.4        263.3
Large build, worst path into ``u_sem.count_q`` (ps)           130.2       317.6        276.0
Loads of each take net                                        (merged)    16 to 17     17 to 19
Largest gate output that feeds only the counts (loads)        78          89           20
============================================================  ==========  ===========  ==========

Before the change the worst path into the counts ran from a count through the
wait check and the take, with two of the merged nets at 51 and 69 loads on it. With
the take selects alone it ran through the overflow decision, whose net and its
inverse had 89 and 87 loads. With both cuts it is the host's path from the
written semaphore's select (26 loads) through the host's sum and range check,
and each per-semaphore take select drives 2 to 5 gates. A version that also gave the
host's pick a take select of its own failed ``make synth-cmd`` by 54.5 ps on a
path that none of these versions touch, from an engine's done input through
the completion grant into ``u_cpl.granted_q``, which the others meet by at
least 190 ps, so that input path moves by some 250 ps between equivalent RTL.
The dispatch's own winner select, which drives the descriptor mux of the
engine queues, still lies on the path into the counts with 70 loads.

The command unit held the descriptor fetch of a ring while a tail write to it
was pending, and decoded that from the registered write address in the same
cycle, so the address compare stood in front of the fetch arbitration.
``czn_cmd_regs`` now decodes the tail write when it takes the address and
keeps the result in a register beside it.

The semaphore update had the same kind of path. The index was decoded from the
registered write address, and the decode then chose the count, the signal and
the waits in front of the host's sum, its range check and the pick by the
dispatch winner, with the decoded bits fanning out to every count. An earlier
attempt worked out the host's result for all sixteen semaphores at once and
missed the unit run by 113.0 ps, because every count then drove sixteen times
the adders. In the second attempt ``czn_cmd_regs`` decodes the semaphore, its
page and the ring when it takes the write address, and keeps one-hot selects
beside it. The semaphore unit picks the count, the signal and the waits with
AND-OR, and the range check decides only between the host's result and the
hardware result of the written semaphore, so the late accept drives eight bits
and the early select fans out to the sixteen counts. With the one-hot select
alone the unit run missed by 51.3 ps from count to count, because the accept
still fanned out to all 128 count bits. The ring registers' checks (tail,
completion queue head, resume) are worked out for every ring and picked by the
ring select. Each ring's head waits carry a one-hot semaphore select that fetch
decodes when it loads the head, for the dispatch check and the semaphore
update. Two adds behind a ring pick, the descriptor fetch address and the
completion record address, are split at the slot offset. The carry out of the
offset picks the upper base bits or their increment, which is formed per ring
from the registers. Synthesis had moved the whole 40-bit add behind the pick to
share it, and built it as a ripple chain. With all of these, ``make synth-cmd``
met by 139.0 ps (it met by 28.4 ps before), and the whole-build run above was
made on that RTL. The cmd bench, the cmd proofs and the top-level cases pass. An equivalence check with Yosys of the old and new
``czn_cmd_fetch`` and ``czn_cmd_cpl``, register by register, passed; it is not
kept in the repository.

In the whole build above, no fetch request, completion queue head or
completion record endpoint fails any more. The semaphore update, now from the
written semaphore's select, misses by 67.6 ps (25 endpoints, against 237.1 ps
before), and from a ring's head wait by 36.9 ps, so it stays listed as a miss
after two attempts. A path that was not among the failures of the earlier run
fails by 153.2 ps: a
ring's head wait through the dispatch check and the take into the completion
table entry that the dispatch allocates, whose write enable reaches every bit
of the 64 entries. It met in the unit run. After the whole-build run,
``czn_cmd_cpl`` registers the allocation and writes the entry one cycle later,
and a completion of the same tag in that cycle reads the register instead of
the table. No engine of the design can complete a job in the cycle after its
dispatch, because the job reaches the engine through its queue, so only the
cmd bench takes that bypass, with engine models that answer a job in the cycle
it is offered (``test_alloc_bypass``). With it ``make synth-cmd`` meets by
92.1 ps, now from a ring's head wait to a semaphore count, and the cmd bench,
the cmd proofs, the cmd mutants and the top-level cases of both builds pass. It
has not been through a whole-build run.

In a later whole-build run the completion's signals failed by 78.5 ps, from
the completion issue register to a semaphore count, on a path that met by
193.7 ps in the unit run. The semaphore unit decoded the issued completion's
two signals for each of the sixteen semaphores, added each to its count,
tested the carry, and picked every count's signalled or plain result by the
OR of the sixteen tests. The issue register thus drove sixteen decoders at the
head of the path and the overflow decision drove 86 sinks at its end.
``czn_cmd_cpl`` now registers a granted completion once more ahead of its
issue stage (``granted_q``). From that register the semaphore unit decodes the
signals into one increment per semaphore (``increment_q``), which loads
together with the issue register and holds while it holds. Each increment bit
drives only its own semaphore's sums and the AND-OR pick of the host's sum. The
overflow decision still drives every count.
The overflow rule, the record's status and the addition of the signals in the
cycle the record is issued are unchanged, so the change seen at the ports is
one more cycle before every record write, those of SYNC and FENCE, head
failures and aborts included. The
checker assertion ``staged_increments`` holds the increments equal to the
decode of the issue register's signals. A copy of the completion unit that
loads them at the grant instead fails it in cmd seed 1.

``make synth-cmd`` meets by 206.6 ps, its worst path now from a ring's head
wait to a count (92.1 ps before). The per-path figures below come from timing
the netlists of ``make synth-cmd`` before and after the change once more, with
the same libraries and constraints, between the named registers. That step is
not part of the make targets. It reproduces the run's own figure for the head
wait path in both netlists.

=================================================  ==============  =============
Path                                               Before (ps)     After (ps)
=================================================  ==============  =============
``u_cpl.issue_q`` to ``u_sem.count_q``             193.7           986.2
``u_sem.increment_q`` to ``u_sem.count_q``         (none)          542.7
``u_cpl.issue_q`` to any endpoint                  193.7           435.6
engine done valid to ``issue_q`` or ``granted_q``  196.9           170.0
=================================================  ==============  =============

The last row starts at an input port, and the run's own report, which lists
nothing below 206.6 ps, does not show it. Input paths are thus timed
differently in that report and in the later reading, and the grant path lost
27 ps in the later one. The cmd bench (8 seeds), ``make formal-cmd_order``,
``formal-cmd_regs``, ``formal-cmd_tags``, ``formal-cmd_fetch`` and
``formal-cmd_cpl_response``, and the top-level cases ``ring_sync_fence``,
``graph_random_1``, ``graph_random_1_reset``, ``faults_6`` and
``qch_doorbell_race`` pass on the change. The whole build has not been run on
it.

In the whole build above, the dispatch path failed by 150.3 ps over 38
endpoints, from a ring's head wait (``u_fetch.head_wait1_q``) through the wait
check and the ring pick into the ring's sequence count (``u_dispatch.seq_q``),
where the unit run met by 679.7 ps. Two things made the difference. Synthesis
had folded the take into the carry of the count's increment and built it as a
ripple chain, so some 1,260 ps of the path came after the decision. And each
bit of a head's wait count fed sixteen comparators, one per semaphore, which
cost some 500 ps of wire at the start. The dispatch unit now keeps each ring's
head and the head after it in two registers (``head_q`` and ``head_next_q``).
A take copies the second into the first and loads the second with the head plus
two, which is formed from flops, so only a select follows the decision. The
upper 16 bits of the 32-bit sequence count are a lap count (``lap_q``) that
steps in the cycle after the head wraps, and in that cycle the count handed to
the completion unit adds the pending step. Every record therefore carries the
same number, in the same cycle, as before. The wait check picks the waited
semaphore's count with the one-hot select and makes one compare, so a wait
count bit drives one comparator. Nothing changes at the ports or in the cycle
timing.

The dispatch checker keeps its own count of each ring's takes and asserts that
the sequence count equals it and that the staged head is the head plus one
(``seq_kept`` and ``next_head_kept``). ``make formal-cmd_order`` proves both by
induction, the wrap included. The figures below come from ``make synth-cmd
SYNTH_REPORT_TO=...`` on the RTL before and after the change, with the worst
path into each group of registers.

===============================================  ===========  ==========
Endpoints                                        Before (ps)  After (ps)
===============================================  ===========  ==========
``u_dispatch.seq_q``, after it ``head_q``        679.7        1,202.8
``u_dispatch.head_next_q``                       (none)       1,186.1
``u_dispatch.cq_room_q``                         825.8        770.1
``u_sem.count_q``                                206.6        190.5
``u_fetch.fetch_count_q``                        959.6        862.3
``u_fetch.head_wait0_q``                         976.6        885.7
===============================================  ===========  ==========

The worst path of the unit now starts at a semaphore count and runs through
the wait check, the ring pick and the take into the semaphore update. The take
of each ring drives the pick of all sixteen counts, some 120 sinks, which the
whole build leaves unbuffered, so that path is the one most likely to fail
there next. It was not changed. ``make lint``, ``make elab``, the cmd bench
(8 seeds), ``make formal-cmd_order``, ``formal-cmd_fetch``,
``formal-cmd_regs`` and ``formal-cmd_tags``, the 46 top-level runs of the
small build and the 12 of the large build pass on the change, except for the
two known failures (``quant_rate_e2m1_shared`` and ``dma_transpose_store``).

The accumulator's normalize stage counted the leading zeros of the 74-bit sum,
compared the count with the exponent to stop at the smallest normal exponent,
shifted the whole sum by the result and took the sticky bit from the bits
below the 25 it keeps. The count thus drove a 74-bit shifter through a compare
and a select, and the sticky bit waited for the shifter. An earlier attempt
found the first nonzero byte with a tree of pairs and missed the unit run by
120.2 ps. In the second attempt the stop is read from the sum's top bits
against a mask of the exponent, the stopped shift runs beside the full one, and
the sticky bit compares the trailing-zero count plus the shift with the
position of the last bit below the kept ones. The count then drives only the
shifter of the 25 kept bits. The loop keeps its four stages and its registers,
so nothing around it changes. An equivalence check with Yosys of the old and
new ``czn_acc_loop``, register by register, passed (it is not kept in the
repository), and a planted change of the sticky bound failed it. The acc bench
and the top-level cases of both builds pass. ``make synth-acc`` met by
215.9 ps (178.9 ps before), with its worst path now in the normalizer ahead of
the loop (``magnitude_n1`` to ``operand_n2``), and by 241.2 ps with the
write-back's request slice added. In the whole build above no acc
endpoint fails, and the same normalizer path is the unit's worst, with
20.3 ps.

The paths that started at the operand fetch's chunk FIFO ran through opf's
request logic, the scratchpad arbiter and the client's logic behind its ready.
Each fetch side of opf now works out its next request a cycle ahead and keeps
the one at its port in a register, which the grant reloads. The dma load
engine, the accumulator write-back and the quantizer reader pass their
requests through a register slice (``czn_skid``), so the grant only reloads the
slice and their upstream ready comes from a flop. The arbiter and the port
timing are unchanged. Each request path takes one cycle more, and every client
still takes one request per cycle, which the unit benches, ``make test-top``
and the utilization runs check. None of the paths through the scratchpad ready
from these clients fails in the run above. The one left starts in the vector
unit's load queue, whose request is not registered, and ends either in the dma
store engine, which takes the ready deep into its read pipeline, or in opf's B
request register. B picks the stream for its next request by the group A will
show next, which depends on whether A reloads, so A's ready selects between
two choices worked out beforehand, and then between the two stream candidates.
Without that select ``make perf-spm`` fell from 86.16% to 83.1%. From the scratchpad's own registers into opf the same run
leaves 661.1 ps, so we expect the path to close once the vector unit registers
its requests.
Neither the vector unit's nor the dma store's file was part of this work. The
vector unit's requests were registered later, as described below.

The two quantizer rows are inside the unit. The row maximum path is the one
mended earlier, unchanged since, and the reader's tag queue feeds the unpacker
through the queue's read multiplexer, as before the change. The quantizer unit
run on the reader with its slice missed by 172.8 ps, from the reader's tile row
through the compares against the job's last tile into one adder that synthesis
shared among the walk's address steps. The reader now keeps those compares for
its current position in a register, worked out for the next position as each
read is taken. A second unit run then missed by 42.7 ps on one endpoint, from
the tag queue's read pointer through the column compare and normalization into
``u_unpack.elem_q``, so the reader now gives its head tag from a register slice
behind the tag queue. The unit then meets by 123.9 ps, its worst path being the
row maximum. Both changes came after the whole-build runs.

The vector unit's load and store queues drove the read and write ports through
their request logic, so the scratchpad ready of every other client waited on
the queue read pointers. Each port now takes its request from a ``czn_skid``
slice behind its queue, as the dma load engine, acc and the qnt reader do, and
the ready reloads only the slice. A request in a slice counts as waiting for
its grant, so loads and stores keep their program order. The slices add one
cycle from issue to a request. With the two lane changes below, the unit has
3,444 more registers than before (99,549 against 96,105).

The lane's multiply-add registered its special result in stage 1, behind the
operand class decode and, for min, max and the compares, a 32-bit compare and a
chain of 32-bit selects. Stage 1 now keeps the operand classes, the compare
outcomes and the second operand, and stage 2 picks the result. The function
unit path was a 40-bit increment of the inverted exp2 magnitude in stage 3,
with the sign of the operand driving 41 loads ahead of a carry chain that
synthesis built as a ripple (-78.1 ps in a unit run with the two changes
above). Stage 2 now registers the inverted magnitude and the increment bit.
For both lane changes, a bounded proof with SymbiYosys compared the old and the
new RTL from an arbitrary register state: every lane result (12 steps, past the
lane's ten-cycle latency) and the function unit's stage-3 register (six steps)
were equal, and a planted change in each failed it. The proofs are not kept in
the repository. ``make synth-vpu`` then met by 38.2 ps, with no endpoint of the
lanes, the function unit or the memory side among the five worst. The whole
builds have not been run on this RTL.

The program memory's address was formed in the cycle of the issue decision:
the sequential step, a loop's back edge and the restart behind a ``LOOP`` all
waited on ``fire``, which itself waits on the scalar register read, the
address checks and the unit readies. That path met in the unit run and missed
by 44.0 ps in the whole small build. The front end is now a stage of its own
(``czn_vpu_fetch``, see the vector unit specification, "Microarchitecture").
The address comes from a fetch address register, and a read is decided from
the room in the issue register, a two-entry fetch queue and the read in
flight, all registers. Only the choice between a program write, a job start
and that register lies before the macro. In the first attempt the loop
registers were loaded on ``fire``, whose net of some 60 loads put the issue
register to the loop registers at -35.7 ps in the unit run. The second attempt
loads them on a narrow form of the ``LOOP`` issue, made of the same terms as
``fire`` for a ``LOOP``, and a bound assertion holds the two equal.
``make synth-vpu`` then meets by 66.9 ps. Its ``endpoints.txt`` gives
+1,584.7 ps into the macro's address pins (from the job state register through
the job start), +1,988.0 ps into its enable (from the fetch queue count) and
+412.8 ps into the loop registers (from the issue register through the
``LOOP`` issue), against +38.2 ps for the loop registers before. The whole
builds have not been run on this RTL.

The dpe grid has no failing path. Its operands are decoded once per grid row
and column and registered with the control per row, so the control port no
longer fans out to every engine in the cycle of the products. Its worst path is
the final add inside an engine (``sum_s2`` to ``sum_s3``), with 321.1 ps of
slack on the small build and 272.4 ps on the large one. In the whole small
build its worst path is the shift ahead of that add (``shift_s1`` to ``sum_s2``),
with 377.2 ps.

Netlist runs
------------

The synthesized netlist of the small build runs in the simulator in place of
the RTL, with the ASAP7 cell models of the platform, the macro models of
``rtl/common/sim`` and no timing (specify blocks off). Both runs start with
every flop and latch unknown. ``make netlist-test`` and ``make netlist-reset``
were run on the netlist that ``make synth-czn_npu_small`` wrote from the current RTL
(2,120,879 cells), and passed. At release 1.0 they passed on that release's netlist
(1,809,985 cells).

======================  ===================================================================  ======
Make target             Run                                                                  Result
======================  ===================================================================  ======
``make netlist-test``   top-level bench, case ``gemm_mxfp8_basic`` (2,003 checks)            pass
``make netlist-reset``  ``dv/netlist/tb_netlist_reset.sv`` from unknown values (210 checks)  pass
``make power``          top-level bench, case ``power_mxfp8`` to its end (10,392 checks)     pass
======================  ===================================================================  ======

The reset bench holds the block's inputs quiet, clocks it for three cycles
with ``rst_n`` high, then asserts reset for eight cycles and releases it. In
reset, in the cycle of release and for 64 cycles after, every AXI and AXI4-Lite
VALID and READY output, both interrupts and the three Q-Channel outputs must be
known, and in reset and at release every VALID, READY and interrupt must be
low. The same bench without the reset pulse fails on unknown outputs, which
shows that it can fail.

The two plain runs take about 15 seconds and 2.3 GB each. A run that records
activity for ``make power`` takes up to 11 GB and four and a half minutes, and
the power analysis of one window 5.4 GB, so ``make power`` should run without
parallel jobs on a machine of this size.

Energy
------

Power comes from the synthesized netlist of the small build, because no routed
netlist of the whole build exists. There is no clock tree and there are no
wires, so switching power counts pin capacitance alone and the clock is ideal.
The activity comes from the simulator's run of that same netlist. The power
analysis reads the typical-corner RVT libraries (TT) with the fakeram7 models
and runs ``syn/power.tcl`` with OpenROAD's commands.

Three cases were written for these runs by ``dv/netlist/gen_power_cases.py``.
``power_mxfp8`` is a 16 x 16 x 256 E4M3 GEMM, ``power_mxfp4`` a
32 x 16 x 256 E2M1 GEMM in the dual mode, and ``power_sparse_mxfp8`` a
16 x 32 x 256 E4M3 GEMM with B 2:4 sparse, which keeps the grid busy for the same
128 cycles with twice the dense-equivalent MACs. Each loads its operands into the
scratchpad, runs the GEMM, stores C and then waits 400 cycles. An RTL run of
each case finds its windows (``dv/netlist/tb_window.sv``). The busy window runs
from the first to the last cycle in which the grid takes a block, so only the
matrix path and the scratchpad are clocked in it. The idle window starts 16
cycles after every unit clock gate has closed and runs to the end of the case.
The netlist runs then record activity over those windows, and every pin of the
netlist is annotated (``syn/saif_pins.py`` moves the simulator's net activity
onto the cell pins).

==================  ======  =============  ============  ==========  ============
Window              Cycles  Grid issue     MACs          Power (mW)  fJ per MAC
==================  ======  =============  ============  ==========  ============
busy MXFP8          128     128            65,536        182.16      889.5
busy MXFP4          130     128 (dual)     131,072       182.57      452.7
busy sparse MXFP8   128     128 (sparse)   131,072       192.33      469.5
idle                608     0              0             7.40
==================  ======  =============  ============  ==========  ============

The MACs of the sparse window are those of the dense GEMM it stands for, so its energy per
MAC is per dense-equivalent MAC.

==========================================================  ===========  ======  =======
Figure (``make power``)                                     Target       Result  Verdict
==========================================================  ===========  ======  =======
idle power / busy MXFP8 power                               at most 5%   4.06%   met
MXFP4 energy per MAC / MXFP8 energy per MAC                 at most 60%  50.90%  met
sparse MXFP8 energy per dense-equivalent MAC / MXFP8        none         52.79%  report
==========================================================  ===========  ======  =======

These figures come from one run of ``make power`` on the current RTL, on the netlist of
``make synth-czn_npu_small`` (2,120,879 cells), with one job at a time (``make power``, 14
minutes beside a test run). On the RTL with 2:4 sparsity before the four mends the same run
gave 179.32 mW busy in MXFP8, 179.79 mW in MXFP4, 193.47 mW sparse and 7.39 mW idle (4.12%,
50.91% and 53.94%), so the mends moved every figure by less than 2%, which is within what a
new synthesis run moves. Busy MXFP8 power rose from 148.94 mW at release 1.0 to 179.32 mW with
2:4 sparsity. We did not measure where
the increase goes. The units that grew most are the grid (a second adder tree half and the lane
selects of the sparse mode) and the operand fetch (staging for sparse chunks). Idle power barely moved (7.34 to 7.39 mW), so the idle
share fell. The dual-mode window now has 2 cycles of stall instead of 29. Each netlist
run holds some 7.6 GB, so three of them side by side (``make -j3``) do not fit in 24 GB. At
release 1.0 the run gave 4.93% and 57.98%, with 140.81 mW busy in MXFP4, and the run before
the take selects 4.93% and 58.01%, with 140.89 mW busy in MXFP4. The run on an earlier RTL gave 4.25% and 58.79%,
with 142.71 mW busy and 6.07 mW idle. The breakdown below is from that run and
was not measured again.

In the busy MXFP8 window the flops take 57.3 mW, the SRAM macros 41.6 mW
(mostly internal power of their reads), other cells 33.5 mW and the clock net
10.3 mW. Of the 6.07 mW idle power, 4.77 mW is macro leakage, which by itself
is 3.3% of the busy power, and 1.07 mW is internal power of the flops that
stay on the free-running clock. In the dual-mode window the grid takes a block
in 128 of 157 cycles, so the MXFP4 figure includes 29 cycles of stall.

The first measurement, made before the grid and vector unit changes, missed
the idle target at 7.49% (10.91 mW against 145.68 mW). Then 6.0 mW of the idle
power went to the clock pins of the command unit's 16,000 flops, which all sat
on the free-running clock. The command unit now gives its descriptor slots,
engine job queues, job tag table and completion record queues clock gates of
their own, opened by the write enables those flops already had. In
``make synth-cmd`` 14,227 of the unit's 16,287 flops sit behind its 81 gates,
and the whole build keeps about 2,100 flops on the free-running clock.

Not run
-------

These steps of the release check were not run, or did not finish:

* Layout of cmd and acc with the new layout SDC. They were laid out with the
  earlier one.
* A flat synthesis of the large build. The flat run
  (``make synth-czn_npu_large``) ran out of memory earlier. The linked build
  (``make synth-czn_npu_large_linked``) was run and misses by 2,605.3 ps, and it
  optimizes nothing across unit boundaries. No layout of a whole build was
  tried, since both are far past 40,000 cells.
* Netlist runs and energy of the large build, and of any routed netlist.
