Conversion and estimate unit
============================

``spw_fcvt_unit`` is the conversion and estimate unit of a lane. It takes one
micro-op per cycle and returns its result word exactly three cycles later
(``FCVT_LATENCY`` in ``spw_if_pkg``). It executes every single-width,
widening and narrowing conversion between integers and FP formats and
between FP formats, including round to odd and the BF16 conversions
``vfwcvtbf16.f.f.v`` and ``vfncvtbf16.f.f.w``, and the ``vfrec7`` and
``vfrsqrt7`` estimates. Format conversion follows the fast format conversion
algorithm of the Vector Floating-Point Unit (VFPU) Design Document (section
Fast Format Conversion Algorithm): normal values are rebiased and padded, and
subnormals are normalized with a leading-zero count and a left shift that
also sets the exponent.

The unit contains one converter slot per destination slot and destination
width, so 1 slot of 64 bits, 2 of 32 bits, 4 of 16 bits and 8 of 8 bits, and
one estimate slot per FP slot (1 f64, 2 f32, 4 f16). Only the set that the
destination width selects loads its stage registers, so the others stay
quiet.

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
     - A micro-op is presented this cycle
   * - ``op_i``
     - in
     - ``fpu_op_e``
     - ``FPU_CVT_XU_F`` to ``FPU_RSQRT7``, or ``FPU_CVT_BF16``
   * - ``sew_i``
     - in
     - ``ew_e``
     - SEW of the instruction, which is the source width of widening and the
       destination width of narrowing conversions
   * - ``wide_dst_i``
     - in
     - 1
     - Widening, the result is at 2*SEW
   * - ``narrow_i``
     - in
     - 1
     - Narrowing, the sources are at 2*SEW
   * - ``a_i``
     - in
     - 64
     - Source slots, or the lower source slots of a narrowing micro-op
   * - ``a_hi_i``
     - in
     - 64
     - Upper source slots of a narrowing micro-op, ignored otherwise
   * - ``rm_i``
     - in
     - ``rm_e``
     - Rounding mode, which must be static for every operation that rounds
   * - ``valid_o``
     - out
     - 1
     - Result valid, exactly three cycles after ``valid_i``
   * - ``result_o``
     - out
     - 64
     - Result slots
   * - ``flags_o``
     - out
     - ``fflags_t [7:0]``
     - Flags of each destination slot, zero in unused slots

The unit never stalls, and results leave in issue order. ``result_o`` and
``flags_o`` are only meaningful while ``valid_o`` is asserted.

Packing
-------

Source slot ``k`` of width ``W`` sits at bits ``[k*W +: W]`` of ``a_i``.
Narrowing sources are taken from ``{a_hi_i, a_i}``, so ``a_i`` holds the
lower half of the destination's elements. A widening micro-op reads only the
low half of ``a_i``, and the upper half is ignored. The result slot ``k`` and
its flags ``flags_o[k]`` belong to destination element ``k``.

.. list-table::
   :header-rows: 1

   * - Shape
     - ``sew_i``
     - Sources
     - Results
   * - Single width
     - 16, 32, 64
     - 4, 2 or 1 at SEW in ``a_i``
     - 4, 2 or 1 at SEW
   * - Widening
     - 8, 16, 32
     - 4, 2 or 1 at SEW in ``a_i[31:0]``
     - 4, 2 or 1 at 2*SEW
   * - Narrowing
     - 8, 16, 32
     - 8, 4 or 2 at 2*SEW in ``a_i`` and ``a_hi_i``
     - 8, 4 or 2 at SEW

Widening and narrowing at SEW 8 exist only between 8-bit integers and FP16
(``vfwcvt.f.x[u].v`` and ``vfncvt.x[u].f.w`` with their rtz forms).
``FPU_CVT_BF16`` arrives only at SEW 16, with ``wide_dst_i`` for two BF16
sources to two FP32 results or with ``narrow_i`` for four FP32 sources to
four BF16 results.

Operations
----------

