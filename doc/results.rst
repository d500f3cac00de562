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

The second dpe row is the 8x8 grid of the large build, synthesized with
``SYNTH_BUILD=large``, which sets the top's ``BUILD`` parameter. The slack is
the synthesis estimate at the slow corner with an ideal clock.
Cells count every standard cell and macro, and the area includes the macros.

=====  ================  ========================================  ==========  =========  =========  ===========
Unit   Top               Make target                               Slack (ps)  Cells      Registers  Area (um2)
=====  ================  ========================================  ==========  =========  =========  ===========
cmd    ``czn_cmd``       ``make synth-cmd``                        40.9        60,880     16,278     9,706.2
dma    ``czn_dma``       ``make synth-dma``                        221.2       99,280     22,681     14,258.8
spm    ``czn_spm``       ``make synth-spm``                        82.4        94,692     19,258     108,019.1
opf    ``czn_opf``       ``make synth-opf``                        257.5       142,316    39,015     21,735.6
dpe    ``czn_dpe_grid``  ``make synth-dpe``                        321.1       289,613    21,071     36,649.3
dpe    ``czn_dpe_grid``  ``make synth-dpe SYNTH_BUILD=large``      272.4       1,095,612  76,438     138,756.9
acc    ``czn_acc``       ``make synth-acc``                        178.9       200,116    32,299     26,163.1
qnt    ``czn_qnt``       ``make synth-qnt``                        38.2        225,289    60,204     33,277.2
vpu    ``czn_vpu``       ``make synth-vpu``                        -47.5       596,276    96,105     84,048.3
pwr    ``czn_pwr``       ``make synth-pwr``                        1,277.4     113        23         15.7
=====  ================  ========================================  ==========  =========  =========  ===========

Every unit but vpu meets 400 MHz in synthesis, and so does the dot-product
grid of the large build. The vector unit misses it by 47.5 ps, on the path
listed under timing cases below. The spm
area is mostly its 36 macros (32 of ``fakeram7_256x256`` and 4 of
``fakeram7_64x256``). The top of dpe is ``czn_dpe_grid`` (``SYNTH_UNIT_TOPS``
in the Makefile).

Whole builds
~~~~~~~~~~~~

``make synth`` maps each build whole with the same script, libraries and
constraints. Besides the summary it writes ``build/synth/<build>/paths.txt``
with the worst path inside each unit, the worst path across each boundary where
units meet, and every failing endpoint with its start point.

=========  ============================  ==========  =========  =========  ===========
Build      Make target                   Slack (ps)  Cells      Registers  Area (um2)
=========  ============================  ==========  =========  =========  ===========
small      ``make synth-czn_npu_small``  -161.6      1,498,301  273,305    307,303.3
large      ``make synth-czn_npu_large``  not done    not done   not done   not done
=========  ============================  ==========  =========  =========  ===========

The small build took 20 minutes on three threads and 9.6 GB at its peak. Its
total negative slack is -7,059.9 ps. The large build did not fit this machine:
the run was killed by the kernel when memory ran out, after 35 minutes and at
10.9 GB, while still in the mapping step and with other jobs sharing the 24 GiB.
Going by the unit sizes the large build holds more than twice the cells of the
small one, so it needs a machine with well over 20 GB free.

The worst path inside each unit of the small build, from ``paths.txt``:

====  ==============================================  ==============================================  ==========
Unit  Start point                                     End point                                       Slack (ps)
====  ==============================================  ==============================================  ==========
qnt   ``u_unpack.biased_q[23]``                       ``u_rows.r1_max_q[0]``                          -161.6
acc   ``u_loop.sum_l2[69]`` (row 0, column 0)          ``u_loop.rounding_l3[0]``                       -152.7
vpu   ``u_exec.pipe_a_q[991]``                        ``u_fma.s1_special_value[22]`` (lane 30)        -142.8
dpe   ``g_row[0].g_col[0].u_engine.ctrl_s2[2]``       ``g_row[0].g_col[0].u_engine.sum_s3[69]``       -140.9
cmd   ``u_regs.aw_addr_q[4]``                         ``u_sem.count_q[8]``                            -68.0
dma   ``u_load.u_src_walk.base3_q[0]``                ``u_load.u_src_walk.addr_q[39]``                45.9
opf   ``g_chunk_queue[0].u_chunk_fifo.read_ptr_q``    ``u_fetch_b.block_q[1]``                        68.2
spm   ``active_q``                                    ``u_arb.top_q[9]``                              721.9
pwr   ``state_q[1]``                                  ``qdeny_q``                                     1,920.4
====  ==============================================  ==============================================  ==========

