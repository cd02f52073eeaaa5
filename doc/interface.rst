Sparwood-VPU interface
======================

Sparwood-VPU sits beside one scalar core and talks to it through an issue
port, a report port, a flush pulse, a translation port, a drain handshake, a
store count and an error interrupt. Memory traffic leaves through one AXI4
manager port towards the coherent L2. This document gives what you see at
those ports, then the boundaries between the units inside the block. The
structs named here are defined in ``spw_if_pkg`` and the sizes in ``spw_pkg``.

Every port is synchronous to ``clk_i``. ``rst_ni`` is active low and
asynchronous, and its release is synchronized inside the block.

Top-level ports
---------------

.. list-table::
   :header-rows: 1

   * - Port
     - Direction
     - Width or type
     - Meaning
   * - ``clk_i``
     - in
     - 1
     - Clock, 400 MHz target
   * - ``rst_ni``
     - in
     - 1
     - Asynchronous reset, active low
   * - ``issue_valid_i`` / ``issue_ready_o``
     - in / out
     - 1 / 1
     - Issue handshake
   * - ``issue_i``
     - in
     - ``issue_t``
     - Instruction word, ``rs1``, ``rs2``, ``frs1`` (64 bits each) and the core's sequence tag (8 bits)
   * - ``report_valid_o`` / ``report_ready_i``
     - out / in
     - 1 / 1
     - Report handshake, the commit point of an instruction
   * - ``report_o``
     - out
     - ``report_t``
     - Tag, status, cause, tval, vstart and scalar result
   * - ``flush_i``
     - in
     - 1
     - The core's acknowledgment of a trap report
   * - ``tlb_req_valid_o`` / ``tlb_req_ready_i``
     - out / in
     - 1 / 1
     - Translation request handshake
   * - ``tlb_req_o``
     - out
     - ``tlb_req_t``
     - Virtual page number (52 bits) and whether the access is a store
   * - ``tlb_resp_valid_i``
     - in
     - 1
     - Translation response, in request order, never backpressured
   * - ``tlb_resp_i``
     - in
     - ``tlb_resp_t``
     - Physical page number (44 bits) and fault kind (none, page, access)
   * - ``axi_req_o`` / ``axi_resp_i``
     - out / in
     - ``axi_req_t`` / ``axi_resp_t``
     - AXI4 manager, 256-bit data, 56-bit address, 5-bit IDs
   * - ``drain_req_i`` / ``drain_ack_o``
     - in / out
     - 1 / 1
     - Drain handshake, level sensitive
   * - ``store_count_o``
     - out
     - 6
     - Vector store instructions accepted and not yet complete
   * - ``err_irq_o``
     - out
     - 1
     - AXI error interrupt, held until software clears the error record

Issue and report
----------------

The core issues vector instructions in program order, at most one per cycle,
and keeps issuing younger ones without waiting for older reports. An
instruction is accepted in a cycle where ``issue_valid_i`` and
``issue_ready_o`` are both high.

The block implements the RISC-V Vector specification 1.0 with Zvfh, Zvfbfmin,
Zvfbfwma, Zvbb, Zvbc, Zvkg, Zvkned, Zvknhb (and so Zvknha), Zvksed and Zvksh.
The core must forward every instruction of these major opcodes, and the block
reports any encoding that it does not implement as illegal.

.. list-table::
   :header-rows: 1

   * - Major opcode
     - Value
     - Instructions
   * - OP-V
     - 1010111
     - Vector arithmetic, ``vsetvl*``
   * - LOAD-FP, STORE-FP
     - 0000111, 0100111
     - Vector loads and stores (the vector widths of ``width``)
   * - OP-VE
     - 1110111
     - Element-group crypto instructions
   * - SYSTEM
     - 1110011
     - The CSR instructions listed under Forwarded CSR instructions

Accepted instructions wait in a four-entry issue FIFO, whose oldest entry is
the decode stage of dispatch. ``issue_ready_o`` comes straight from a flop. It
is high in cycle t+1 when at most two FIFO entries are occupied in cycle t,
and the fourth entry is kept in reserve for an instruction accepted in the
last cycle before ready falls. Decode hands its instruction on only when no
dispatch hold applies (a forwarded CSR access, a fault-only-first load) and
the tag stage behind it moves, which needs room in the window and in the
register stage to the sequencer. A full window therefore fills the FIFO and then lowers ``issue_ready_o``, and no
accepted instruction is ever lost. When decode resumes in cycle t, ready
rises again in cycle t+3, and the four entries keep decode busy until the
next instruction arrives, so the block sustains one instruction per cycle.