.. list-table::
   :header-rows: 1

   * - ``op_i``
     - Instructions
     - Rounding
     - Flags
   * - ``FPU_CVT_XU_F``, ``FPU_CVT_X_F``
     - ``vfcvt``, ``vfwcvt`` and ``vfncvt`` to unsigned or signed integers
     - ``rm_i``
     - NV, NX
   * - ``FPU_CVT_RTZ_XU_F``, ``FPU_CVT_RTZ_X_F``
     - The ``.rtz`` forms of the above
     - Towards zero, ``rm_i`` ignored
     - NV, NX
   * - ``FPU_CVT_F_XU``, ``FPU_CVT_F_X``
     - ``vfcvt``, ``vfwcvt`` and ``vfncvt`` from unsigned or signed integers
     - ``rm_i``, exact when widening
     - OF, NX
   * - ``FPU_CVT_F_F``
     - ``vfwcvt.f.f.v`` and ``vfncvt.f.f.w``
     - Exact when widening, ``rm_i`` when narrowing
     - NV, OF, UF, NX
   * - ``FPU_CVT_BF16``
     - ``vfwcvtbf16.f.f.v`` and ``vfncvtbf16.f.f.w``
     - Exact when widening, ``rm_i`` when narrowing
     - NV, OF, UF, NX
   * - ``FPU_CVT_ROD_F_F``
     - ``vfncvt.rod.f.f.w``
     - Round to odd, ``rm_i`` ignored
     - NV, OF, UF, NX
   * - ``FPU_REC7``
     - ``vfrec7.v``
     - ``rm_i`` on overflow only
     - NV, DZ, OF, NX
   * - ``FPU_RSQRT7``
     - ``vfrsqrt7.v``
     - None
     - NV, DZ

Operations that ignore the rounding mode accept any ``rm_i``, including the
reserved encodings. Integer sources to FP16 can overflow (``vfcvt.f.xu.v`` of
65535 at SEW 16 and every ``vfncvt.f.x[u].w`` to FP16), and then give an
infinity or the largest finite value by the rounding mode, with OF and NX.

Pipeline
--------

Every converter slot holds an exponent of 13 bits and a significand as wide
as its widest source, which is 64 bits for the 64-bit and 32-bit slots, 32
bits for the 16-bit slots and 16 bits for the 8-bit slots.

.. list-table::
   :header-rows: 1

   * - Stage
     - Converter slot
     - Estimate slot
   * - 1
     - Decode the source format, take the magnitude of an integer, and
       compute the right shift that places the integer point or the
       destination's minimum exponent
     - Decode, count leading zeros of the fraction and normalize a subnormal
   * - 2
     - Either count leading zeros and shift left (integer sources and
       widening), or shift right with a sticky bit (integer destinations and
       narrowing), and bias the exponent for the destination
     - Look up the table, compute the exponent and handle the special inputs
   * - 3
     - Round, detect overflow and pack, or round and saturate an integer,
       then select the result word
     - Select the result word

Stage 3 rounds and packs an FP result in ``spw_fcvt_pack``, one module
whose exponent and fraction widths are parameters. Every FP slot has one
instance for its own format.

BF16 has the exponent range of FP32, so the BF16 conversions reuse the FP32
decode and bias. The widening source select places a BF16 source in the
upper half of an FP32 operand, and the 32-bit slot decodes it as a native
FP32 on the right-shift path with a shift of zero. A subnormal therefore
stays subnormal and the result is exact. For narrowing, each 16-bit slot
decodes its FP32 source as it does for FP16, with the BF16 bias and
exponent limits chosen in the existing muxes, and rounds in a second
``spw_fcvt_pack`` instance of 8-bit precision beside the FP16 one, with
round to odd tied off because no BF16 narrowing uses it. For a BF16 micro-op
the result select in stage 3 takes that instance's output. Neither conversion adds a logic level in
front of the existing selects.

The third stage holds one carry-propagate add of at most 64 bits. A negative
integer result is formed in the same adder as its rounding increment, as
``~magnitude + !increment``, to avoid a second carry chain.

Special cases
-------------

Every NaN result is the canonical NaN. A signaling NaN raises NV in every
conversion between FP formats, widening included, and in both estimates.

An integer conversion of a NaN, an infinity or an out-of-range value
saturates and raises NV alone, without NX.

.. list-table::
   :header-rows: 1

   * - Input
     - Unsigned result
     - Signed result
   * - NaN, +inf, or above the range after rounding
     - All ones
     - Largest positive value
   * - -inf, or below the range after rounding
     - Zero
     - Most negative value

A negative input that rounds to zero gives zero with NX and no NV, also for
unsigned destinations.

