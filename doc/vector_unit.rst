Vector unit
===========

The vector unit runs the parts of a network that are not matrix products: softmax, LayerNorm,
activations, residual adds and the Adam update of the FP32 master weights. It is a small
in-order processor with 32 FP32 lanes (64 in BF16), sixteen 1024-bit vector registers, sixteen
32-bit scalar registers and a program memory of 1,024 64-bit instructions. It issues one
instruction per cycle, and a scoreboard holds an instruction until the registers it reads and
writes are no longer waiting for a result. There are no branches other than counted loops, so
every program ends.

Every result bit is defined here. The reference model follows this document, and the RTL must
match it bit for bit.

Jobs
----

The vector unit takes VECTOR descriptors (see the interface specification, section VECTOR). A
job either loads a program into the program memory or runs one.

A program load (``load`` = 1) copies ``count`` instructions, four per 256-bit scratchpad word
starting at ``ucode_addr``, into the program memory from entry ``pm_addr``. Instruction i of a
scratchpad word is in bits [64i+63:64i]. The program memory is written one whole word of four
entries at a time, so when ``count`` is not a multiple of four, the last word also fills the
entries up to the next multiple of four with the instructions that follow in the scratchpad.
The load completes with INVALID, without any access, when any of the following holds:

* ``count`` is zero,
* ``pm_addr`` is not a multiple of four,
* ``pm_addr + count`` is above 1,024,
* ``ucode_addr`` is not a multiple of 32,
* ``ucode_addr + 32 * ceil(count / 4)`` is above the size of the element store (1 MiB on the
  large build, 256 KiB on the small one).

A run (``load`` = 0) starts at entry ``pm_addr`` with ``param[0]`` to ``param[7]`` in s0 to s7
and zero in s8 to s15. It ends at an ``END`` instruction with status OK, or at a fault with
VPU_FAULT. Vector registers keep their contents from one job to the next, but a program must
write a register before it reads it, because nothing defines them at the first job. A reset
keeps neither the vector registers nor the program memory, so after a reset the program must
be loaded again.

The unit has no reset of its own. ``rst_n`` resets the whole subsystem, the command unit and
the scratchpad included, so a job cut off by a reset is never reported and no scratchpad
response is owed to the unit afterwards. The job port is not ready during the reset and in
the cycle it is released.

A job completes only after every instruction before its ``END`` (or before the faulting
instruction) has finished, its results are written, and every store has been granted by the
scratchpad.

Registers and data layout
-------------------------

.. list-table::
   :header-rows: 1
   :widths: 20 15 65

   * - Registers
     - Width
     - Use
   * - v0 to v15
     - 1024 bits
     - 32 FP32 lanes (lane i in bits [32i+31:32i]) or 64 BF16 lanes (lane i in bits
       [16i+15:16i]).
   * - s0 to s15
     - 32 bits
     - Addresses, counts and constants. s0 to s7 receive the descriptor parameters.

A vector occupies 128 consecutive scratchpad bytes, little-endian: byte j of the vector is bits
[8j+7:8j] of the register, so FP32 lane i is bytes 4i to 4i+3.

Instruction encoding
--------------------

Every instruction is 64 bits.

.. list-table::
   :header-rows: 1
   :widths: 15 15 70

   * - Bits
     - Field
     - Meaning
   * - [7:0]
     - ``op``
     - Opcode, listed below. Every other value is illegal.
   * - [8]
     - ``b``
     - BF16 form. Allowed only where the table says so, illegal elsewhere.
   * - [15:9]
     - 
     - Reserved, ignored.
   * - [19:16]
     - ``rd``
     - Destination register (or the stored register of ``VST``).
   * - [23:20]
     - ``ra``
     - First source register.
   * - [27:24]
     - ``rb``
     - Second source register.
   * - [31:28]
     - ``rc``
     - Third source register.
   * - [63:32]
     - ``imm``
     - 32-bit immediate, sign-extended where it is added to a scalar.

The register fields name a vector or a scalar register depending on the instruction. Fields an
instruction does not use are ignored.

.. list-table::
   :header-rows: 1
   :widths: 8 22 8 62

   * - op
     - Assembly
     - ``b``
     - Operation
   * - 0x00
     - ``NOP``
     - 
     - Nothing.
   * - 0x01
     - ``END``
     - 
     - Ends the job with status OK.
   * - 0x02
     - ``LOOP sa, len``
     - 
     - Counted loop over the next ``len = imm[9:0]`` instructions, ``s[ra]`` times.
   * - 0x08
     - ``SLI sd, imm``
     - 
     - s[rd] = imm.
   * - 0x09
     - ``SADD sd, sa, sb``
     - 
     - s[rd] = s[ra] + s[rb] (modulo 2^32).
   * - 0x0A
     - ``SSUB sd, sa, sb``
     - 
     - s[rd] = s[ra] - s[rb] (modulo 2^32).
   * - 0x0B
     - ``SADDI sd, sa, imm``
     - 
     - s[rd] = s[ra] + imm (modulo 2^32).
   * - 0x0C
     - ``SSHLI sd, sa, imm``
     - 
     - s[rd] = s[ra] shifted left by imm[4:0].
   * - 0x0D
     - ``SSHRI sd, sa, imm``
     - 
     - s[rd] = s[ra] shifted right by imm[4:0], zeros shifted in.
   * - 0x10
     - ``VLD vd, sa, sn, imm``
     - yes
     - Loads the 128 bytes at address s[ra] into vd. Lanes from s[rb] upward are zero. Then
       s[ra] += imm.
   * - 0x11
     - ``VST vs, sa, sn, imm``
     - yes
     - Stores lanes below s[rb] of register rd at address s[ra]. Then s[ra] += imm.
   * - 0x20
     - ``VADD vd, va, vb``
     - yes
     - va + vb.
   * - 0x21
     - ``VSUB vd, va, vb``
     - yes
     - va - vb.
   * - 0x22
     - ``VMUL vd, va, vb``
     - yes
     - va * vb.
   * - 0x23
     - ``VFMA vd, va, vb, vc``
     - yes
     - va * vb + vc with one rounding.
   * - 0x24
     - ``VMIN vd, va, vb``
     - yes
     - Lane minimum.
   * - 0x25
     - ``VMAX vd, va, vb``
     - yes
     - Lane maximum.
   * - 0x26
     - ``VCMPLT vd, va, vb``
     - yes
     - All ones in a lane where va < vb, else 0.
   * - 0x27
     - ``VCMPLE vd, va, vb``
     - yes
     - All ones in a lane where va <= vb, else 0.
   * - 0x28
     - ``VCMPEQ vd, va, vb``
     - yes
     - All ones in a lane where va = vb, else 0.
   * - 0x29
     - ``VSEL vd, va, vb, vc``
     - yes
     - Bitwise (vc AND va) OR (NOT vc AND vb). The ``b`` bit changes nothing.
   * - 0x2A
     - ``VBCS vd, sa``
     - yes
     - Every FP32 lane = s[ra]. In BF16, every BF16 lane = bits [15:0] of s[ra].
   * - 0x2B
     - ``VBCI vd, imm``
     - yes
     - Every FP32 lane = imm. In BF16, every BF16 lane = bits [15:0] of imm.
   * - 0x30
     - ``VCVTBF vd, va, vb``
     - yes
     - With ``b`` = 0, BF16 lane i (i < 32) = FP32 lane i of va rounded to BF16, and bits
       [1023:512] are zero. With ``b`` = 1, BF16 lane i = FP32 lane i of va and BF16 lane
       32 + i = FP32 lane i of vb, both rounded.
   * - 0x31
     - ``VCVTF vd, va, imm``
     - 
     - FP32 lane i = BF16 lane 32 * imm[0] + i of va.
   * - 0x38
     - ``VEXP2 vd, va``
     - 
     - 2^va.
   * - 0x39
     - ``VRCP vd, va``
     - 
     - 1 / va.
   * - 0x3A
     - ``VRSQRT vd, va``
     - 
     - 1 / sqrt(va).
   * - 0x40
     - ``VRSUM vd, va, sn``
     - 
     - Sum of the lanes of va below s[rb], in every lane of vd.
   * - 0x41
     - ``VRMAX vd, va, sn``
     - 
     - Maximum of the lanes of va below s[rb], in every lane of vd.

