Divide and square root unit
===========================

``spw_fdiv_unit`` divides and takes square roots for one lane. It takes one
64-bit lane word from each source, works on every element of the word
together and returns the result word after a fixed number of cycles that
depends only on the format. The unit is iterative and holds one micro-op at a
time. Every result is rounded once, in all five rounding modes.

The significands run through a digit recurrence after the prescaled SRT
division of the vector FP reference design (sections on the division
algorithm and on fixed vector latency). Each cycle performs two radix-4
iterations, so four quotient bits are retired per cycle. The partial
remainder stays in carry-save form between iterations and between cycles, so
no carry-propagate add sits inside the loop. Square root reuses the same
residual registers, carry-save adder and on-the-fly conversion, and differs
only in its subtrahend and its digit selection row.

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
     - A micro-op is offered this cycle
   * - ``ready_o``
     - out
     - 1
     - The unit accepts a micro-op this cycle
   * - ``op_i``
     - in
     - ``fpu_op_e``
     - ``FPU_DIV``, ``FPU_RDIV`` or ``FPU_SQRT``
   * - ``fmt_i``
     - in
     - ``fp_fmt_e``
     - Element format
   * - ``a_i``
     - in
     - 64
     - vs2 elements
   * - ``b_i``
     - in
     - 64
     - vs1 elements, or the NaN-box checked scalar replicated into every slot
   * - ``rm_i``
     - in
     - ``rm_e``
     - Rounding mode, never ``RM_DYN`` or reserved
   * - ``valid_o``
     - out
     - 1
     - Result of the micro-op accepted one latency earlier
   * - ``result_o``
     - out
     - 64
     - Result elements
   * - ``flags_o``
     - out
     - 4 x ``fflags_t``
     - Flags of result slot k in entry k, zero for unused slots

Element k of width W sits at bits ``[k*W +: W]``. ``result_o`` and
``flags_o`` are valid only with ``valid_o``.

A micro-op is accepted in a cycle with ``valid_i`` and ``ready_o`` both
high. ``ready_o`` is high while the unit is idle and in the cycle a result
leaves on ``valid_o``, so you can issue divides back to back without a gap.
It never depends on ``valid_i``. It is low during reset and in the cycle
reset is released. A reset in the middle of a micro-op discards it, and no
``valid_o`` follows. The control state is reset and the datapath registers
are not.

.. list-table::
   :header-rows: 1

   * - ``op_i``
     - Result
   * - ``FPU_DIV``
     - a / b (``vfdiv.vv``, ``vfdiv.vf``)
   * - ``FPU_RDIV``
     - b / a (``vfrdiv.vf``)
   * - ``FPU_SQRT``
     - sqrt(a) (``vfsqrt.v``), ``b_i`` is ignored

Latency
-------

The latency counts from the cycle of the handshake to the cycle of
``valid_o``. It is the same for every operand, including zeros, subnormals,
infinities and NaNs, whose results are formed early and held. The figures are
``FDIV_LATENCY_F16``, ``FDIV_LATENCY_F32`` and ``FDIV_LATENCY_F64`` in
``spw_if_pkg``.

.. list-table::
   :header-rows: 1

   * - Format
     - Slots
     - Latency
     - Recurrence cycles
     - Quotient digits
   * - f16
     - 4
     - 9
     - 4
     - 8
   * - f32
     - 2
     - 13
     - 8
     - 16
   * - f64
     - 1
     - 20
     - 15
     - 30

The other five cycles are the capture of the operands, unpacking, prescaling,
the final remainder and rounding. A square root skips the first recurrence
cycle, because its seed already holds two digits. Division needs 7, 14 and 28
digits at f16, f32 and f64, and the spare digits only feed the sticky bit.

Slots
-----

The unit has four slots. Slot 0 is built for f64 and also runs f32 and f16,
slot 1 is built for f32 and also runs f16, and slots 2 and 3 run f16 only.
Each slot carries its significands MSB-aligned in a field of its widest
precision, so one recurrence serves every format that the slot runs, and
only unpacking and rounding look at the format.

