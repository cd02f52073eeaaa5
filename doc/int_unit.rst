Integer and fixed-point unit
============================

``spw_int_unit`` is the integer unit of a lane. It takes one 64-bit lane word
per source and cycle and holds five pipelines side by side: the ALU
(``spw_int_unit`` itself), the multiplier (``spw_int_mul``), the carry-less
multiplier (``spw_int_clmul``), the divider (``spw_int_div``) and the
fixed-point datapath (``spw_int_fixp``). The op code selects the pipeline.
Every pipeline registers its own result, and the unit ORs the five result
registers onto ``result_o`` and ``sat_o``. The pipelines
take their element masks from the helpers of ``spw_int_pkg`` (element starts,
slot byte and bit masks, element signs and carries), so every pipeline places
elements in the lane word the same way. The lane port
issues a micro-op only when its result leaves after that of every older one,
so no two results ever leave in the same cycle.

Each pipeline has a fixed latency, from the cycle in which the unit takes the
micro-op to the cycle in which ``valid_o`` is high. A divide is taken when
``valid_i`` and ``ready_o`` are both high, and every other micro-op when
``valid_i`` is high. ``int_latency()`` in ``spw_if_pkg`` returns the same
figures. No latency depends on a data value, and only the divider's depends
on SEW, so every Zvbb and Zvbc operation takes the same number of cycles
whatever its operands are, as Zvkt requires.

.. list-table::
   :header-rows: 1

   * - Pipeline
     - Op codes
     - Latency (cycles)
   * - ALU
     - ``INT_ADD`` to ``INT_WSLL``
     - 2 (``INT_ALU_LATENCY``)
   * - Multiplier
     - ``INT_MUL`` to ``INT_WMACCUS``, ``INT_SMUL``
     - 3 (``INT_MUL_LATENCY``)
   * - Carry-less multiplier
     - ``INT_CLMUL``, ``INT_CLMULH``
     - 3 (``INT_MUL_LATENCY``)
   * - Divider
     - ``INT_DIVU`` to ``INT_REM``
     - 6, 10, 18 or 34 at SEW 8, 16, 32 or 64 (``IDIV_LATENCY_E8`` to ``IDIV_LATENCY_E64``)
   * - Fixed point
     - ``INT_SADDU`` to ``INT_ASUB``, ``INT_SSRL`` to ``INT_NCLIP``
     - 2 (``INT_ALU_LATENCY``)

Ports
-----

.. list-table::
   :header-rows: 1

   * - Port
     - Direction
     - Width
     - Meaning
   * - ``clk_i``, ``rst_ni``
     - in
     - 1
     - Clock and asynchronous reset, active low
   * - ``valid_i``
     - in
     - 1
     - A micro-op is on the inputs
   * - ``ready_o``
     - out
     - 1
     - The divider takes a divide. Low only while a divide is in flight, and high again in the cycle in which its result leaves. It never depends on ``valid_i``. The other pipelines take a micro-op in every cycle, whatever ``ready_o`` is.
   * - ``op_i``
     - in
     - ``int_op_e``
     - Operation
   * - ``sew_i``
     - in
     - ``ew_e``
     - Source element width
   * - ``wide_dst_i``, ``wide_vs2_i``, ``narrow_i``
     - in
     - 1 each
     - Widening destination, wide vs2, narrowing source
   * - ``ext_ratio_i``, ``src_part_i``, ``eg_i``
     - in
     - 2, 3, ``eg_idx_t``
     - Extension ratio, source part and element group (``vzext``, ``vsext``, ``vid``)
   * - ``masked_i``, ``v0_i``
     - in
     - 1, 8
     - Carry and merge inputs from v0
   * - ``a_i``, ``a_hi_i``
     - in
     - 64 each
     - vs2, and the upper vs2 word of a narrowing micro-op
   * - ``b_i``
     - in
     - 64
     - vs1 or the replicated scalar
   * - ``c_i``
     - in
     - 64
     - Old destination word
   * - ``vxrm_i``
     - in
     - 2
     - Fixed-point rounding mode
   * - ``valid_o``, ``result_o``
     - out
     - 1, 64
     - Result word
   * - ``mask_o``
     - out
     - 8
     - Compare and carry-out bits per slot
   * - ``sat_o``
     - out
     - 8
     - Saturation per destination slot, zero for operations that cannot saturate

For a widening micro-op the lane places the selected narrow half of vs2 and
vs1 in the low 32 bits of ``a_i`` and ``b_i``. The multiplier extends them to
``2 * SEW`` itself, with the signedness of the operation, and the ALU
zero-extends both sources of ``vwsll``.

Bit manipulation
----------------

