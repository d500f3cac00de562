Chaozhou-NPU interface specification
====================================

Chaozhou-NPU is seen by the rest of the SoC through four things: an AXI4-Lite register port,
an AXI4 manager port to DRAM, two interrupt lines and an AMBA Q-Channel. Software writes 64-byte
job descriptors into rings in DRAM and rings a doorbell register. The command unit fetches the
descriptors, holds each one until its semaphores allow it, hands it to one of five engines and,
when the job is done, writes an 8-byte completion record back to DRAM and raises an interrupt.
This document gives everything that is visible at those ports. The numerics of the engines are
in the numerics specification (``specification.rst``).

Builds
------

There are two builds of one RTL source. The top module ``czn_npu`` takes the parameter
``BUILD`` (``czn_pkg::czn_build_e``), and two wrappers without parameters, ``czn_npu_small``
and ``czn_npu_large``, are the synthesis tops.

.. list-table::
   :header-rows: 1

   * - Parameter
     - Large
     - Small
   * - Dot-product grid
     - 8 x 8
     - 4 x 4
   * - MXFP8 or MXFP6 MACs per cycle
     - 2,048
     - 512
   * - Output tile (normal, E2M1 dual mode, sparse)
     - 16 x 16, 32 x 16, 16 x 32
     - 8 x 8, 16 x 8, 8 x 16
   * - Element store
     - 1 MiB, 32 banks of 1,024 x 256 bits
     - 256 KiB, 16 banks of 512 x 256 bits
   * - Scale store
     - 32 KiB, 4 banks of 256 x 256 bits
     - 8 KiB, 4 banks of 64 x 256 bits
   * - AXI4 data width
     - 512
     - 256

Ports
-----

``AXI_DW`` is the AXI4 data width of the build.

.. list-table::
   :header-rows: 1
   :widths: 22 8 10 60

   * - Port
     - Dir
     - Width
     - Description
   * - ``clk``
     - in
     - 1
     - The only clock, 400 MHz.
   * - ``rst_n``
     - in
     - 1
     - Active-low reset, asserted asynchronously, released through a two-flop synchronizer.
   * - ``s_axil_aw*``, ``s_axil_w*``, ``s_axil_b*``
     - 
     - 
     - AXI4-Lite write channels: ``awaddr[15:0]``, ``awprot[2:0]``, ``wdata[31:0]``,
       ``wstrb[3:0]``, ``bresp[1:0]`` with their ``valid`` and ``ready``.
   * - ``s_axil_ar*``, ``s_axil_r*``
     - 
     - 
     - AXI4-Lite read channels: ``araddr[15:0]``, ``arprot[2:0]``, ``rdata[31:0]``,
       ``rresp[1:0]`` with their ``valid`` and ``ready``.
   * - ``m_axi_aw*``, ``m_axi_ar*``
     - out
     - 
     - AXI4 address channels: ``id[3:0]``, ``addr[39:0]``, ``len[7:0]``, ``size[2:0]``,
       ``burst[1:0]``, ``lock``, ``cache[3:0]``, ``prot[2:0]``, ``qos[3:0]``, ``valid``, and
       ``ready`` as an input.
   * - ``m_axi_w*``
     - out
     - 
     - ``wdata[AXI_DW-1:0]``, ``wstrb[AXI_DW/8-1:0]``, ``wlast``, ``wvalid``, ``wready``.
   * - ``m_axi_b*``
     - in
     - 
     - ``bid[3:0]``, ``bresp[1:0]``, ``bvalid``, ``bready``.
   * - ``m_axi_r*``
     - in
     - 
     - ``rid[3:0]``, ``rdata[AXI_DW-1:0]``, ``rresp[1:0]``, ``rlast``, ``rvalid``, ``rready``.
   * - ``irq_done``
     - out
     - 1
     - High while any enabled done bit of ``IRQ_STATUS`` is set.
   * - ``irq_error``
     - out
     - 1
     - High while any enabled error bit of ``IRQ_STATUS`` is set.
   * - ``qreq_n``
     - in
     - 1
     - Q-Channel request, asynchronous to ``clk``.
   * - ``qaccept_n``, ``qdeny``, ``qactive``
     - out
     - 1 each
     - Q-Channel responses and activity.

The manager always uses full-width beats (``size`` is log2 of ``AXI_DW/8``) with byte strobes,
INCR bursts of at most 16 beats that never cross a 4 KiB boundary, ``lock`` 0, ``cache``
``0011``, ``prot`` ``000`` and ``qos`` 0. Job data uses ID 0 in each direction. Descriptor
reads and completion-record writes use ID 1. Responses may come back in any order between the
two IDs and in order within one. Job data and command traffic share the R and B channels, so a
stalled consumer of one ID holds the other back. At most 16 read bursts and 16 write bursts are outstanding at
once, command traffic included, which covers 80 cycles of DRAM latency at full rate.

Reset
-----

The block has one clock domain, so a reset of the domain is a reset of the whole block. While
``rst_n`` is low, and in the cycle in which the synchronized reset is released, every ready and
valid output and both interrupts are low, so no port accepts or starts a transfer. A reset in
mid-traffic abandons every job, every descriptor, every AXI transaction and all register
contents. AXI requires both ends of an interface to share a reset, so ``rst_n`` must also
reset the AXI4 subordinate (interconnect or memory) and the AXI4-Lite manager connected to the
block. A transaction that a peer still holds across the reset is not answered. Nothing is
carried across a reset. The Q-Channel leaves reset stopped and runs at the edge given in Power
control when ``qreq_n`` is high, so a register access in the first cycle after the release is
held until then and served once the block runs.

Registers
---------

Every register is 32 bits wide at a byte offset in the 64 KiB AXI4-Lite space. A read of an
unmapped address, or a write to an unmapped address or to a read-only register, answers
SLVERR and has no effect. A write whose ``wstrb`` is not ``1111`` is refused with SLVERR. A
read of a write-only register answers OKAY with zero. ``awprot`` and ``arprot`` are ignored.
Bits outside the fields listed below (for example ``IRQ_ENABLE`` [31:8], or ``RING_TAIL`` and
``CQ_HEAD`` [31:16]) read as zero and are ignored by a write, except that ``RING_SIZE`` refuses
a value above 15 (see Ring registers).

After reset every writable register, counter and semaphore is zero, and each ring is empty and
not halted (``RING_STATUS`` reads 0x4) with no error recorded. ``PERF_CYCLES`` counts from the
release of reset.

