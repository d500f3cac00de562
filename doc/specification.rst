Chaozhou-NPU numerics specification
===================================

Every output bit of the matrix path and the quantizer is defined here. The reference model in
``dv/model`` implements these rules, and the RTL must match it bit for bit. The rules follow
the MX block of *Microscaling Data Formats for Deep Learning* (Rouhani et al., 2023), section
"Microscaling (MX) specification": 32 elements share one power-of-two scale. Where that paper
leaves a choice open (the MXINT8 binary point, NaN, infinity and zero blocks), the choice made
for this block is stated below.

Formats
-------

Element encodings and special values are those of the ml-dtypes types named in the table.
The scale is ``float8_e8m0fnu``: a byte X stands for 2^(X-127), X = 0xFF is NaN, and there is no
zero.

.. list-table::
   :header-rows: 1
   :widths: 10 8 20 10 10 12 30

   * - Format
     - Code
     - ml-dtypes type
     - Largest
     - Smallest step
     - emax
     - Special values
   * - E4M3
     - 0
     - ``float8_e4m3fn``
     - 448
     - 2^-9
     - 8
     - NaN is S.1111.111, no infinity
   * - E5M2
     - 1
     - ``float8_e5m2``
     - 57,344
     - 2^-16
     - 15
     - IEEE infinities and NaNs
   * - E2M3
     - 2
     - ``float6_e2m3fn``
     - 7.5
     - 2^-3
     - 2
     - none
   * - E3M2
     - 3
     - ``float6_e3m2fn``
     - 28
     - 2^-4
     - 4
     - none
   * - E2M1
     - 4
     - ``float4_e2m1fn``
     - 6
     - 2^-1
     - 2
     - none
   * - MXINT8
     - 5
     - 8-bit two's complement times 2^-6
     - 127/64
     - 2^-6
     - 0
     - none

"Smallest step" is the value of one unit in the last place of the smallest subnormal, written
``lsb(fmt)`` below. emax is the exponent of the format's largest normal value. MXINT8 has the
binary point after the sign and one integer bit, so code 0x40 is 1.0 and code 0x81 is
-127/64. The code -128 (0x80) is never produced by the quantizer, but it is accepted as an
operand and means -2.

A 6-bit element occupies the low six bits of a scratchpad byte, and E2M1 elements are packed
two per byte, element 2j in bits [3:0] of byte j.

Block products
--------------

A K block of A (32 elements of one row, with scale Xa) and the matching block of B (scale Xb)
give one block value

    V = 2^(Xa-127) * 2^(Xb-127) * sum over i of a_i * b_i

which is computed exactly. Each product a_i * b_i is an integer multiple of
``lsb(fmt_a) * lsb(fmt_b)``, so the sum is an exact integer S in units of that step. For the
widest pair, E5M2 by E5M2, a product lies between 2^-32 and below 2^32, and the 32-product sum
fits 70 bits with its sign. The matrix path carries the block value as S and the exponent of
its least significant bit,

    E = log2 lsb(fmt_a) + log2 lsb(fmt_b) + (Xa - 127) + (Xb - 127)

so that V = S * 2^E. E ranges from -286 (E5M2 by E5M2 at Xa = Xb = 0) to +252 (E2M1 by E2M1 at
Xa = Xb = 254). The combined scale is applied by this exponent arithmetic, never by multiplying
values, so it can go far beyond the FP32 range without losing anything.

Special values take precedence, in this order:

1. The block value is NaN if either scale is 0xFF, if any element of either block is NaN, if
   an infinity meets a zero in one product, or if products of opposite infinite signs occur.
2. Otherwise, if any product is infinite, the block value is that infinity.
3. Otherwise the block value is S * 2^E. An exact zero sum is +0.

Only E5M2 has infinities and only E4M3 and E5M2 have NaNs. A NaN scale poisons the block even
when every element is zero.

