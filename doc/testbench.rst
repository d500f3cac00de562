Testbench
=========

The top-level bench ``tb_top`` (``dv/top``) puts the block between behavioural models of
everything it talks to: an AXI4 DRAM, an AXI4-Lite host, an interrupt sink and a Q-Channel power
controller. The models, an AXI4 protocol checker and a case player sit together in
``czn_tb_env`` (``dv/common``), so unit benches can take the parts they need. A test is a case
directory written by the reference model's generator. The bench loads the case's DRAM image,
plays its host operations, and compares the DRAM image and the completion records with what the
case expects. Nothing the bench compares against comes from the design.

Models
------

.. list-table::
   :header-rows: 1

   * - Module
     - Role
   * - ``czn_tb_axi_dram``
     - AXI4 subordinate over a sparse byte memory (unwritten bytes read 0)
   * - ``czn_tb_axi_chk``
     - AXI4 protocol checker for the block's manager port
   * - ``czn_tb_axil_host``
     - AXI4-Lite host with ``write`` and ``read`` tasks
   * - ``czn_tb_irq_sink``
     - Records the cycles and times at which ``irq_done`` and ``irq_error`` rise and fall
   * - ``czn_tb_qch``
     - Q-Channel controller with ``request_stop`` and ``request_run``
   * - ``czn_tb_case_pkg``
     - Reads a case directory
   * - ``czn_tb_env``
     - Holds the models above and plays a case

DRAM model
~~~~~~~~~~

Every burst waits its latency and then answers. The read latency is counted from the AR
handshake to the first R beat that can be taken, and the write latency from the last W beat
(or the AW, if it comes later) to the B response. Both default to 80 cycles. Responses keep
their order within one ID. With reordering on, each burst gets a random extra delay of less
than half the latency plus 8 cycles, and the next response is drawn at random from the oldest
ready burst of each ID, so a later ID often overtakes an earlier one. With interleaving on,
a burst of another ID may start while one is part-sent, and each R beat is drawn at random
from the bursts in progress, one per ID, so R beats of different IDs are interleaved as AXI4
allows. Beats of one ID always keep their order. Without it a burst is returned whole. The
top-level bench and the DMA bench turn interleaving on.

Backpressure is one percentage. Each cycle AWREADY, WREADY and ARREADY are dropped, and the
next B or R beat is held back, each with that probability and independently. The model takes
up to 64 bursts per direction, and up to 64 W beats ahead of their address.

A case can ask for harsher or more pointed timing, and all of it is off by default. With a
random latency every burst draws its latency from a range in place of the fixed values and the
reordering delay. With stalls, AWREADY, WREADY and ARREADY each drop for runs of 1 to N cycles,
and a channel that is not already stalled starts a run with the given probability in each cycle.
A write delay holds back the B response of every write burst that touches a range, which lets a
case hold one completion record back while the host acts (``irq_done_abort`` holds record 3 for
400 cycles).

Writes land in memory as their beats meet their address, before the B response. A burst that
touches an error range for its direction gets that range's response on every R beat or on its
B, and a write burst in an error range changes no byte at all, not even bytes outside the
range. R data of an error burst is 0xEE in every byte unless the case sets another byte (a
descriptor read that fails then carries whatever descriptor the case wants to see ignored).
Ranges are inclusive at both ends, and
the first range added wins where ranges overlap.

A low ``rst_n`` drops every burst in flight, including W beats held ahead of their address,
and holds every READY and VALID low. Memory contents, error ranges and settings survive it.

.. list-table::
   :header-rows: 1

   * - Task or function
     - Effect
   * - ``write_byte(addr, data)``, ``read_byte(addr)``, ``clear_memory()``
     - Backdoor access
   * - ``load_hex(file)``, ``check_hex(file, checks, mismatches)``
     - Image files in the case format below
   * - ``add_fault(lo, hi, resp, dir)``, ``clear_faults()``
     - Error ranges, with ``resp`` 2 (SLVERR) or 3 (DECERR) and ``dir`` "R", "W" or "RW"
   * - ``set_latency(read, write)``, ``set_backpressure(pct)``, ``set_reorder(on)``,
       ``set_interleave(on)``
     - Settings (backpressure stops at 99 percent)
   * - ``set_random_latency(min, max)``, ``set_stalls(pct, run)``,
       ``add_write_delay(lo, hi, cycles)``, ``set_error_data(byte)``
     - Case timing and error data (above), all cleared by ``clear_options()``
   * - ``reads_outstanding()``, ``writes_outstanding()``
     - Bursts accepted and not yet answered

