FP add, compare and sign unit
=============================

``spw_fp_add_unit`` is the FP add, compare and sign unit of a lane. It takes
one 64-bit lane word from each source per cycle and returns one result word
two cycles later. It executes ``vfadd``, ``vfsub``, ``vfrsub``, the widening
``vfwadd`` and ``vfwsub`` in their ``.vv``, ``.vf``, ``.wv`` and ``.wf``
forms, ``vfmin``, ``vfmax``, the FP compares to mask, ``vfclass`` and the
three sign injections. Additions use the improved dual-path algorithm of the
Vector Floating-Point Unit (VFPU) Design Document (sections Floating-Point
Addition Algorithms, Vector Floating-Point Addition Support and Vector
Floating-Point Adder), with a far path and a close path in every adder and
one rounding per result.

Every lane word holds one f64, two f32 or four f16 elements. The unit
contains one f64 adder, two f32 adders and two f16 adders, shared as the
reference design shares them:

.. list-table::
   :header-rows: 1

   * - Adder
     - f64 sources
     - f32 sources
     - f16 sources
   * - f64 adder
     - The f64 slot
     - The f64 result of f32 widening
     - None
   * - f32 adder ``k`` (k = 0, 1)
     - None
     - f32 slot ``k``
     - f16 slot ``2k``, and the f32 result ``k`` of f16 widening
   * - f16 adder ``k`` (k = 0, 1)
     - None
     - None
     - f16 slot ``2k+1``

Narrow sources of the widening forms are widened exactly before the adder.
Each adder loads its stage register only when its format is selected, so the
others stay quiet.

Ports
-----

.. list-table::
   :header-rows: 1

   * - Port
     - Direction
     - Type
     - Meaning
   * - ``clk_i``
     - in
     - 1
     - Clock
   * - ``rst_ni``
     - in
     - 1
     - Asynchronous reset, active low
   * - ``valid_i``
     - in
     - 1
     - An operation is presented this cycle
   * - ``op_i``
     - in
     - ``fpu_op_e``
     - Operation
   * - ``fmt_i``
     - in
     - ``fp_fmt_e``
     - Element width of the narrow sources (SEW)
   * - ``wide_dst_i``
     - in
     - 1
     - Widening, the result is at 2*SEW
   * - ``wide_vs2_i``
     - in
     - 1
     - With ``wide_dst_i``, ``a_i`` is already at 2*SEW (``.wv`` and ``.wf``)
   * - ``a_i``
     - in
     - 64
     - vs2 slots
   * - ``b_i``
     - in
     - 64
     - vs1 slots, or the scalar replicated into every slot
   * - ``rm_i``
     - in
     - ``rm_e``
     - Rounding mode, never ``RM_DYN`` or reserved
   * - ``valid_o``
     - out
     - 1
     - Result valid, exactly two cycles after ``valid_i``
   * - ``result_o``
     - out
     - 64
     - Result slots
   * - ``flags_o``
     - out
     - ``fflags_t [3:0]``
     - Flags of each slot, zero in unused slots
   * - ``cmp_o``
     - out
     - 4
     - Compare result of each source slot, zero in unused slots

The unit never stalls. A new operation can be presented in every cycle, and
results leave in issue order. ``result_o``, ``flags_o`` and ``cmp_o`` are only
meaningful while ``valid_o`` is asserted.

Packing
-------

Slot ``k`` of an operand sits at bits ``[k*W +: W]``, where ``W`` is the
element width of that operand. The flags of result slot ``k`` are in
``flags_o[k]``. For compares, slot ``k`` is the source slot, and its result
bit and flags are in ``cmp_o[k]`` and ``flags_o[k]``.