The failing paths of the whole build are all inside units. The acc, vpu and
dpe paths are the ones the unit runs show, and the qnt path appears only in the
whole build (the unit alone meets 400 MHz by 19.7 ps). The cmd path runs from
the registered AXI4-Lite write address through the semaphore decode and the
host-delta range check into a semaphore counter. It meets timing in the unit
run (59.8 ps) and misses by 68.0 ps in the whole build.

The boundaries timed so far all meet 400 MHz. The scratchpad arbiter to its
banks lies inside spm, whose worst path has 721.9 ps of slack.

===============================================  =========================================  ==========
Boundary                                         Worst endpoint                             Slack (ps)
===============================================  =========================================  ==========
grid broadcast, opf to dpe                       ``u_dpe...u_engine.product_s1[156]``       140.9
dpe to acc                                       ``u_acc...u_norm.magnitude_n1[80]``        555.4
accumulator write-back, acc to spm               ``u_spm.u_arb.top_q[9]``                   339.2
===============================================  =========================================  ==========

The paths from cmd to the engines, between spm and its clients, and back to
cmd were not timed: the run that wrote ``paths.txt`` was killed when the
machine ran out of memory while it timed spm to opf.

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
50 ps, on inputs and outputs alike. In ``syn/pnr/layout.sdc`` the ports are
timed against a virtual clock (``clk_io``) with a source latency of 400 ps. The
flops beyond a port sit on the same clock tree as the flops inside the unit, so
without that latency the router pads every input for hold against the whole
insertion delay of the unit's own tree. Before the clock tree is built, ``clk``
carries the same 400 ps as an ideal latency, so the port budgets match those of
synthesis. Note that this latency is the same at both corners, while a real tree
is faster at BC, so outputs need hold buffers at BC instead.

A unit passes when every signal net with two or more pins has a wire, the
router's DRC report lists no violation, no setup or hold slack is negative at
either corner, and the equivalence check proves the routed netlist equal to the
RTL. ``make layout-<unit>`` runs the layout and these checks and writes
``build/pnr/<unit>/layout.txt``. ``make equiv-<unit>`` proves the routed
netlist against the RTL, and ``make pnr-<unit>`` does both. ``make pnr`` does
all units in ``PNR_UNITS``. ``PNR_SDC=syn/czn_npu.sdc`` runs the layout
against the synthesis constraints instead, where the ports are timed against
the ideal clock.

Slacks are in picoseconds. Cells count every cell but tap and fill cells, so
they include the buffers that the router adds for hold.

====  ========================================  =======  ==========  =========  ===  ========  =======  ========  =========  ===========
Unit  Make target                               Cells    Core (um2)  Open nets  DRC  Setup WC  Hold WC  Setup BC  Hold BC    Equivalence
====  ========================================  =======  ==========  =========  ===  ========  =======  ========  =========  ===========
dma   ``make pnr-dma``                          116,366  31,601.5    0          0    622.6     67.1     1,215.6   0.8        proved
qnt   ``make pnr-qnt``                          250,148  73,836.1    0          0    404.2     65.2     1,321.1   **-29.2**  proved
pwr   ``make pnr-pwr``                          281      33.1        0          0    1,051.6   67.9     1,291.8   **-67.7**  proved
cmd   ``make pnr-cmd``                          89,496   21,462.8    0          0    671.4     72.7     1,167.5   1.6        proved
cmd   ``make pnr-cmd PNR_SDC=syn/czn_npu.sdc``  76,095   21,462.8    0          0    687.2     73.1     1,179.0   33.1       proved
opf   ``make pnr-opf``                          230,892  48,220.2    0          0    528.6     111.0    1,229.8   1.0        **no answer**
acc   ``make pnr-acc``                          245,532  58,055.9    0          0    849.5     107.9    1,272.9   18.2       proved
====  ========================================  =======  ==========  =========  ===  ========  =======  ========  =========  ===========