Global registers
~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 10 18 8 64

   * - Offset
     - Name
     - Access
     - Fields
   * - 0x0000
     - ``ID``
     - RO
     - ``0x435A4E31``.
   * - 0x0004
     - ``VERSION``
     - RO
     - ``0x00010000``.
   * - 0x0008
     - ``BUILD``
     - RO
     - [7:0] grid size (8 or 4), [15:8] element banks (32 or 16), [23:16] AXI data width in
       units of 64 bits (8 or 4), [31:24] element store size in units of 16 KiB (64 or 16).
   * - 0x0010
     - ``STATUS``
     - RO
     - [3:0] ring halted, [7:4] ring busy, [12:8] engine busy (load, store, GEMM, quantize,
       vector), [16] idle.
   * - 0x0020
     - ``IRQ_STATUS``
     - RW1C
     - [3:0] done per ring, [7:4] error per ring. Writing 1 clears a bit.
   * - 0x0024
     - ``IRQ_ENABLE``
     - RW
     - Same layout.
   * - 0x0030, 0x0034
     - ``PERF_CYCLES_LO``, ``_HI``
     - RO
     - 64-bit cycle count.
   * - 0x0038, 0x003C
     - ``PERF_BUSY_LO``, ``_HI``
     - RO
     - Cycles in which the grid consumed a block. A block in which either operand is MXINT8
       takes four cycles, and every one of them counts.
   * - 0x0040, 0x0044
     - ``PERF_MACS_LO``, ``_HI``
     - RO
     - MACs issued: per engine 32 for each block and 64 in the E2M1 dual mode. A sparse slot
       counts the MACs of the dense GEMM it stands for, 32 for each of its two block results.
       The count is added in the last cycle of a block, so an MXINT8 block adds all of its
       MACs in its fourth cycle.
   * - 0x0048
     - ``PERF_CTRL``
     - WO
     - [0] write 1 to clear the three counters.
   * - 0x0050
     - ``PWR_STATUS``
     - RO
     - [0] Q-Channel stopped, [1] last request denied, [12:8] clock enables of dma, spm,
       matrix path, quantizer, vector unit.
   * - 0x0080 + 4s
     - ``SEM[s]``
     - RW
     - Semaphore s (0 to 15). A read returns the count (0 to 255). A write adds the signed
       32-bit ``wdata`` to it (see Semaphores).

The counters sample their inputs through a flop, so they lag the events by one cycle. The
64-bit counters are read low word first. A read of the low word latches the high word,
and the following read of the high word returns the latched value, so the pair is consistent.

Ring registers
~~~~~~~~~~~~~~

Ring r (0 to 3) has its registers at ``0x0100 + 0x40*r``.

.. list-table::
   :header-rows: 1
   :widths: 10 18 8 64

   * - Offset
     - Name
     - Access
     - Fields
   * - +0x00
     - ``RING_BASE_LO``
     - RW
     - [31:6] ring base address bits [31:6]. Bits [5:0] read as zero.
   * - +0x04
     - ``RING_BASE_HI``
     - RW
     - [7:0] ring base address bits [39:32].
   * - +0x08
     - ``RING_SIZE``
     - RW
     - [3:0] n, the ring and its completion queue have 2^n entries (n from 0 to 15).
   * - +0x0C
     - ``RING_HEAD``
     - RO
     - [15:0] count of descriptors taken from the ring.
   * - +0x10
     - ``RING_TAIL``
     - RW
     - [15:0] count of descriptors posted by the host (doorbell).
   * - +0x14
     - ``CQ_BASE_LO``
     - RW
     - [31:3] completion queue base bits [31:3].
   * - +0x18
     - ``CQ_BASE_HI``
     - RW
     - [7:0] completion queue base bits [39:32].
   * - +0x1C
     - ``CQ_HEAD``
     - RW
     - [15:0] count of records consumed by the host.
   * - +0x20
     - ``CQ_TAIL``
     - RO
     - [15:0] count of records written and answered by DRAM.
   * - +0x24
     - ``RING_CTRL``
     - WO
     - [0] halt, [1] resume, [2] abort, [15:8] error count expected by resume.
   * - +0x28
     - ``RING_STATUS``
     - RO
     - [0] halted, [1] aborting, [2] empty, [15:8] error count.
   * - +0x2C
     - ``RING_ERROR``
     - RO
     - [15:0] index of the last failed descriptor, [23:16] its status.

All head, tail and count registers are 16-bit counters that wrap. Descriptor number c of a ring
is at ``base + 64 * (c mod 2^n)``. The ring holds ``tail - head`` descriptors (modulo 2^16).

* A write of ``RING_TAIL`` is accepted only if ``tail - head`` stays at most 2^n and the new
  tail is not behind the ring's fetch count, that is ``(tail - head) >= (fetch - head)``
  (modulo 2^16), where ``fetch`` is the number of the next descriptor the unit will read. A
  descriptor whose read has been requested counts as fetched, and the unit requests no read of
  a ring while a write of its tail is being judged. Otherwise the write answers SLVERR and the
  tail keeps its value. A tail write is also refused while the ring is aborting, because the
  abort runs to the tail it recorded. A tail can therefore move back only over descriptors that
  have not been read, and no descriptor past an accepted tail ever runs. The fetch count is not a register:
  it is at most two past the head of the ring and never past the tail.
* ``RING_BASE_*``, ``RING_SIZE`` and ``CQ_BASE_*`` may be written only while the ring is empty
  (tail equal to head, nothing of the ring dispatched or waiting for its record, and no
  descriptor read of the ring outstanding). Otherwise the write answers SLVERR.
* A write of ``CQ_HEAD`` is accepted only if the new value lies between the old ``CQ_HEAD``
  and ``CQ_TAIL`` (modulo 2^16). Otherwise SLVERR.
* ``RING_SIZE`` above 15 answers SLVERR.
* ``RING_CTRL`` takes one action per write. More than one of bits [2:0] set answers SLVERR, and
  none set is accepted with no effect. A resume while the ring is aborting answers SLVERR. An
  abort with nothing between head and tail is accepted and writes no record.

``RING_STATUS.empty`` means that tail equals head and nothing of the ring is in flight.
``STATUS`` ring busy is its complement.

Descriptors
-----------

A descriptor is 64 bytes, aligned to 64 bytes, read little-endian: byte 0 holds bits [7:0] of
64-bit word 0. Words 0 and 1 are common to every type. Words 2 to 7 hold the body of a job.
Reserved fields are ignored.

.. list-table:: Words 0 and 1
   :header-rows: 1
   :widths: 12 14 74

   * - Word
     - Bits
     - Field
   * - 0
     - [3:0]
     - ``opcode``: 1 LOAD, 2 STORE, 3 GEMM, 4 QUANT, 5 VECTOR, 6 SYNC, 7 FENCE. Every other
       value makes the descriptor invalid.
   * - 0
     - [8]
     - ``irq``: set the ring's done bit in ``IRQ_STATUS`` when the record is written.
   * - 1
     - [15:0]
     - ``wait0``
   * - 1
     - [31:16]
     - ``wait1``
   * - 1
     - [47:32]
     - ``signal0``
   * - 1
     - [63:48]
     - ``signal1``