The window holds 32 instructions, where an instruction stays in the window
until it has been reported and has completed. The internal entries that
dispatch inserts (reshuffles, scratch copies and reduction folds) count among
the 32. With the tag stage of dispatch and the issue FIFO, at most 37
accepted instructions can be waiting for their report.

Every accepted instruction of the current stream gets exactly one report, and
reports leave in program order. The report handshake is the commit point.

.. list-table:: Report fields
   :header-rows: 1

   * - Field
     - Meaning
   * - ``tag``
     - The sequence tag given at issue
   * - ``status``
     - ``RPT_DONE``, ``RPT_ILLEGAL`` or ``RPT_MEM_TRAP``
   * - ``cause``
     - Exception code (2 illegal instruction, 4 and 6 misaligned, 5 and 7 access fault, 13 and 15 page fault)
   * - ``tval``
     - The instruction word for an illegal instruction, the faulting virtual address for a memory trap
   * - ``vstart``
     - Element index of a memory trap, also written to the ``vstart`` CSR, and zero in every other report
   * - ``result_valid``, ``result``
     - Scalar result of ``vsetvl*``, ``vmv.x.s``, ``vfmv.f.s``, ``vcpop.m``, ``vfirst.m`` and CSR reads

A non-memory instruction without a scalar result is reported once dispatch
has checked it, within three cycles of issue when nothing older blocks it. A
memory instruction is reported when the translation of all its active
elements is done, or at its first faulting element.

Trap, discard and flush
-----------------------

After it reports a trap (illegal instruction or memory trap), the block
discards every younger instruction it holds, the issue FIFO included, and then
accepts and discards every issued instruction, without reports, until
``flush_i`` is pulsed. ``issue_ready_o`` is high from the cycle after the
trap report's handshake until the flush. The
core pulses ``flush_i`` once for each trap report, in a cycle after that
report's handshake and before it issues the first instruction of the new
stream. A flush at any other time has no effect. A flush in the same cycle as
a trap report's handshake has no effect either, so the core must wait one
cycle.

A memory instruction that traps at element ``k`` still completes its active
elements below ``k``. For a segment access ``k`` counts segments, and a trap
in any field of segment ``k`` leaves every field of that segment unwritten, in
the register file and in memory. Discarded instructions write no register and send no
store. Their outstanding AXI reads are drained and their data dropped.

Before it takes an interrupt, the core waits until every issued vector
instruction has been reported.

Ordering rules
--------------

1. An instruction receives write permission once every older instruction has
   been reported without a trap. Only then may it write the register file or
   send a store. Reads from memory need no permission.
2. ``vsetvl*`` updates the speculative ``vl`` and ``vtype`` at once. The
   committed copies follow the reports, and a discard restores the
   speculative copies from them.
3. A forwarded CSR write takes effect once every older instruction has been
   reported without a trap, and younger instructions wait for it.
4. Reads and writes of ``fflags``, ``fcsr``, ``vxsat`` and ``vcsr`` also wait
   until every older instruction has completed, so an older instruction's
   flags never land after a clear.
5. A fault-only-first load holds younger instructions until it is reported,
   so they see the trimmed ``vl``.
6. FP flags and ``vxsat`` are ORed from active body elements only, at
   writeback.

Forwarded CSR instructions
--------------------------

The core forwards every CSR instruction that names a CSR in the table below,
in the same stream as vector instructions. The block holds the vector state
and a copy of ``frm``. The core ORs the vector share of ``fflags`` into what
it returns for ``fflags`` and ``fcsr`` reads.

.. list-table::
   :header-rows: 1

   * - CSR
     - Number
     - Access
   * - ``vstart``
     - 0x008
     - read-write
   * - ``vxsat``
     - 0x009
     - read-write
   * - ``vxrm``
     - 0x00A
     - read-write
   * - ``vcsr``
     - 0x00F
     - read-write
   * - ``fflags``, ``frm``, ``fcsr``
     - 0x001, 0x002, 0x003
     - read-write (vector share of ``fflags``)
   * - ``vl``, ``vtype``, ``vlenb``
     - 0xC20, 0xC21, 0xC22
     - read-only, a write is an illegal instruction
   * - ``spwerraddr``
     - 0x7C0
     - read-only, physical address of the first AXI error
   * - ``spwerrinfo``
     - 0x7C1
     - read, and ``csrrw`` or ``csrrs`` (or their immediate forms) with bit 0 of the operand set clears the record. ``csrrc`` never clears it

The fields of ``spwerrinfo`` are in ``include/spw_csr.h``.

Translation port
----------------

The block sends one page lookup per cycle at most. Responses return in
request order, one per request, and cannot be refused. Misaligned element
addresses are found before translation and take priority over translation
faults of the same element.

AXI4 use
--------