Unless ``b`` is set, vector instructions work on 32 FP32 lanes. With ``b`` set, ``VADD``,
``VSUB``, ``VMUL``, ``VFMA``, ``VMIN``, ``VMAX``, the compares and the broadcasts work on 64
BF16 lanes, and the lane count of ``VLD`` and ``VST`` is in 16-bit lanes. ``VCVTBF`` reads vb
only when ``b`` is set. ``VCVTF``, the transcendental functions and the reductions have no BF16
form, so ``b`` set on them is illegal, as on every instruction without "yes" in the table. A scalar register may be read and written by one
instruction (for example ``SADDI s2, s2, -32``).

Example. ``VFMA v3, v1, v2, v0`` is op 0x23, rd 3, ra 1, rb 2, rc 0, so the instruction is
``0x0000_0000_0213_0023``.

Loops
-----

``LOOP sa, len`` runs the body, the ``len`` instructions that follow it, ``s[ra]`` times. The
count is read once, as an unsigned number, when the ``LOOP`` issues. A count of zero skips the
body, and the skipped body's last instruction then counts as executed for an enclosing loop that
ends at the same instruction. Loops nest two deep. When the last instruction of the inner body has executed, the inner
loop either starts its body again or ends, and if it ends at the same instruction as the outer
body, the outer loop then does the same. The ``LOOP`` instruction is illegal when:

* ``len`` is zero,
* the body would reach past entry 1,023,
* two loops are already open,
* the body would reach past the end of the enclosing loop's body.

Execution that runs past entry 1,023 without an ``END`` is a fault.

Memory access
-------------

``VLD`` and ``VST`` access the 128 bytes from the address in s[ra]. The address must be a
multiple of 32, and all 128 bytes must lie in the element store (address plus 128 at most 1 MiB
on the large build, 256 KiB on the small one). Otherwise the instruction faults. The lane count
n = s[rb] is unsigned. A load writes zero to lanes n and above, and a store writes no byte of
lanes n and above (nothing at all when n is zero). A count of 32 or more (64 in BF16) covers
every lane. The address register is incremented by the sign-extended ``imm`` after the access,
so ``imm`` is the stride of a walk through memory. When ra is also rd of a ``VLD`` (a scalar
and a vector register with the same number), there is no conflict, because the two files are
separate.

Within the unit, accesses take effect in program order. A load is not sent to the scratchpad
while an earlier store of the unit awaits its grant, and a store is not sent while an earlier
load awaits its grant. A store followed by a load of the same words therefore returns the
stored data, whatever the traffic of other units. Between the vector unit and other units,
order exists only through semaphores.

FP32 and BF16 arithmetic
------------------------

``VADD``, ``VSUB``, ``VMUL`` and ``VFMA`` follow IEEE 754 binary32 with rounding to nearest,
ties to even, subnormal inputs and results, and overflow to infinity. ``VFMA`` rounds once.
The results equal those of Berkeley SoftFloat (``f32_add``, ``f32_sub``, ``f32_mul``,
``f32_mulAdd``) bit for bit, except that every NaN result is the canonical quiet NaN
0x7FC00000. An exact zero sum of two values of opposite sign is +0.

In the BF16 form the operands are BF16 values. The exact result of the operation is rounded
once to BF16 (8-bit significand, the FP32 exponent range, subnormals, RNE, overflow to
infinity). A NaN result is 0x7FC0. Rounding to FP32 first and then to BF16 can differ from
this, so the unit never does it.

Example. In BF16, 1.0 + 2^-8 is a tie between 1.0 and 1 + 2^-7, and rounds to 1.0 (0x3F80).
The fused multiply-add of 0x3F8C, 0x3FB0 and 0x2B80 (1.09375 x 1.375 + 2^-40) has an exact
result just above the BF16 tie 1.50390625 and rounds up to 0x3FC1. Rounding the product to
FP32 first would give the tie itself and then 0x3FC0, so the single rounding matters.

``VMIN`` and ``VMAX`` return 0x7FC00000 if either operand is NaN. Otherwise they order -0
below +0, so ``VMIN(+0, -0)`` is -0 and ``VMAX(+0, -0)`` is +0. The compares are the quiet IEEE
compares: any NaN operand gives false, and -0 equals +0. True is 0xFFFFFFFF. ``VSEL`` and the
broadcasts move bits unchanged. The BF16 forms follow the same rules on each BF16 lane, with
0x7FC0 as the NaN result and 0xFFFF as true.

``VCVTBF`` rounds to nearest even as in the BF16 form above, and NaN gives 0x7FC0. ``VCVTF`` is
exact except that a NaN gives 0x7FC00000.

Example. ``VCMPLT.b`` of the BF16 lanes 0xBF80 (-1.0) and 0x8000 (-0) gives 0xFFFF, and of
0x8000 and 0x0000 gives 0x0000, because -0 equals +0 in a compare. ``VMIN.b`` of the same pair
of zeros gives 0x8000.

