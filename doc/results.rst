Implementation results
======================

We implement the block in ASAP7 at one 400 MHz clock (2.5 ns). Synthesis maps
every unit on its own onto the RVT cells of the slow corner (SS) and the
fakeram7 SRAM macros, against ``syn/czn_npu.sdc``. Each unit is built with the
parameters of the small build, which is the default of its top. The two builds
are also synthesized whole. The tools behind each step are listed in
the tool flow notes in ``tools/``.

Synthesis
---------

The slack is the synthesis estimate at the slow corner with an ideal clock.
Cells count every standard cell and macro, and the area includes the macros.

=====  ================  ========================================  ==========  =========  =========  ===========
Unit   Top               Make target                               Slack (ps)  Cells      Registers  Area (um2)
=====  ================  ========================================  ==========  =========  =========  ===========
cmd    ``czn_cmd``       ``make synth-cmd``                        290.3       65,823     16,775     10,009.8
dma    ``czn_dma``       ``make synth-dma``                        157.1       182,915    39,333     38,599.3
spm    ``czn_spm``       ``make synth-spm``                        106.6       116,822    26,059     111,554.5
opf    ``czn_opf``       ``make synth-opf``                        492.3       314,883    83,864     48,006.3
dpe    ``czn_dpe_grid``  ``make synth-dpe``                        79.4        358,751    25,673     44,959.3
acc    ``czn_acc``       ``make synth-acc``                        216.7       211,585    33,442     27,498.4
qnt    ``czn_qnt``       ``make synth-qnt``                        250.2       289,509    77,187     42,964.1
vpu    ``czn_vpu``       ``make synth-vpu``                        97.4        599,384    98,666     84,582.5
pwr    ``czn_pwr``       ``make synth-pwr``                        1,277.4     113        23         15.7
=====  ================  ========================================  ==========  =========  =========  ===========

Every unit meets 400 MHz in synthesis. The cmd, dma, opf, acc, qnt and vpu rows were made on
two threads as the first step of their layout runs (``make pnr-<unit>``). In cmd the worst path
is a host semaphore write into the counts (``u_regs.sem_select_q`` to ``u_sem.count_q``), in acc through the normalization (``u_norm.magnitude_n1`` to
``operand_n2``), and in vpu it is a lane's
multiply-add (``s4_sum`` to ``s5_magnitude_low``). The dma unit's worst path runs through the load engine's source walk
adder (``u_load.u_src_walk.base3_q`` to ``addr_q``), and dpe's from the control word's format
bits into a row decode. The slack of both paths moves from run to run on unchanged logic.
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
netlists that the linked large build below is made of. The cmd and qnt rows were made on three
threads, the others on two.

=====  ================  ========================================  ==========  =========  =========  ===========
Unit   Top               Make target                               Slack (ps)  Cells      Registers  Area (um2)
=====  ================  ========================================  ==========  =========  =========  ===========
cmd    ``czn_cmd``       ``make synth-cmd SYNTH_BUILD=large``      287.6       65,784     16,775     10,005.5
dma    ``czn_dma``       ``make synth-dma SYNTH_BUILD=large``      186.0       505,286    102,139    94,655.9
spm    ``czn_spm``       ``make synth-spm SYNTH_BUILD=large``      198.1       210,175    40,731     393,295.4
opf    ``czn_opf``       ``make synth-opf SYNTH_BUILD=large``      258.1       1,224,182  320,895    184,300.9
dpe    ``czn_dpe_grid``  ``make synth-dpe SYNTH_BUILD=large``      172.4       1,367,158  93,666     171,874.5
acc    ``czn_acc``       ``make synth-acc SYNTH_BUILD=large``      155.0       825,694    128,098    106,949.1
qnt    ``czn_qnt``       ``make synth-qnt SYNTH_BUILD=large``      380.4       290,115    77,987     43,437.4
vpu    ``czn_vpu``       ``make synth-vpu SYNTH_BUILD=large``      98.3        599,574    98,666     84,581.6
pwr    ``czn_pwr``       ``make synth-pwr SYNTH_BUILD=large``      1,277.4     113        23         15.7
=====  ================  ========================================  ==========  =========  =========  ===========

Every unit meets 400 MHz with the large parameters. The large dma unit's worst path is the
address step of a DRAM walker, the same in the load's source walk and the store's destination
walk (``walk_q`` to ``base2_q``). The large opf holds staging for sparse chunks of twice the K
blocks. In the large cmd the worst path is a host semaphore write into the counts
(``u_regs.sem_select_q`` to ``u_sem.count_q``), and acc's is its normalization.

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