Reads are single 32-byte beats (``ARLEN`` 0, ``ARSIZE`` 5), one per aligned
32-byte block touched. Strided, indexed and segment loads read one such beat
per active element, the block that holds the element, even when neighbouring
elements share a block. The read slot number is the ``ARID``, so up to 32 reads
are outstanding. Unit-stride stores without segments, mask stores and
whole-register stores use INCR bursts of up to eight beats that never cross a
4 KiB page. Strided, indexed and segment stores are single beats with byte
strobes, one per active element. Up to 16 writes are outstanding, each with its own
``AWID``. ``BREADY`` and ``RREADY`` are always high once the block is out of
reset.

A unit-stride access without segments moves every block of its body (from
element ``vstart`` to ``evl``) on each page that translates cleanly, whatever
the mask. A block that holds only inactive elements is therefore read, or
written as a burst beat with no strobe set, and an error response on it sets
the error record like any other. A faulting page that holds only inactive
elements and a misaligned access move nothing.

Memory accesses that meet on one address are ordered as follows.

* A read that overlaps an older store waits for that store's write response.
* A write that overlaps an older load waits for that load's read data.
* Two overlapping writes are never outstanding together.
* Two reads of different loads to one 32-byte block are never outstanding
  together. The younger read waits until the older one's data is back, so
  two loads of one address never see another agent's write in reverse order.
  Reads of one strided, indexed or segment load to one block are issued in
  any order.
* Reads of different instructions to different blocks that do not overlap a
  store are issued in any order, and returns are accepted in any order across
  IDs.
* The ordered indexed forms (``vloxei``, ``vsoxei`` and their segment forms)
  send each element's request only after the previous active element's
  response has arrived, so their accesses reach memory in element order. The
  unordered forms keep up to 32 reads or 16 writes outstanding in any order.

An SLVERR or DECERR response sets the error record and ``err_irq_o``. An error
read beat leaves its destination elements undisturbed, an error write is lost,
and every other transaction completes normally. Only the first error is
recorded, and every later one sets the overflow bit, so no error goes
unnoticed. When a read error and a write error arrive in the same cycle, the
read error is taken as the first.

Drain and store count
---------------------

A vector load or store is pending from the cycle of its issue handshake until
it finishes. A load finishes once its read data has returned and has been
written to the register file, and a store once every older instruction has
been reported without a trap, its translation and element walk are done and it
has received every write response. Its own report may still be waiting. A
discarded instruction stops being pending once its outstanding reads have
returned. An instruction with the LOAD-FP or STORE-FP major opcode that turns
out to be illegal is pending until it leaves the decode stage of dispatch,
which is before its report.

``drain_ack_o`` is high in cycle t+1 only if ``drain_req_i`` is high in cycles
t and t+1, no memory instruction is pending in cycle t and no AXI transaction
is outstanding in cycle t. It rises at most four cycles after that holds,
once the lanes have acknowledged the last register write of the loads, and it
falls in the same cycle as ``drain_req_i``. After a trap, until the block has
dropped the discarded instructions, it can rise later and can fall while
``drain_req_i`` is still high. When it rises, every AXI error of the drained
instructions is already in the error record.

You can keep issuing memory instructions while ``drain_req_i`` is high. They
are accepted, and one whose issue handshake is in cycle t holds ``drain_ack_o``
low from cycle t+1 until it finishes. An acknowledge that is high in the cycle
of the handshake was formed in the cycle before, so it covers only the older
instructions. To order a scalar access behind every vector access, the core
therefore stops issuing vector memory instructions, raises ``drain_req_i`` and
waits for ``drain_ack_o``.

A store issued in cycle t is counted in ``store_count_o`` from cycle t+1. It
leaves the count within four cycles after it finishes, and stores that finish
in the same cycle leave one per cycle, oldest first. A store discarded behind
a trap leaves the count at the latest three cycles after the handshake of the
trap report. A store accepted while the old stream is dropped is never
counted. The count never exceeds 24 (16 in the LSU and 8 in dispatch: the
handshake cycle, four in the issue FIFO, the tag stage and two in the register
stage to the sequencer). It is zero whenever ``drain_ack_o`` is high.

Reset
-----

Reset is one domain. No port accepts a transfer while reset is asserted. The
release of ``rst_ni`` takes effect at the second rising edge of ``clk_i``
after it. The readies rise at the third, so the first transfer is at the
fourth. The block must be
reset together with its AXI subordinate and the core's interface. All control
state is reset, and register-file and buffer contents are not.

Data layout
-----------