The cmd rows were measured before the latest change to its RTL (the ring tail
rule), with a hold margin of 20 ps, and cmd passed with either SDC then. With
``syn/pnr/layout.sdc`` cmd needed some 13,000 more cells, because its outputs
are padded for hold at BC, where its tree is faster than the fixed 400 ps of
``clk_io``. dma, also run with a 20 ps margin, shows the same effect. Its tree
reaches the flops in 385 to 406 ps at WC, and after the tree 1,252 endpoints,
nearly all outputs at BC, missed hold by up to 81.6 ps. The router added 9,635
hold buffers for them, most of the 17,000 cells between synthesis and the
routed netlist.

pwr was laid out again on its current RTL with the 60 ps hold margin, and now
misses hold at BC by 67.7 ps on its clock enable outputs
(``pwr_dma_clock_enable``). Its tree, a chain of 16 small buffers, reaches the
registers in 191 ps at BC, and the failing paths carry no hold buffer. With a
20 ps margin, before the RTL change, it passed with 21.2 ps. Why hold repair
left these outputs was not found in the time available.

qnt routes clean and its routed netlist is proved equal to the RTL, but it
misses hold at BC by 29.2 ps on the column write data outputs
(``qnt_col_wr_spm_req_wdata``). The tree reaches those registers in 212 ps at
BC, while ``clk_io`` captures at 400 ps less the 50 ps minimum output delay.
Hold repair had left every end at least 20 ps clear on the global route
estimate, and the detailed routes of these output nets took about 50 ps more
off than estimated. That run used a hold margin of 20 ps. The config now
repairs hold to 60 ps before detailed routing (``HOLD_SLACK_MARGIN``), and qnt
has not been laid out again with it. Against the synthesis constraints, an
earlier qnt run was at -316 ps of hold over 5,552 endpoints (mostly inputs)
after the clock tree when it was stopped. The inputs were timed against an
ideal clock edge while the registers behind them sat about 400 ps down the
tree, which is why the layout SDC adds the source latency on ``clk_io``.

opf routes clean and meets setup and hold at both corners, but the
equivalence check gave no answer within its budget of 1,800 s, so the unit does
not pass. The checker reported that it had found no relation between the
registers of the RTL (40,647 bits) and those of the routed netlist (39,015), and
it suggested naming the reset. Synthesis had turned 1,068 register bits into
constants (``u_fetch_a.meta_q[17]``, for example) and merged others. The same
check proved acc in 3 minutes, where synthesis had made only 13 register bits
constant. Whether the routed netlist or already the synthesized one defeats the
check has not been found out. A second check, run by hand outside make with
the reset named (``rst_n`` low for two cycles), gave no answer within 900 s
either.

Most of the opf cells were added for hold. After the clock tree 40,451 ends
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

The opf flow took 620 s from floorplan to the final report, with a peak of
2.8 GB in detailed routing. Synthesis took about a minute and the
equivalence check 31 minutes at about 4.5 GB, so ``make pnr-opf`` took 43
minutes in all.

acc routes clean, meets setup and hold at both corners, and its routed netlist
is proved equal to the RTL, so the unit passes. After the clock tree 25,226 ends
were under the 60 ps hold margin, the worst at -63.6 ps on the output
``acc_wr_spm_req_wmask[27]``, and hold repair inserted 33,756 buffers. It inserted only 274 more after global routing, so the routed
netlist has 245,532 cells against 200,116 from synthesis. The tightest hold end
after detailed routing is the output ``acc_opf_credit`` at 18.2 ps at BC,
behind seven hold buffers, and the tree reaches its register in 199 ps at BC.
The worst setup end is the normalizer register ``u_norm.magnitude_n1[83]`` of
one engine pipe, with 849.5 ps at WC from the input ``dpe_acc_result[2147]``.
The acc flow took 589 s from floorplan to the final report, with a peak of
3.1 GB in detailed routing. Synthesis took about a minute and the equivalence
check 3 minutes at 4.6 GB, so ``make pnr-acc`` took about 16 minutes in all.