Each of the four semaphore references has ``count`` in bits [7:0], the semaphore index in bits
[11:8] and ``enable`` in bit 15. A disabled reference is ignored. An enabled wait holds the
descriptor until the semaphore is at least ``count``, and ``count`` is subtracted when the
descriptor is dispatched. An enabled signal adds ``count`` when the descriptor completes with
status OK. A count of zero is allowed and has no effect. Two enabled waits on the same
semaphore, or two enabled signals on the same semaphore, make the descriptor invalid (a wait
and a signal on the same semaphore are fine).

SYNC and FENCE
~~~~~~~~~~~~~~

A SYNC descriptor has no engine. It completes with status OK once it is dispatched, and like
every descriptor its signals are added in the cycle its record is issued (three cycles after its
dispatch at the earliest). A FENCE is dispatched only when every earlier descriptor of its
ring has completed (its record has been issued), and then completes like a SYNC. Both take part
in the semaphore rules like any other descriptor.

LOAD and STORE
~~~~~~~~~~~~~~

A LOAD moves data from DRAM to the scratchpad and a STORE moves it back. Both have the same
body.

.. list-table:: LOAD and STORE body
   :header-rows: 1
   :widths: 12 14 74

   * - Word
     - Bits
     - Field
   * - 2
     - [39:0]
     - ``dram_addr``, byte address of the first row in DRAM.
   * - 2
     - [42:40]
     - ``dram_bit_offset``, bit at which a packed row starts in its first byte.
   * - 2
     - [49:48]
     - ``pack``: 0 bytes, 1 FP6, 2 FP4.
   * - 2
     - [50]
     - ``transpose``
   * - 2
     - [52:51]
     - ``elem_size_log2`` of a transposed element: 0, 1 or 2 for 1, 2 or 4 bytes.
   * - 3
     - [23:0]
     - ``spm_addr``, scratchpad byte address of the first row.
   * - 3
     - [47:24]
     - ``row_len``, length of the innermost row in bytes (``pack`` 0) or elements.
   * - 4
     - [15:0], [31:16], [47:32]
     - ``count1``, ``count2``, ``count3``.
   * - 5
     - [31:0], [63:32]
     - ``dram_stride1``, ``dram_stride2``.
   * - 6
     - [31:0]
     - ``dram_stride3``.
   * - 6
     - [55:32]
     - ``spm_stride1``.
   * - 7
     - [23:0], [47:24]
     - ``spm_stride2``, ``spm_stride3``.

The DRAM side is a 4-D tensor. Row (i1, i2, i3), with i1 < ``count1``, i2 < ``count2`` and i3
< ``count3``, starts at ``dram_addr + i1*dram_stride1 + i2*dram_stride2 + i3*dram_stride3``
and its scratchpad copy at ``spm_addr + i1*spm_stride1 + i2*spm_stride2 + i3*spm_stride3``.
Strides are unsigned. Rows are moved with i1 varying fastest. Without packing, both sides may
start at any byte.

The packed modes convert between dense rows in DRAM and the scratchpad layout of the matrix
path. In FP6 mode a DRAM row holds ``row_len`` 6-bit elements packed from the least significant
bit of its first byte upward, starting at bit ``dram_bit_offset`` (0, 2, 4 or 6). In the
scratchpad each element takes one byte, value in bits [5:0] and zero in bits [7:6]. In FP4 mode
a DRAM row holds 4-bit elements from bit 0 or 4, and the scratchpad holds two per byte, element
2j in bits [3:0] of byte j. On load, each scratchpad row is padded with zeros to a whole 32-element
block (32 bytes for FP6, 16 bytes for FP4). A packed store reads only the row's elements and
writes ``ceil(row_len * bits / 8)`` bytes per row, with the pad bits of the last byte zero.
Because AXI write strobes are per byte, a packed store must start each row on a byte boundary.
Bits [7:6] of an FP6 byte in the scratchpad are ignored by a packed store and by the GEMM.

A transposed job moves a 2-D tile of ``count1`` rows by ``row_len`` elements of 1, 2 or 4 bytes
and writes its transpose. For a LOAD, source row i starts at ``dram_addr + i*dram_stride1`` and
element (i, j) lands at ``spm_addr + j*spm_stride1 + i*size``. For a STORE, source row i starts
at ``spm_addr + i*spm_stride1`` and element (i, j) lands at ``dram_addr + j*dram_stride1 +
i*size``. Transposes serve FP32 and BF16 data and scale tables (1-byte elements). Transposing
MX element bytes is never meaningful, because their scales belong to the other axis, so the
other axis of an MX matrix always comes from the quantizer.

The DMA moves a transposed job in tiles. With E elements to an AXI word, a LOAD tile is E
source rows of 4E elements and a STORE tile 4E source rows of E elements, cut from the job
row block by row block and, within a row block, column block by column block. A LOAD reads
each source row segment of a tile as one burst, and a STORE writes each destination column
segment of a tile as one burst, so these bursts are four AXI words long (five when the
segment is not aligned to the AXI word) except at the job's edges, and a segment that crosses
a 4 KiB boundary is split there. The destination is written
tile by tile in that order, and the rate section of the specification gives the shapes for
which a transposed job moves at least half the AXI data rate.

A LOAD or STORE is invalid, and completes with INVALID without any traffic, when any of the
following holds: a count or ``row_len`` is zero, ``pack`` is 3, ``dram_bit_offset`` is not zero without
packing, an FP6 load offset is odd or an FP4 load offset is not 0 or 4, a packed store has a
non-zero offset, a packed job's ``spm_addr`` or scratchpad strides are not multiples of 16
bytes (FP4) or 32 bytes (FP6), a transposed job is packed, has ``elem_size_log2`` 3, or has
``count2`` or ``count3`` other than 1.

An AXI SLVERR or DECERR on any burst of a job fails that job. The DMA stops issuing its bursts
(at most two bursts already queued when the error response arrives still go out), completes
write bursts it has started, waits for every outstanding response of the job, and then
completes it with status SLVERR or DECERR (the first error seen). The contents of
the failed job's destination are undefined. Other jobs and command traffic continue.

GEMM
~~~~

A GEMM computes ``C[m][n] = bias[n] + sum over K blocks of A[m][block] . B[n][block]`` with the
numerics of the numerics specification.

.. list-table:: GEMM body
   :header-rows: 1
   :widths: 12 14 74

   * - Word
     - Bits
     - Field
   * - 2
     - [23:0], [47:24], [63:48]
     - ``a_addr``, ``a_stride``, ``m``
   * - 3
     - [23:0], [47:24], [63:48]
     - ``b_addr``, ``b_stride``, ``n``
   * - 4
     - [23:0], [47:24], [63:48]
     - ``a_scale_addr``, ``a_scale_stride``, ``k``
   * - 5
     - [23:0], [47:24]
     - ``b_scale_addr``, ``b_scale_stride``
   * - 5
     - [50:48], [53:51]
     - ``fmt_a``, ``fmt_b``: 0 E4M3, 1 E5M2, 2 E2M3, 3 E3M2, 4 E2M1, 5 MXINT8.
   * - 5
     - [54], [55], [56]
     - ``out_bf16``, ``bias_en``, ``sparse``
   * - 6
     - [23:0], [47:24]
     - ``c_addr``, ``c_stride``
   * - 7
     - [23:0], [47:24]
     - ``bias_addr``, ``meta_addr``
   * - 7
     - [63:48]
     - ``meta_stride``, in units of 128 bytes.