A register of 512 bits is two element groups (EGs) of 256 bits. Each lane
holds 128 bits of every register as two 64-bit words, and word ``w`` of a
register in every lane forms EG ``w``. The register file holds the 32
architectural registers, 16 hidden scratch registers (v32 to v47) and two
hidden reduction accumulators (v48 and v49), so a physical register number
``r`` has 6 bits and a word number 7 bits. Register word ``n = 2r + w`` sits
in bank ``(n + n div 4 + n div 16) mod 4`` at row ``n div 4``, for 25 rows per
bank.

Elements are striped across lanes by their element width ``e``. In EG ``w``
of a register group, with ``N = 256 / e`` elements per EG, element
``i = w*N + 4k + L`` sits in lane ``L`` at bits ``[k*e +: e]`` of that lane's
word. EG ``w`` therefore holds exactly bytes ``32w`` to ``32w+31`` of the
architectural register contents. In the mask layout, mask bit ``i`` sits in
lane ``i mod 4`` at bit ``i div 4`` of the lane's 128 bits.

Each register carries a layout tag (8, 16, 32, 64 or mask), kept by dispatch.
An instruction that reads a register in the lanes with an element width other
than its tag, or that partly writes a register whose tag differs, is preceded
by a reshuffle of that register, an internal instruction without a report.
When an instruction needs one register in two layouts at once, dispatch
first copies one source group into a scratch slot with copy reshuffles, also
internal, and the instruction reads that operand from the copy.
Every load reshuffles its destination when the tag differs, whatever ``vl``
and the mask are. A ``vlm.v`` whose ``evl``, ``vstart`` or base address is not
a multiple of four bytes is loaded in the 8-bit layout instead of the mask
layout, because one lane byte of the mask layout holds bits of four register
bytes and could not keep the bytes beside the body undisturbed. LSU store data, indices and masks, the permute unit and
scalar moves convert from the tag on the fly.

Internal boundaries
-------------------

Instruction identifiers
~~~~~~~~~~~~~~~~~~~~~~~

Dispatch gives every accepted instruction, and every reshuffle, scratch copy
and reduction fold it inserts, a 5-bit instruction identifier (iid) in
program order. The sequencer window is
indexed by iid. An iid is freed in order once its instruction has been
reported (or is internal) and has completed.

``permit`` has one bit per iid, high while that instruction holds write
permission. ``discard`` pulses for one cycle with one bit for every iid being
discarded. A discarded iid never held permission.

Dispatch to sequencer and LSU
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``vinsn_t`` carries every legal instruction that uses the register file or
memory, in program order, over a valid/ready handshake. Memory instructions
also go to the LSU as ``mem_insn_t`` in the same cycle, and dispatch sends an
instruction only when both can accept it. ``insn_valid_o`` of a memory
instruction therefore follows ``mem_ready_i``, and ``mem_valid_o`` follows
``insn_ready_i``, so neither ready may depend on its own valid.

Both ports leave a two-entry register stage, so ``insn_o`` and ``mem_o`` come
from flops and the sequencer's entry logic never shares a cycle with decode.
An instruction accepted at issue in cycle t is offered to the sequencer in
cycle t+3 at the earliest and enters its window in cycle t+4. The register
stage takes one entry per cycle while it has a free entry, so it sustains one
instruction per cycle while the sequencer is ready. Its entries already hold
their iid and report-queue entry, which is why a discard pulse can name an
iid that the sequencer has not yet seen. The register stage is emptied in the
cycle of the discard pulse and sends nothing in that cycle. Each operand (``vopnd_t``) gives its
physical base register, element width, mask layout flag and group size as a
log2 of registers (fractional groups use one register). ``mem_insn_t`` keeps
5-bit architectural register numbers, because memory operands are never
copied. ``vl``, ``vstart`` and ``evl`` are in elements of the destination (or
of the memory access), and the first micro-op masks elements below
``vstart``.

.. list-table:: vinsn_t flags
   :header-rows: 1

   * - Field
     - Meaning
   * - ``unit``
     - Stream the instruction runs in
   * - ``op``
     - Operation code of that unit (``int_op_e``, ``fpu_op_e``, ``fma_op_e``, ``xlane_op_e``)
   * - ``vd_is_src``
     - The old destination is an operand (multiply-add accumulator, store data)
   * - ``scalar_op``, ``scalar``
     - The vs1 operand is a scalar, already NaN-box checked, replicated per element
   * - ``wide_dst``, ``wide_vs2``, ``narrow``
     - Widening destination, wide vs2 (``.w*`` forms), narrowing
   * - ``ext_ratio``
     - Source width ratio of ``vzext`` and ``vsext`` (1, 2 or 3 for vf2, vf4, vf8)
   * - ``mask_dst``
     - The result is a mask (compares, ``vmadc``, ``vmsbc``, mask logicals)
   * - ``fold``
     - Internal fold of a split reduction into an accumulator register (see
       Reductions in the lanes). Never sent to the permute unit
   * - ``vlmax``
     - VLEN*LMUL/SEW of the instruction's ``vtype``, also for fractional LMUL
   * - ``nf``
     - Fields minus one of a segment access, whose data group spans
       ``(nf + 1) * EMUL`` registers. Zero for every other instruction,
       including whole-register accesses
   * - ``src_layout``, ``dst_layout``
     - Reshuffle: the layout it converts from and to. An in-place reshuffle
       has ``vd`` equal to ``vs2``, and a copy has ``vd`` in a scratch slot.

