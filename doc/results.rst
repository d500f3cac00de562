Implementation results
======================

We implement the block in ASAP7 at one 400 MHz clock (2.5 ns). Synthesis maps
every unit on its own onto the RVT cells of the slow corner (SS) and the
fakeram7 SRAM macros, against ``syn/czn_npu.sdc``. Each unit is built with the
parameters of the small build, which is the default of its top. The tools
behind each step are listed in ``tools/README.rst``.

Synthesis
---------

The slack is the synthesis estimate at the slow corner with an ideal clock.
Cells count every standard cell and macro, and the area includes the macros.

=====  ================  ====================  ==========  =======  =========  ===========
Unit   Top               Make target           Slack (ps)  Cells    Registers  Area (um2)
=====  ================  ====================  ==========  =======  =========  ===========
cmd    ``czn_cmd``       ``make synth-cmd``    59.8        60,876   16,278     9,690.9
dma    ``czn_dma``       ``make synth-dma``    221.2       99,280   22,681     14,258.8
spm    ``czn_spm``       ``make synth-spm``    32.3        94,024   18,742     107,782.6
opf    ``czn_opf``       ``make synth-opf``    109.0       143,336  39,015     21,698.3
dpe    ``czn_dpe_grid``  ``make synth-dpe``    -205.5      291,445  17,083     35,660.5
acc    ``czn_acc``       ``make synth-acc``    178.9       200,116  32,299     26,163.1
qnt    ``czn_qnt``       ``make synth-qnt``    19.7        226,237  60,236     33,407.6
vpu    ``czn_vpu``       ``make synth-vpu``    -117.5      434,174  74,166     63,367.6
pwr    ``czn_pwr``       ``make synth-pwr``    1,277.4     113      23         15.7
=====  ================  ====================  ==========  =======  =========  ===========

Every unit but dpe and vpu meets 400 MHz in synthesis. The dot-product grid
misses it by 205.5 ps and the vector unit by 117.5 ps, on the paths listed under
timing cases below. The spm
area is mostly its 36 macros (32 of ``fakeram7_256x256`` and 4 of
``fakeram7_64x256``). The top of dpe is ``czn_dpe_grid`` (``SYNTH_UNIT_TOPS``
in the Makefile).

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

A failing path is reported to the unit's designer with its ends, slack and
logic depth (cells between the ends). The clock is not relaxed for it.

====  ==========================  ============================================  ==========  =====
Unit  Start point                 End point                                     Slack (ps)  Depth
====  ==========================  ============================================  ==========  =====
dpe   ``opf_dpe_ctrl[6]`` (port)  ``g_row[1].g_col[2].u_engine.product_s1[3]``  -205.5      32
vpu   ``u_issue.instr_q[0]``      ``u_issue.sreg_q[287]``                       -117.5      40
====  ==========================  ============================================  ==========  =====

The dpe path (``make synth-dpe``) starts after the 500 ps input delay. The
control port then fans out through a 151-load buffer to all engines before the
product decode and a row of full adders. Registering ``opf_dpe_ctrl`` in each
engine, or in each grid row, before it is decoded would take the fan-out off the
path. An earlier version of ``czn_dpe_engine.sv`` failed by 81.7 ps from
``ctrl_s2`` to ``sum_s3`` through a ripple chain of 32 full adders, which the
current carry-select final add no longer shows. The vpu path
(``make synth-vpu``) stays inside the issue stage, from ``instr_q`` to
``sreg_q``.

Not run
-------

These steps of the release check were not run, or did not finish:

* Routing of spm, which stopped on macro pin access as described above.
* Layout of cmd on its current RTL.
* Layout of opf, dpe, acc and vpu. Their RTL is being changed, so they were
  left until it settles. dpe and vpu must also first meet timing in synthesis.
* Synthesis of the whole builds (``make synth``), for lack of time. No layout
  of a whole build was tried, since both are far past 40,000 cells.
* The top-level test on the synthesized netlist, and its start from unknown
  values (X) in the simulator with every control output known after reset.
  Neither has a make target yet.
* The energy figures of the small build (idle power against busy MXFP8 power,
  and MXFP4 energy per MAC against MXFP8). They need activity from a simulation
  of the small build's netlist, which does not exist yet.