A is M x K and B is N x K, both with K contiguous, so B holds the transpose of the usual K x N
operand. Element (m, k) of A is the byte at ``a_addr + m*a_stride + k`` for 8-bit and 6-bit
formats, and nibble ``k mod 2`` of the byte at ``a_addr + m*a_stride + k/2`` for E2M1. B is laid
out the same way with n. The scale of row m in K block kb is the byte at ``a_scale_addr +
kb*a_scale_stride + m``, so one scale word holds one K block of 32 consecutive rows (the scale
store layout below). Output element (m, n) is FP32 at ``c_addr + m*c_stride + 4n``, or BF16 at
``c_addr + m*c_stride + 2n``. With ``bias_en``, bias[n] is the FP32 word at ``bias_addr + 4n``.

A GEMM is invalid when ``fmt_a`` or ``fmt_b`` is 6 or 7, when M, N or K is zero, when
``a_addr``, ``a_stride``, ``b_addr``, ``b_stride``, a scale address or a scale stride is not a
multiple of 32, when ``c_addr`` or ``c_stride`` is not a multiple of the output element size
(4 or 2 bytes), or, with ``bias_en`` set, when ``bias_addr`` is not a multiple of 4. Without
``bias_en`` the bias field is ignored.

A GEMM reads A, B, the metadata and the bias in the element store and the scales in the scale
store, and its addresses alias within that store (an element address that runs past the end of
the element store wraps to its start). C must not overlap anything the same GEMM reads. The
outputs a GEMM writes where it does are undefined, because the operand fetch may read an input
before or after the accumulator writes over it.

Sparse B operand
^^^^^^^^^^^^^^^^

With ``sparse`` set, B is 2:4 sparse along K. In every group of four consecutive K positions of
a B row two elements are kept, and a metadata word records which ones. A is always dense. The
numerics specification gives the result of a sparse block in its section "2:4 structured
sparsity".

A compressed block holds the 16 kept elements of one 32-element K block in position order, two
per group. Row n of B holds ``ceil(K/32)`` compressed blocks, so it is half as long as a dense
row. Kept element e (0 to 15) of block kb is the byte at ``b_addr + n*b_stride + 16*kb + e`` for
8-bit and 6-bit formats, and nibble ``e mod 2`` of the byte at ``b_addr + n*b_stride + 8*kb +
e/2`` for E2M1. A compressed block therefore takes 16 bytes, or 8 bytes in E2M1. The alignment
rules of ``b_addr`` and ``b_stride`` stay those of a dense B. B scales are stored and read
exactly as in a dense GEMM, one per row and K block at ``b_scale_addr + kb*b_scale_stride + n``.

The metadata word of a compressed block is 32 bits, stored little-endian. Bits [2e+1:2e] hold
p_e, the position (0 to 3) of kept element e within its group g = e/2, so kept element e comes
from K position ``32*kb + 4*(e/2) + p_e``. For example, the word 0x4444448D keeps positions 1
and 3 of group 0 (nibble 0xD), positions 4 and 6 of group 1 (nibble 0x8), and the first two
positions of groups 2 to 7 (nibble 0x4).

Metadata words are kept in the element store in groups of 32 B rows, with the K blocks of a
group next to each other. The word of row n in K block kb is at

    meta_addr + (n/32) * meta_stride * 128 + 128*kb + 4*(n mod 32)

so one K block of one group is 128 bytes, four whole scratchpad words, and a group takes
``meta_stride * 128`` bytes. ``meta_addr`` is a multiple of 256 and ``meta_stride`` is even, so
K blocks 2i and 2i + 1 of a group are one aligned 256-byte window, which the large build reads
with one eight-word request. For example, with N = 40, K = 96 (three K blocks), ``meta_addr`` =
0x8000 and the smallest legal ``meta_stride`` of 4, rows 0 to 31 use 0x8000 to 0x817F (0x8180
to 0x81FF stay unused) and rows 32 to 39 use the first 32 bytes of each 128-byte block from
0x8200 to 0x837F. The word of row 37 in K block 2 is at 0x8000 + 512 + 256 + 20 = 0x8314.

We chose this layout because the quantizer writes metadata four whole words at a time, pad rows
of a last partial group included. With the rows of a group kept together and at least 128 bytes
of stride for every K block, those pad rows land inside their own group. If all rows of one K
block were stored together instead, the pad rows of the last group would overwrite the first
rows of the next K block whenever N is not a multiple of 32.

A GEMM with ``sparse`` set is also invalid when ``meta_addr`` is not a multiple of 256, when
``meta_addr`` is in the scale store (bit 20 set), when ``meta_stride`` is odd, or when
``meta_stride`` is less than ``ceil(K/32)``. Without ``sparse`` the metadata fields are ignored.

QUANT
~~~~~

A QUANT reads an M x N FP32 or BF16 matrix and writes it in MX along rows, along columns, or
both in one pass.

.. list-table:: QUANT body
   :header-rows: 1
   :widths: 12 14 74

   * - Word
     - Bits
     - Field
   * - 2
     - [23:0], [47:24], [63:48]
     - ``src_addr``, ``src_stride``, ``m``
   * - 3
     - [23:0], [47:24], [63:48]
     - ``row_addr``, ``row_stride``, ``n``
   * - 4
     - [23:0], [47:24]
     - ``row_scale_addr``, ``row_scale_stride``
   * - 4
     - [48], [51:49], [52], [53], [54]
     - ``src_bf16``, ``fmt``, ``row_en``, ``col_en``, ``prune``
   * - 5
     - [23:0], [47:24]
     - ``col_addr``, ``col_stride``
   * - 6
     - [23:0], [47:24]
     - ``col_scale_addr``, ``col_scale_stride``
   * - 7
     - [23:0], [39:24]
     - ``meta_addr``, ``meta_stride`` in units of 128 bytes.

Source element (m, n) is at ``src_addr + m*src_stride + 4n`` (or ``2n`` for BF16). The row
output is stored [M][N]: element (m, n) at ``row_addr + m*row_stride + n`` (E2M1: nibble
``n mod 2`` of byte ``n/2``) and the scale of block (m, n/32) at ``row_scale_addr +
(n/32)*row_scale_stride + m``. The column output is stored transposed, [N][M]: element (m, n)
at ``col_addr + n*col_stride + m`` and the scale of block (m/32, n) at ``col_scale_addr +
(m/32)*col_scale_stride + n``. Both outputs are therefore K-contiguous for a later GEMM. Output
rows are padded with zero elements to whole blocks, so the row output writes
``ceil(N/32)*32`` elements per row for rows m < M. A scale word always holds 32 rows, and the
scales of rows past M (or of columns past N for the column output) in the last word are written
as 0x00. Source and destinations must not overlap. A QUANT is invalid when ``fmt`` is 6 or 7,
when M or N is zero, when ``src_addr`` or ``src_stride`` is not a multiple of 64 bytes, or when
an enabled output has an element or scale address or stride that is not a multiple of 32 bytes,
an element address in the scale store (bit 20 set) or a scale address in the element store (bit
20 clear). A QUANT that passes these checks with neither ``row_en`` nor ``col_en`` set completes
OK without any access. Each output stays in the store its start address names, and its
addresses alias within that store. The row and column outputs, elements and scales, must not
overlap each other or the source, and the bytes where they do are undefined. E2M1 blocks are
written as 16-byte halves of a word.

