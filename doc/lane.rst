Vector lane
===========

``spw_lane`` holds one lane's share of the vector register file and the
per-lane functional units. The block contains four instances, one per
``LaneId``. Each lane keeps 128 bits of every register as two 64-bit words,
reads operands for its FMA, FP add and integer units through operand
collectors, and writes their results back through one arbiter per bank. Every
lane port passes through a register slice on both sides, so every wire between
a lane and the central units runs from flop to flop. All lanes see the same
micro-ops and raw requests, and their bank usage is identical, so the four
lanes stay in lockstep.

The lane never backpressures. The issuers keep the queues from overflowing
with credits, and the sequencer resolves every register hazard before it
sends a micro-op.

Ports
-----

The port types are defined in ``spw_if_pkg``.

.. list-table::
   :header-rows: 1

   * - Port
     - Direction
     - Type
     - Meaning
   * - ``fma_uop_valid_i``, ``fma_uop_i``
     - in
     - 1, ``uop_t``
     - FMA micro-op
   * - ``fpu_uop_valid_i``, ``fpu_uop_i``
     - in
     - 1, ``uop_t``
     - FP add, compare, sign, conversion, estimate, divide and square root micro-op
   * - ``int_uop_valid_i``, ``int_uop_i``
     - in
     - 1, ``uop_t``
     - Integer micro-op
   * - ``lsu_rd_valid_i``, ``lsu_rd_i``
     - in
     - 1, ``raw_rd_t``
     - Raw word read for the LSU
   * - ``lsu_rd_data_valid_o``, ``lsu_rd_data_o``
     - out
     - 1, ``lane_word_t``
     - Raw read data for the LSU, in request order
   * - ``lsu_wr_valid_i``, ``lsu_wr_i``
     - in
     - 1, ``raw_wr_t``
     - Raw word write from the LSU, with its own byte enables
   * - ``xln_rd_valid_i``, ``xln_rd_i``
     - in
     - 1, ``raw_rd_t``
     - Raw word read for the permute unit
   * - ``xln_rd_data_valid_o``, ``xln_rd_data_o``
     - out
     - 1, ``lane_word_t``
     - Raw read data for the permute unit, in request order
   * - ``xln_wr_valid_i``, ``xln_wr_i``
     - in
     - 1, ``raw_wr_t``
     - Raw word write from the permute unit
   * - ``report_o``
     - out
     - ``lane_report_t``
     - Read and write completion pulses, FP flags and ``vxsat``

Register file
-------------

``spw_lane_vrf`` stores 100 words of 64 bits in four flop banks of 25 rows,
two words for each of the 32 architectural registers, the 16 scratch
registers (v32 to v47) and the two reduction accumulators (v48 and v49). The
lane does not tell them apart.

Sixteen scratch registers are the most that one instruction can need.
Dispatch moves only vs2 and vs1, each as a whole group of at most eight
registers, and ``vmseq.vv v8, v8, v0, v0.t`` at LMUL=8 moves both. Its vs1
group (v0 to v7) is read at SEW while v0 is the mask, and its vs2 group (v8
to v15) is read at SEW while v8 takes the mask result. Both overlaps are
legal, because sources may overlap the mask register and a mask destination
may overlap the lowest register of a wider source group. No instruction can
move more, so the count stays at 16.

Word ``n = 2r + w`` of physical register ``r`` sits
in bank
``(n + n div 4 + n div 16) mod 4`` at row ``n div 4``, as computed by
``spw_pkg::word_bank`` and ``spw_pkg::word_row``. Each bank has one read port,
whose data is registered, and one write port with byte enables. A read and a
write of the same row in one cycle return the old word. The storage is not
reset.

The two words of v0 sit in row 0 of banks 0 and 1. The lane reads its v0
share straight from those flops, so the copy used for masking is current in
the cycle after every bank write to word 0 or 1, whichever port wrote it.

Operand collectors
------------------

Each of the FMA, FPU, integer, LSU read and permute read ports has its own
``spw_operand_collector`` behind the input slice. A collector holds 8 entries
in arrival order. An FU entry has four operand slots, which are filled as
follows.