Example. Let A's block hold 1.5 (E4M3 code 0x3C) in element 0 and zeros elsewhere, with Xa =
127, and B's block hold 2.0 (E4M3 code 0x40) in element 0, with Xb = 129. The step of E4M3 by
E4M3 is 2^-18, so S = 3.0 / 2^-18 = 786,432 and E = -9 - 9 + 0 + 2 = -16. The block value is
786,432 * 2^-16 = 12.0.

Accumulation
------------

Each output has one FP32 accumulator. It starts at the bias of its column when the GEMM has
one, and at +0 otherwise. Then, for every K block in increasing K order,

    acc = round(acc + V)

where the addition is exact and ``round`` is IEEE 754 binary32 rounding to nearest, ties to
even, with subnormal results and overflow to infinity. That is exactly one rounding per block,
and the order of the blocks is fixed, so the result does not depend on the hardware's schedule.
Special cases follow IEEE 754 addition: a NaN accumulator or block value gives NaN, infinities
of opposite signs give NaN, an infinity plus anything finite is that infinity, and an exact
zero sum of two values of opposite sign (or of -0 and +0) is +0. A sum that is not exactly
zero but rounds to zero keeps its sign, so +0 plus a tiny negative block value gives -0. Every NaN result is the
canonical quiet NaN 0x7FC00000. A NaN bias is such an accumulator from the start.

Example. With acc = 1.0 and V = 2^-24, the exact sum lies halfway between 1.0 and the next FP32
value 1 + 2^-23, so it rounds to the even one, 1.0 (0x3F800000). With V = 2^-24 + 2^-60
instead, the exact sum is just above the halfway point and rounds to 1 + 2^-23 (0x3F800001).
A design that first rounded V to FP32 would lose the 2^-60 and get the second case wrong, so
the whole block sum takes part in the one rounding.

Example. Continuing the block-product example with a bias of 0.5, the first block gives
round(0.5 + 12.0) = 12.5 (0x41480000).

Write-back stores the accumulator as FP32, or converts it to BF16 by rounding to nearest, ties
to even, with overflow to infinity (0x7F7FFFFF becomes 0x7F80) and NaN written as 0x7FC0.

K that is not a multiple of 32
------------------------------

Elements past K in the last block are treated as zero by the operand fetch, whatever the
scratchpad holds, and the last block keeps its scale. NaN codes past K therefore have no
effect, while a NaN scale on the last block still makes it NaN.

Rows and columns past M and N in a partial tile are computed on zero operands and never
written.

Dual rate and quarter rate
--------------------------

When both operands are E2M1, every multiplier lane splits in two and an engine computes two
block results per cycle, for two output rows with their own A scales and the same B block. When
either operand is MXINT8, four lanes form one 8 x 8 multiplier and an engine finishes one block
every four cycles. Neither mode changes the numerics above.

Dot-product grid
----------------

The matrix path computes the block values above in a grid of G x G dot-product engines (G = 4
on the small build and 8 on the large one). Engine (i, j) owns four interleaved output slots.
Slot t = 2 * tm + tn is output row 2i + tm and column 2j + tn of the tile, and in the E2M1 dual
mode the second half of every lane computes row 2i + tm + 2G with the same B block. The operand
fetch unit drives, from its own registers, one A bus per grid row, one B bus per grid column
and one control word (slot, MXINT8 phase, first and last K block, format pair, tile tag).

We decode every element once, on the edge of the grid. A row decoder turns its row's A block
into sign, magnitude, shift and the special flags of each element, maps the elements onto the
32 multiplier lanes and registers the lane operands. A column decoder does the same for its
column's B block. In MXINT8 pairs lane 4p + q takes nibble q[1] of A element 8 * phase + p and
nibble q[0] of the B element, and in the dual mode the upper half of each A lane nibble holds
the element of the second A block. The format pair is decoded once, and its control is
registered once per grid row. Each of these registers feeds only the engines of one row or one
column, so no signal reaches the whole grid in one cycle, and every engine sees the same slot
in the same cycle.

A block goes through the grid in four cycles:

.. list-table::
   :header-rows: 1
   :widths: 10 30 60

   * - Cycle
     - Stage
     - Work
   * - 1
     - Row and column decoders
     - Element decode, lane mapping, exponent of the smallest step with the scale applied,
       NaN flags of the scales and elements
   * - 2
     - Engine stage 1
     - 32 lane products of 4 x 4 bits (64 in the dual mode), lane shifts, special values of
       the block, exponent E
   * - 3
     - Engine stage 2
     - Products placed at their shifts and summed in a carry-save tree, with the carry-save
       sum of the earlier phases of an MXINT8 block as two more rows
   * - 4
     - Engine stage 3
     - Final add of the two carry-save rows, for blocks that end with a result

The result of a block leaves for the accumulator exactly four cycles after its control word
(after its phase 3 control word in MXINT8 pairs). The grid never stalls, so the operand fetch
simply stops driving a valid control word when operands are late or no tile buffer is free.

The sum is built in three adder slices of 24 bits. A format pair uses the low slice if its
significand and shift bits of both operands, plus six, fit 24 bits, two slices if they fit 48,
and all three otherwise. For example, E2M3 by E2M3 (6 + 6 + 6 = 18 bits) uses one slice, E4M3
by E4M3 (18 + 18 + 6 = 42) two and E5M2 by E5M2 three. An unused slice takes no products and
no carries. Its sum registers are cleared once, when a block first leaves the slice unused,
and then hold zero with their flop enables off.

The decoder registers are split into groups with their own flop enables, so that a group the
format pair does not need keeps its last value instead of toggling:

.. list-table::
   :header-rows: 1
   :widths: 45 55

   * - Group
     - Loaded
   * - Lane nibble, sign and low three shift bits, block NaN, scale NaN, exponent
     - with every control word
   * - High three bits of each lane shift
     - when the pair uses two or three slices
   * - Upper E2M1 element of each A lane (sign and shift), second A scale
     - in the dual mode
   * - Sign, infinity and zero flag of each element
     - when either operand is E5M2, the only format with infinities

In a one-slice pair the shift of every element is below eight on either side, so the engines
use the high shift bits only in wider pairs, and the held element flags only when the pair has
an E5M2 operand. The product's shift is the sum of the two sides' shifts and may reach 12 (E3M2
by E3M2), which still fits the low slice. The block sum is sign-extended from the top of the
highest slice the pair uses. In an MXINT8 pair the special values of all four phases are merged
into the block result: a NaN, an infinity times zero or opposite infinities in any phase make
it NaN, and the merge starts afresh with each block's phase 0.

2:4 structured sparsity
-----------------------

A GEMM can take its B operand 2:4 sparse along K, with A dense. The interface specification
gives the compressed blocks and the metadata words in its section "Sparse B operand". A
compressed block of B row n in K block kb holds 16 kept elements b_e (e = 0 to 15) and, from its
metadata word, the position p_e (0 to 3) of each within its group of four. With the 32 elements
a_0 to a_31 of the matching A block, the block value is

    V = 2^(Xa-127) * 2^(Xb-127) * (sum over e of b_e * a[4*(e/2) + p_e]
                                   + sum over pruned p of a_p * (+0))

where a position p of the block is pruned when no kept element of its group names it. The sum
is exact, and special values take precedence in the order of the block products above, the
pruned positions counting as products with +0. The block value is therefore NaN if either scale
is 0xFF, if any of the 32 A elements or the 16 kept elements is NaN, if an infinity meets a zero
(an A infinity at a pruned position, or an A infinity times a kept zero), or if products of
opposite infinite signs occur. Otherwise an infinite product gives that infinity, and an exact
zero sum is +0. Blocks are accumulated in K order with one rounding each, exactly as in the
dense GEMM.

Every metadata value is legal. Two kept elements of a group may name the same position, and
then both multiply that A element while the positions of the group that neither names are
pruned. When every group names two different positions, the block value equals the dense block
value of the decompressed B (each kept element at its position and zeros elsewhere) bit for
bit, special values included.