Reductions
----------

``VRSUM`` and ``VRMAX`` replace lanes n = s[rb] and above by the identity, -0 for the sum and
-inf for the maximum, and then combine the 32 lanes in a fixed tree of five levels:

    level 1: x[i] = x[i] op x[i + 16] for i < 16
    level 2: x[i] = x[i] op x[i + 8] for i < 8
    level 3: x[i] = x[i] op x[i + 4] for i < 4
    level 4: x[i] = x[i] op x[i + 2] for i < 2
    level 5: x[0] = x[0] op x[1]

Each op is an FP32 ``VADD`` or ``VMAX`` with the rules above, rounded at every step. The result
x[0] is written to all 32 lanes of vd, which is what softmax and LayerNorm need next.

The reduction unit (``czn_vpu_reduce``) folds the tree onto five FP32 add and max units of its
own, each fully pipelined. An op is selected in its slot, waits one cycle in the unit's operand
register and then takes five stages (order by magnitude, alignment, addition, normalization,
rounding), so its result is in the unit's output register six cycles after its slot. The unit
captures the source register with the identity already filled in at issue, and every op then
runs in a fixed slot counted from the cycle after issue (slot 0):

.. list-table::
   :header-rows: 1
   :widths: 16 22 30 32

   * - Level
     - Units
     - Slots
     - Op in slot s
   * - 1
     - two
     - 0 to 7
     - i = 2s and 2s + 1
   * - 2
     - one
     - 11 to 18
     - i = s - 11
   * - 3
     - one
     - 22 to 25
     - i = s - 22
   * - 4
     - one, shared with level 5
     - 31, 32
     - i = s - 31
   * - 5
     - the same
     - 41
     - i = 0

Each op reads operands that reached the level's buffer at least one cycle earlier. The write
of vd comes in slot 47, straight from the output register of the last unit, so it lands 48
cycles after the cycle that takes the instruction. The level 1 results are double buffered
because level 2 of one reduction still reads them when the next one writes.

A new reduction is accepted 8 cycles after the previous one at the earliest, so a stream of
independent reductions runs at one every eighth cycle. Levels 1 to 3 hold their units for at
most 8 consecutive slots, so a gap of 8 keeps them apart. The shared unit is busy in slots 31,
32 and 41, and a reduction taken d cycles after another uses it in the slots d + 31, d + 32
and d + 41 of the earlier one. These meet slot 41 for d = 9 and d = 10, so the unit also holds
issue in those two cycles and takes a waiting reduction 11 cycles after the previous one. Every
other gap of 8 or more is free (at d = 8 the slots are 39, 40 and 49, which is why level 5
waits two cycles longer than its operands need), so two reductions never meet in one unit.

Example. A ``VRMAX`` that reaches issue 9 cycles after a ``VRSUM`` was taken waits two cycles
and is taken 11 cycles after it. A stream of independent reductions, each taken 8 cycles after
the last, never waits.

Transcendental functions
------------------------

``VEXP2``, ``VRCP`` and ``VRSQRT`` run in the function unit (``czn_vpu_func``). Each result is
a quadratic in fixed point, taken from a table of 128 intervals, and is rounded once, to
nearest even, to FP32 at its final position. A result can therefore be subnormal or overflow
without a second rounding. Every result is within 2 ulp of the exact function.

For a finite non-zero x, m and E are defined by ``|x| = m * 2^E`` with m in [1, 2), and f is
the 23-bit fraction of m. A subnormal x is normalized first: with lz leading zeros in its
23-bit fraction field, f is the field shifted left by lz + 1 (low bits zero) and E = -127 - lz.
For example, 0x00400000 (2^-127) has lz = 0, f = 0 and E = -127.

Evaluation
~~~~~~~~~~

Every function forms a table address A (a number from 0 to 511), a 24-bit integer T and a scale
k. Row A of the table holds three integers: C0 (unsigned, 31 bits), C1 (signed, 25 bits) and
C2 (signed, 17 bits). The quadratic is evaluated in integers, where ``>>`` is a shift to the
right that rounds toward minus infinity (an arithmetic shift):

.. list-table::
   :header-rows: 1
   :widths: 20 40 40

   * - Value
     - Definition
     - Width
   * - P1
     - (C1 * T) >> 24
     - signed, 25 bits
   * - S
     - T >> 8
     - 16 bits
   * - Q
     - (S * S) >> 16
     - 16 bits
   * - P2
     - (C2 * Q) >> 16
     - signed, 17 bits
   * - Y
     - C0 + P1 + P2
     - unsigned, 32 bits, always above 2^28

The result is ``Y * 2^(k - 30)``, rounded once to FP32 with round to nearest, ties to even,
subnormal results and overflow to infinity. Y, and hence the result, is positive. The rounding
carry can move the result into the next binade (for example from just below 1.0 to 1.0).

Table
~~~~~

The table is generated by ``rtl/vpu/gen_func_tables.py``, which writes
``rtl/vpu/czn_vpu_func_table.sv``. Row A approximates a function F(u) for u in [0, 1), where u
is T / 2^24. Its three node values are

    v_j = floor(F(u_j) * 2^64) / 2^64, for u_0 = 1/16, u_1 = 1/2, u_2 = 15/16,

and a0, a1, a2 are the coefficients of the unique quadratic a0 + a1 u + a2 u^2 through the
three points (u_j, v_j), in exact rational arithmetic. The row holds Cj = floor(aj * 2^30 +
1/2). The nodes sit close to the Chebyshev nodes of the interval, which keeps the fit near the
minimax one.

.. list-table::
   :header-rows: 1
   :widths: 18 32 50

   * - Rows
     - Function
     - F(u)
   * - 0 to 127
     - reciprocal, interval i = A
     - 1 / (1 + (i + u) / 128)
   * - 128 to 383
     - reciprocal square root, d = 0 in rows 128 to 255 and 1 in rows 256 to 383, interval
       i = (A - 128) mod 128
     - 1 / sqrt(2^d * (1 + (i + u) / 128))
   * - 384 to 511
     - exp2, interval i = A - 384
     - 2^((i + u) / 128)

For example, row 64 is C0 = 715827880, C1 = -3728214, C2 = 19267.

Reciprocal
~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Input
     - Result
   * - NaN
     - 0x7FC00000
   * - +0, -0
     - +inf, -inf
   * - +inf, -inf
     - +0, -0
   * - Finite, non-zero (subnormals included)
     - A = f[22:16], T = f[15:0] * 2^8, k = -E, with the sign of x. Results past the FP32 range
       become infinity, tiny results subnormal.