.. list-table::
   :header-rows: 1

   * - ``fmt_i``
     - ``wide_dst_i``
     - ``wide_vs2_i``
     - ``a_i``
     - ``b_i``
     - Result
   * - ``FMT_F64``
     - 0
     - 0
     - 1 x f64
     - 1 x f64
     - 1 x f64
   * - ``FMT_F32``
     - 0
     - 0
     - 2 x f32
     - 2 x f32
     - 2 x f32
   * - ``FMT_F16``
     - 0
     - 0
     - 4 x f16
     - 4 x f16
     - 4 x f16
   * - ``FMT_F32``
     - 1
     - 0
     - f32 in ``a_i[31:0]``
     - f32 in ``b_i[31:0]``
     - 1 x f64
   * - ``FMT_F32``
     - 1
     - 1
     - 1 x f64
     - f32 in ``b_i[31:0]``
     - 1 x f64
   * - ``FMT_F16``
     - 1
     - 0
     - 2 x f16 in ``a_i[31:0]``
     - 2 x f16 in ``b_i[31:0]``
     - 2 x f32
   * - ``FMT_F16``
     - 1
     - 1
     - 2 x f32
     - 2 x f16 in ``b_i[31:0]``
     - 2 x f32

The upper half of a narrow source is ignored.

Operations
----------

.. list-table::
   :header-rows: 1

   * - ``op_i``
     - Result slot
     - Flags
   * - ``FPU_ADD``
     - a + b
     - NV, OF, NX
   * - ``FPU_SUB``
     - a - b
     - NV, OF, NX
   * - ``FPU_RSUB``
     - b - a
     - NV, OF, NX
   * - ``FPU_MIN``, ``FPU_MAX``
     - IEEE 754-2019 minimumNumber or maximumNumber, with -0 below +0
     - NV on a signaling NaN
   * - ``FPU_MFEQ``, ``FPU_MFNE``
     - Zero, with the compare in ``cmp_o``
     - NV on a signaling NaN
   * - ``FPU_MFLT``, ``FPU_MFLE``, ``FPU_MFGT``, ``FPU_MFGE``
     - Zero, with a compared to b in ``cmp_o``
     - NV on any NaN
   * - ``FPU_CLASS``
     - The 10-bit class mask of a, zero-extended
     - None
   * - ``FPU_SGNJ``, ``FPU_SGNJN``, ``FPU_SGNJX``
     - The magnitude of a with the sign taken from b, its inverse, or the XOR of both signs
     - None
   * - ``FPU_MERGE``, ``FPU_MV``
     - b, unchanged (the lane selects the elements)
     - None
   * - Any other code
     - Zero
     - None

Every NaN produced by an addition, and by ``FPU_MIN`` or ``FPU_MAX`` with two
NaN inputs, is the canonical quiet NaN of the result format. Sign injection
passes NaN payloads through unchanged. DZ is never raised. UF is never raised
either, because a sum that is tiny is always exact.

Pipeline
--------

.. list-table::
   :header-rows: 1

   * - Stage
     - Adders
     - Other operations
   * - 1 (ends in the stage registers)
     - Widening of narrow inputs, unpacking, trailing zero counts, exponent compare and operand swap, special cases, far-path shift amount, close-path one-bit alignment
     - Operands registered
   * - 2 (ends in the output register)
     - Far-path alignment shift and add with rounding injection, close-path subtraction with leading-zero anticipation and normalization, path select
     - Compare, min/max, classify, sign injection, result select

Stage 2 holds the one wide carry-propagate add of each path. Stage 1 has only
the exponent compare, 11 bits wide at most, because it also carries the
input delay of the lane and the widening normalization.

Far path
~~~~~~~~

The far path takes every effective addition and every effective subtraction
whose exponents differ by more than one. The smaller significand is shifted
right by the exponent difference, capped at the significand width plus two,
and keeps a guard and a round bit and a sticky bit of everything below. The
trailing zero count of each significand is found in stage 1, before the
swap, and the sticky bit is set in stage 2 when the count of the smaller one
plus two is below the shift, so no OR tree waits for the shifter. The
result then needs a normalization shift of at most one bit: one to the right
for an addition that carries out, or one to the left for a subtraction.

Both candidate normalizations are rounded at once by two adders that add the
rounding increment at their own LSB position. The increment is half an ulp
for RNE and RMM, all ones below the LSB when RUP or RDN rounds away from
zero, and zero otherwise. The sum rounded at the finer position decides which one
is taken. If it already reached the next binade, the coarser sum is used. For
RNE, the LSB is cleared when every bit below it is zero after the increment,
which marks an exact tie. NX comes from a short separate add of the bits
below the LSB.