The Zvbb operations run in the ALU at its rate and latency. ``a_i`` is vs2
and ``b_i`` is vs1, the replicated scalar or the replicated immediate.
``masked_i`` and ``v0_i`` do not affect them, because the lane leaves
inactive elements undisturbed through its byte enables.

.. list-table::
   :header-rows: 1

   * - Operation
     - Result per element
   * - ``INT_ANDN``
     - ``a & ~b``
   * - ``INT_BREV``, ``INT_BREV8``, ``INT_REV8``
     - ``a`` with the order of its bits, of the bits in each byte, or of its bytes reversed
   * - ``INT_CLZ``, ``INT_CTZ``
     - Leading or trailing zero bits of ``a``, SEW for a zero element
   * - ``INT_CPOP``
     - Number of one bits of ``a``
   * - ``INT_ROL``, ``INT_ROR``
     - ``a`` rotated left or right by the low ``log2(SEW)`` bits of ``b``
   * - ``INT_WSLL``
     - ``a`` zero-extended to ``2 * SEW`` and shifted left by the low ``log2(2 * SEW)`` bits of ``b``

The reversals are wiring, selected in stage 1 and passed to the result like
``vzext``. A rotate uses both existing shifters of one element width. Stage 1
sends vs2 to the left shifter and, in place of the upper narrowing word, to
the right shifter. It gives one of them the amount and the other ``SEW``
minus the amount, taken modulo SEW, and stage 2 ORs the two shifted words.
``vwsll`` goes through the left shifter at ``2 * SEW`` like ``vsll`` with
the extended sources.

The counts are split across the two stages. Stage 1 reverses the element
for ``vclz``, so that every count is either a population count or a
trailing-zero count, and registers a 4-bit count and a zero flag for each
byte. Stage 2 adds the byte counts pairwise into 16, 32 and 64-bit counts.
A trailing-zero count adds its upper half only when the lower half is all
zero, and since a zero half already counts its full width, a zero element
gives SEW. Each level is one adder of at most seven bits.

Multiplier
----------

The multiplier is one packed 64 x 64 array. It forms all 64 byte products
``x[i] * y[j]`` and keeps those whose two bytes belong to the same element,
at bit ``8 * (i + j)``. That position is the same for every element width, so
element ``k`` finds its double-width product in bits ``[2 * SEW * k +: 2 *
SEW]`` of a 128-bit field word. A signed factor adds one correction row
(``~y`` plus one, or ``~x`` plus one) into the upper half of its field. The
addend of a multiply-add and the rounding half of ``vsmul`` go into the lower
half. A carry-save tree reduces the 19 rows to two, and a segmented
Kogge-Stone adder adds them. Every carry that would cross a field boundary is
dropped, in the tree as well as in the adder, so each field is exact modulo
``2^(2 * SEW)``.

The unit decodes the op code for the multiplier (``mul_ctrl_t`` in
``spw_int_pkg``) in the cycle the micro-op enters: the product element width,
the factor swap of ``vmadd`` and ``vnmsub``, the signedness of each factor,
accumulate, negate and the product half. Stage 1 of ``spw_int_mul`` starts
from these controls, because the decode and the fanout of its selects left
too little of the cycle for the byte products when the multiplier is laid out
as a block of its own.

.. list-table::
   :header-rows: 1

   * - Stage
     - Work
   * - 1
     - Operand select and extension, byte products, two carry-save levels (19 to 9 rows)
   * - 2
     - Four carry-save levels (9 to 2 rows) and the 128-bit carry-propagate add
   * - 3
     - Half select, ``vsmul`` rounding and saturation

The operands of the multiply-adds follow the V specification. ``a_i`` is
vs2, ``b_i`` is vs1 or the scalar and ``c_i`` is the old vd.

.. list-table::
   :header-rows: 1

   * - Operation
     - Factors
     - Addend
     - Result
   * - ``INT_MACC``, ``INT_NMSAC``
     - ``b``, ``a``
     - ``c``
     - ``c + a * b``, ``c - a * b``
   * - ``INT_MADD``, ``INT_NMSUB``
     - ``b``, ``c``
     - ``a``
     - ``a + b * c``, ``a - b * c``
   * - ``INT_WMACC``, ``INT_WMACCU``, ``INT_WMACCSU``, ``INT_WMACCUS``
     - ``b``, ``a`` at ``2 * SEW``
     - ``c``
     - ``c + a * b`` at ``2 * SEW``

The subtracting forms add ``~addend`` and invert the sum, which equals
``addend - product`` without a second carry chain. The widening products are
the low half of a ``2 * SEW`` multiply of the extended sources. ``vsmul``
uses the full signed product. For ``rnu`` and ``rne`` the tree adds
``2^(SEW - 2)``, and stage 3 clears the lsb of an ``rne`` result whose
remaining ``SEW - 1`` low bits are all zero, which is exactly the tie case.
For ``rod`` it sets the lsb when any of those bits is one. Only the most
negative value squared overflows, and it gives the largest positive value
with its ``sat_o`` bit set.