Example. x = 0.1 (0x3DCCCCCD) has E = -4 and f = 0x4CCCCD, so A = 76 and T = 0xCCCD00. Row 76
is C0 = 673720358, C1 = -3302507, C2 = 16071, which gives P1 = -2642016, S = 52429, Q = 41943,
P2 = 10285 and Y = 671088627 (0x27FFFFF3). With k = 4 the result Y * 2^-26 rounds to 10.0
(0x41200000).

Reciprocal square root
~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Input
     - Result
   * - NaN, or any value below zero (-inf included)
     - 0x7FC00000
   * - +0, -0
     - +inf, -inf
   * - +inf
     - +0
   * - Finite, positive (subnormals included)
     - d = bit 0 of E (two's complement, so d = 1 for E = -3), A = 128 + 128 d + f[22:16],
       T = f[15:0] * 2^8, k = -(E - d) / 2.

Example. x = 10.0 (0x41200000) has E = 3 and f = 0x200000, so d = 1, A = 288, T = 0 and k =
-1. Row 288 has C0 = 679093955, so Y = C0 (0x287A26C3), and Y * 2^-31 rounds to 0x3EA1E89B
(0.31622776).

Base-2 exponential
~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Input
     - Result
   * - NaN
     - 0x7FC00000
   * - -inf, or any x below -151
     - +0
   * - +inf, or any x of 128 or more
     - +inf
   * - \|x\| below 2^-25 (zeros and subnormals included)
     - 1.0 (0x3F800000)
   * - Other finite x
     - The steps below. Results below the normal range come out subnormal or +0.

The input is split into n = floor(x) and g = x - n in [0, 1), both exact. The table uses the
top 31 fraction bits of g, G = floor(g * 2^31), so A = 384 + G[30:24], T = G[23:0] and k = n.
The bits of g below 2^-31 are dropped, which moves the result by less than 2^-31.4 of itself.
In hardware x is turned into the two's complement integer floor(x * 2^31) (40 bits), and n and
G are its upper and lower bits.

Inputs with ``|x|`` below 2^-25 return 1.0 because that is the correctly rounded result.
2^x < 1 + 2^-24 for 0 < x < 1.44 * 2^-24, and 2^x > 1 - 2^-25 for -1.44 * 2^-25 < x < 0. Every
other input in range has its lowest set bit at 2^-48 or above, so n and g are exact.

Example. x = -1.3 (0xBFA66666, exactly -1.2999999523) gives n = -2 and g = 0.7000000477, so G
= 0x59999A00, A = 473 and T = 0x999A00. Row 473 is C0 = 1738640489, C1 = 9415082, C2 = 25562,
which gives P1 = 5649106, Q = 23593, P2 = 9202 and Y = 1744298797 (0x67F7E32D). With k = -2
the result rounds to 0x3ECFEFC6 (0.40612620).

Accuracy
~~~~~~~~

The fit and the truncations stay below 0.3 ulp, so the final rounding keeps every result well
inside 2 ulp. Measured against NumPy float64 over every input of the binades listed (both
signs where the sign matters), the worst errors are:

.. list-table::
   :header-rows: 1
   :widths: 30 45 25

   * - Function
     - Inputs
     - Worst error
   * - Reciprocal
     - every fraction at E = 0, E = -126, E = 126, E = 127 and every subnormal input
     - 0.79 ulp
   * - Reciprocal square root
     - every fraction at E = 0, 1, -126, -125, 127 and every subnormal input
     - 0.62 ulp
   * - exp2
     - every input in [-151, 128) with \|x\| of 2^-25 or more, and every positive input from
       2^-40 up
     - 0.54 ulp

These figures were measured with a NumPy model of the steps above while the definition was
drawn up. That model is not part of the repository, so no make target repeats them. The
reference model's tests (``make model-test``) sweep whole binades and a dense grid of the exp2
domain with the reference model and fail on any result more than 2 ulp away.

Pipeline
~~~~~~~~

The function unit (``czn_vpu_func``) has eight pipes of ten stages. It captures the source
register whole when it takes an instruction and feeds lanes 8k to 8k + 7 to the pipes in the
k-th cycle after that, so it can take the next instruction four cycles later. The results of
the first three groups wait in a gather register and are written with the fourth, 14 cycles
after the instruction was taken.

.. list-table::
   :header-rows: 1
   :widths: 10 90

   * - Stage
     - Work
   * - 1
     - Classes and special results, leading zeros of a subnormal fraction
   * - 2
     - Normalization of a subnormal input, exp2 input shifted to units of 2^-31
   * - 3
     - Negation of a negative exp2 input, table address, T and k
   * - 4
     - Table lookup and S * S
   * - 5
     - C1 * T and C2 * Q, each left as a sum row and a carry row
   * - 6
     - P2 added out, then the whole sum reduced to two rows by 3:2 compressors
   * - 7
     - Carry-select addition, which gives Y
   * - 8
     - Leading one of Y, result exponent, subnormal shift amount
   * - 9
     - Shift to the final position, round and sticky bits
   * - 10
     - Rounding, packing, overflow and special values

We keep the products in carry-save form and add them once with carry-select adders because
synthesis built plain multiply and add operators of this width as ripple chains, which missed
400 MHz. A signed coefficient is handled as its unsigned low bits less its sign bit times the
top power of two, and that correction joins the rows.

Unit bench
~~~~~~~~~~

The bench ``tb_vpu_func`` (``dv/vpu_func``) drives both units directly with the records of
``dv/vpu_func/vectors.hex``, which ``dv/vpu_func/gen_vectors.py`` writes with expected results
from the reference model. It plays special values, random inputs of every class with random
gaps, reductions over counts from 0 to above 32 with NaN, infinite and cancelling lanes, four
streams of 64 independent instructions taken as fast as the units allow, pairs of reductions
whose second is offered 1 to 48 cycles after the first is taken, and a reset while both units
are busy followed by one instruction each in the first cycle after it. For each pair the bench
checks the cycle in which the second is taken against the issue rule of section Reductions. The operand inputs
carry random values whenever no instruction is offered. The checkers ``czn_vpu_func_chk`` and
``czn_vpu_reduce_chk`` assert the handshake, the interval between instructions, the fixed
latency and destination of every write, and that no reduction unit gets two ops in one cycle.
The reduction checker also works out from the slot table and its own record of taken
instructions that no reduction is taken while an earlier one would meet it in a unit.

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Target
     - Result
   * - ``make test-vpu_func`` (seeds 1, 2, 3)
     - Passes, 17,659 to 17,692 checks per seed
   * - Rate of 64 ``VEXP2``, ``VRCP`` or ``VRSQRT`` (printed by ``make test-vpu_func``)
     - 8.000 results per cycle between the first and the last write (2,016 results over 252
       cycles), each function
   * - Rate of 64 reductions (printed by ``make test-vpu_func``)
     - One every 8.0 cycles between the first and the last write (63 over 504 cycles)
   * - Latency (printed by ``make test-vpu_func``)
     - 14 cycles for a function, 48 for a reduction, from the cycle that takes the instruction
       to the cycle of its write

Faults
------

A fault ends the job with VPU_FAULT. The faulting instruction has no effect (no register write,
no access, no address increment), no later instruction is issued, and every earlier instruction
completes and writes its result, functions and reductions still in flight included. A fault
is raised by:

* an illegal instruction: an opcode not in the table, ``b`` set on an instruction without a
  BF16 form, or a ``LOOP`` that breaks the loop rules,
* a ``VLD`` or ``VST`` address that is not a multiple of 32 or whose 128 bytes leave the
  element store,
* execution past entry 1,023.

Writing kernels
---------------

Softmax over rows of N <= 32 FP32 values, with s0 the source, s1 the destination, s2 = N and
s3 the number of rows, rows 128 bytes apart, is:

.. code-block:: text

       VBCI   v15, 0x3FB8AA3B      ; log2(e)
       LOOP   s3, 9
       VLD    v0, s0, s2, 128      ; one row, lanes past N read as zero
       VRMAX  v1, v0, s2
       VSUB   v2, v0, v1
       VMUL   v2, v2, v15
       VEXP2  v3, v2
       VRSUM  v4, v3, s2
       VRCP   v5, v4
       VMUL   v6, v3, v5
       VST    v6, s1, s2, 128      ; only the first N lanes are written
       END

Longer rows take an inner loop over 32-lane pieces with ``VMAX`` and ``VADD`` between the
broadcast partial results, and a count register stepped down by ``SADDI s2, s2, -32``. Note
that a count that goes below zero wraps to a large unsigned value, which covers every lane.

LayerNorm uses ``VRSUM`` twice (mean, then the sum of squared differences), multiplies by a
broadcast 1/N, adds epsilon and takes ``VRSQRT``, and then applies gamma and beta with
``VFMA``.

GELU uses the sigmoid form x * sigmoid(1.702 x), computed as
``x * VRCP(1 + VEXP2(-2.4554669 * x))``, where 2.4554669 is 1.702 * log2(e) (FP32
0x401D265F). For very negative x the exponential overflows to +inf, the reciprocal gives +0,
and the product is -0.

The Adam update of FP32 master weights keeps m, v and w in FP32. With the bias-corrected
rates passed as parameters and broadcast with ``VBCS``, the step is m = b1 * m + (1 - b1) * g
and v = b2 * v + (1 - b2) * g * g (``VMUL`` and ``VFMA``), then sqrt(v) = v * ``VRSQRT``(v)
with ``VCMPEQ`` and ``VSEL`` giving 0 where v is 0, then ``VRCP`` of sqrt(v) + epsilon, and
finally w = w - lr * m * that reciprocal.

Microarchitecture
-----------------

The front end (``czn_vpu_fetch``) reads the program memory, one 256-bit word of four
instructions in a 256 x 256 macro, one instruction per cycle. The macro's address comes from a
register, and whether to read is decided from registers alone: a read is made while the issue
register, a fetch queue of two entries and the read in flight leave room for one more
instruction. The queue holds what issue cannot take yet, so a stall at issue never reaches the
macro, and a stream of instructions still issues one per cycle. The loop registers (start, end
and remaining count for each of the two levels) sit beside the fetch address, and a loop's back
edge is taken as its last instruction is read, so it costs no cycle.

``LOOP`` completes at issue, because its count is read then. A ``LOOP`` or ``END`` therefore
stops fetch as it arrives from the memory. The read made in that cycle is of the first
instruction of the body, and its word stays on the macro output until the ``LOOP`` issues.
When the ``LOOP`` enters a body of two or more instructions that does not begin with ``LOOP``
or ``END``, that instruction goes to the issue register with the ``LOOP``'s issue and issues in
the next cycle. Otherwise (a count of zero, a body of one instruction, a body that begins with
``LOOP`` or ``END``, or a ``LOOP`` read while the queue was full) fetch reads again from its
register, and the next instruction issues three cycles after the ``LOOP``.

Example. In ``LOOP s3, 4`` followed by ``VADD v1, v2, v3``, the add issues in the cycle after
the ``LOOP``. With s3 = 0, the instruction after the body issues three cycles after the
``LOOP``.

Fetch takes a back edge, or closes a loop on its last trip, as it reads the body's last
instruction, which may be a ``LOOP`` that breaks the loop rules. By the time that ``LOOP``
issues, the loop registers no longer show the loop it ends. Each read therefore carries a bit
that says it was made at the end of an open body, and a ``LOOP`` with that bit faults.

Scalar results are computed in a scalar stage one cycle behind issue, which writes the scalar
register. This covers the scalar instructions and the address increment of ``VLD`` and
``VST``. An instruction that reads a scalar register written by the instruction just before it
waits one cycle, so ``VLD v0, s0, s2, 128`` followed by ``VLD v1, s0, s2, 128`` issues in
three cycles rather than two. We chose the wait over a bypass because the bypass would put the
scalar adder back in front of the address check. The stage also writes a zero flag beside each
scalar register, found from the operands without waiting for the carries, so that a ``LOOP``
tests its count with a one-bit read.

Issue hands every vector instruction to one of four units, each of which writes the register
file through a port of its own.

.. list-table::
   :header-rows: 1
   :widths: 22 38 40

   * - Unit
     - Instructions
     - Write
   * - Lanes
     - Arithmetic, min, max, compares, select, broadcasts, conversions
     - 10 cycles after issue, every cycle
   * - Load queue
     - ``VLD``
     - Four cycles after the last grant of the load
   * - Function unit
     - ``VEXP2``, ``VRCP``, ``VRSQRT``
     - All 32 results in one write, a fixed latency after issue
   * - Reduction unit
     - ``VRSUM``, ``VRMAX``
     - The broadcast result in one write, a fixed latency after issue

Every unit reads its source registers at issue (a store too) and keeps what it needs, so a
later instruction may overwrite a source at once. A pending bit per vector register is set at
issue for the destination and cleared when the write lands. An instruction issues only when
none of the registers it reads or writes has a pending write and its unit can take it. The
bit clears on the clock edge that writes the register, so a reader issues in the next cycle.
At most one write per register is therefore in flight, and two ports never write one register
in the same cycle. The lanes take an instruction every cycle, the function unit every fourth cycle and
the reduction unit every eighth, except 9 and 10 cycles after a reduction (section Reductions). A load waits while a store awaits its grant or the load queue
is full, and a store likewise.

Example. ``VEXP2 v3, v2`` followed by ``VADD v4, v0, v1`` issues in consecutive cycles,
because the add touches none of v2 and v3. A following ``VST v3, s1, s2, 128`` waits for the
write of v3, and a ``VEXP2 v5, v4`` waits both for v4 and for the function unit, which is still
taking the lanes of the first ``VEXP2``.

The lanes are 32 fused multiply-adds of nine stages: unpacking, the partial products reduced to
two rows beside the addend alignment, the product sum, a 103-bit carry-select addition, the
magnitude in two steps, the leading-zero count, normalization and rounding. Add is
fma(a, 1.0, b) and multiply is fma(a, b, -0), which give the same bits as the separate
operations. Min, max, compares, select, broadcasts and both conversions are computed in the
first two stages and ride along, so every lane result is written ten cycles after its issue, and a
dependent instruction issues eleven cycles after its producer. Min, max and the compares keep
only their compare outcome in the first stage and pick their result in the second, and the
multiply-add's special results (NaN, infinities, the zero of two zeros) are likewise picked in
the second stage from operand classes registered in the first, so no wide select follows a
compare or a class decode in one cycle.

In BF16 each lane computes two independent operations, one for BF16 lane 2i (bits
[32i+15:32i]) and one for lane 2i+1 (bits [32i+31:32i+16]). The multiplier array takes the two
8-bit significands of each operand in its lowest and highest byte and drops the partial
products that would cross between them, so it forms both products, apart, in one pass. The
upper product goes through the FP32 window and is rounded at eight bits. The lower one has a
window of 38 bits, a leading-zero count, a normalization and a rounding of its own. Each half
rounds its exact result once, so a BF16 instruction issues in one cycle and writes 64 results.

The function unit runs ``VEXP2``, ``VRCP`` and ``VRSQRT`` in eight pipes, eight lanes per cycle
over four cycles, and gathers the 32 results for one write (see Transcendental functions). The
reduction unit replaces the lanes at or past the count by the identity and runs the five-level
tree on dedicated FP32 adders and maximum units, folded so that a new reduction can start every
eight cycles. Both units take the source and, for a reduction, the count at issue.

The memory side has a load queue and a store queue of two entries each. A load becomes one
scratchpad request when its address is a multiple of 128, and two (with word enables) when it
is not, because a vector request must be aligned to its four words. Read data returns four
cycles after each grant, three after the port's grant pulse. A read's tag waits in a four-entry
tag queue from the cycle its request is loaded into the port register until its grant pulse,
and then rides a three-stage line that meets the data. The data is written straight into the
register file through its own write port, so nothing is ever refused. A store waits in the
store queue, and then in the write port's request register, and a request whose byte mask is
empty is not sent. A program load reads one scratchpad word per request and writes it into
the program memory when it returns.

Each port is driven from one request register, which the scratchpad's registered ready only
reloads, so a request enters the scratchpad's queue straight from a flop and the ports keep
their rate of one request per cycle. A counter per port holds the requests pushed and not yet
granted, counted down by the grant pulses. A load is held at issue while a store is in the
store queue, in the write register or pushed and not granted, and a store likewise for loads
(design review R8 and R13). The job completes only after the grant pulse of its last request.

``END`` or a fault stops issue. The job completes once the scalar stage, the lanes, the
function unit, the reduction unit and the load and store queues are empty, so every
instruction issued before it, a function or reduction still in flight included, has written
its result. The address of ``VLD`` and ``VST`` is checked at issue, so a faulting access never
lets a later instruction issue.

Rate
----

A stream of independent ``VEXP2``, ``VRCP`` or ``VRSQRT`` on FP32 vectors must sustain at
least 8 results per cycle, and a stream of independent reductions at least one reduction every
8 cycles. The rate is taken between the first and the last write of a stream of 64
instructions, 32 x 63 results (or 63 reductions) over the cycles between the two writes, so
that the latency of one instruction is not counted against it. The latency, from issue to the
cycle of the write, is stated on its own.

The unit's synthesis and layout at 400 MHz are given in the implementation results (sections
"Synthesis" and "Layout").