.. list-table::
   :header-rows: 1

   * - Slot
     - Word read
     - Read when
   * - vs1
     - ``vs1_word``
     - ``rd_vs1`` and not ``scalar_op``. A scalar is replicated into every slot at SEW on arrival instead
   * - vs2
     - ``vs2_word``
     - ``rd_vs2``
   * - vs2 upper
     - ``vs2_word + 1``
     - ``rd_vs2`` and ``narrow``
   * - vd
     - ``vd_word``
     - ``rd_vd``. The slot holds zero otherwise

The FMA collector has no upper vs2 slot, because the FMA never narrows. A raw
read entry has one slot. Reads pass through two stages. In the select
stage, each collector picks, for every bank, the oldest operand that still
waits for that bank and places it in its request register for the bank. An
entry that is being written can already claim a bank that no older entry
waits for, so on idle banks the select stage overlaps the entry write. In
the arbitration stage, a round-robin arbiter per bank grants one of the five
request registers, and the bank is read. The word lands in the entry one
cycle later. Operands of younger entries are read as soon as their bank is
free, so a bank conflict of one entry does not hold back the others.

An entry leaves the collector only from the head, once all its operands are
in. Reads therefore complete in micro-op order on each port, even though the
bank reads themselves may be out of order. A raw read entry leaves as soon as
it is complete, and its word goes out through the output slice. An FU entry
also holds the latency of its micro-op, which the lane writes with the entry,
and it leaves once it is complete and its port offers that latency, as
described below. The collector makes this decision itself and drives the pop
to its port.

Functional unit ports
---------------------

``spw_lane_fu_port`` takes the head entry of an FU collector, packs the
operands into the issue register and steers it to one of the port's units.
The FMA and integer ports have one unit each. The FPU port has three, which
share the issue register and its operands. Each port writes its results in
micro-op order, one per cycle at most.

.. list-table::
   :header-rows: 1

   * - Port
     - Unit
     - Operations
     - Latency (cycles)
     - Result buffer entries
   * - FMA
     - ``spw_fma_unit``
     - every ``fma_op_e``
     - 5
     - 8
   * - FPU
     - ``spw_fp_add_unit``
     - ``FPU_ADD`` to ``FPU_MV``
     - 2
     - 6
   * - FPU
     - ``spw_fcvt_unit``
     - ``FPU_CVT_*``, ``FPU_REC7``, ``FPU_RSQRT7``
     - 3
     - (shared)
   * - FPU
     - ``spw_fdiv_unit``
     - ``FPU_DIV``, ``FPU_RDIV``, ``FPU_SQRT``
     - 9, 13 and 20 at FP16, FP32 and FP64
     - (shared)
   * - INT
     - ``spw_int_unit``
     - ALU and fixed point, multiplier, divider
     - 2, 3, and 6 to 34 by SEW
     - 6

The latency of each micro-op comes from ``fpu_latency`` and ``int_latency``
in ``spw_if_pkg``, counted from the cycle the micro-op enters the unit. The
head issues when all of these hold:

- its result leaves the unit after that of every older micro-op on the port,
  so results stay in order and no two units deliver in the same cycle;
- the count of micro-ops in the issue register, the units and the result
  buffer is below the buffer depth, so no unit ever stalls;
- for a divide, the divider takes it in the cycle it enters.

The first rule is kept with one down-counter per port that holds the cycles
until the last issued result leaves. A head of latency ``L`` issues while the
counter is at most ``L``. Micro-ops of one latency therefore issue back to
back, a shorter one behind a longer one waits for the difference, and a
micro-op behind a divide waits at most for that divide. The port keeps a
second counter for its divider, loaded with ``L - 1`` when a divide issues,
because the divider accepts the next divide in the cycle its result leaves.
Non-divide micro-ops enter the integer unit while its divider is busy.

The port checks these rules for every latency of the port rather than for
the head, and offers one ready bit per latency to its collector
(``latency_ready_o``). The collector pops a complete head when the bit of the
head's latency is set. The bits depend only on the port's counters, so the
pop needs no decode of the head in the port, and the head leaves in the same
cycle as if the port had decoded it. A divide is known by its latency alone,
because no other micro-op of a port shares a latency with a divide.