The blocks of one output are written in no fixed order, so bytes that one output writes more
than once (an output that overlaps itself, for example with a zero stride or by aliasing) are
undefined. Every write of a QUANT on a write port is granted before any write of the next QUANT
on that port.

Pruning
^^^^^^^

With ``prune`` set, the quantizer prunes its source 2:4 along rows and then quantizes the pruned
tile, so every enabled output sees the same pruned values. The numerics specification gives the
pruning rule in its section "Quantization".

The row output is written compressed, laid out as a sparse B operand with m in place of n. Kept
element e of block kb of row m is the byte at ``row_addr + m*row_stride + 16*kb + e``, or nibble
``e mod 2`` of the byte at ``row_addr + m*row_stride + 8*kb + e/2`` in E2M1. Rows m < M are
written, each padded to ``ceil(N/32)`` whole compressed blocks, and the row scales are written as
without pruning. The metadata word of row m in K block kb is written at ``meta_addr +
(m/32)*meta_stride*128 + 128*kb + 4*(m mod 32)``, with the two positions of every group in
increasing order. Metadata goes out as four whole scratchpad words for every group of 32 rows
and K block. Rows past M in the last group get 0x44444444, the metadata of a zero row (positions
0 and 1 of every group). A later GEMM can therefore take the row output, its scales and its
metadata as a sparse B operand with the same ``meta_addr`` and ``meta_stride``.

The column output, alone or beside the row output, is the dense quantization of the pruned tile
in the usual column layout, and it has no metadata. A single pass with both outputs writes
exactly the bytes of a pruned row pass followed by a pruned column pass. The row port writes
each compressed block masked to its part of a word and then the tile's four metadata words, and
the performance document gives the rate of a pruning QUANT in its section "Quantizer".

A QUANT with ``prune`` and ``row_en`` set is also invalid when ``meta_addr`` is not a multiple of
256, when ``meta_addr`` is in the scale store (bit 20 set), when ``meta_stride`` is odd, or when
``meta_stride`` is less than ``ceil(N/32)``, the same rules as for a sparse GEMM, so that the
output can be read by one. The metadata fields are ignored without ``prune`` and when ``row_en`` is clear.
Metadata must not overlap the source or the other outputs, and the bytes where it does are
undefined.

VECTOR
~~~~~~

.. list-table:: VECTOR body
   :header-rows: 1
   :widths: 12 14 74

   * - Word
     - Bits
     - Field
   * - 2
     - [0]
     - ``load``: 1 program load, 0 run.
   * - 2
     - [25:16]
     - ``pm_addr``, program memory address (load destination or start address).
   * - 2
     - [47:32]
     - ``count``, instructions to load.
   * - 3
     - [23:0]
     - ``ucode_addr``, scratchpad address of the program (32-byte aligned).
   * - 4 to 7
     - 32 bits each
     - ``param[0]`` to ``param[7]``, loaded into scalar registers s0 to s7 for a run.

A program load copies ``count`` 64-bit instructions, four per scratchpad word with instruction
i in bits [64i+63:64i], into the program memory from ``pm_addr``. A run starts at ``pm_addr``.
The instruction set is given with the vector unit.

Completion
----------

Each ring has a completion queue of 2^n records of 8 bytes at ``CQ_BASE``. A record is written
at ``CQ_BASE + 8*(c mod 2^n)``, where c counts the ring's records, in completion order.

.. list-table:: Completion record
   :header-rows: 1
   :widths: 14 86

   * - Bits
     - Field
   * - [15:0]
     - ``index``, the descriptor's count modulo 2^16 (its slot is ``index mod 2^n``).
   * - [23:16]
     - ``status``
   * - [25:24]
     - ``ring``
   * - [63:32]
     - ``seq``, a 32-bit count of descriptors taken from the ring, the descriptor's own number.

A record slot is reserved before a descriptor is taken from the ring (dispatched, failed at the
head, or aborted). The ring takes nothing while its reserved slots plus the records written
but not yet consumed (``CQ_TAIL - CQ_HEAD``) equal 2^n. A record is therefore never overwritten
before the host has consumed it, and a host that stops reading records only stalls its own ring.

Descriptors of one ring dispatch in ring order and may complete in any order. Completions of
the whole block are serialized, at most one per cycle, taken round-robin from the five engines
and from the descriptors that complete at the head (SYNC, FENCE, failures and aborts). When a descriptor completes with status
OK its signals are added in the same cycle as its record is issued. The ring's done bit in
``IRQ_STATUS`` is set when the record's write response returns OKAY, if the descriptor's
``irq`` bit is set. ``CQ_TAIL`` advances at the same time. A descriptor whose read failed, and
an aborted descriptor that had not been read, set no done bit, because their ``irq`` bit is not
known.

.. list-table:: Status codes
   :header-rows: 1
   :widths: 10 20 70

   * - Code
     - Name
     - Meaning
   * - 0x00
     - OK
     - The job ran and its results are visible.
   * - 0x01
     - INVALID
     - Bad opcode, a semaphore named twice, or body fields broken as listed per type.
   * - 0x02
     - SLVERR
     - A burst of the job got SLVERR.
   * - 0x03
     - DECERR
     - A burst of the job got DECERR.
   * - 0x04
     - FETCH_SLVERR
     - The descriptor's own fetch got SLVERR. The descriptor did not run.
   * - 0x05
     - FETCH_DECERR
     - The descriptor's own fetch got DECERR.
   * - 0x06
     - SEM_OVERFLOW
     - A signal would have taken a semaphore past 255. No signal of the descriptor was applied.
   * - 0x07
     - VPU_FAULT
     - The vector unit met an illegal instruction or an out-of-range address.
   * - 0x08
     - ABORTED
     - The descriptor was aborted by the host without running.
   * - 0x09
     - CQ_SLVERR
     - The record's own write got SLVERR (seen only in ``RING_ERROR``).
   * - 0x0A
     - CQ_DECERR
     - The record's own write got DECERR (seen only in ``RING_ERROR``).

Dispatch
--------