A reset clears the pending bits and every valid bit of the lanes and of both units, so a job offered in the
first cycle after a reset runs as it would after a long idle time.

Verification
------------

The vector unit has one reference model, ``dv/model/czn_model/vpu.py``, written from this
document. It runs whole jobs on the scratchpad model of the top-level cases and also writes the
expected results of the unit bench. The function unit's definition is modelled on NumPy arrays
(``vpu_func.py``), so whole binades can be checked in seconds, and programs are assembled by
``vpu_asm.py``. The model's own tests (``dv/model/tests/test_vpu.py``, run by ``make
model-test``) hold it to independent references:

* FP32 add, subtract, multiply and fused multiply-add bit for bit against softfloatpy, on
  every pair and triple of 27 corner values, 36,000 random and near-tie pairs for each of add,
  subtract and multiply, and 45,000 random and near-cancelling triples for the fused
  multiply-add,
* BF16 add, subtract, multiply and fused multiply-add (8,000 random sets each) against the
  exact rational result rounded once, and min, max and the compares of both widths against
  ml-dtypes and NumPy,
* the examples of this document (encoding, BF16 rounding, BF16 compares, the table rows and the
  three function examples with their intermediate values),
* the function unit's bits against a second implementation of the integer steps in Python
  integers and exact rationals, on about 6,000 inputs per function,