Carry-less multiplier
---------------------

``spw_int_clmul`` gives the low (``vclmul``) or high (``vclmulh``) 64 bits
of the carry-less product of ``a_i`` and ``b_i``. The integer multiplier
cannot serve it, because its partial products carry into one another. Zvbc
is reserved unless SEW is 64, so the unit always treats the word as one
64-bit element and ignores ``sew_i``.

Only the low half of a product is built. The high half of ``a x b`` equals
the low half of ``reverse(a) x reverse(b)`` with its bits reversed and moved
down by one place, and bit 63 of the high half is always zero. For
``vclmulh`` the operands are therefore reversed on the way in and the
product on the way out, so one triangle of 2,080 AND terms serves both
operations. Each product bit is the XOR of up to 64 terms, a tree six gates
deep.

.. list-table::
   :header-rows: 1

   * - Stage
     - Work
   * - 1
     - Operand reversal for ``vclmulh``
   * - 2
     - AND terms and XOR trees of the 64 low product bits
   * - 3
     - Output reversal and shift for ``vclmulh``

The pipeline takes one micro-op in every cycle and has the multiplier's
latency of 3 cycles, which ``int_latency()`` already gives for both op
codes.

The carry-less multiplier was synthesized alone and inside the unit at the
slow (WC) and fast (BC) corners with the project's SDC, which gives every
input 750 ps of the 2.5 ns period::

   make flow-finish FLOW_DESIGN=spw_int_clmul FLOW_STEPS=synth FLOW_STAGE=1_synth JOBS=2
   make flow-finish FLOW_DESIGN=spw_int_unit FLOW_STEPS=synth FLOW_STAGE=1_synth JOBS=3

.. list-table::
   :header-rows: 1

   * - Block
     - Cells
     - Area (um2)
     - WC setup slack (ps)
     - BC setup slack (ps)
   * - ``spw_int_clmul``
     - 5,920
     - 765
     - +1,408.3
     - +1,563.3
   * - ``spw_int_unit``
     - 70,991
     - 8,196
     - +222.8
     - +994.3

Inside the unit, the worst endpoint of the carry-less multiplier has
a slack of +1,152.1 ps (``b_i`` to the stage 1 operand register), that of
the byte counts +775.7 ps and that of the shift amounts, which now also
serve the rotates and ``vwsll``, +741.7 ps. The 14 endpoints of the unit
that miss the margin of +250 ps are all in stage 1 of the integer
multiplier, from ``op_i`` to ``u_mul.s1_rows_q``. That path did not change,
and it also misses the margin in the tree before Zvbb and Zvbc, where the
same command gave +150.6 ps for 62,749 cells. About 640 ps of the path are
the decode of ``op_i`` and the buffer tree of the operand select, and moving
the second carry-save level into stage 2 gained only 8.6 ps with the same
command. Inside the lane, ``op_i`` comes straight from the port's issue
register and has no input delay.

``make netlist-test-int`` runs the unit testbench on this netlist with four
vectors per case, and all 2,220 results pass, those of every Zvbb and Zvbc
operation included.

The lane is laid out with the multiplier and the divider as blocks of their
own, apart from the rest of the unit, so there the controls of
``mul_ctrl_t`` cross a block boundary with the full input delay. With the
decode in the unit, synthesis of these blocks (``make flow-finish
FLOW_DESIGN=<block> FLOW_STEPS=synth FLOW_STAGE=1_synth``) gives these
figures.

.. list-table::
   :header-rows: 1

   * - Block
     - Cells
     - WC setup slack (ps)
     - BC setup slack (ps)
     - Worst path
   * - ``spw_int_mul``
     - 34,870
     - +371.7
     - +1,045.2
     - ``ctrl_i`` (swap) to ``s1_rows_q``
   * - ``spw_int_unit_glue``
     - 30,392
     - +291.8
     - +603.1
     - ``sew_i`` to the element width in ``u_mul_ctrl_i``

The worst path of ``spw_int_unit_glue`` is a chain of ten buffers that
synthesis places on ``sew_i``, which has about a hundred loads, followed by
the two gates of the element width.

Divider
-------

The divider works on all elements of a micro-op together, with a radix-4
restoring recurrence of two quotient bits per cycle. Each element keeps a
partial remainder and a quotient register, which starts as the dividend and
shifts the quotient digits in from below. In each cycle three segmented
subtractors compare the shifted remainder with ``d``, ``2d`` and ``3d``, and
the largest multiple that fits gives the digit. The shifted remainder has two
bits above the element, which are compared separately from the carry of each
subtractor.