The destination word, the enables, the active slots and the mask controls
wait in a side FIFO in issue order. A shift register of one bit per cycle of
the longest latency marks the cycle in which each result leaves, and that
bit pops the side FIFO and pushes the result buffer. A result that leaves
the unit while the buffer is empty goes to the writeback in the same cycle
and enters the buffer only if its bank is not granted.

The operands reach every unit the same way. ``a`` is vs2, ``b`` is vs1 or the
replicated scalar, and ``c`` is the old vd. For a widening micro-op the lane
moves half ``src_part[0]`` of vs1 into ``b[31:0]``, and of vs2 into
``a[31:0]`` unless ``wide_vs2`` is set. The converter and the integer unit
also receive the upper narrowing word (``a_hi``). The integer unit receives
the v0 bits of the destination slots and ``vxrm``.

On the FPU port, ``FPU_MERGE`` and ``FPU_MV`` are selected in the lane from
``a``, ``b`` and v0, and the adder result of those micro-ops is dropped.

Flags come as one ``fflags_t`` per destination slot. The converter gives
eight, because a narrowing conversion to 8-bit integers has eight
destination slots, and the adder, FMA and divider give four. The port ORs the
flags of the active slots into the result.

These assertions run in every simulation:

.. list-table::
   :header-rows: 1

   * - Assertion
     - Rule
   * - ``unit_results_in_order``
     - A result leaves exactly when the port expects it, from the unit the side FIFO names
   * - ``unit_result_expected``
     - No unit delivers a result that the port does not expect
   * - ``one_unit_result``
     - At most one unit of a port delivers in a cycle
   * - ``divider_free``
     - A divide enters only while the unit's ``ready_o`` is high
   * - ``latency_fits``
     - Every latency lies between 2 and the port's longest
   * - ``issue_when_ready``
     - A micro-op issues only while its latency is ready, and its latency marks a divide exactly when it is one
   * - ``result_space``
     - A result is pushed into the result buffer only when it has room
   * - ``reserved_covers_buffer``
     - The count of issued micro-ops covers the result buffer and never exceeds its depth
   * - ``done_when_valid``
     - The writeback completes only a result that the port offers

Writeback
---------

``spw_lane_writeback`` looks at the heads of the three result buffers and of
the two raw write queues (8 entries each). Each head that needs a bank
requests the bank of its word, and a round-robin arbiter per bank grants one
write per cycle. The grant completes the head. The granted row, data and
byte enables are registered and written to the bank in the next cycle. A
head whose byte enables are all zero needs no bank and completes at once. A
raw write that leaves the input slice while its queue is empty is offered to
the arbiter in the same cycle and enters the queue only if it is not granted,
so an LSU or permute write is granted in the cycle after it arrives and
reaches the bank one cycle later. This shortens the path from a load's data
to its first consumer by one cycle, which the SGEMM loop needs.

Mask destinations go through the mask accumulator, which is shared by the
integer and FPU ports. Only one mask-destination instruction may be in the
lanes at a time. Each micro-op merges its bits into the accumulator under its
bit enables. A micro-op with ``mask_first`` restarts the accumulator from the
old word read through ``rd_vd`` (or from zero without it). A micro-op with
``mask_last`` writes the merged word to ``vd_word`` with every byte enabled.
Other mask micro-ops complete without a bank write. The merge takes place at
the grant, so the accumulator holds the merged word one cycle before the bank
does.

These assertions check the write stage in every simulation:

.. list-table::
   :header-rows: 1

   * - Assertion
     - Rule
   * - ``one_write_per_bank``
     - The arbiter grants at most one write per bank and cycle
   * - ``one_mask_source``
     - At most one head completes a mask update in a cycle
   * - ``banks_written_after_done``
     - A bank is written exactly in the cycle after a head that needs it completes
   * - ``written_as_granted``
     - The row, data and byte enables written are those of that head
   * - ``bank_write_reported``
     - Every bank write has a ``write_done`` at the lane output in the same cycle

Reports and credits
-------------------

``report_o`` carries one pulse per event and is registered in the output
slice. A ``write_done`` is loaded at the clock edge of its writeback grant,
one cycle before the bank write, so it is high at the lane output in the
cycle in which the bank is written. Every micro-op gives exactly one
``read_done`` and one ``write_done`` pulse on its port, in micro-op order.