Lane micro-ops
~~~~~~~~~~~~~~

The sequencer sends ``uop_t`` to the FMA, FPU and integer ports of every lane
at once. Each micro-op produces one destination word. ``eg`` is its EG index
inside the destination group, from which each lane works out the element
index of every slot and so the body (``vstart <= i < vl``) and, for masked
micro-ops, the v0 bit. Only active body elements are written, through byte
enables, so tail and inactive elements stay undisturbed.

Widening micro-ops read the half ``src_part`` of their narrow source words.
Narrowing micro-ops read ``vs2_word`` and ``vs2_word + 1``. Extensions read
part ``src_part`` of ``2**ext_ratio`` parts. Mask-destination micro-ops place
their bits in the lane's mask accumulator. ``mask_first`` marks the first
micro-op of a mask word, which reads the old word through ``rd_vd``, and
``mask_last`` the one after which the merged word is written. Only one
mask-destination instruction is in the lanes at a time.

Mask logicals arrive with ``mask_dst``, ``mask_first``, ``mask_last`` and
``rd_vd`` all set, and ``eg`` holding the mask word index. For ``INT_ADC``,
``INT_SBC`` and the carry forms of ``INT_MADC`` and ``INT_MSBC``, ``masked``
is set and selects v0 as the carry or borrow. The lanes ignore ``iid``.

Raw ports
~~~~~~~~~

The LSU and the permute unit read and write whole lane words through raw
ports (``raw_rd_t``, ``raw_wr_t``). Reads return one word per lane, in request
order, on the ``*_rd_data`` outputs. Writes carry their own byte enables,
computed by the LSU or permute unit, including the v0 mask and the body. Every raw
request pulses both ``read_done`` and ``write_done`` of its port in the same
cycle, and issuers count only the one that matches the port's direction.

Lane reports and credits
~~~~~~~~~~~~~~~~~~~~~~~~

Every lane port has a queue of 8 micro-ops behind the lane's input register
slice. Every micro-op on a port produces, in each lane, exactly one
``read_done`` pulse when all its register operands have been read (also when
it has none), and exactly one ``write_done`` pulse for its destination word,
which is written to the bank or absorbed by the mask accumulator. Both come
in micro-op order per port and reach the sequencer through the output slice.
``fma_fflags``, ``fpu_fflags`` and ``int_vxsat`` are valid with the
``write_done`` of their port and are ORed over active elements.

An issuer holds 8 credits per port. It spends one per micro-op and gets one
back when all four lanes have pulsed ``read_done`` (ports with operand reads)
or ``write_done`` (the raw write ports). The lanes never backpressure.

A collector reads the operands of its micro-ops in micro-op order, and each
port writes its results in micro-op order, so read and write progress of an
instruction advance in ascending word order.

A lane loads ``write_done`` into its output slice at the clock edge of the
writeback grant and writes the bank one cycle later, so the report reaches
the sequencer in the cycle in which the bank is written. The sequencer's
hazard checks see a ``write_done`` in the cycle in which it arrives. A
micro-op that depends on the written word therefore raises its ``uop_valid``
two cycles after the writeback grant, one cycle after the bank write, when
nothing else holds it, and never earlier. ``read_done`` lifts the hazard of
a younger writer one cycle later, so that writer raises its ``uop_valid``
two cycles after the report arrives. No register may be added between the
writeback grant and the sequencer's hazard check, because the requirements
allow at most two cycles from the producer's write to the dependent
micro-op.

A lane reads its banks and its copy of v0 no earlier than two cycles after a
request is on its input. A micro-op or raw read that is on the lane input in
the cycle of a ``write_done`` at the lane output, or later, therefore sees
the new word, also when the word belongs to v0 and the micro-op is masked.

Lane functional units
~~~~~~~~~~~~~~~~~~~~~

The FPU port of a lane feeds three units, the FP adder (``spw_fp_add_unit``),
the conversion and estimate unit (``spw_fcvt_unit``) and the divide and square
root unit (``spw_fdiv_unit``). The integer port feeds ``spw_int_unit``, which
holds the ALU, the multiplier and the divider. Each unit has a fixed latency
for a given operation and format, from the cycle a micro-op enters the unit to
the cycle its result leaves. ``spw_if_pkg`` holds the figures and the
functions ``fpu_latency`` and ``int_latency`` that select them.