* the committed bench cases against a fresh run of their generator, so that they follow the
  model,
* every function within 2 ulp of NumPy float64 over whole binades and every input class, as
  listed below. The worst errors are printed at the end of the log of ``make model-test``.

.. list-table::
   :header-rows: 1
   :widths: 22 53 25

   * - Function
     - Inputs checked against NumPy float64
     - Worst error
   * - Reciprocal
     - every fraction at E = 0 and at E = -126 (negative), every fraction at E = 127
       (subnormal results), every seventh subnormal input, every exponent field of both signs
     - 0.788 ulp
   * - Reciprocal square root
     - every fraction at E = 0 and E = 1, every fifth fraction at E = -126 and E = 127, every
       seventh subnormal input, every exponent field
     - 0.619 ulp
   * - exp2
     - every fraction in [1, 2), every third in [-1, -0.5), 2^21 points spread over [-151, 128),
       2^20 over [-151, -125] (subnormal results), 2^18 over [120, 128), the neighbourhood of
       the 1.0 rule at 2^-25, every exponent field of both signs
     - 0.534 ulp

The unit bench ``tb_vpu`` (``dv/vpu``) connects the unit to a behavioural scratchpad that
grants each port at random, at a rate set per case, and returns read data four cycles after
each grant. It plays ``dv/tests/cases/vpu/vpu_small.hex``, which ``dv/vpu/gen_vectors.py``
writes from the model. The generator also compares every FP32 add, subtract, multiply and
fused multiply-add lane of its cases with softfloatpy, and every function result with NumPy
float64, and stops on a difference. The bench compares every word that a case initializes or
the model writes, reports any other word the unit writes, and checks each job's tag and status.
The checker ``czn_vpu_chk`` asserts the handshakes, the shape and stability of scratchpad
requests, the read response timing, the ordering of loads and stores (from the port valids and
the queues as well as from the waiting flags that issue holds on), and the scoreboard.
``czn_vpu_fetch_chk`` asserts that the fetch queue never overflows, that a fetch read never
meets a program write or a job start, that a ``LOOP`` issues only once fetch has stopped behind
it, that the word held behind a ``LOOP`` is not overwritten and stays on the memory output, and
that the narrow ``LOOP`` issue signal of the fetch stage agrees with the issue decision. The
second half of the hold check tests the RAM model in use, because the fetch stage needs the
macro to keep its read data while it is not enabled.