The counters ``aw_bursts``, ``ar_bursts``, ``b_responses``, ``r_bursts``, ``error_responses``,
``reordered_responses``, ``interleaved_beats`` (beats sent while a burst of another ID was
part-sent), ``dropped_bursts``, ``peak_reads_outstanding`` and
``peak_writes_outstanding`` can be read by the bench. ``protocol_errors`` counts bursts the
model could not serve (a burst type other than INCR, a size wider than the bus, a strobe outside
the beat's lanes, a misplaced WLAST, an unreadable image line).

AXI4 checker
~~~~~~~~~~~~

The checker uses concurrent assertions for the handshake rules: VALID held and the payload
stable until READY, no VALID or READY while ``rst_n`` is low or in the first cycle it is seen
high, at most 16 beats, full-width size, INCR, no burst crossing 4 KiB, and the fixed cache,
lock, protection and QoS values of the interface specification. It also tracks AW lengths
against W beats (WLAST on exactly the last beat, W allowed ahead of AW), R beats against AR
lengths per ID, B only for a write whose data is complete, and at most 16 reads and 16 writes
outstanding.

A case can also set burst watches, which check what a failed job issues after its first error.
A watch names an address range (the job's DRAM range), a direction and a limit. The checker
matches every B and R beat to the burst it answers, and once a burst that starts in the range
gets an error response, it counts the bursts of that direction starting in the range that are
presented later, each in the cycle its VALID is first raised. A burst presented in the cycle
right after the error's handshake is not counted, because the manager could not yet have seen
the response. At the end of the case a watch fails if it counted more than its limit or saw no
error response at all, and the log gives the cycle of the error and of every counted burst.

Host, interrupts and power controller
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``write(addr, data, expected_resp)`` fails the run if the response differs.
``read(addr, data, resp)`` returns both. AW and W start after independent random delays of 0 to
3 cycles, so they come in either order or together, and BREADY and RREADY are raised after a
random delay too. ``random_delays = 0`` makes every channel start at once, and
``write_lead(addr, data, strb, aw_lead, w_lead, resp, ok)`` presents AW and W a given number
of cycles after the first edge. The host also asserts
that the block keeps its READY and VALID outputs low in reset and holds B and R stable until
taken.

The Q-Channel controller moves ``qreq_n`` either on its own clock (7.3 ns, ``+qch_own_clock=1``)
or after a random delay of up to 6 ns, never on an edge of ``clk``. It checks the device side of
the handshake: ``qaccept_n`` falls only while requested and not denied, rises only after
``qreq_n`` has risen, ``qdeny`` rises only while requested and falls only after ``qreq_n`` has
risen, the two are never active together, and the device is in Q_STOPPED during reset. The
controller is reset with the block and then asks for Q_RUN. For the case player it also has the
single steps ``drop_request`` (``qreq_n`` falls inside the current cycle, 0.1 to 1 ns after the
edge), ``wait_answer``, ``continue_after_deny`` and ``request_run``. With ``wake_after`` set to N,
a stopped device whose ``qactive`` has been high for N cycles is run again, which is what a
power controller does when the host reaches for a stopped block.

Case directories
----------------

A case is a directory under ``dv/tests/cases``. Lines starting with ``#`` and blank lines are
ignored, and any other line that cannot be read fails the case. Numbers are hexadecimal without
``0x``, except cycle counts, timeouts, latencies, percentages, seeds and limits, which are
decimal.

.. list-table::
   :header-rows: 1

   * - File
     - Contents
   * - ``meta.txt``
     - ``build small|large``, ``latency N``, ``backpressure PCT``, ``timeout CYCLES``, all four
       required, and the optional settings below
   * - ``dram.hex``
     - ``ADDR DATA``: 40-bit address, 64-byte aligned, and 512-bit data whose bits [7:0] are
       the byte at ADDR
   * - ``expect.hex``
     - ``ADDR DATA MASK``: as above, with a 64-bit mask whose bit i selects byte ADDR+i
   * - ``host.txt``
     - Host operations, played in order (table below)
   * - ``records.txt``
     - ``RING INDEX STATUS SEQ``, one per expected completion record, in any order
   * - ``faults.txt``
     - ``LO HI SLVERR|DECERR R|W|RW``, optional, with LO and HI inclusive
   * - ``rate.txt``
     - Optional rate checks, one window per write to ``PERF_CTRL`` in order, timed by the
       host's reads of ``PERF_CYCLES``: ``span LABEL PAIRS TARGET ALLOWANCE`` (the window
       must end within PAIRS / TARGET + ALLOWANCE cycles), ``report LABEL PAIRS`` (printed
       only) and ``sustained LABEL SHORT LONG TARGET TOLERANCE`` (the difference of two spans
       must reach TARGET less the fraction TOLERANCE). PAIRS counts the unit of the target,
       source pairs for the quantizer and 32-byte AXI beats for the DMA. A case with this file
       runs without the host's random delays and the DRAM model's reordering delay.

.. list-table::
   :header-rows: 1

   * - Operation
     - Meaning
   * - ``W REG DATA``
     - Write, expecting OKAY
   * - ``WE REG DATA RESP``
     - Write, expecting RESP (0 to 3)
   * - ``R REG DATA``
     - Read, expecting OKAY and DATA
   * - ``RM REG DATA MASK``
     - Read, expecting OKAY and DATA in the bits of MASK
   * - ``POLL REG MASK VALUE TIMEOUT``
     - Read until the bits of MASK equal VALUE
   * - ``WAIT CYCLES``
     - Idle
   * - ``WAITIDLE TIMEOUT``
     - Poll STATUS until bit 16 (idle) is set
   * - ``IRQ done|error TIMEOUT``
     - Wait until the interrupt is high
   * - ``WT REG DATA GAP``
     - Write, expecting OKAY, with W presented GAP cycles after AW (before it when negative)
   * - ``QSTOP now N``
     - Let ``qreq_n`` fall N cycles from now
   * - ``QSTOP write N``
     - Let ``qreq_n`` fall N cycles after the cycle in which the next operation, a write, is
       presented (before it when N is negative). The write then goes on in the background.
   * - ``QSTOP fetch N``
     - Let ``qreq_n`` fall N cycles after the last R beat of the next descriptor read (ID 1)
   * - ``QWAIT accept|deny|any TIMEOUT``
     - Wait for the answer to the request and compare it. A denial is followed by Q_CONTINUE.
   * - ``QRUN TIMEOUT``
     - Raise ``qreq_n`` on a stopped block and wait until ``qaccept_n`` is high
   * - ``QWAKE N``
     - Run a stopped block again once ``qactive`` has been high N cycles (0 turns it off)
   * - ``QCHECK LEVELS``
     - Compare ``qaccept_n``, ``qdeny`` and ``qactive`` with three characters 0, 1 or x
   * - ``RESET N``
     - Hold ``rst_n`` low N cycles. The next operation must be a write.

The optional lines of ``meta.txt`` set up the DRAM model and the AXI4 checker for one case.

.. list-table::
   :header-rows: 1

   * - Line
     - Effect
   * - ``seed N``
     - Seeds the DRAM model and the case's host thread with N in place of the run's seed, so
       that the case sees the same timing in every run
   * - ``random_latency MIN MAX``
     - Every burst's latency drawn from MIN to MAX cycles
   * - ``stalls PCT RUN``
     - AWREADY, WREADY and ARREADY stalls of 1 to RUN cycles, each started with probability PCT
   * - ``write_delay LO HI CYCLES``
     - The B response of a write burst that touches LO..HI comes CYCLES later
   * - ``error_data BYTE``
     - Every byte of an R beat with an error response
   * - ``error_bursts LO HI R|W LIMIT``
     - A burst watch of the AXI4 checker on LO..HI (inclusive)

For example, ``POLL 0120 0000ffff 00000004 5000`` waits up to 5,000 cycles for ring 0's CQ_TAIL
to reach 4.

When the host script writes a ring's CQ_HEAD, the bench first copies the records between the
old and the new head out of DRAM, because the design may reuse those slots once the write has
landed. After the last operation the bench compares every masked byte of ``expect.hex``, then
reads CQ_BASE, RING_SIZE and CQ_TAIL of all four rings and decodes the records from the last
CQ_HEAD up to CQ_TAIL of each. Every expected record must be found exactly once, among the
copied records or in the completion queue of its own ring, and any other record is an error. A
slot whose 8 bytes fall in a write error range is skipped, because the specification leaves a
record lost to a completion-write error undefined. A case must check at least one byte or one
record.

Power control and reset in a case
---------------------------------

The Q-Channel operations let a case stop the block at a chosen moment. Take the doorbell race of
review R3: ``QSTOP write -2``, then ``W 110 2``, then ``QWAIT any 3000``. The request falls two
cycles before the doorbell is presented, and the specification leaves the answer to the exact
cycle, so either is allowed. The player then checks that the answer agrees with the port. An
acceptance must leave the write held until the block runs again, so its address is taken after
the answer. A denial of an otherwise idle block must come after the doorbell's address was
taken. Such a case sets ``QWAKE`` first, because an accepted block holds the write until the
controller reacts to ``qactive``. Every answer is printed in the log with its cycle.

``QSTOP fetch N`` times a request from the arrival of a descriptor instead. The pending
completion of review case C4 is reached this way: a SYNC with an interrupt completes at
dispatch, a few cycles after its descriptor arrives, and for small N the request falls before
its record's address goes out on the AXI port. The log gives both cycles.

In ``tb_top`` the player also checks, in every cycle of every case, that no register transfer is taken and no DRAM
transfer is started while ``qaccept_n`` is low, and that ``qactive`` is high in every cycle in
which the host presents AWVALID, WVALID or ARVALID.

``RESET N`` asks the bench to pull ``rst_n`` low between clock edges, which resets the DRAM
model, the host, the checker and the Q-Channel controller too. The DRAM memory survives it. The
player then starts a read of the ID register and the next operation (a write) together, so that
both are presented in the first cycle after the release, and checks that both were, that the
ID read answers correctly, and that ``qaccept_n`` rises on the edge that the interface
specification gives in its section "Power control" (the fifth that sees ``rst_n`` high). The player forgets the ``CQ_HEAD`` it has seen, because the block's is 0 again. A case
must consume (``CQ_HEAD``) the records written before a reset, because the ring registers that
locate them are lost.

Running
-------

Run alone, the bench plays every case named in ``dv/top/cases`` (or ``dv/top_large/cases`` on
the large build) in one simulation, each from its own reset and with the DRAM memory cleared
first. A line holds a case name, followed by ``reset_test`` for a run with a reset in
mid-traffic. ``make test-top`` and ``make test-top_large`` instead start one simulation per line
of the list, in parallel, with ``+case`` and the line's number as the seed. A bench can have a
second list, ``cases_release`` (only ``dv/top_large`` has one), which ``make test`` leaves out.
``make test-release`` runs its lines the same way before a release, with seeds that go on from
the last line of the first list, and reports passes and known failures as ``make test`` does.
A single run is ``make build/test/top_large/run_<case>.result`` whichever list names it. The design starts
from unknown (X) values rather than random ones, because its reset synchronizer would otherwise
start some runs with reset already low and no edge for the flops to see. Control state that the
reset does not clear then shows up as X at a checked output. The plusargs below change what is
run.

.. list-table::
   :header-rows: 1

   * - Plusarg
     - Effect
   * - ``+case=DIR``
     - Run this one case directory instead of the list
   * - ``+reset_test``
     - With ``+case``, run it with a reset in mid-traffic first (below)
   * - ``+cases=FILE``, ``+case_root=DIR``
     - Another case list, and the folder its names are under (default ``dv/tests/cases``)
   * - ``+seed=N``
     - Seeds the bench thread and the DRAM model, and is printed in the PASS line
   * - ``+watchdog=CYCLES``
     - Cycle limit of ``tb_top`` (default 2,000,000)
   * - ``+dram_latency=N``, ``+dram_rd_latency=N``, ``+dram_wr_latency=N``
     - DRAM latency before a case sets its own
   * - ``+dram_backpressure=PCT``, ``+dram_reorder=0|1``, ``+dram_interleave=0|1``
     - DRAM settings (``tb_top`` turns reordering and interleaving on unless told otherwise)
   * - ``+qch_own_clock=1``
     - Q-Channel requests on the controller's own clock

Every error message of the player names its case directory, and the bench ends with a plain
``PASS`` or ``FAIL`` line with its check count, so that a case listed in ``dv/known_failures``
is told apart from the others of the same bench. The top bench compiles the small build from ``dv/top/tb.f`` and the large one from
``dv/top/tb_large.f``, which defines ``CZN_LARGE``. ``dv/top_large`` wraps the large one as a bench
of its own (``tb_top_large``). A case for the other build fails. The
self-test bench ``tb_tbenv`` runs the models against each other and needs no design.

Reset in mid-traffic
--------------------

With ``+reset_test`` the bench starts the case and waits until a write burst is part-sent and a
read is outstanding. It then pulls ``rst_n`` low between clock edges, which also resets the DRAM
model, the host and the checker, and checks that the DRAM model dropped its bursts. The case
stops where it was. During reset the DRAM image is loaded again. At the first edge that sees
``rst_n`` high, the host starts a read of the ID register and the case's first operation
together, and the whole case then runs again and is checked as usual. The bench also checks
that the read's ARVALID (and the first write's AWVALID, when the case starts with a write)
was raised in the first cycle after that edge. A case with no such traffic fails the test.

Self-test
---------

``tb_tbenv`` drives the DRAM model from a small behavioural AXI4 manager that keeps its own
byte image. It checks the read latency to the cycle and the write latency as a lower bound, at
least 32 bursts outstanding in each direction, stalls on AW, W and AR and gaps in R bursts under
backpressure, responses overtaking older IDs with reordering on and never with it off, error
responses by range and direction,
unchanged memory under failed writes, and a reset with bursts in flight followed by traffic in
the first cycle after release. The AXI4-Lite host runs against a small register file in the
bench, with reads and writes from two threads at once, and the Q-Channel controller against a
device that accepts when idle and denies when busy, on both ways of timing the request. Last,
``dv/tests/cases/tbenv_smoke`` is played against the register file, with the bench standing in
for ring 0, and the record and image checks are run again on spoiled copies of the case, which
they must fail.