.. list-table::
   :header-rows: 1

   * - Cycle after acceptance
     - Work
   * - 0
     - Operand magnitudes, zero and unit divisors
   * - 1 to SEW / 2
     - One radix-4 step per cycle (``3d`` is formed during step 1)
   * - SEW / 2 + 1
     - Sign fix-up of the quotient or remainder into the result register
   * - SEW / 2 + 2
     - ``valid_o``, and ``ready_o`` is high again

Step 1 cannot use ``3d`` yet. A digit of 3 is only possible in that step for
a divisor of 0 or 1, so those two cases are flagged at acceptance and handled
directly.

The special cases need no extra result path:

.. list-table::
   :header-rows: 1

   * - Case
     - Quotient
     - Remainder
   * - Division by zero
     - All ones (the quotient sign fix-up is suppressed)
     - The dividend
   * - Most negative value divided by -1
     - The dividend
     - 0

A reset in the middle of a divide abandons it. The unit then accepts a new
micro-op in the first cycle after reset.

Fixed point
-----------

The fixed-point datapath has two stages like the ALU. Stage 1 prepares the
operands of one segmented adder, and stage 2 adds them and saturates or
clips.

.. list-table::
   :header-rows: 1

   * - Operation
     - Result per element
   * - ``INT_SADDU``, ``INT_SADD``, ``INT_SSUBU``, ``INT_SSUB``
     - ``a + b`` or ``a - b``, saturated to the SEW range
   * - ``INT_AADDU``, ``INT_AADD``, ``INT_ASUBU``, ``INT_ASUB``
     - ``(a + b) >> 1`` or ``(a - b) >> 1`` at ``SEW + 1`` bits, rounded by ``vxrm``
   * - ``INT_SSRL``, ``INT_SSRA``
     - ``a`` shifted right by the low ``log2(SEW)`` bits of ``b``, rounded by ``vxrm``
   * - ``INT_NCLIPU``, ``INT_NCLIP``
     - The ``2 * SEW`` element of ``a_i`` or ``a_hi_i`` shifted right by the low ``log2(2 * SEW)`` bits of ``b``, rounded and clipped to SEW

The averaging adds take ``(a >> 1) + (b >> 1)`` plus the carry out of bit 0
plus the rounding increment. That sum of three terms can add 2 at the lsb,
so stage 1 reduces it with one carry-save step. The scaling shifts find the
lsb, the half bit and the sticky bits of every element in stage 1, and
stage 2 adds the increment. The ``vxrm`` modes are those of the V
specification: ``rnu`` (0), ``rne`` (1), ``rdn`` (2) and ``rod`` (3).

``sat_o`` is set for a destination slot whose result was saturated or
clipped. The lane ORs it over the active elements into ``vxsat``.

Verification
------------

``make test-int`` runs ``dv/unit/int/tb_spw_int_unit.sv`` on one unit. The
vectors come from ``dv/unit/int/gen_int_vectors.py``, which evaluates every
operation on Python integers with a fixed seed at build time. It covers
every multiply, divide and fixed-point operation at every legal SEW, every
``vxrm`` mode for the rounding operations, replicated scalars as in the
``.vx`` and ``.vi`` forms, and a few ALU operations to mix with them. The
operands are biased towards 0, 1, -1, the most negative and most positive
values and small numbers, so saturation, signed overflow and division by zero
occur at every SEW.

Every Zvbb operation is covered at every legal SEW and both carry-less
multiplies at SEW 64, in the ``.vv``, ``.vx`` and ``.vi`` forms that the
instruction has. Their sources are biased towards zero, all ones, single
bits and runs of zeros at either end, and their amounts towards 0,
``SEW - 1``, SEW, values past SEW and all ones (``2 * SEW`` for
``vwsll``). Half of these vectors set ``masked_i`` with a random ``v0_i``,
which must not change the result.

The testbench issues the vectors in random order, first back to back and
then with random gaps. It issues a micro-op only when its result, due after
``int_latency()`` cycles, leaves after the previous one, and a divide only
when ``ready_o`` is high. So ALU, multiply and fixed-point micro-ops enter
while a divide is running and leave after it. ``ready_o`` is checked in every
cycle. Every result must arrive in exactly its due cycle with the
expected word and ``sat_o``. A reset is applied in the middle of a divide,
before and after the traffic, followed by a micro-op in the first cycle
after reset. The divider asserts its own latency. The run ends with
``N passed, M failed`` and accepts ``STOP_ON_FAIL=1``. With the seeds in
``dv/mk/int.mk`` it checks 33,244 results, and all of them pass.