The spm macros are placed by ``syn/pnr/macros.tcl`` rather than by the
automatic macro placer, which had taken 19 minutes on the 36 macros. The script
stacks the macros in columns, tallest first and banks in name order, and sets
the columns in back-to-back pairs, the left one as is and the right one
mirrored. Every fakeram pin sits on the macro's left edge, so each pin then
faces a channel of cells rather than another macro. Placing the macros takes 4
seconds. At 45% core utilization the spm core is 493 um wide and holds 7
columns with channels of 49.7 um. Global placement then took 9.5 minutes.

After global placement spm was 421.3 ps short of setup at WC, on a path from
the input ``acc_wr_spm_req_wmask[18]`` through the bank arbiter to the output
``spm_qnt_rd_req_ready`` with no register between. Each ready output is a grant
that the arbiter works out in the same cycle from the requests of all ten
ports, so the path carries both port budgets (1,000 ps of the 2,500 ps period)
and crosses a core whose macros spread the logic over 490 um. Timing repair
closed it, and after the clock tree the estimate was 194.5 ps of setup slack.
Hold repair then took 19,720 ends to the 60 ps margin (the worst was -33.3 ps)
with 27,271 buffers. Global routing stopped at once, because 17,776 macro pins
had no access point. The macros had been put on the 270 nm row grid, which is
off the 48 nm grid of the M4 tracks that the pins lie on. ``syn/pnr/macros.tcl``
now puts them on the 2.16 um grid common to both, which a floorplan run
confirmed, but spm has not been laid out again since.

Earlier spm and qnt runs against the synthesis constraints failed hold after
the clock tree at thousands of endpoints, mostly inputs (spm -394 ps over
3,399 endpoints). There the inputs are timed from the ideal clock edge with a
50 ps minimum delay, while the registers that take them are some 400 ps down
the unit's own tree. The layout SDC times the ports against ``clk_io``, which
stands for the tree of the neighbouring unit. With it, the worst spm hold end
after the clock tree was at -33.3 ps before repair, against -394 ps with the
synthesis constraints.

Timing cases
------------

A failing path is reported to the unit's designer with its ends and slack.
The clock is not relaxed for it.

====  ======================================  ====================================  ==========
Unit  Start point                             End point                             Slack (ps)
====  ======================================  ====================================  ==========
vpu   ``u_func.g_lane[1].u_lane.reduce_q2``   ``u_func.g_lane[1].u_lane.index_q3``  -47.5
====  ======================================  ====================================  ==========

The dpe grid no longer has a failing path. Its operands are decoded once per
grid row and column and registered with the control per row, so the control
port no longer fans out to every engine in the cycle of the products. Its worst
path is the final add inside an engine (``sum_s2`` to ``sum_s3``), with 321.1 ps
of slack on the small build and 272.4 ps on the large one.

The vpu path (``make synth-vpu``) is one endpoint of a function unit lane,
with every other endpoint met. The function unit alone meets by 210 ps, so it
comes from how the whole unit is mapped. The earlier misses of the redesigned
unit, on the LOOP count test and the scalar adder, are gone.

Netlist runs
------------

The synthesized netlist of the small build runs in the simulator in place of
the RTL, with the ASAP7 cell models of the platform, the macro models of
``rtl/common/sim`` and no timing (specify blocks off). Both runs start with
every flop and latch unknown.

======================  ===================================================================  ======
Make target             Run                                                                  Result
======================  ===================================================================  ======
``make netlist-test``   top-level bench, case ``gemm_mxfp8_basic`` (1,994 checks)            pass
``make netlist-reset``  ``dv/netlist/tb_netlist_reset.sv`` from unknown values (210 checks)  pass
``make power``          top-level bench, case ``power_mxfp8`` to its end (10,372 checks)     pass
======================  ===================================================================  ======