A elements past K are zero as in the dense GEMM. A kept element whose K position ``32*kb +
4*(e/2) + p_e`` is K or more is zeroed by the operand fetch, whatever the scratchpad holds, so
the mask goes by the position a kept element names and not by its index e. Columns n >= N are
computed on zero operands and never written.

Example. Take an E5M2 A block and an E4M3 B block, both scales 127 and K = 32. A holds a_0 = +inf,
a_2 = 2.0, a_5 = -1.0 and zeros elsewhere. The metadata word is 0x4444449A and the kept elements
are b_0 = 1.0, b_1 = 0.5, b_2 = 0.5 and zeros. Group 0 (nibble 0xA) names position 2 twice, so
b_0 and b_1 both multiply a_2, and positions 0, 1 and 3 are pruned. Group 1 (nibble 0x9) names
positions 1 and 2 of its group, K positions 5 and 6, so b_2 multiplies a_5. The finite products
sum to 2.0 + 1.0 - 0.5 = 2.5, but the infinity a_0 sits at a pruned position and meets +0, so
the block value is NaN. With a_0 = 0 the block value is 2.5.

Sparse mode of the grid
~~~~~~~~~~~~~~~~~~~~~~~

In a sparse slot every engine takes one dense A block and two compressed B blocks and makes two
block results, one for each accumulate pipe of acc. The control word carries a ``sparse`` bit
beside the format pair, so sparse and dense slots can follow each other in consecutive cycles,
either way round. ``sparse`` and ``dual`` are never both set, and a sparse E2M1 x E2M1 GEMM runs
with ``dual`` clear. The A bus is unchanged and carries one dense block with ``scale0``.

In slot t = 2 * tm + tn, the B bus of grid column j and the grid input ``opf_dpe_b_meta``
(``czn_pkg::opnd_meta_t [GRID-1:0]``) carry the two compressed blocks:

.. list-table::
   :header-rows: 1
   :widths: 40 15 45

   * - B operand
     - Pipe
     - Output column
   * - ``data[127:0]``, ``scale0``, ``opf_dpe_b_meta[j][0]``
     - 0
     - 2j + tn
   * - ``data[255:128]``, ``scale1``, ``opf_dpe_b_meta[j][1]``
     - 1
     - 2j + tn + 2G

Kept element e is byte e of its half in 8-bit and 6-bit formats, and nibble e of the half's low
64 bits in E2M1. The operand fetch drives the metadata from its own registers like the buses.
In dense slots it drives the metadata to zero, and the engines ignore it.

The column decoder turns each metadata word into a 2-bit select per lane and sends the selects
with the decoded B elements through its registered distribution. Every engine lane then picks
one of the four decoded A elements of its group with its select. Half h of the lanes serves
pipe h, and the adder tree splits into its two 16-product halves, lanes 0 to 15 summing into the
pipe-0 result and lanes 16 to 31 into the pipe-1 result.

.. list-table::
   :header-rows: 1
   :widths: 20 16 32 32

   * - Format pair
     - Lane
     - B operand
     - A operand
   * - Without MXINT8
     - 16h + e
     - Kept element e of half h
     - A element 4 * (e/2) + p_e, with p_e from ``opf_dpe_b_meta[j][h]``
   * - With MXINT8, phase ph
     - 16h + 4p + q
     - Nibble q[0] of kept element e = 4 * ph + p of half h
     - Nibble q[1] of the A element that kept element names

An MXINT8 block takes four phases, as in the dense mode. The two results of an engine leave on
``dpe_acc_result[i][j][0]`` (column 2j + tn) and ``dpe_acc_result[i][j][1]`` (column 2j + tn +
2G), each with its own exponent from its own B scale and its own NaN and infinity flags. They
leave with the dense latency, four cycles after the control word (after phase 3 in MXINT8
pairs).