Each ring keeps up to two descriptors prefetched, so dispatch does not wait for DRAM latency.
Every descriptor is read with a burst of its own (two beats on the small build, one on the
large), so an AXI error belongs to exactly one descriptor. A halted ring still prefetches up to
two descriptors. An aborting ring requests no further descriptor read from the cycle after its
abort is accepted, and reads it requested before then complete as usual.
A ring's head-of-line descriptor is ready when it has been fetched, its waits are satisfied
(each waited semaphore is at least its count), its engine's two-entry job queue has room, it is
not a FENCE with earlier descriptors outstanding, a completion record slot is free, and the
ring is not halted. Each cycle the ready ring with the lowest number is dispatched, so ring 0
has the highest priority. At most one descriptor is dispatched per cycle.

An engine takes the next job out of its queue when it can accept it, which may be while an
earlier job still runs. How many jobs are taken ahead in this way, and so how far ``RING_HEAD``
runs ahead of the job that is running, is left to the implementation. Software must judge a job
done by its completion record, never by ``RING_HEAD``.

Semaphores
----------

There are sixteen 8-bit semaphores. Each has one update per cycle, computed from the sum of
what meets on it in that cycle: ``new = old - dispatch wait + completion signal + host delta``.

* The dispatch check uses the old value. A dispatch in the same cycle as a completion signal
  does not see the signal.
* A completion whose signals would take any semaphore past 255 completes with SEM_OVERFLOW
  and applies none of its signals. The check adds the signal to the value at the start of the
  cycle and does not subtract a dispatch wait of the same cycle, so it errs on the safe side.
* A host write of ``SEM[s]`` is refused with SLVERR, and has no effect, if ``new`` would leave
  0 to 255 with the hardware terms of the same cycle included. Hardware updates take
  precedence in this way, so a semaphore never wraps.

A host write of ``SEM[s]`` is checked and applied one cycle after the register port performs
it, the port performing a write in the first cycle in which it holds both the address and the
data and its B slot is free. The check in that later cycle uses the value at the start of the
cycle together with that cycle's dispatch wait and completion signal, as above. For example,
with ``SEM[3]`` at 1, a write of -1 is refused if a descriptor waiting 1 on ``SEM[3]`` is
dispatched in the cycle of the check. If the descriptor is not ready until a cycle later, the
write is taken and the descriptor waits until the host adds another count. The B response of
the write is offered in the cycle after the check, one cycle later than that of any other
register, and a read whose address is accepted after the response sees the new value. A read
of the same ``SEM[s]`` whose address is accepted before the response may return the value
before or after the write. Until its response is taken the write is a register
transaction part-way for the Q-Channel. A write with a partial ``wstrb`` or at a byte offset
in the semaphore range is refused with SLVERR without this delay, like any other refused write.

Errors, halt, resume and abort
------------------------------

A descriptor that completes with any status other than OK or ABORTED halts its ring, and so
does an AXI error on a completion record's write. Each such event increments the ring's 8-bit
error count, records the descriptor's index and status in ``RING_ERROR``, and sets the ring's
error bit in ``IRQ_STATUS``. A halted ring dispatches nothing, from the cycle after the failing
completion on, so a FENCE behind a failed descriptor never runs before the host has acted. Jobs
it had already dispatched run to completion, and their records are written as usual. A later error of such a job counts
again.

The host can halt any ring by writing ``RING_CTRL.halt``. The halt takes effect before the
ring's next dispatch. A dispatch decided in the same cycle as the write goes ahead, and nothing
after it. Halting a ring whose producer failed on another ring lets the host clear work
stranded behind that producer.

A resume write is accepted only while the ring is halted, not aborting, and if
``RING_CTRL[15:8]`` equals the ring's current error count. Otherwise it answers SLVERR and the
ring stays halted. An error that lands on the ring in the same cycle as the resume also makes it
SLVERR. A second
error that arrives after the host read the registers but before its resume therefore keeps the
ring halted until the host has seen it. Resume continues at the current head, which is the
descriptor after the failed one, since a failed descriptor has already been taken.

An abort write is accepted only while the ring is halted (otherwise SLVERR). Every descriptor
from the head up to the tail as it was when the abort was accepted completes with ABORTED, in
ring order, each with its own record, without running and without touching semaphores.
``RING_STATUS.aborting`` is set while this happens. The ring stays halted afterwards.

A descriptor whose fetch gets an AXI error keeps that error in its prefetch slot. When it
reaches the head of the ring it is taken and completes with FETCH_SLVERR or FETCH_DECERR, and
the ring halts. Earlier descriptors of the ring are not affected, and resume continues with the
following descriptor. A descriptor with an invalid opcode or a semaphore named twice is taken
at the head, without waiting on its semaphores or a fence, and completes with INVALID in the
same way. Like every descriptor it still needs a free record slot and an unhalted ring. A
descriptor aborted while its fetch had failed completes with ABORTED. Body fields are checked by the engine,
which completes the job with INVALID without doing any work.

When the record write of a completion gets an AXI error, the record is lost. The ring halts,
``RING_ERROR`` holds the descriptor index with CQ_SLVERR or CQ_DECERR, the done interrupt is not
raised for it, and ``CQ_TAIL`` still advances past the slot, whose contents are undefined.
When a failed job's own record also fails, the error count goes up twice and ``RING_ERROR``
ends with the CQ status.

Scratchpad address map
----------------------

Engines address the scratchpad with 24-bit byte addresses. Elements and scales are stored
apart, in 256-bit words.

.. list-table::
   :header-rows: 1

   * - Range
     - Store
     - Large
     - Small
   * - from 0x000000
     - Elements, word w in bank ``w mod banks``
     - 1 MiB, 32 banks
     - 256 KiB, 16 banks
   * - from 0x100000
     - Scales, word w in bank ``w mod 4``
     - 32 KiB
     - 8 KiB

Address bits above the size of each store are ignored, so addresses alias within a store.
Scales of an MX matrix are stored K-block-major: the scale of row r in K block k is at
``scale base + k * scale stride + r``, with the base and stride multiples of 32 bytes. Scales
that software keeps row-major in DRAM are loaded with a 1-byte transposed LOAD.

Scratchpad arbitration
~~~~~~~~~~~~~~~~~~~~~~

Eleven client ports reach the stores. A request names its first word and covers consecutive
words from there, one word per bank, and it is aligned to its port's width, so the banks it
uses follow from its address and word enables. Element words go to bank ``w mod banks`` and
scale words to scale bank ``w mod 4`` (Scratchpad address map). The order of the table is the
order of turns.