.. list-table::
   :header-rows: 1

   * - Port
     - ``read_done``
     - ``write_done``
   * - FMA, FPU, INT
     - The micro-op left its collector, with every operand and the v0 bits read
     - The word is written to the bank in this cycle, or the mask accumulator took the bits
   * - LSU read, permute read
     - The word was read and leaves on the data output in the same cycle
     - Same cycle as ``read_done``
   * - LSU write, permute write
     - Same cycle as ``write_done``
     - The word is written to the bank in this cycle, or all its byte enables were zero

``fma_fflags`` and ``fpu_fflags`` are valid in the cycle of their port's
``write_done``. They are the OR of the unit flags over the active slots of the
result. ``int_vxsat`` follows the same rule with the saturation bits of the
integer unit. An issuer may hold 8 credits per port. It spends one for
every micro-op and gets it back when all four lanes have pulsed ``read_done``
(``write_done`` for the raw write ports).

Body and mask rules
-------------------

The lane works out, for every slot of the destination word, the element index
and whether the element is active. At a destination element width ``e``
(``2 * SEW`` for ``wide_dst``, SEW otherwise), slot ``k`` holds element
``i = eg * (256 / e) + 4k + LaneId``. The element is in the body when
``vstart <= i < vl``. It is active when it is in the body and either the
micro-op is unmasked or bit ``i div 4`` of the lane's v0 share is set.

Only active bytes are written, so tail and inactive elements keep their old
value. These micro-ops use v0 as data and write every body element:
``INT_ADC``, ``INT_SBC``, ``INT_MADC``, ``INT_MSBC``, ``INT_MERGE`` and
``FPU_MERGE``. For the carry operations, ``masked`` selects whether v0 is the
carry or borrow input. FP flags are ORed over active slots only.

A compare, ``INT_MADC`` or ``INT_MSBC`` micro-op at SEW places the bit of slot
``k`` at bit ``(eg * 64 / SEW + k) mod 64`` of mask word ``vd_word`` and
enables it when the element is active. A mask logical micro-op covers a whole
mask word, whose bit ``b`` in word ``eg`` is element ``4 * (64 * eg + b) +
LaneId``, and it writes its body bits. The sequencer sends mask logicals with
``mask_dst``, ``mask_first``, ``mask_last`` and ``rd_vd`` set.

Integer unit
------------

``spw_int_unit`` is a two-stage pipeline. The first stage widens, extends,
swaps and inverts operands and extracts the shift amounts. The second stage
holds one packed adder whose carries break at element boundaries, the
shifters, the compare logic and the result select. The multiplier, the
divider and the fixed-point datapath are separate pipelines inside this unit,
described in the Integer and fixed-point unit document.

.. list-table::
   :header-rows: 1

   * - Operation
     - Result per element (``a`` is vs2, ``b`` is vs1 or the scalar)
   * - ``INT_ADD``, ``INT_SUB``, ``INT_RSUB``
     - ``a + b``, ``a - b``, ``b - a``
   * - ``INT_ADC``, ``INT_SBC``
     - ``a + b + v0``, ``a - b - v0``
   * - ``INT_MADC``, ``INT_MSBC``
     - Carry out of ``a + b + cin``, borrow out of ``a - b - bin``, with ``cin`` and ``bin`` from v0 when ``masked``
   * - ``INT_AND``, ``INT_OR``, ``INT_XOR``
     - Bitwise
   * - ``INT_SLL``, ``INT_SRL``, ``INT_SRA``
     - ``a`` shifted by the low ``log2(SEW)`` bits of ``b``
   * - ``INT_MSEQ`` to ``INT_MSGT``
     - Mask bit of ``a == b``, ``!=``, ``<``, ``<=`` and ``>``, unsigned and signed
   * - ``INT_MINU``, ``INT_MIN``, ``INT_MAXU``, ``INT_MAX``
     - Minimum or maximum, unsigned or signed
   * - ``INT_MERGE``
     - ``v0 ? b : a`` when masked, ``b`` when not (``vmv.v.*``)
   * - ``INT_MV``
     - ``b``
   * - ``INT_WADDU``, ``INT_WADD``, ``INT_WSUBU``, ``INT_WSUB``
     - ``a + b`` or ``a - b`` at ``2 * SEW``, sources zero- or sign-extended, ``a`` already wide with ``wide_vs2``
   * - ``INT_ZEXT``, ``INT_SEXT``
     - Part ``src_part`` of vs2 at ``SEW >> ext_ratio``, extended to SEW
   * - ``INT_NSRL``, ``INT_NSRA``
     - Elements of the word pair ``vs2_word``, ``vs2_word + 1`` at ``2 * SEW`` shifted right by the low ``log2(2 * SEW)`` bits of ``b`` and truncated to SEW
   * - ``INT_VID``
     - Element index ``i``, truncated to SEW
   * - ``INT_MAND`` to ``INT_MXNOR``
     - Bitwise on whole mask words (``MANDN`` is ``a & ~b``, ``MORN`` is ``a | ~b``)