.. list-table::
   :header-rows: 1

   * - Unit
     - Operations
     - Latency in cycles
   * - FP adder
     - ``FPU_ADD`` to ``FPU_MV``
     - 2
   * - Conversion and estimate
     - ``FPU_CVT_*``, ``FPU_REC7``, ``FPU_RSQRT7``
     - 3
   * - Divide and square root
     - ``FPU_DIV``, ``FPU_RDIV``, ``FPU_SQRT``
     - 9 at f16, 13 at f32, 20 at f64
   * - Integer ALU and fixed point
     - every other ``int_op_e``
     - 2
   * - Integer multiplier
     - ``INT_MUL`` to ``INT_WMACCUS``, ``INT_SMUL``
     - 3
   * - Integer divider
     - ``INT_DIVU`` to ``INT_REM``
     - 6, 10, 18 and 34 at SEW 8, 16, 32 and 64

A port issues its micro-ops in order and writes their results in the same
order. It issues a micro-op only when its result leaves the unit after that of
every older micro-op on the port, when the result buffer has room, and, for
the two dividers, when the divider is free. The dividers are iterative. Each
takes one micro-op at a time, runs every slot of it together, and accepts the
next micro-op in the cycle its result leaves (``ready_o``). A micro-op behind
a divide on the same port therefore waits at most for that divide.

.. list-table:: Unit ports beside those of the FP adder
   :header-rows: 1

   * - Port
     - Unit
     - Meaning
   * - ``ready_o``
     - ``spw_fdiv_unit``, ``spw_int_unit``
     - The divider accepts a divide on ``valid_i`` in this cycle. It does
       not depend on ``valid_i``. The integer unit takes every other
       micro-op whatever ``ready_o`` is
   * - ``sew_i``
     - ``spw_fcvt_unit``
     - SEW of the instruction (the source width of widening and the
       destination width of narrowing conversions)
   * - ``wide_dst_i``, ``narrow_i``
     - ``spw_fcvt_unit``
     - Widening and narrowing conversions. Widening sources arrive in the
       low half of ``a_i``, and narrowing sources in ``a_i`` (lower elements)
       and ``a_hi_i``
   * - ``flags_o``
     - ``spw_fcvt_unit``
     - ``fflags_t`` per destination slot, eight slots, because a narrowing
       conversion to 8-bit integers has eight
   * - ``c_i``
     - ``spw_int_unit``
     - The old destination word, the addend of the multiply-adds
   * - ``vxrm_i``
     - ``spw_int_unit``
     - Fixed-point rounding mode captured at dispatch
   * - ``sat_o``
     - ``spw_int_unit``
     - Saturation per destination slot, ORed into ``vxsat`` over active
       elements

BF16 operations
~~~~~~~~~~~~~~~

BF16 uses the EEW-16 layout, so a BF16 register carries the layout tag of
EEW 16. Dispatch sends the three BF16 instructions with their own operation
codes, SEW 16 and the flags of their FP16 counterparts.

.. list-table::
   :header-rows: 1

   * - Instruction
     - Port and code
     - Flags
   * - ``vfwcvtbf16.f.f.v``
     - FPU, ``FPU_CVT_BF16``
     - ``wide_dst``
   * - ``vfncvtbf16.f.f.w``
     - FPU, ``FPU_CVT_BF16``
     - ``narrow``
   * - ``vfwmaccbf16.vv``, ``vfwmaccbf16.vf``
     - FMA, ``FMA_WMACC_BF16``
     - ``wide_dst``, ``vd_is_src``, and ``scalar_op`` for ``.vf``

The ``.vf`` scalar is NaN-box checked as BF16 (``unbox_scalar_bf16``), so an
improperly boxed ``frs1`` becomes 0x7FC0. ``FPU_CVT_BF16`` has the latency of
the other conversions, and ``FMA_WMACC_BF16`` that of every FMA operation.

Bit manipulation and carry-less multiply
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Zvbb and Zvbc instructions are element-wise and run in the integer unit of
each lane, like every integer instruction. ``a_i`` carries ``vs2`` and
``b_i`` carries ``vs1``, the scalar or the immediate, as for ``vsub``.