The flat run of the large build (``make synth-czn_npu_large``) needs more memory
than the 24 GB of our machines, so ``make synth-czn_npu_large_linked``
builds it in parts. Every unit is synthesized on its own with the large build's
parameters (the runs in the table above), the top-level logic is synthesized
with the units as black boxes, and the netlists are then linked and timed as a
whole against the same constraints, boundaries included. No logic is optimized
across a unit boundary in this build, so it is not the flat synthesis of the
full-size design that the release check asks for. Each side of a boundary was
mapped against its own 500 ps port budget, and the timer then adds the two
halves up. Nets of high fan-out that synthesis leaves to the layout are timed
unbuffered inside the units, as in the unit runs. The top's reset synchronizer
drives the reset ports of every unit through one inverter, a net that synthesis
also leaves to the layout, so the link step leaves recovery checks out and times
data pins only, as is usual before placement. ``make synth`` therefore
synthesizes the small build flat and the large build linked, and that linked
run is the large build's synthesis for a release. ``make synth-czn_npu_large``
stays the flat run for a machine with more memory.

=========  ===================================  ==========  =========  =========  ===========
Build      Make target                          Slack (ps)  Cells      Registers  Area (um2)
=========  ===================================  ==========  =========  =========  ===========
small      ``make synth-czn_npu_small``         6.8         2,125,137  396,539    406,649.8
large      ``make synth-czn_npu_large_linked``  43.7        5,088,228  879,013    1,089,137.6
=========  ===================================  ==========  =========  =========  ===========

The small build meets 400 MHz by 6.8 ps with no failing endpoint. Its worst path is the adder of
dma's load source walk (``u_dma.u_load.u_src_walk.walk_q`` to ``addr_q``), which synthesis maps
as a ripple chain of full adders, and cmd's worst is a host semaphore write into the counts
(``u_cmd.u_regs.sem_select_q`` to ``u_cmd.u_sem.count_q``) at 59.8 ps. The paths behind cmd's
dispatch decision end in registers that wait only for the decision itself: the write response
of a semaphore write is formed in the cycle it is offered from registers loaded in the cycle
of the check, the storage of the engine job queues loads without the push, and head failures
reach the register unit one bit per ring. The run took 8 minutes on four threads (``make
synth-czn_npu_small SYNTH_THREADS=4``), and the same RTL on six threads gave the same figures.
The tightest paths, from ``paths.txt``:

.. list-table::
   :header-rows: 1
   :widths: 80 20

   * - Path
     - Slack (ps)
   * - Inside dma, the load engine's source address
     - 6.8
   * - Inside cmd, a host semaphore write into the counts
     - 59.8
   * - Inside vpu, a lane's multiply-add
     - 99.6
   * - Inside acc, the normalization into the accumulate loop
     - 125.7
   * - Inside qnt, the pruning stage into the unpacker
     - 150.7
   * - Inside spm, dpe, opf and pwr
     - 226.7 or more
   * - Across a unit boundary, worst (dma's store job register into cmd's job queue head)
     - 287.9
   * - Grid broadcast, opf into a column decode
     - 417.6

The large build, linked from the unit netlists of the large-build table above (``make
synth-czn_npu_large_linked LINK_SYNTH_UNITS= SYNTH_THREADS=2``, 17 minutes for the top and the
link beside a few simulations, at a peak of 22.2 GB), meets 400 MHz by 43.7 ps, with no failing
endpoint. The worst path inside each unit and across each boundary, from ``paths.txt``:

.. list-table::
   :header-rows: 1
   :widths: 80 20

   * - Path
     - Slack (ps)
   * - Inside dma, the packer's settings slice (``u_store.u_pack_skid``)
     - 43.7
   * - Inside vpu, a lane's multiply-add
     - 75.6
   * - Inside acc, the normalization (``u_norm.magnitude_n1`` to ``operand_n2``)
     - 138.8
   * - Inside dpe, the engine's sum (``ctrl_s1`` to ``sum_s2``)
     - 171.6
   * - Inside cmd, a semaphore wait select through the dispatch decision into an engine job
       queue's head register (``u_fetch.head_wait0_select_q`` to ``u_dispatch.g_queue[2].u_queue.head_q``)
     - 47.4
   * - Inside spm, opf, qnt and pwr
     - 198.1 or more
   * - Across a unit boundary, worst (dma's store job register into cmd's job queue head)
     - 74.8
   * - cmd's quantizer job queue into the quantizer
     - 982.4