A sparse tile is 2G rows by 4G columns. Engine (i, j) computes rows 2i + tm and columns 2j + tn
(pipe 0) and 2j + tn + 2G (pipe 1). ``czn_pkg::acc_tile_t`` carries the ``sparse`` bit and a
6-bit ``cols`` field, and ``TILE_COLS_MAX`` is 32, so ``opf_acc_tile_bias`` holds 32 bias words.
The accumulator of every column n of the 4G starts at bias[n] (or +0), as in the dense GEMM,
and acc writes a sparse tile back row by row with byte masks, in FP32 or BF16, exactly as a
dense tile. The operand fetch issues a sparse tile only against an
acc credit, as it does a dense one.

We count the MACs of a sparse GEMM as those of the dense GEMM it stands for, 32 per block
result. Every sparse pair makes twice its dense number of block results, and E2M1 x E2M1 keeps
the rate of its dense dual mode.

.. list-table::
   :header-rows: 1
   :widths: 34 22 22 22

   * - Format pair
     - Block results per engine and cycle, dense and sparse
     - Sparse MACs per cycle, large build
     - Sparse MACs per cycle, small build
   * - Neither operand MXINT8, not both E2M1
     - 1 and 2
     - 4,096
     - 1,024
   * - E2M1 x E2M1
     - 2 (dual mode) and 2
     - 4,096
     - 1,024
   * - Either operand MXINT8
     - 1/4 and 1/2
     - 1,024
     - 256

Quantization
------------

The quantizer turns FP32 or BF16 values into MX blocks of 32 elements, along rows, along
columns, or both. For each block, amax is the largest magnitude of its 32 values (values past
the matrix edge count as +0). Then:

* If any value of the block is NaN or infinite, the scale is 0xFF and every element is +0.
* Otherwise, if amax is zero, the scale is 0x00 (X = -127) and every element is zero with the
  sign of its input.
* Otherwise X = floor(log2(amax)) - emax, clamped to [-127, 127], and the scale byte is X + 127.
  Each element is v * 2^-X rounded to nearest, ties to even, in the element format, and
  saturated to the format's largest finite magnitude. The sign of a zero result is kept in
  the float formats (an input of -0 gives the -0 code). MXINT8 elements are rounded to a
  multiple of 2^-6 and saturated to plus or minus 127/64, and a zero is the code 0.

FP32 subnormal inputs take part with their exact values. BF16 inputs are converted to FP32
exactly first.

This places the block's largest element in the top binade of the element format, unless it
rounds past the largest element and saturates, X was clamped at -127, or the block is zero.

Example. An FP32 block with amax = 100.0 quantized to E4M3: floor(log2(100)) = 6, X = 6 - 8 =
-2, scale byte 125. The value 100 becomes 400, halfway between the E4M3 values 384 and 416,
and rounds to the even 384 (code 0x7C). An element 0.3 becomes 1.2 and rounds to 1.25 (code
0x3A).

Example. A block whose largest value is 479 quantized to E4M3 gets X = 8 - 8 = 0. 479 rounds to
480, which is past the largest E4M3 value, so it saturates to 448 (code 0x7E).

Quantizing along rows and transposing does not give the same result as transposing and
quantizing along columns, because the scale belongs to one axis. The GEMM of the backward pass
therefore reads the column output of the quantizer, never a transposed copy of the row output.
A single pass that writes both axes gives exactly the same bytes as two separate passes.

Pruning
~~~~~~~

A QUANT with ``prune`` set prunes its source tile 2:4 along rows before it takes any maxima.
Within every group of four consecutive elements of a row (n = 4g to 4g + 3, elements past N
counted as +0), the two largest magnitudes are kept and the other two elements become +0. NaN
ranks above every number, infinities included. Equal magnitudes go to the lower position, with
-0 and +0 equal and any two NaNs equal. A kept element keeps its value and sign. The pruned tile
is then quantized by the rules above, so the shared exponent of a block comes from its kept
elements. The metadata names the kept positions of each group in increasing order. The row
output is written compressed and the column output dense, as the interface specification
describes in its section "QUANT".

