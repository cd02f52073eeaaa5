FMA unit
========

``spw_fma_unit`` is the fused multiply-add unit of a lane. It takes one 64-bit
lane word from each of three sources per cycle and returns one result word
exactly five cycles later, with one set of flags per element. It executes
``vfmul``, the eight multiply-add forms (``vfmacc`` to ``vfnmsub``), the
widening ``vfwmul`` and ``vfwmacc`` to ``vfwnmsac``, and the BF16 widening
``vfwmaccbf16``. Every result is rounded once.

The unit follows the Booth and CSA multiply-add of the vector FP reference
design (sections on the FMA algorithm and on SIMD packing). One radix-4 Booth
array with carry-save compression forms the significand products of one f64,
two f32 or four f16 elements. The addend of each element is aligned while the
array reduces its rows. Behind the array, every element has its own path that
adds the addend, normalizes and rounds. There is one f64 path, two f32 paths
and four f16 paths. Only the paths of the selected format load their stage
registers.

Widening runs on the wide format. The narrow sources are converted exactly on
the way into the array, which keeps subnormal inputs unnormalized at the
narrow format's minimum exponent. A widening FMA whose f16 subnormals feed an
f32 accumulator is therefore exact up to the single rounding.

``vfwmaccbf16`` runs on the f32 paths in the same way. BF16 has the exponent
range of f32, so the widening operand select places each BF16 source in the
upper half of an f32 operand with 16 zero bits below it, and the f32 path
decodes that operand as a native f32. This is exact for every BF16 value,
subnormals and NaNs included, and it adds no logic level in front of the
array because it is one more input of the existing select. The result, its
NaN and its flags are those of an f32 ``vfmacc`` on the widened sources.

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
     - ``fma_op_e``
     - Operation
   * - ``fmt_i``
     - in
     - ``fp_fmt_e``
     - Element width of the sources (SEW)
   * - ``wide_dst_i``
     - in
     - 1
     - Widening, the addend and the result are at 2*SEW
   * - ``a_i``
     - in
     - 64
     - vs2 elements
   * - ``b_i``
     - in
     - 64
     - vs1 elements, or the scalar replicated into every slot
   * - ``c_i``
     - in
     - 64
     - Old vd elements
   * - ``rm_i``
     - in
     - ``rm_e``
     - Rounding mode, never ``RM_DYN`` or reserved
   * - ``valid_o``
     - out
     - 1
     - The result of the operation presented five cycles earlier
   * - ``result_o``
     - out
     - 64
     - Result elements
   * - ``flags_o``
     - out
     - 4 x ``fflags_t``
     - Flags of result slot k in entry k, zero for unused slots

Element k of a source or result of width W sits at bits ``[k*W +: W]``. With
``wide_dst_i`` the narrow sources hold two f16, two BF16 or one f32 element in
``a_i[31:0]`` and ``b_i[31:0]``, and their upper halves are ignored.
``c_i`` and ``result_o`` hold two f32 or one f64 element.

``result_o`` and ``flags_o`` are valid only with ``valid_o``. The unit accepts
an operation every cycle and never stalls. ``valid_o`` is reset, and the
datapath registers are not.

Operations
----------

The unit applies the operand roles of the RISC-V V specification (sections
13.6 and 13.7) itself.

.. list-table::
   :header-rows: 1

   * - ``op_i``
     - Result
   * - ``FMA_MACC``
     - (vs1 * vs2) + vd
   * - ``FMA_NMACC``
     - -(vs1 * vs2) - vd
   * - ``FMA_MSAC``
     - (vs1 * vs2) - vd
   * - ``FMA_NMSAC``
     - -(vs1 * vs2) + vd
   * - ``FMA_MADD``
     - (vs1 * vd) + vs2
   * - ``FMA_NMADD``
     - -(vs1 * vd) - vs2
   * - ``FMA_MSUB``
     - (vs1 * vd) - vs2
   * - ``FMA_NMSUB``
     - -(vs1 * vd) + vs2
   * - ``FMA_MUL``
     - vs2 * vs1, with no addend
   * - ``FMA_WMACC_BF16``
     - (vs1 * vs2) + vd, with BF16 sources

Widening operations use ``FMA_MACC`` to ``FMA_NMSAC``, ``FMA_MUL`` and
``FMA_WMACC_BF16``. ``FMA_WMACC_BF16`` arrives only with ``wide_dst_i`` and
``fmt_i`` at ``FMT_F16``, which is SEW 16. Assertions flag any other code with
``wide_dst_i`` and any other shape of ``FMA_WMACC_BF16``.

Pipeline
--------

.. list-table::
   :header-rows: 1

   * - Stage
     - Shared array
     - Element path
   * - 1
     - Booth encoding, partial products, 28 rows reduced to 4
     - Decode and widen, product sign and exponent, alignment distance,
       special cases
   * - 2
     - 4 rows reduced to 2, segmented 112-bit carry-propagate add
     - Addend alignment shift and its sticky bit
   * - 3
     -
     - Add or subtract, with the reversed difference computed alongside
   * - 4
     -
     - Leading zero count, normalization shift and the sign of an exact zero
   * - 5
     -
     - Rounding, overflow, flags and the special results

Shared array
------------

The array multiplies two 54-bit operands. The significands of each format are
packed with zero gaps between them, so that no Booth digit spans two
elements.

.. list-table::
   :header-rows: 1

   * - Format
     - Elements
     - Significand offsets
     - Product bits of element k
   * - f64
     - 1
     - 0
     - ``[105:0]``
   * - f32
     - 2
     - 0, 28
     - ``[56*k +: 48]``
   * - f16
     - 4
     - 0, 14, 28, 42
     - ``[28*k +: 22]``