The linked build fails on paths with two or three nets of fan-out above 100 in series, so the
units keep such nets off their long paths. The store's packer, which turns its ready into the
select of every bit of its 1,024-bit buffer, takes that ready from a ready slice
(``czn_ready_slice``) in front of the transposer, whose own ready follows its settings. The
slice passes the data through in the same cycle, so a store takes no extra cycle. cmd's engine
job ports and the quantizer's done port come from the head registers of their queues
(``czn_head_fifo``) rather than through a read multiplexer whose pointer drives every bit of the
word. Those head registers load whenever they are empty or their word leaves, and the storage
behind them whenever the queue is not full, so the push, which cmd decides late, reaches only
their valid flag, level and ready flop. cmd's free tag list keeps lap
flags beside its pointers instead of a level counter (``czn_lap_fifo``), so the dispatch
decision does not run into an adder there, and acc forms its alignment terms beside the
leading-zero count. The quantizer loads some 500 job registers whenever a job is offered to
its idle reader, beside the job checks rather than behind them. A unit's synthesis report counts the
buffer trees of heavy nets as built, while the linked build times the written netlists, in which
those nets are unbuffered, with wires estimated from the area of the whole large build (tool
flow notes in ``tools/``). A unit that meets alone can therefore miss in the linked build, and
the linked build is the check.

Like every slack on this page, these come from the timer with ideal clocks and
wires by fan-out alone, before any repair. Synthesis itself builds against its
own estimate of the layout (wires of a rough placement, a clock tree, buffers
at the ports), and trades every picosecond that estimate leaves over for area.
The timer charges every sink of a net a wire that grows with the size of the
design and leaves nets of high fan-out unbuffered, so a path inside a unit needs a
few hundred picoseconds of unit slack to meet in the whole build, and a smaller
fan-out helps more than fewer gates. Where synthesis sees slack by its own
estimate it also maps adders as ripple chains of full adders. Whole runs of
identical RTL can differ by up to some 190 ps on one path, so a single run's
figure for a path near zero says little.

No timing exception is used. A failing path is reported to the unit's designer
with its ends and slack and is mended in the RTL, and the clock is not relaxed
for it. The mends are recorded with their reviews in the design review.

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

Every unit passes, with the committed config and SDC. Slacks are in picoseconds. Cells count
every cell but tap and fill cells, so they include the buffers that the router adds for hold.
The time is that of ``make pnr-<unit>`` on a machine shared with other jobs, where it was
taken.

====  ==============================================  =======  ==========  =========  ===  ========  =======  ========  =======  ===========  ===========
Unit  Make target                                     Cells    Core (um2)  Open nets  DRC  Setup WC  Hold WC  Setup BC  Hold BC  Equivalence  Time
====  ==============================================  =======  ==========  =========  ===  ========  =======  ========  =======  ===========  ===========
cmd   ``make pnr-cmd NUM_CORES=2``                    95,433   22,172.7    0          0    825.6     82.7     1,188.2   56.1     proved       5 min
dma   ``make pnr-dma NUM_CORES=2``                    232,824  97,132.6    0          0    528.5     58.3     1,298.1   52.5     proved       18 min
spm   ``make pnr-spm NUM_CORES=2``                    176,915  376,567.9   0          0    533.2     27.9     765.9     14.9     proved       about 5 min
opf   ``make pnr-opf NUM_CORES=2``                    482,252  106,486.0   0          0    776.7     74.6     1,415.0   49.1     proved       16 min
dpe   ``make pnr-dpe NUM_CORES=2``                    419,063  99,826.9    0          0    723.9     75.7     1,152.1   56.7     proved
acc   ``make pnr-acc NUM_CORES=2``                    261,053  60,980.3    0          0    904.0     60.6     1,460.0   56.3     proved       10 min
qnt   ``make pnr-qnt NUM_CORES=2``                    391,357  95,340.1    0          0    888.0     76.4     1,510.2   50.1     proved       14 min
vpu   ``make pnr-vpu NUM_CORES=3 EQUIV_BUDGET=4200``  752,606  211,325.9   0          0    471.4     97.7     1,432.0   54.1     proved       27 min
pwr   ``make pnr-pwr``                                166      33.1        0          0    1,268.2   73.8     1,391.8   60.4     proved       73 s
====  ==============================================  =======  ==========  =========  ===  ========  =======  ========  =======  ===========  ===========

Most units need up to some 5 GB in detailed routing. The vpu layout needs some 8.8 GB there
and its equivalence check some 13.6 GB in one process, so ``make pnr`` should not share a
machine of 24 GB with another large job while it checks vpu. ``EQUIV_BUDGET=4200`` only
raises the time the check of vpu may take, and the check answers within the default.