.. list-table::
   :header-rows: 1

   * - Slot
     - f64 element
     - f32 element
     - f16 element
     - Fraction bits of the residual
   * - 0
     - 0
     - 0
     - 0
     - 61
   * - 1
     -
     - 1
     - 1
     - 33
   * - 2, 3
     -
     -
     - 2, 3
     - 19

Division
--------

Each operand is unpacked and subnormals are normalized by a leading-zero
count, so both significands x and d lie in [1, 2). In the prescaling cycle
the divisor is multiplied by a factor M, looked up from the four fraction
bits below its leading one. Each M is the sum of at most three signed powers
of two, so both products are formed by one 3:2 row and one carry-propagate
add, without a multiplier. The scaled divisor z = M*d lies within 0.038 of
one for every divisor.

.. list-table::
   :header-rows: 1

   * - Divisor bits
     - M
     - Divisor bits
     - M
   * - 0000
     - 1 - 2^-5
     - 1000
     - 2^-1 + 2^-3 + 2^-5
   * - 0001
     - 1 - 2^-3 + 2^-5
     - 1001
     - 2^-1 + 2^-3
   * - 0010
     - 1 - 2^-3 - 2^-7
     - 1010
     - 2^-1 + 2^-3 - 2^-6
   * - 0011
     - 1 - 2^-3 - 2^-4
     - 1011
     - 2^-1 + 2^-4 + 2^-6
   * - 0100
     - 2^-1 + 2^-2 + 2^-5
     - 1100
     - 2^-1 + 2^-4
   * - 0101
     - 2^-1 + 2^-2 - 2^-7
     - 1101
     - 2^-1 + 2^-5 + 2^-7
   * - 0110
     - 1 - 2^-2 - 2^-5
     - 1110
     - 2^-1 + 2^-6 + 2^-7
   * - 0111
     - 1 - 2^-2 - 2^-4
     - 1111
     - 2^-1 + 2^-7

The residual starts at w = M*x/4 and the quotient at zero. Each iteration
selects a digit q in {-2, ..., 2} and computes w' = 4w - q*z. The quotient
x/(4d) therefore lies in (1/8, 1/2), and its leading one is at 2^-2 exactly
when x >= d. That comparison is made in the prescaling cycle, so the result
exponent and the denormalizing shift are known long before the last digit.

Because z is close to one, the digit does not depend on the divisor. It is
4w rounded to the nearest integer, computed from an 8-bit estimate of 4w
(three integer and five fraction bits of each carry-save half, added). The
estimate runs at most 1/16 below 4w, which the thresholds below allow for.

Square root
-----------

The radicand is brought into [1/4, 1) with an even exponent, and the result
exponent is the unbiased exponent shifted right by one. Six bits of the
radicand select a seed of two digits (a multiple of 1/16 between 1/2 and 1)
from a 48-entry table, and the first residual is 8(x - seed^2). The recurrence
then keeps w = 4^j (x - S^2)/2 for the partial root S, so its residual has the
same range as a quotient residual. The subtrahend for digit s is
s(S + s*4^-(j+1)/2), formed from S and S - 4^-j of the on-the-fly converter
by shifting and by ORing a constant below the last digit, so no adder is
needed.

The digit of a square root depends on the partial root. The estimate is
compared with thresholds from the row given by 16*S rounded down, which is 7
to 16 after the seed. Row 16 is also the quotient row.

.. list-table::
   :header-rows: 1

   * - Row
     - q = -1 from
     - q = 0 from
     - q = 1 from
     - q = 2 from
   * - 7
     - -23/32
     - -8/32
     - 7/32
     - 22/32
   * - 8
     - -25/32
     - -8/32
     - 8/32
     - 25/32
   * - 9
     - -28/32
     - -9/32
     - 9/32
     - 29/32
   * - 10
     - -31/32
     - -11/32
     - 10/32
     - 31/32
   * - 11
     - -34/32
     - -11/32
     - 11/32
     - 34/32
   * - 12
     - -37/32
     - -12/32
     - 12/32
     - 38/32
   * - 13
     - -40/32
     - -14/32
     - 13/32
     - 40/32
   * - 14
     - -43/32
     - -14/32
     - 14/32
     - 43/32
   * - 15
     - -46/32
     - -15/32
     - 15/32
     - 47/32
   * - 16 and quotients
     - -48/32
     - -16/32
     - 16/32
     - 48/32