.. list-table::
   :header-rows: 1
   :widths: 6 22 10 12 12 38

   * - Turn
     - Port (signal prefix)
     - Access
     - Words, large
     - Words, small
     - Store
   * - 0
     - DMA write (``dma_wr``)
     - write
     - 2
     - 1
     - either
   * - 1
     - DMA read (``dma_rd``)
     - read
     - 2
     - 1
     - either
   * - 2
     - Operand fetch A (``opf_a``)
     - read
     - 8
     - 4
     - elements
   * - 3
     - Operand fetch B (``opf_b``)
     - read
     - 8
     - 4
     - elements (rows, metadata and the bias row)
   * - 4
     - Accumulator write (``acc_wr``)
     - write
     - 2
     - 1
     - elements
   * - 5
     - Quantizer read (``qnt_rd``)
     - read
     - 2
     - 2
     - elements
   * - 6
     - Quantizer row write (``qnt_row_wr``)
     - write
     - 1, and a scale word
     - 1, and a scale word
     - elements, scale word in the scale store
   * - 7
     - Quantizer column write (``qnt_col_wr``)
     - write
     - 1, and a scale word
     - 1, and a scale word
     - elements, scale word in the scale store
   * - 8
     - Vector unit read (``vpu_rd``)
     - read
     - 4
     - 4
     - either
   * - 9
     - Vector unit write (``vpu_wr``)
     - write
     - 4
     - 4
     - either
   * - 10
     - Operand fetch S (``opf_s``)
     - read
     - 1
     - 1
     - scales

The S port carries every A and B scale of a GEMM, so the A and B ports read only element words.
In a sparse GEMM the B port reads the compressed B rows, the metadata and the bias row. The
operand fetch takes a sparse GEMM in chunks of twice the K blocks of a dense one (16 on the
large build, 8 on the small one), so each compressed row of a chunk is one read of the whole
port width, and a large sparse tile needs 32 row reads and 8 metadata reads on the B port and
32 reads on the A port in every 64 grid cycles. One
metadata read covers two consecutive K blocks of one 32-row group on the large build (eight
words) and one K block on the small build (four words). A sparse tile has 4G columns, so its B
scales take one scale word per K block on the large build and half a scale word on the small
build.
Each port has the signals ``<prefix>_spm_req_valid``, ``spm_<prefix>_req_ready``,
``<prefix>_spm_req`` (write flag and word address), ``<prefix>_spm_req_word_en`` (not on the S
port), write data and byte masks on write ports, ``spm_<prefix>_grant``, and on read ports
``spm_<prefix>_rsp_valid`` and ``spm_<prefix>_rsp_rdata``.

Every port enters the scratchpad through a two-entry request queue. A request is pushed in a
cycle in which the client's ``*_req_valid`` and the queue's ``*_req_ready`` are both high. The
ready is a register that is high while the queue has room, so it falls only in the cycle after
a push fills the queue, and a client can push one request every cycle as long as its requests
are granted one per cycle. The arbiter sees only the request at the head of each queue. A
request is therefore never granted in the cycle of its push, and the requests of one port are
granted in the order of their pushes.

In the cycle after a request is granted, its port's ``*_grant`` pulse is high for one cycle.
Clients count their outstanding accesses with it: a job that writes completes once its last
write has been granted, and the vector unit keeps the order of its own loads and stores with
it. Read data returns on ``*_rsp_valid`` exactly four cycles after the grant, three after the
pulse, in push order, and is never refused. It holds the word as it stood when the read was
granted, with every write granted in an earlier cycle included. For example, a request pushed in cycle 10 into an
empty queue with nothing else running is granted in cycle 11, pulses in cycle 12 and returns
its data in cycle 15.

Each cycle one arbiter grants a set of head requests whose banks do not overlap. A rotating
pointer gives each port a turn in the order above. The pointer moves on when the turn holder is
granted or has no head request, and otherwise stays, so a turn can last more than one cycle. A
turn holder that is refused in the first cycle of its turn is promoted for the rest of the turn.

The operand fetch drives an urgency level for each of its three ports. A port is urgent while
its oldest request that has been pushed but not yet granted fills the staging buffer that the
grid starts on next, and the grid either stands idle or has fewer than ``URGENT_CYCLES`` issues
left in its current chunk. ``URGENT_CYCLES`` is 8 on both builds, well under the 19 (large) and
11 (small) grid cycles by which a fill that is granted at once ends before its buffer is needed. The level comes
from a register of the operand fetch, and the scratchpad registers it again, so a change takes
effect two cycles after the cycle that caused it and can outlast the grant of the request that
raised it by as much. The scratchpad applies it to whatever request of that port is at the
head of its queue. An urgent operand port takes precedence on a shared bank, because a grid
cycle that is lost cannot be made up. While the operand fetch is ahead of the grid its ports
rank like any other, so the DMA keeps its rate.

In every cycle the ports are ranked in a strict total order: first by class, then by distance
from the pointer, the turn holder nearest and then the ports after it in the order of turns. A
port takes the first class of this table that applies to it, so an urgent operand port that
holds the turn, or has aged, is in class 1.

.. list-table::
   :header-rows: 1
   :widths: 10 90

   * - Class
     - Ports
   * - 0
     - The turn holder, once promoted
   * - 1
     - Urgent operand fetch ports
   * - 2
     - The turn holder, not yet promoted
   * - 3
     - Ports whose head request has been refused for two cycles or more (the age limit)
   * - 4
     - Every other port

A port's age counts the cycles in which its head request is refused. It clears when the head is
granted, so a request refused in its first two cycles at the head joins class 3 in its third.
Cycles spent behind another request in the queue do not count.

The turn holder and the urgent operand ports claim their banks whenever they have a head request,
so their banks are reserved for them even while they wait. Any other port claims its banks only
when none of them is held. A port that the turn holder already blocks (the holder ranks ahead of
it and meets one of its banks) claims nothing, so it cannot keep out a port behind it that the
holder does not meet. A head request is granted when none of its banks is held by the
second cycle of a read-modify-write and no port ranked ahead of it claims one of its banks.
Because the order is total, a bank with a waiting head request stays idle only when that bank is
held, when another bank of the same request is held, or when a port ranked ahead of the request
claims one of its banks. So in every cycle in which some head request has no held bank and none
of its banks is claimed by a port ranked ahead of it, at least one request is granted. In
particular, when no urgent head has a held bank, a cycle in which some head has no held bank and
does not meet the turn holder's banks grants at least one request. An urgent head whose bank is
held can leave every bank it meets idle for that one cycle.

For example, let operand port A ask for banks 0 to 7 in every cycle and the DMA write port for
bank 0, both with whole byte masks and nothing else running. While A is urgent, A is granted in
every cycle in which the DMA write port is neither promoted nor the turn holder; when the
pointer reaches the DMA write port, it is refused in the first cycle of its turn, promoted, and
granted in the next. While A is not urgent, the two rank by class and distance, and a port that
has waited two cycles ranks ahead of the other.

A read-modify-write (a write with a partial byte mask) holds its bank for a second cycle, in
which nothing else is granted on it. Only the banks whose words have a partial mask are held,
never a quantizer writer's scale bank, whose word is always whole. Because urgent operand ports
claim their banks even while one is held, a chain of read-modify-writes on alternate banks
cannot keep an urgent port out. A read-modify-write may be granted on a bank that the next
turn holder needs, whether it comes from the turn holder or from a port ranked after it. The
next turn holder then waits in the first cycle of its turn.