Narrowing FP conversions detect tininess after rounding, as the RISC-V
specification requires. A result is tiny unless rounding at the full
precision of the destination, with an unbounded exponent, reaches the
smallest normal value. The slot decides this in stage 2 for inputs exactly
one binade below that value, and UF is raised when a tiny result is also
inexact. Round to odd truncates and sets the LSB of an inexact result, and it
gives the largest finite value with OF and NX on overflow.

Every FP32 source below the smallest normal is tiny for BF16, since the two
formats share that value. The slot marks an FP32 subnormal as tiny in stage 1
and decides in stage 2, at 8-bit precision, whether rounding with an
unbounded exponent reaches the smallest normal. For example, 0x007F8000
rounds to 0x0080 in RNE but stays below the smallest normal at 8-bit
precision, so it raises UF and NX.

A BF16 NaN result is 0x7FC0 and an FP32 NaN result from BF16 is 0x7FC00000,
and a signaling NaN raises NV in both directions.

Estimates
---------

``vfrec7`` and ``vfrsqrt7`` follow the RISC-V V specification (sections
Vector Floating-Point Reciprocal Estimate Instruction and Vector
Floating-Point Reciprocal Square-Root Estimate Instruction). The table index
is the seven leading bits of the normalized fraction, or for ``vfrsqrt7`` the
exponent LSB followed by six fraction bits. ``vfrec7`` results below the
normal range are denormalized by one or two bits, and inputs whose
normalized exponent is below -1 overflow to an infinity or the largest
finite value by the rounding mode.

The two 128-entry tables in ``rtl/fpu/spw_fcvt_estimate_table.sv`` are
generated by ``dv/scripts/gen_estimate_tables.py``. Each entry is the
estimate at the midpoint of its input interval, rounded to the nearest
7-bit fraction, computed in exact integer arithmetic. The script checks the
tables against the four FP32 examples of the specification before it writes
the file. To regenerate the file, run::

   python3 dv/scripts/gen_estimate_tables.py

The generated tables are identical to those of the reference model.

Verification
------------

``make test-fcvt`` generates the vectors with fixed seeds, builds the
testbench with Verilator and runs it. Set ``STOP_ON_FAIL=1`` to stop at the
first mismatch. Expected conversion results come from Berkeley SoftFloat 3
through softfloatpy with tininess after rounding, and round to odd is derived
from round towards zero. Expected estimates come from a Python model in
``dv/unit/fcvt/gen_fcvt_vectors.py`` written from the specification text,
with its own table computation.

There are 62 kinds, which cover every operation, every shape and every
format pair. Each kind has 1,000 micro-ops, or 20,000 for the two BF16
kinds, with the rounding mode cycling through all five modes, and the
operations that ignore the rounding mode also see reserved modes. The operands mix zeros, infinities, quiet and signaling
NaNs, subnormals, random encodings, values at and around the integer range
limits with every rounding pattern below the integer point, values around
the overflow and subnormal thresholds of narrowing, and integers with
halfway patterns below the destination precision. ``vfrec7`` and
``vfrsqrt7`` at FP16 are also run on all 65,536 inputs, and so is BF16
widening. A directed BF16 narrowing file of 95 micro-ops runs 76 FP32 values
in all five modes: zeros, infinities, quiet and signaling NaNs (including
payloads only in the low half), the largest finite values and the halfway
points around them, FP32 subnormals at and around every BF16 rounding
boundary, the smallest normal, and halfway cases at 1.0, each with both
signs. Half of the kinds run
back to back and the other half with random idle cycles. The first kind then
runs again with a reset asserted for two cycles at micro-op 500, while three
micro-ops are in flight and a fourth is offered. ``valid_o`` must stay low
during the reset, the flushed micro-ops must never appear, and the next
micro-op is offered in the first cycle after the reset ends. Every result word
and the flags of every destination slot are compared.

``make test-fcvt-sweep`` runs outside CI and needs Spike (installed by
``dv/sw/install_spike.sh``) and the RISC-V cross compiler. It runs the
estimate sweep program of the software flow on Spike, which gives
``vfrec7`` and ``vfrsqrt7`` results and flags for 1,007,532 inputs, packs
them into micro-ops with ``dv/unit/fcvt/sweep_to_vectors.py`` and replays them
through the same testbench.

.. list-table::
   :header-rows: 1

   * - Target
     - Result
   * - ``make test-fcvt``
     - 166,628 micro-ops passed, 0 failed
   * - ``make test-fcvt-sweep``
     - 583,014 micro-ops passed, 0 failed