An exponent that reaches the all-ones value raises OF and NX and gives
infinity in RNE and RMM, the largest finite number in RTZ, and the one or the
other in RUP and RDN depending on the sign.

Close path
~~~~~~~~~~

The close path takes effective subtractions whose exponents differ by at
most one. Stage 1 only swaps the operands by exponent and shifts the smaller
one right by one bit when the exponents differ, keeping that bit as a guard.

Stage 2 computes the difference both ways and keeps the non-negative one, so
the result sign follows the larger operand. Rounding is needed only when the
exponents differ by one and the difference needs no left shift. In that case
the guard bit decides, and a third subtractor computes the difference plus
one ulp in parallel, so no add follows the subtraction. The rounded value
never reaches the next binade, because it stays below the larger operand.

A leading-zero anticipator works on the two operands in parallel with the
subtractors. Per bit it marks where the leading one of the difference can
be, from whether the operand bits are equal, only the larger one is set, or
only the smaller one is set, and from the same terms of its neighbours. The
indicator is symmetric in the two operands, so it also serves the case where
the second operand turns out larger. A leading zero count of the indicator
gives a shift that is exact or one bit short. After the shift, one more
left shift is applied when the top bit is still zero.

A one-hot mask at the position that corresponds to the minimum exponent is
ORed into the indicator, so the shift stops there and the result is
subnormal. The correcting shift is skipped when the count stopped at the
mask. Equal operands give +0, or -0 in RDN.

Special cases
~~~~~~~~~~~~~

A NaN operand gives the canonical NaN, with NV when any operand is a
signaling NaN. Infinity minus infinity gives the canonical NaN with NV.
Otherwise an infinite operand gives infinity with its effective sign. These
cases are resolved in stage 1 and override both paths.

Widening and shared f16
-----------------------

A narrow f16 or f32 input of a widening form is widened exactly before the
adder. A normal number is rebiased and its fraction padded with zeros. A
subnormal is normalized with a leading zero count and a left shift, so it
becomes a normal number of the wide format. A signaling NaN stays signaling,
so the adder raises NV for it.

An f16 slot in an f32 adder is not widened. Its exponent keeps the f16 bias
in the 8-bit exponent field, its 11-bit significand is placed at the top of
the 24-bit significand, and the f16 maximum exponent marks infinity, NaN and
overflow. Both paths then round 13 bits higher than for f32, and the result
is repacked into the low 16 bits. Because the minimum exponent is 1 in both
formats, subnormal f16 operands and results need no extra logic.

Timing and area
---------------

In ``make synth`` on the release RTL the unit has 20,877 ASAP7 cells
inside the lane, and the lane has +699.3 ps of setup slack at WC. The
physical design document gives these figures and the unit's layout attempts
(Full design, Place and route). The input stage holds
the worst path of the unit alone, from an f32 source of a widening form
through its leading zero count, the exponent difference and the far-path
shift cap or close-path shift limit.

Files
-----

.. list-table::
   :header-rows: 1

   * - File
     - Contents
   * - ``rtl/fpu/spw_fp_add_unit.sv``
     - Top level, packing, stage registers and result select
   * - ``rtl/fpu/spw_fp_add_core.sv``
     - One adder: unpacking, exponent compare, special cases and path select
   * - ``rtl/fpu/spw_fp_add_far.sv``
     - Far path
   * - ``rtl/fpu/spw_fp_add_close.sv``
     - Close path
   * - ``rtl/fpu/spw_fp_add_widen.sv``
     - Exact widening of one narrow input
   * - ``rtl/fpu/spw_fp_add_lzc.sv``
     - Leading zero counter
   * - ``rtl/fpu/spw_fp_add_misc.sv``
     - Compare, min/max, classify and sign injection of one slot

``rtl/fpu/fp_add.f`` lists them in compile order.

Verification
------------