.. list-table::
   :header-rows: 1

   * - Instruction
     - Code
     - Latency
   * - ``vandn``
     - ``INT_ANDN`` (``vs2 & ~b``)
     - ALU
   * - ``vbrev.v``, ``vbrev8.v``, ``vrev8.v``
     - ``INT_BREV``, ``INT_BREV8``, ``INT_REV8``
     - ALU
   * - ``vclz.v``, ``vctz.v``, ``vcpop.v``
     - ``INT_CLZ``, ``INT_CTZ``, ``INT_CPOP``
     - ALU
   * - ``vrol``, ``vror``
     - ``INT_ROL``, ``INT_ROR``, amount modulo SEW
     - ALU
   * - ``vwsll``
     - ``INT_WSLL`` with ``wide_dst``, amount modulo 2·SEW
     - ALU
   * - ``vclmul``, ``vclmulh``
     - ``INT_CLMUL``, ``INT_CLMULH``, SEW 64 only
     - multiplier

``vwsll`` is split into micro-ops exactly as ``vwaddu``. Both sources arrive
at SEW in the low half of their words, and the unit zero-extends them.
``vror.vi`` carries its 6-bit immediate in the scalar. No Zvbb or Zvbc
operation takes a number of cycles that depends on data.

Reductions in the lanes
~~~~~~~~~~~~~~~~~~~~~~~

Dispatch splits every integer and unordered FP reduction into a fold
instruction and a combine instruction, in program order. The fold is internal
and runs in the FPU or integer stream. It writes one of the two accumulator
registers, and successive reductions use them in turn. Its first two
micro-ops write the identity into both accumulator words with an unmasked
scalar move (``INT_MV`` or ``FPU_MV``) whose body covers the whole word. Every
further micro-op is an ordinary element-wise micro-op whose ``vd_word`` and
accumulator operand name the same accumulator word, and whose ``eg`` names
the source elements as in step 2 of the order below. The accumulator operand
is ``vs1`` for single-width folds and the wide ``vs2`` for widening ones
(``INT_WADDU``, ``INT_WADD`` or ``FPU_ADD`` with ``wide_dst`` and
``wide_vs2``). Inactive and tail elements leave their accumulator slot
unchanged.

.. list-table:: Fold operation and identity at accumulator width ``W``
   :header-rows: 1

   * - Reduction
     - Fold ``op``
     - Identity
   * - ``vredsum``, ``vredor``, ``vredxor``, ``vredmaxu``, ``vwredsum[u]``
     - ``INT_ADD``, ``INT_OR``, ``INT_XOR``, ``INT_MAXU``, ``INT_WADD[U]``
     - 0
   * - ``vredand``, ``vredminu``
     - ``INT_AND``, ``INT_MINU``
     - all ones
   * - ``vredmax``, ``vredmin``
     - ``INT_MAX``, ``INT_MIN``
     - the most negative and the most positive value
   * - ``vfredusum``, ``vfwredusum``
     - ``FPU_ADD``
     - -0.0, and +0.0 when ``frm`` is RDN
   * - ``vfredmin``, ``vfredmax``
     - ``FPU_MIN``, ``FPU_MAX``
     - the canonical NaN

The combine instruction is the reported one. It goes to the reduction unit
through the cross-lane stream as the original instruction, except that
``vs2`` names the accumulator register (``emul_log2`` 0, ``eew`` = ``W``).
``vd`` and ``vs1`` have ``eew`` = ``W``, and ``wide_dst`` is set for the
widening sums. The reduction unit reads both accumulator words, ``vs1``
element 0 and, when ``vm`` is 0, the v0 mask, folds them as below and writes
element 0 of ``vd``. Its ``done_fflags`` are ORed into the completion of the
combine, and the fold's own flags complete with the fold, so a later flag
access waits for both. The ordered FP sums run in the reduction unit alone,
over the source group. A widening reduction whose source has LMUL=8 has 32
fold steps, which is why ``uop_t.eg`` (``uop_eg_t``) is one bit wider than
``eg_idx_t``.

Sequencer, LSU and permute unit
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The sequencer grants each EG write of a load to the LSU (``ldw_grant_t``) in
program order once its hazards clear and the load holds permission. The LSU
publishes from registers, for every load, how many of its EGs in grant order
have their data in the load buffer (``ldw_count_o``, one ``ldw_count_t`` per
iid), and the sequencer grants an EG only below that count. An iid without a
load that still needs grants shows ``LDW_COUNT_ALL``. The LSU's ready for grants never depends on the grant offered. It
writes each granted EG through the raw write port. EGs past a fault, masked EGs and error beats
are written with the matching byte enables low, so every grant is answered.

Register reads for the LSU (store data, indices, and the v0 mask of masked
accesses) are requested by the sequencer (``lsu_rd_req_t``) once their
producers have written the words, and the LSU forwards them to the lanes when
it has room for the data. ``store_done`` tells the sequencer that a store has
received every write response, which completes it.