An estimate below the q = -1 threshold selects -2. The thresholds were chosen
inside the containment and continuity bounds of each row for an estimate
error below 1/16 and a digit weight of at most 4^-3. Row 7 is reached only
from the third digit on, which needs a weight of at most 4^-4.

Result
------

The final cycle adds the two residual halves. When the remainder is negative,
the quotient or root is taken from the converter's second register (one unit
in the last digit lower), and a non-zero remainder sets the sticky bit. In
the same cycle both registers are shifted right by the amount that places the
format's significand at the rounding position, including the extra shift of
a subnormal result, and the shifted-out bits join the sticky bit. The round
cycle adds the increment and packs the result.

Rounding follows ``rm_i`` in all five modes. Overflow gives infinity or the
largest finite value as IEEE 754 prescribes for the mode, and raises OF and
NX. UF is raised for a tiny inexact result. RISC-V detects tininess after
rounding, but for these operations the two rules never differ. A quotient of
two p-bit significands that lies below a power of two lies more than 2^-p
below it (relative), so it never rounds up to that power at full precision.
A square root is never tiny.

.. list-table::
   :header-rows: 1

   * - Case
     - Result
     - Flags
   * - Any NaN operand
     - Canonical NaN
     - NV if a NaN is signaling
   * - 0 / 0, infinity / infinity
     - Canonical NaN
     - NV
   * - Finite non-zero / 0
     - Infinity with the quotient sign
     - DZ
   * - Infinity / finite
     - Infinity with the quotient sign
     - None
   * - 0 / non-zero, finite / infinity
     - Zero with the quotient sign
     - None
   * - sqrt of -0 or +0
     - The operand
     - None
   * - sqrt of a negative non-zero number or of -infinity
     - Canonical NaN
     - NV
   * - sqrt of +infinity
     - +infinity
     - None

Verification
------------

Run ``make test-fdiv``. ``dv/unit/fdiv/gen_fdiv_vectors.py`` writes 4,000
micro-ops for each operation and format (36,000 in all, seed 41) into
``build/fdiv`` with softfloatpy. It uses the operand pools of
``dv/tests/gen_fp_vectors.py``. The testbench ``dv/unit/fdiv/tb_fdiv_unit.sv``
is built with Verilator at ``-O0``. The target takes about 80 seconds on a
busy machine, nearly all of it in the build.

Every micro-op packs an independent element into each slot, with the rounding
mode cycling through all five. The operands cover random encodings, zeros,
infinities, quiet and signaling NaNs, subnormals, exact quotients and
squares, quotients near one, quotients that overflow or become subnormal,
quotients as close below the smallest normal number as the operands allow,
exact subnormal quotients by a power of two, and radicands near a square.
Note that a quotient can only be a tie between two results when it is
subnormal, and a square root never is, so the subnormal quotients by a power
of two are what exercise ties in ``RM_RNE`` and ``RM_RMM``.

The testbench offers each micro-op back to back or after a random gap,
compares every result word and all four flag entries bit-exactly, and counts
the cycles from each handshake to its ``valid_o``. About every 600 micro-ops
it resets the unit in the middle of an operation, checks that ``valid_o`` and
``ready_o`` stay low during reset and in the cycle it ends, and offers the
micro-op again from that cycle on. The assertions in the unit check the same
latency per format, and that every ``valid_o`` comes exactly one latency after
its handshake. The last line reads
``N passed, M failed``, and ``STOP_ON_FAIL=1`` stops at the first mismatch.

Larger sweeps use the same target, for example
``make test-fdiv FDIV_COUNT=10000 FDIV_SEED=3`` (90,000 micro-ops), which
passed with seeds 2 and 3.

In ``make synth`` on the release RTL the unit has 29,942 ASAP7 cells
inside the lane, and the lane has +699.3 ps of setup slack at WC. The
physical design document gives these figures and the unit's layout (Full design, Place and route).