Timing
------

The table gives the lane's pipeline with no bank conflict and no backpressure
from full buffers. Cycle 0 is the cycle in which the request is on the lane
input.

.. list-table::
   :header-rows: 1

   * - Cycle
     - Stage
   * - 0
     - Input slice
   * - 1
     - Collector entry written, with its select into the request registers
   * - 2
     - Bank arbitration and bank read
   * - 3
     - Operand written into the entry
   * - 4
     - Head leaves the collector (``read_done``) into the issue register, or raw data into the output slice
   * - 5 to 6
     - Integer or FP add unit (5 to 9 for the FMA)
   * - 7
     - Writeback grant and ``write_done`` into the output slice (10 for the FMA)
   * - 8
     - Bank write, with ``write_done`` at the lane output (11 for the FMA)

The collector select and the bank arbitration are one stage each, and the
integer unit holds one carry-propagate add per stage.

Verification
------------

``make test-lane`` runs ``dv/unit/lane/tb_spw_lane.sv`` on all four lanes at
once. The testbench acts as a sequencer. It expands random instructions into
micro-ops, mixes in raw reads and writes on both raw port pairs, issues them
with random timing under the credit rule, and holds each micro-op until every
older conflicting micro-op has reported. Its own model
(``spw_lane_tb_pkg``) computes every result element by element.

The test checks every raw read word against the model, every report pulse
against the issued micro-ops, the FPU flags of every FPU micro-op, and the
whole register file by a sweep at the end of each phase. The integer port
runs every operation of the table above at every SEW, masked and unmasked,
with random ``vstart`` and ``vl``, including widening, narrowing, extension,
compares through the mask accumulator and mask logicals. The FPU port runs
merge, move, sign injection, classify and the six compares, with NaN and
other special scalars, so both ports feed the mask accumulator. The FMA port
runs plain and widening multiplies by plus or minus one, whose results are
exact, so the model can predict them and their flags bit for bit. Bank
conflicts occur between collectors and within one micro-op, operands and
raw accesses reach every row including the scratch registers, and v0 is
written by every port. The second phase resets the lanes with micro-ops in
flight and writes in the first cycle after the reset ends.

The model also computes integer multiply, multiply-add, widening multiply
and divide results element by element from the specification, including
division by zero and overflow. Narrowing conversions from FP16 to 8-bit
integers (``FPU_CVT_XU_F``, ``FPU_CVT_X_F`` and the RTZ forms with
``narrow``) are computed by the model in every rounding mode, and their
flags are checked per lane over the eight destination slots. For the other
conversions, the estimates, FP divide and square root and the fixed-point
operations, the model predicts only the enables. Their written bits become
unknown, the test checks only the bits around them and the result order, and
their flags and ``vxsat`` are not predicted. Before an instruction with a
modelled result reads a word that holds unknown bits, the test rewrites that
word through a raw port.

A third phase times an integer micro-op that reads word 0 of a register and
a raw read of word 1 of the same register, first each alone and then in the
same cycle, and requires the same latencies both ways, because the two words
sit in different banks. A fourth phase sends sixteen micro-ops of one latency, each reading one word
of a free bank, to each port at full rate and requires their writebacks to
span at most 17 cycles. It then runs random traffic with most FPU and
integer instructions taken from the new classes, so divides have other FP
and integer work queued behind them and latencies of 2, 3 and up to 34
cycles mix on one port.

Rounded FP arithmetic is not checked by this test, because it needs an FP
reference, and the FP units have their own tests. You can run the test
without FP traffic with the ``+int_only`` plusarg.