Settings per unit
~~~~~~~~~~~~~~~~~

Three units have a block of their own in ``syn/pnr/config.mk``. Its comments give the reasons.

.. list-table::
   :header-rows: 1
   :widths: 8 46 46

   * - Unit
     - Settings
     - Reason
   * - dma
     - A core of 40%, a placement density of 0.45 and ``MACRO_COLUMN_LIMIT = 4``, so that each
       engine's four transposer macros stand in a column of their own with room above and below
     - With the shared settings the eight macros stack into two columns back to back, one store
       macro among the load's, and global routing fails next to them.
   * - spm
     - A core of 30% twice as tall as wide, signals up to M8, a placement density of 0.2, a
       hold margin of 20 ps, and M8 held to right-way wires on its tracks before detailed
       routing
     - The bank crossbar runs along and across the macro columns, and over a macro only M5 to
       M7 are free. Square cores do not route.
   * - vpu
     - A core of 40% and a placement density of 0.45
     - The program memory has all its data pins on one edge. The shared settings were not
       tried, so we do not know whether the unit needs the block.

The 36 spm macros are placed by ``syn/pnr/macros.tcl`` rather than by the automatic macro
placer, which takes some 19 minutes on them. The script stacks the macros in columns,
tallest first and banks in name order, and sets the columns in back-to-back pairs, the left
one as is and the right one mirrored. Every fakeram pin sits on the macro's left edge, so each
pin then faces a channel of cells rather than another macro. Each macro goes on the 2.16 um
grid that the 270 nm rows share with the 48 nm M4 tracks of its pins. A pin access run on the
floorplan found an access point on every one of the 18,820 macro pins. Placing the macros
takes about 6 seconds. With a core twice as tall as wide, the macros of spm stand in four
columns of up to nine, two back-to-back pairs. The power grid uses M1, M2, M5 and M6 only, so
M8 is free for signals and gives a second horizontal layer over the macros. The platform
gives no wire RC for M8 and M9, which the estimates before extraction would take as free, so
``syn/pnr/layer_rc.tcl`` adds it (the resistance from the platform's extraction rules and
M7's capacitance). The routed timing uses the extracted values either way. The cells fill
only a small part of the room that the macros leave, and at the shared placement density they
crowd the middle channel, so spm spreads them at 0.2.

The kit's LEF marks M2 to M7 as layers of right-way wires on their tracks and of plain
rectangles, but not M8 and M9. On M8 the router would otherwise close a gap of one track with
a short wrong-way piece, whose via enclosure steps 7 nm past it against a minimum step of
40 nm, and only its final rule check reports these. The spm block therefore sets the same two
rules on M8 before detailed routing (``PRE_DETAIL_ROUTE_TCL``, ``syn/pnr/route_rules.tcl``).
The rules only take a freedom away from the router, and no other unit is affected, because
only spm routes above M7. Routes up to M9 leave minimum step faults at short M8 pieces under
M9 vias and were not tried with the rule, so M9 stays unused.

Hold margin and equivalence
~~~~~~~~~~~~~~~~~~~~~~~~~~~

Hold is repaired to 60 ps, and in spm to 20 ps, because at 60 ps some 25,000 hold buffers
crowd its routing channels. Many paths between registers take less than 60 ps at BC, so
nearly every one is padded, at a cost in area. pwr
also passes with a 20 ps margin (``make pnr-pwr HOLD_SLACK_MARGIN=20``, 143 cells, 47.6 ps of
hold at WC and 30.3 ps at BC), but the larger units have not been laid out with it, so the
config keeps 60 ps for them (known issues, "Layout hold margin").

The clock tree is built through the command unit's clock gates, which synthesis maps onto the
ASAP7 integrated clock gate (``ICGx1_ASAP7_75t_R``). Their enables are timed by clock gating
checks against the earlier edge at which the tree taps the gates.

The equivalence check takes an x of the reference as don't care when, and only when, the
reference lists an x, an undriven net or a full or parallel case, and it prints that list in
its log (tool flow notes in ``tools/``). The references of dma, opf, acc, qnt and vpu hold such an x, so
their checks make this weaker claim. In opf, for example, these are the read of the
three-entry chunk FIFO in front of the issue stage at a read pointer past its last entry and
the default of case statements in the tile walker that no item matches. Neither can be
reached after reset, and synthesis fills both with whatever value is cheapest, so a check
that asked for every value of the x would have to decide those unreachable states as well.
The macros of dma and vpu are compared at their pins.

Netlist runs
------------

The synthesized netlist of the small build runs in the simulator in place of
the RTL, with the ASAP7 cell models of the platform, the macro models of
``rtl/common/sim`` and no timing (specify blocks off). Both runs start with
every flop and latch unknown. ``make netlist-test`` and ``make netlist-reset``
were run on the netlist that ``make synth-czn_npu_small`` wrote (2,125,137 cells), and passed.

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

The two plain runs take about 15 seconds and 2.3 GB each. A run that records activity for
``make power`` holds some 7.6 GB, so three of them side by side (``make -j3``) do not fit in
24 GB, and ``make power`` should run without parallel jobs on a machine of this size.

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
busy MXFP8          128     128            65,536        181.90      888.2
busy MXFP4          130     128 (dual)     131,072       182.72      453.1
busy sparse MXFP8   128     128 (sparse)   131,072       192.07      468.9
idle                608     0              0             7.41
==================  ======  =============  ============  ==========  ============

The MACs of the sparse window are those of the dense GEMM it stands for, so its energy per
MAC is per dense-equivalent MAC. The dual-mode window has 2 cycles of stall.

==========================================================  ===========  ======  =======
Figure (``make power``)                                     Target       Result  Verdict
==========================================================  ===========  ======  =======
idle power / busy MXFP8 power                               at most 5%   4.07%   met
MXFP4 energy per MAC / MXFP8 energy per MAC                 at most 60%  51.01%  met
sparse MXFP8 energy per dense-equivalent MAC / MXFP8        none         52.79%  report
==========================================================  ===========  ======  =======

These figures come from one run of ``make power`` on the netlist of ``make
synth-czn_npu_small`` (2,125,137 cells), which took 24 minutes beside layout and simulation runs.

Performance
-----------

The utilization runs and their conditions are described in the performance document. These
are the figures a release gives, with the DRAM model at 80 cycles of latency and seed 1, from
one run of ``make -j2 perf-release`` on the RTL in the tree.

.. list-table::
   :header-rows: 1
   :widths: 34 30 18 18

   * - Run
     - Make target
     - Target
     - Result
   * - 512 x 512 x 512 MXFP8 GEMM from DRAM
     - ``make perf-dram PERF_SIZE="512 512 512"``
     - 80%
     - 94.01%, met
   * - The same with B 2:4 sparse
     - ``make perf-dram-sparse PERF_SIZE="512 512 512"``
     - 80% of the sparse peak
     - 88.53%, met
   * - The same dense GEMM with its operands in the scratchpad while the DMA streams
     - ``make perf-spm PERF_SIZE="512 512 512"``
     - 95%, and the DMA at 95% of its grid-idle rate
     - 99.69%, met, and the DMA at 82.57% (read) and 82.55% (written), missed

``make perf-release`` makes all three. The other runs, the quantizer's and the transposed DMA
jobs' rates are in the performance document, and the misses in the known issues.

Tests and coverage
------------------

.. list-table::
   :header-rows: 1
   :widths: 45 40 15

   * - Check
     - Result
     - Make target
   * - The model's own tests, 17 unit benches over their 58 seeds, 73 small-build and 32
       large-build top-level runs (164 runs)
     - 159 pass, 5 known failures (the three vector unit seeds, ``quant_rate_e2m1_shared`` and
       ``dma_transpose_store``)
     - ``make test``
   * - Large-build top-level cases run before a release (29 runs and the regeneration of their
       cases)
     - All pass
     - ``make test-release``
   * - Line and branch coverage over every bench and top-level case (target 90% each) and the
       test plan's cover points
     - 99.8% of lines, 99.8% of branches, every cover point reached
     - ``make coverage``
   * - 43 one-line RTL faults
     - 40 killed, 1 proved equivalent, 2 waived with reasons
     - ``make mutants``

All but the ``make test-release`` figures come from one CI run (``.ci/run``) from a clean
checkout, which took 29 minutes on 8 cores with 12,831 s of processor time. The proofs are
given in "Formal proofs", the coverage of each unit in "Coverage" and the mutant table in
"Mutants".

Not run
-------

These steps of the release check were not run, or did not finish:

* A flat synthesis of the large build. The flat run
  (``make synth-czn_npu_large``) does not fit in the memory of our machines. The linked build
  (``make synth-czn_npu_large_linked``) was run and meets by 43.7 ps, and it
  optimizes nothing across unit boundaries. No layout of a whole build was
  tried, since both are far past 40,000 cells.
* Netlist runs and energy of the large build, and of any routed netlist.
* The utilization runs of ``make perf`` outside ``make perf-release`` (the 256-cube runs and
  ``make perf-spm-load``) on the RTL in the tree.