The bench measures the rates of section Rate at the ports, because the register-file writes are
not visible there. Each rate case runs a stream of 64 and then of 128 independent instructions
(``VEXP2 v1, v0`` to ``VEXP2 v15, v0`` and round again, or alternating ``VRSUM`` and ``VRMAX``),
each followed by stores that begin with the last destination, so that the first write request
of the job follows the last result. Two figures are checked against the target:

* ``<function>_64``: 32 x 64 results (or 64 reductions) over the cycles from the cycle the job
  is taken to its first write request. This counts the latency of one instruction, the program
  fetch and the store issue, so it is lower than the rate of section Rate,
* ``<function>_sustained``: 32 x 64 results (or 64 reductions) over the difference in those
  cycles between the 128-instruction and the 64-instruction job. The latency and the fixed
  costs cancel, which gives the rate between first and last write that section Rate defines.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Cases
     - Content
   * - ``fp32_directed_*``
     - Every pair of 28 corner values (zeros, subnormals, the normal boundary, the largest
       value, infinities, quiet and signalling NaNs, ties) for add, subtract and multiply, and
       corner triples and exact product cancellations for the fused multiply-add.
   * - ``fp32_random_*``
     - 5,120 random operand sets per operation.
   * - ``bf16_*``
     - BF16 add, subtract, multiply and fused multiply-add on 64 lanes.
   * - ``bf16_forms``
     - The BF16 forms of min, max, the compares, select and both broadcasts on corner and
       random pairs (equal values, opposite signs, NaNs), and the two-source ``VCVTBF``.
   * - ``minmax_compare_select``, ``convert``
     - Min, max, compares with NaN and signed zeros, select, broadcasts, both conversions.
   * - ``convert_classes``
     - ``VCVTF`` on every BF16 input class (zeros, subnormals, normals, infinities, quiet and
       signalling NaNs) after both forms of ``VCVTBF``, and ``VCVTF`` with ``b`` set, which
       ends the job with a fault.
   * - ``transcendental_*``
     - 1,280 inputs per function, special values and subnormal results included.
   * - ``reductions``
     - Sums and maxima with lane counts of 0, 1, 4, 5, 17, 32 and above, and a NaN lane.
   * - ``reduction_gaps``
     - Pairs of independent reductions with 0 to 16 ``NOP`` between them, which reach issue 1
       to 17 cycles after the first is taken, in all four orders of ``VRSUM`` and ``VRMAX``.
   * - ``rate_exp2``, ``rate_rcp``, ``rate_rsqrt``, ``rate_reductions``
     - The rate measurements above, with the stored results checked too.
   * - ``overlap_hazards``
     - An add issued beside a ``VEXP2``, a dependent multiply and a dependent ``VEXP2`` right
       behind it, a store of the register a ``VEXP2`` is still writing, a write of a function's
       source in the next cycle, and reductions feeding functions.
   * - ``loops``
     - Nested loops with a shared end, zero-trip loops and scalar arithmetic.
   * - ``loop_entries``
     - A loop body that begins with another ``LOOP``, one that begins with ``END``, and a
       ``LOOP`` read behind functions that hold issue, so that the fetch queue is full when it
       arrives.
   * - ``loop_at_body_end``
     - A ``LOOP`` as the last instruction of an enclosing body, and a third ``LOOP`` at the end
       of an inner body, each run once with the enclosing loops on their last trip (the
       ``LOOP`` faults) and once on a trip that turns round.
   * - ``loops_random``
     - 24 random programs of loops nested up to two deep, with counts of 0 to 3, bodies of one
       to three items that may begin with a ``LOOP``, counts written just before their
       ``LOOP``, and functions and stores that hold issue. Successive programs are loaded over
       the same program memory entries, and the write port is granted 35% of the time.
   * - ``unaligned_tails``
     - Loads and stores at 32-byte steps with tail counts, FP32 and BF16.
   * - ``store_then_load``, ``load_then_store``
     - Accesses to the same words while the port of the earlier access is granted rarely.
   * - ``fault_*``, ``program_load_invalid``
     - Illegal instructions (``b`` set on ``VEXP2`` and ``VRSUM`` among them), loop rule
       violations, bad addresses, running off the program memory, and every INVALID rule of a
       program load.
   * - ``fault_in_flight``
     - An illegal instruction and an out-of-range load behind three functions and two
       reductions in flight. A later job stores the registers they wrote.
   * - ``reset_mid_run``, ``reset_in_flight``
     - Resets 3 to 150 cycles into a run, with functions and reductions in flight, each
       followed by a program load in the first cycle after the reset and a full run.
   * - ``softmax``
     - The softmax program above on rows of 32 and 20 values, also checked against NumPy.