``make test-fp_add`` generates the vector files into ``build/fp_add/vectors``,
builds the Verilator testbench ``dv/unit/fp_add/tb_fp_add.sv`` and runs it.
The testbench packs consecutive vectors of one rounding mode into the slots
of a word, fills unused source bits with random data, inserts random idle
cycles, and compares ``result_o``, ``flags_o`` and ``cmp_o`` bit for bit,
unused slots included.

.. list-table::
   :header-rows: 1

   * - Vector file
     - Operations run from it
     - Vectors per format
   * - ``add``
     - ``FPU_ADD``
     - 5,000
   * - ``sub``
     - ``FPU_SUB``, and ``FPU_RSUB`` with the operands swapped
     - 5,000
   * - ``min``, ``max``
     - ``FPU_MIN``, ``FPU_MAX``
     - 2,000
   * - ``feq``
     - ``FPU_MFEQ``, and ``FPU_MFNE`` with the result inverted
     - 2,000
   * - ``flt``, ``fle``
     - ``FPU_MFLT`` and ``FPU_MFLE``, and ``FPU_MFGT`` and ``FPU_MFGE`` with the operands swapped
     - 2,000
   * - ``class``, ``sgnj``, ``sgnjn``, ``sgnjx``
     - The operation of the same name
     - 2,000
   * - ``add`` and ``sub`` with ``--wide``, with and without ``--wide-a``
     - ``FPU_ADD`` and ``FPU_SUB`` widening, f16 to f32 and f32 to f64
     - 3,000

A directed case adds hand-checked words for the sign of exact zeros,
infinity minus infinity, overflow in every rounding mode, subnormal sums,
widened subnormals and signaling NaNs, signed-zero compares and min/max, NaN
payloads in sign injection, moves, and an operation code of a later unit. A
reset case asserts ``rst_ni`` while operations are in flight, checks that
``valid_o`` stays low, and issues an operation in the first cycle after the
reset ends. The test ends with a ``N passed, M failed`` line and exits
non-zero on any failure.

Test vectors
~~~~~~~~~~~~

``dv/tests/gen_fp_vectors.py`` writes the vectors with softfloatpy (Berkeley
SoftFloat 3) and is shared with the FMA and the reference model. You run it
as follows:

.. code-block:: text

   python3 dv/tests/gen_fp_vectors.py --op OP --fmt FMT [--wide [--wide-a]] --count N --seed S --out FILE

``OP`` is one of ``add``, ``sub``, ``mul``, ``fma`` (a*b+c), ``min``, ``max``,
``feq``, ``flt``, ``fle``, ``class``, ``sgnj``, ``sgnjn`` and ``sgnjx``.
``FMT`` is the source format (``f16``, ``f32`` or ``f64``). ``--wide`` puts
the result and c in the next wider format, for ``add``, ``sub``, ``mul`` and
``fma`` only. ``--wide-a`` also makes a wide, for ``add`` and ``sub``.

Each line holds six hexadecimal fields without a prefix:

.. list-table::
   :header-rows: 1

   * - Field
     - Content
   * - ``rm``
     - 0 to 4 for RNE, RTZ, RDN, RUP and RMM, in turn
   * - ``a``, ``b``
     - Operands in their own formats
   * - ``c``
     - Addend of ``fma`` in the destination format, zero otherwise
   * - ``result``
     - Result in the destination format, 0 or 1 for a compare, the 10-bit mask for ``class``
   * - ``flags``
     - Two digits in fflags order (NV, DZ, OF, UF, NX)

Tininess is detected after rounding. Every NaN result of an arithmetic
operation or of ``min`` and ``max`` is written as the canonical NaN, whatever
NaN the binding returns. About a third of the vectors use special operands
(zeros, infinities, quiet and signaling NaNs, the smallest and largest
subnormal and normal numbers, one, values near overflow and operands at half
an ulp of each other), a third use subnormals and small normals, and a third
random bit patterns, half of them paired with an operand within two binades
so that the close path and cancellation are reached. The script prints what
it wrote and exits non-zero on any error.