Every Booth row multiplies only the multiplicand field of its own element, so
the cross products are never formed. Each row carries an inverted sign bit in
place of its sign extension, and one constant row per format removes the sum
of those bits again. The 3:2 counters and the final adder drop every carry
into the first bit of the next element's region, which keeps each region's sum
exact modulo its width. The final adder is one 115-bit adder with a spacer bit
at each 28-bit boundary, set to pass the carry on or to absorb it.

The product is resolved to binary in stage 2 rather than passed on in
carry-save form. A carry-save pair only gives its sum modulo the region width,
and the element paths need the exact product to add it to an addend that may
lie above it.

Element path
------------

Each path works in a fixed-point frame of 3p+8 bits, where p is the precision
(41 bits at f16, 80 at f32 and 167 at f64). The product sits three guard bits
above the frame bottom. The addend starts with its top bit two below the frame
top and is shifted right by the exponent difference. When the product lies
more than three bits below the addend, or is zero, the addend stays at the top
and the product only contributes its sticky and borrow. Addend bits that leave
the frame are ORed into a sticky bit.

For an effective subtraction, stage 3 computes the product minus the addend,
with the carry-in dropped when the sticky bit is set, and the addend minus the
product alongside. The sign of the first selects the magnitude and the result
sign, so no later complement is needed.

Every wide carry-propagate add (the product adder, both stage 3 adders and the
rounding increment) is an instance of ``spw_fma_adder``, a Kogge-Stone prefix
adder written out in the RTL. With the ``+`` operator, Yosys and ABC map these
adds to ripple chains that miss the clock by a wide margin.

Stage 4 normalizes up to the leading one, but never below the minimum
exponent. A marker bit at that position stops the count, so subnormal results
leave normalization already aligned for rounding.

Rounding and flags
------------------

Rounding follows ``rm_i`` in all five modes. Overflow gives infinity or the
largest finite value as IEEE 754 prescribes for the mode, and raises OF and
NX. Tininess is detected after rounding, and UF is raised only for a tiny
inexact result. An exact zero sum has the sign of the product when both terms
have the same sign. Otherwise it is +0, or -0 in ``RM_RDN``.

.. list-table::
   :header-rows: 1

   * - Case
     - Result
     - Flags
   * - Any NaN input, or invalid operation
     - Canonical NaN
     - NV for a signaling NaN input or an invalid operation
   * - Infinity times zero
     - Canonical NaN
     - NV, also when the addend is a quiet NaN
   * - Infinite product plus infinite addend of the other sign
     - Canonical NaN
     - NV
   * - Infinite product or addend otherwise
     - Infinity
     - None
   * - Zero product
     - The addend, exactly, or a zero signed as above
     - None
   * - ``FMA_MUL`` with a zero product
     - Zero with the product sign
     - None

``FMA_MUL`` ignores ``c_i`` entirely, including its NaNs.

Verification
------------

Run ``make test-fma``. It generates vectors with the shared generator
``dv/tests/gen_fp_vectors.py`` (softfloatpy, Berkeley SoftFloat 3) into
``build/fma``, adds the directed cases of ``dv/unit/fma/fma_directed.py``,
builds the testbench ``dv/unit/fma/tb_fma_unit.sv`` with Verilator and runs
it. It takes about 30 seconds on 8 cores.

.. list-table::
   :header-rows: 1

   * - Vector set
     - Vectors
   * - ``fma`` at f16, f32 and f64, and widening from f16, f32 and BF16
     - 20,000 each
   * - ``mul`` at the same five forms
     - 5,000 each
   * - Directed ``fma`` cases per form
     - About 900 to 1,150
   * - Directed ``mul`` cases per form
     - 450 to 650
   * - Directed ``fma`` cases widening from BF16
     - 4,063

The directed cases cover exact cancellation to zero in every mode, products in
and around the subnormal range, results just below the smallest normal where
tininess after rounding decides UF, f16 and f32 subnormals of both factors
into a wide accumulator, every alignment distance of the addend, deep
cancellation against the rounded product, and overflow in every mode and
sign. The BF16 set adds every pairing of special BF16 sources (zeros,
subnormals, the smallest normal, the largest finite value, infinities, quiet
and signaling NaNs) with special f32 accumulators, products at a quarter, a
half and three quarters of the accumulator's ulp in every mode, sums that
round to the largest finite value or overflow, and sums at the smallest
normal where tininess after rounding decides UF. Its expected values come
from softfloatpy's ``f32_mulAdd`` on sources widened by appending 16 zero
bits, which keeps a signaling NaN signaling.

The testbench interleaves all vector files at random, so operations of
different formats follow each other back to back. It packs a different vector
into every slot, picks a random operation code per word and negates the
operands so that the code computes the generated a*b+c. It compares every
result bit-exactly with its flags, checks that unused slots raise no flags,
and checks the five-cycle latency. It leaves an idle cycle at random, and
``FMA_MUL`` words carry random data in ``c_i``. The last line reads
``N passed, M failed``, and the target fails on any mismatch.

You can run larger sweeps with the same binary. Write a manifest with one
line per vector file (``fma f32 0 path`` for the operation, source format,
widening flag and path), and pass it with ``+manifest=``. A file of format
``bf16`` runs as ``FMA_WMACC_BF16``.

Timing and area
---------------

In ``make synth`` on the release RTL the unit has 43,446 ASAP7 cells
inside the lane, and the lane has +699.3 ps of setup slack at WC. The
physical design document gives these figures and the unit's layout (Full design, Place and route).