At the top level the cases ``vector_*`` of ``dv/tests/cases``, written by
``dv/model/czn_model/cases_vector.py`` through ``dv/model/gen_cases.py``, move programs and data
in with DMA LOAD descriptors, run VECTOR jobs ordered by semaphores and store the results with
DMA STORE descriptors. The bench checks the DRAM image, the completion records and the
registers the host reads.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Case
     - Content
   * - ``vector_fp32``
     - A program load, then two runs with their own parameters, of add, subtract, multiply and
       fused multiply-add on 1,280 operand sets: every pair of 28 corner values, cancelled
       products and random values. Every lane is also checked against softfloatpy.
   * - ``vector_functions``
     - ``VEXP2``, ``VRCP`` and ``VRSQRT`` on 768 inputs each: zeros, subnormals, the normal
       boundary, the largest value, infinities, NaNs, results that underflow and overflow, and
       values across each domain.
   * - ``vector_bf16``
     - BF16 arithmetic and every new BF16 form on 768 lane pairs, the ties of the single
       rounding, and the two-source ``VCVTBF``.
   * - ``vector_reductions``
     - ``VRSUM`` and ``VRMAX`` with counts of 0, 1, 5, 16 to 41 and wrapped counts, over NaN,
       infinities, the largest value and signed zeros.
   * - ``vector_faults``
     - An illegal instruction and an out-of-range load each end their job with VPU_FAULT and
       halt ring 0, while ring 1 finishes its DMA jobs. The host reads the error registers and
       resumes, and the stores before each fault are checked.
   * - ``vector_reset``
     - A long program of functions and reductions on ring 0 while ring 1 loads and stores. The
       run with ``reset_test`` resets the block in mid-traffic and replays the whole case from
       the first cycle after the release.
   * - ``vector_large``
     - On the large build (``make test-top_large``): the three functions on data above the
       small build's element store, and a load whose 128 bytes leave the large element store,
       which ends its job with VPU_FAULT.

.. list-table:: Results
   :header-rows: 1

   * - Target
     - Result
   * - ``make test-vpu`` (seeds 1, 2, 3)
     - 42 cases, 22,248 checks per seed. Every case passes except the four rate checks that
       count the latency, listed in the known-issues list.
   * - Sustained rate of ``VEXP2``, ``VRCP`` and ``VRSQRT`` (``make test-vpu``)
     - 8.000 results per cycle (2,048 results over 256 cycles) each, target met
   * - Sustained rate of reductions (``make test-vpu``)
     - 0.125 per cycle (64 over 512 cycles), target met
   * - Rate from the job taken to its first write request, 64 instructions (``make test-vpu``)
     - 7.529 results per cycle (272 cycles) for each function and 0.115 reductions per cycle
       (558 cycles), below the target
   * - ``make test-top``, cases ``vector_*``
     - All six runs pass
   * - ``make test-top_large``, case ``vector_large``
     - Passes
   * - Worst error against NumPy float64 (log of ``make model-test``)
     - exp2 0.534 ulp, reciprocal 0.788 ulp, reciprocal square root 0.619 ulp

Ports
-----

``czn_vpu`` has the parameter ``BUILD`` (``czn_pkg::czn_build_e``), which sets the size of the
element store for the range check.

.. list-table::
   :header-rows: 1
   :widths: 36 8 20 36

   * - Port
     - Dir
     - Type
     - Description
   * - ``clk``, ``rst_n``
     - in
     - 1 each
     - Clock and active-low asynchronous reset.
   * - ``cmd_vector_job_valid``, ``vector_cmd_job_ready``
     - in, out
     - 1 each
     - Job handshake. Ready only while the unit is idle.
   * - ``cmd_vector_job``
     - in
     - ``job_t``
     - Tag and descriptor.
   * - ``vector_cmd_done_valid``, ``cmd_vector_done_ready``
     - out, in
     - 1 each
     - Completion handshake.
   * - ``vector_cmd_done``
     - out
     - ``job_done_t``
     - Tag and status (OK, INVALID or VPU_FAULT).
   * - ``vpu_rd_spm_req_valid``, ``spm_vpu_rd_req_ready``
     - out, in
     - 1 each
     - Read request, and room in the scratchpad's request queue.
   * - ``spm_vpu_rd_grant``
     - in
     - 1
     - Pulse in the cycle after a read is granted.
   * - ``vpu_rd_spm_req``, ``vpu_rd_spm_req_word_en``
     - out
     - ``spm_cmd_t``, 4
     - Word address (multiple of 4) and the words wanted.
   * - ``spm_vpu_rd_rsp_valid``, ``spm_vpu_rd_rsp_rdata``
     - in
     - 1, 4 x 256
     - Read data, four cycles after the grant, never refused.
   * - ``vpu_wr_spm_req_valid``, ``spm_vpu_wr_req_ready``
     - out, in
     - 1 each
     - Write request, and room in the scratchpad's request queue.
   * - ``spm_vpu_wr_grant``
     - in
     - 1
     - Pulse in the cycle after a write is granted.
   * - ``vpu_wr_spm_req``, ``vpu_wr_spm_req_word_en``
     - out
     - ``spm_cmd_t``, 4
     - Word address (multiple of 4) and the words written.
   * - ``vpu_wr_spm_req_wdata``, ``vpu_wr_spm_req_wmask``
     - out
     - 4 x 256, 4 x 32
     - Data and byte enables.
   * - ``vpu_busy``
     - out
     - 1
     - High from the accepted job until its completion has been taken.

Inside the unit, issue reaches the function unit (``czn_vpu_func``) and the reduction unit
(``czn_vpu_reduce``) through the signals below, named here for the function unit. The
reduction unit has the same set with ``reduce`` in place of ``func``, and one more input.

.. list-table::
   :header-rows: 1
   :widths: 30 8 20 42

   * - Signal
     - Dir
     - Type
     - Description
   * - ``issue_func_valid``, ``func_issue_ready``
     - in, out
     - 1 each
     - Issue handshake. Ready is high when the unit can take an instruction in this cycle,
       and issue raises valid only then.
   * - ``issue_func_op``
     - in
     - ``func_op_e``
     - ``FUNC_EXP2``, ``FUNC_RCP`` or ``FUNC_RSQRT`` (``reduce_op_e``: ``REDUCE_SUM``,
       ``REDUCE_MAX``).
   * - ``issue_func_rd``
     - in
     - ``reg_idx_t``
     - Destination register.
   * - ``issue_func_data``
     - in
     - ``lanes_t``
     - The source register, read at issue and captured at the handshake.
   * - ``issue_reduce_count``
     - in
     - 32
     - Reduction unit only: the lane count n, read at issue.
   * - ``func_write_valid``, ``func_write_rd``, ``func_write_data``
     - out
     - 1, ``reg_idx_t``, ``lanes_t``
     - One register-file write of the whole result, never refused.
   * - ``func_busy``
     - out
     - 1
     - An instruction is in flight.