The reset bench holds the block's inputs quiet, clocks it for three cycles
with ``rst_n`` high, then asserts reset for eight cycles and releases it. In
reset, in the cycle of release and for 64 cycles after, every AXI and AXI4-Lite
VALID and READY output, both interrupts and the three Q-Channel outputs must be
known, and in reset and at release every VALID, READY and interrupt must be
low. The same bench without the reset pulse fails on unknown outputs, which
shows that it can fail.

Energy
------

Power comes from the synthesized netlist of the small build, because no routed
netlist of the whole build exists. There is no clock tree and there are no
wires, so switching power counts pin capacitance alone and the clock is ideal.
The activity comes from the simulator's run of that same netlist. The power
analysis reads the typical-corner RVT libraries (TT) with the fakeram7 models
and runs ``syn/power.tcl`` with OpenROAD's commands.

Two cases were written for these runs by ``dv/netlist/gen_power_cases.py``.
``power_mxfp8`` is a 16 x 16 x 256 E4M3 GEMM and ``power_mxfp4`` a
32 x 16 x 256 E2M1 GEMM in the dual mode. Each loads its operands into the
scratchpad, runs the GEMM, stores C and then waits 400 cycles. An RTL run of
each case finds its windows (``dv/netlist/tb_window.sv``). The busy window runs
from the first to the last cycle in which the grid takes a block, so only the
matrix path and the scratchpad are clocked in it. The idle window starts 16
cycles after every unit clock gate has closed and runs to the end of the case.
The netlist runs then record activity over those windows, and every pin of the
netlist is annotated (``syn/saif_pins.py`` moves the simulator's net activity
onto the cell pins).

============  ======  ===========  ============  ==========  ===========  ============
Window        Cycles  Grid issue   MACs          Power (mW)  Leakage      fJ per MAC
============  ======  ===========  ============  ==========  ===========  ============
busy MXFP8    128     128          65,536        145.68      4.94         711.3
busy MXFP4    156     128 (dual)   131,072       138.27      4.94         411.4
idle          599     0            0             10.91       4.96
============  ======  ===========  ============  ==========  ===========  ============

=============================================  ===========  ======  =======
Figure (``make power``)                        Target       Result  Verdict
=============================================  ===========  ======  =======
idle power / busy MXFP8 power                  at most 5%   7.49%   missed
MXFP4 energy per MAC / MXFP8 energy per MAC    at most 60%  57.84%  met
=============================================  ===========  ======  =======

These figures come from the steps of ``make power`` run one at a time on a
shared machine: the RTL and netlist runs through make, then
``syn/saif_pins.py``, ``syn/power.tcl`` and ``syn/power_figures.py`` by hand
with the arguments the Makefile gives them. A single ``make power`` from start
to end was not completed, because its runs were stopped for lack of memory.

In the busy MXFP8 window the flops take 59.4 mW, the SRAM macros 41.3 mW
(mostly internal power of their reads), other cells 35.2 mW and the clock net
9.8 mW. The idle power is 6.0 mW of flop clock pins on the free-running clock
(the command unit and the power controller, about 16,000 flops, whose clock
never stops) and 4.8 mW of macro leakage, which by itself is 3.3% of the busy
power. The unit gates take everything else down to leakage. In the dual-mode
window the grid takes a block in 128 of 156 cycles, so the MXFP4 figure
includes 28 cycles of stall.

Not run
-------

These steps of the release check were not run, or did not finish:

* Routing of spm, which stopped on macro pin access as described above. The
  fix of the macro grid was checked only in a floorplan.
* Layout of cmd on its current RTL, and of qnt and pwr with the raised hold
  margin.
* Layout of opf, dpe, acc and vpu, for lack of time.
* Synthesis of the large build (``make synth-czn_npu_large``), which ran out
  of memory as described above. No layout of a whole build was tried, since
  both are far past 40,000 cells.
* Netlist runs and energy of the large build, and of any routed netlist.