Example. Take a row with N = 8 quantized to E4M3, holding 0.5, -1.5, 1.5, 1.5 in group 0 and
-0, +0, 0.25, -0 in group 1. In group 0 the three values of magnitude 1.5 tie, so positions 1
and 2 are kept and positions 0 and 3 become +0. In group 1, 0.25 is kept with the lowest of the
three zeros, the -0 at position 0. Groups 2 to 7 lie past N and keep positions 0 and 1. The
metadata word is 0x44444489. amax is 1.5, so X = 0 - 8 = -8 and the scale byte is 119. The
compressed block holds -1.5, 1.5, -0 and 0.25 as the codes 0xFC, 0x7C, 0x80 and 0x68, followed
by twelve 0x00 bytes. The column output sees +0 at n = 0, 3, 5 and 7.

Scale layout
------------

Scales of an MX matrix with R rows (the non-K dimension) are stored K-block-major: the scale
of row r in K block k is at ``scale base + k * scale stride + r``, with the stride a multiple of
32 bytes. One 256-bit scale word holds one K block of 32 consecutive rows. A GEMM reads one
scale word per K block and 32 rows, and the quantizer writes whole scale words.

Error bound
-----------

The reference model's own tests compare each GEMM output with the float64 value of the same
exact products. With n roundings (one per block, plus the bias), the error of the ordered sum
stays within the recursive-summation bound gamma_n * sum of ``|terms|``, with gamma_n = n*u / (1 -
n*u) and u = 2^-24, as long as nothing overflows. ``make model-test`` runs that check.

DMA transfer rates
------------------

A transposed job goes through the DMA in tiles of four E x E element blocks, where E is the
number of elements in one AXI word (8, 16 or 32 on the small build for 4-, 2- and 1-byte
elements, twice that on the large build). A LOAD tile is E rows of 4E elements, so each
source row segment is four AXI words and one burst, and each destination column is one
scratchpad word. A STORE tile is 4E rows of E elements, so each source row segment is one
scratchpad word and each destination column four AXI words and one burst. One tile fills
while the one before it drains.

The rate holds for the shapes that fill the tile. On a LOAD the rows must be at least four AXI
words long, and on a STORE the job must have at least 4E rows. The scratchpad side must be
aligned to the AXI word. Shorter rows, such as a row-major scale table, make shorter bursts and
run far slower (see the known issues).

The table gives the rate at 80 cycles of DRAM latency without backpressure, for a job of
256 rows and 64 KiB counted from the hand-over of the job to its completion, and the sustained
rate, which is the difference of a 512-row job of 128 KiB and the 64 KiB job. Both must be at
least half of the AXI data rate. A smaller job is slower, because the first tile's fill and the
last tile's drain weigh more, so a 32 KiB job of 128 rows is given as well. ``make test-dma``
prints these figures in the log of every seed and checks the first two, and they are the same
for all seeds.

.. list-table::
   :header-rows: 1

   * - Transposed job
     - Small build, 64 KiB, sustained, 32 KiB (share of 32 bytes per cycle)
     - Large build, 64 KiB, sustained, 32 KiB (share of 64 bytes per cycle)
   * - 4-byte load
     - 0.710, 0.744, 0.679
     - 0.664, 0.744, 0.599
   * - 4-byte store
     - 0.696, 0.727, 0.667
     - 0.652, 0.727, 0.591
   * - 2-byte load
     - 0.702, 0.744, 0.664
     - 0.631, 0.744, 0.548
   * - 2-byte store
     - 0.687, 0.727, 0.652
     - 0.620, 0.727, 0.541
   * - 1-byte load
     - 0.683, 0.744, 0.631
     - 0.574, 0.744, 0.468
   * - 1-byte store
     - 0.669, 0.727, 0.620
     - 0.565, 0.727, 0.316

The 32 KiB 1-byte store of the large build has only 128 rows, half the 4E rows of its tile, so
its bursts are two beats long.