Cross-lane instructions go to the permute unit whole, once every word they
read has been written, every older reader and writer of their destination has
finished, and they hold permission. The element-group crypto instructions are
cross-lane instructions. Their ``vs2`` of a ``.vs`` form is one register
(``emul_log2`` = 0) at any LMUL, and the round number of a ``.vi`` form is in
bits 4:0 of ``scalar``. The permute unit writes its destination
in ascending word order and pulses ``done`` with the number of words it wrote.
Scalar results go straight to dispatch. A ``vmv<nr>r.v`` resumed with
``vstart`` above zero writes every word of its group, with the byte enables of
the elements below ``vstart`` low, so those elements stay undisturbed.

The sequencer grants the EG writes of a load, and requests the data reads
of a store, for the EGs from the one holding element ``vstart`` to the one
holding the last element, in ascending order. A masked access (``vm`` = 0)
first gets ``LSU_RD_MASK`` reads of both v0 words. The sequencer serves the
LSU read requests of loads and stores oldest first, so the mask reads of a
masked access never wait behind the data reads of a younger store.
The index reads (``LSU_RD_INDEX``) of a load wait while an older store still
has reads to send. The index buffer is then filled in program order, and the
access that the LSU walks always owns its oldest slot.

``store_done`` comes after the store's report, while it holds permission.
Every store that is not discarded gets exactly one, including a store with no
active element, and a discarded store gets none.

A segment access with ``nf + 1`` fields goes field by field within each EG
index: EG ``j`` of field 0, EG ``j`` of field 1 and so on up to field ``nf``,
then EG ``j + 1`` of field 0. Field ``f`` is the register group that starts
``f`` times EMUL registers after ``vd`` (one register for a fractional EMUL).
Load grants, ``ldw_count_o`` and store data reads all follow this order. Their
``eg`` field counts words from the first word of ``vd`` across the whole
segment group, so ``word`` is always the word of ``vd`` plus ``eg``.

The LSU read requests of one access come in the order v0 mask words, index
words, data words. Every accepted request gives exactly one ``read_done`` on
the LSU read port of each lane. A request still waiting in the port when its
instruction is discarded is withdrawn without a handshake, which is the only
case in which a valid request is dropped.

A completion picked in the cycle before a discard can appear in the discard
cycle, and dispatch ignores a completion for an iid it is discarding.

The permute unit's ``done_words`` equals the number of raw writes it sent for
the instruction. The sequencer counts progress from the XLN write reports
only.

Trap control
~~~~~~~~~~~~

The LSU reports each memory instruction's translation outcome
(``mem_report_t``) to trap control, which keeps the vstart record and the
fault-only-first trim and passes the report to dispatch. The LSU sets
``trim`` on every fault-only-first report. Trap control turns a trap past
element 0 into a clean report with ``new_vl`` set to the faulting element, and
clears ``trim`` otherwise. The LSU also sends AXI error events, its idle state
and its store count. Dispatch adds whether a memory instruction is in its
stages (``mem_in_dispatch``) and how many of them are stores
(``stores_in_dispatch``), counting an instruction from the cycle of its issue
handshake until the LSU accepts it.

Reduction order
~~~~~~~~~~~~~~~

Integer reductions are exact, so their order is free. Unordered FP
reductions (``vfredusum``, ``vfwredusum``, ``vfredmin``, ``vfredmax``) use
this fixed order, which the reference model follows bit for bit. ``W`` is
the accumulator width (SEW, or 2*SEW for ``vfwredusum``) and ``S = 64 / W``
the number of slots of a lane word. The identity is -0.0 for the sums, +0.0
for the sums under round-down, and the canonical NaN for minimum and maximum.

1. Each lane ``L`` holds two accumulator words ``A0`` and ``A1`` of ``S``
   slots, which start at the identity.
2. Fold step ``k = 0, 1, 2, ...`` takes source EG ``k`` (single width) or
   half ``k mod 2`` of source EG ``k div 2`` (widening, each element widened
   exactly) and updates word ``A(k mod 2)``. Slot ``s`` of lane ``L`` becomes
   ``A[s] op x``, where ``x`` is the element in slot ``s`` of lane ``L`` of
   that step, if that element is an active body element, and stays unchanged
   otherwise.
3. The ``8S`` accumulator values are listed as ``v[(4a + L)*S + s]`` for
   word ``a``, lane ``L`` and slot ``s``. Pairs are then combined level by
   level, ``v'[j] = v[2j] op v[2j+1]``, down to one value ``T``.
4. The result is ``vs1[0] op T``.

Every operation rounds once, and the flags of every operation are ORed into
``fflags``. When no element is active, the result is ``vs1[0]`` unchanged and
no flag is set. ``vfredosum`` and ``vfwredosum`` add the active elements one
at a time in element order, starting from ``vs1[0]``, with the same rule for
no active element. At ``vl`` = 0 no reduction writes anything.