The two quantizer write ports carry one element word and, beside it, an optional whole scale
word with its own address in the scale store. The arbiter sees the element bank and the scale
bank as one set, so both words are granted in the same cycle. The quantizer sends each tile's
scale word beside one of that tile's blocks (the last row block, or the first column block), so
a tile of whole-word blocks costs its write port one cycle per block when nothing else meets it
on its banks. E2M1 blocks are half words, so each is a read-modify-write that holds its bank a
second cycle, and a tile whose blocks share one bank (dense outputs with a power-of-two row
stride) runs at one block every two cycles.

A head request waits at most 21 cycles and is granted at the latest in the 22nd cycle at the
head. The bound is 2 x 11 - 1, because a turn lasts at most two cycles. In its first cycle the
turn holder's banks are reserved against every port ranked after it, and the ports that may
rank ahead of an unpromoted holder are urgent operand ports, which only read and never hold a
bank. In its second cycle the holder ranks first and none of its banks is held, since a
read-modify-write holds a bank one extra cycle only. A request that just misses its turn waits
at most two cycles for each of the ten other ports and one cycle of its own turn. A request
pushed behind another waits for that one first, so from its push a request is granted within
43 cycles. After a reset the pointer is at the DMA write port, and no port is promoted, aged or
urgent. ``make formal-spm_arb`` proves both bounds, the total order and the rule for idle
banks by k-induction, and the same properties are asserted in every simulation.

Ordering
--------

Within a ring, descriptors are dispatched in ring order. Between jobs, order exists only
through semaphores and fences. Two jobs that touch the same scratchpad or DRAM bytes without a
semaphore or fence between them have an undefined outcome at those bytes. A job's completion
is reported only after its last write is visible: granted in the scratchpad, or answered on the
B channel in DRAM. A scratchpad write granted in one cycle is seen by every access granted
later. Where two ports meet on the same word in one cycle, the order is free.

The table lists every place where two requests can meet on one resource.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Requests
     - Outcome
   * - Dispatch wait, completion signal and host delta on one semaphore in one cycle
     - One combined update. The dispatch check uses the old value, an overflowing completion
       fails with SEM_OVERFLOW, and a host delta that would leave the range is refused.
   * - Two completions in one cycle
     - Cannot happen: completions are serialized, one per cycle.
   * - Host halt and a dispatch of the same ring in one cycle
     - The dispatch goes ahead and the ring halts after it.
   * - Host resume and a new error of the ring
     - The error wins if it has incremented the count before the resume is checked, and the
       resume is refused.
   * - Several errors of one ring in one cycle (a completion record's write error, a job
       completing with an error, a head failure)
     - Each counts, and ``RING_ERROR`` records the record's write error if there is one, else
       the job's error, else the head failure.
   * - Doorbell write and a Q-Channel request
     - The register port closes to new transfers first, transfers part-way finish, and idle is
       judged a cycle later, so the doorbell counts.
   * - Host clear and a set of the same ``IRQ_STATUS`` bit in one cycle
     - The set wins.
   * - ``CQ_HEAD`` write and a record write of the same ring
     - Both take effect. The reservation uses the value after the write from the next cycle.
   * - Read of ``SEM[s]`` while a host write of it awaits its response
     - Free: the read returns the value before or after the write.
   * - Host write of ring configuration while the ring is busy
     - Refused with SLVERR.
   * - Two scratchpad ports on one word in one cycle
     - Both are served, in a free order.
   * - Bytes that one LOAD, STORE or GEMM writes more than once (rows or C rows that overlap)
     - Undefined at those bytes.
   * - Two writes of one QUANT output
     - Free order. Their bytes are disjoint (the two E2M1 halves of a word are merged in the
       bank), and bytes that one output writes twice are undefined.
   * - A vector unit load after its own store to the same word
     - The load waits until every earlier store of the vector unit is granted.
   * - A vector unit store after its own load of the same word
     - The store waits until every earlier load of the vector unit is granted.
   * - Two jobs on the same bytes without a semaphore
     - Undefined at those bytes.

Power control
-------------

The Q-Channel lets a power controller stop the block's clock. The block drives ``qactive`` from
a flop while it has work, and also, combinationally, while the host presents an AXI4-Lite
request, so the controller can wake it. Work given by a register write shows in ``qactive``
from the second cycle after the write's B response is offered. For example, a doorbell whose
response is offered in cycle 10 raises ``qactive`` in cycle 12. A stop request that arrives in
between is still judged with the doorbell counted (see below), so no work is lost. When
``qreq_n`` falls (after its two-flop synchronizer), the block first closes the AXI4-Lite port
to new transfers and waits until no register transaction is part-way (an address without its
data, or a response not yet taken). One cycle later it judges idle, so a doorbell that has just
landed counts. Idle means that every ring is empty, no job is dispatched or running, no
completion is pending (from a job's end or a SYNC's dispatch until its record's response,
signals and interrupt status are done), no unit is busy or has a request waiting, and no AXI
transaction is outstanding. If idle, the block accepts (``qaccept_n`` low) and stops. Otherwise
it denies (``qdeny`` high), reopens the register port at once, and goes on. While stopped, the
command unit fetches nothing and the register port accepts nothing. Raising ``qreq_n`` again
runs the block. ``qaccept_n`` and ``qdeny`` come straight from flops. At the earliest the
answer comes on the fifth rising edge of ``clk`` that samples ``qreq_n`` low, counting the edge
that first samples it low as the first.

The block follows the reset rule of the AMBA Low Power Interface Specification and leaves reset
stopped: ``qaccept_n`` and ``qdeny`` are low while ``rst_n`` is low. If ``qreq_n`` is high at
the release, ``qaccept_n`` rises on the fifth rising edge of ``clk`` that sees ``rst_n`` high,
counting that edge as the first, and the block runs. The five edges are two of the reset
synchronizer, two of the ``qreq_n`` synchronizer and one of the state flop. A register access
presented earlier is held until then and served. If ``qreq_n`` is low at the release, the block
stays stopped until it rises.

The power unit gates the clocks of the DMA, the scratchpad, the matrix path (opf, dpe and acc),
the quantizer and the vector unit. A unit's clock is enabled while the unit reports busy, while
any request for it or any output of it is valid, and, for the DMA, while an AXI transaction is
outstanding. It stays enabled four cycles longer, because a scratchpad read granted in the last
such cycle returns its data four cycles later. The command unit, the registers and the
Q-Channel logic run on the free clock. Inside the command unit, the descriptor slots, the
engine job queues, the job tag table and the completion record queues have clock gates of their
own. Each gate opens only in a cycle that writes its flops, and for a queue also in a cycle
that pops it and in the first cycle after reset. These gates change nothing at the ports.

.. list-table:: PWR_STATUS
   :header-rows: 1
   :widths: 14 86

   * - Bits
     - Meaning
   * - [0]
     - Stopped. Equal to the inverse of ``qaccept_n``.
   * - [1]
     - Last request denied. Set by a denial, cleared by an acceptance.
   * - [12:8]
     - Clock enables of the DMA, scratchpad, matrix path, quantizer and vector unit.
