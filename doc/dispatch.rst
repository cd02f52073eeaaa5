Dispatch and CSRs
=================

``spw_dispatch`` takes the core's instruction stream, checks every instruction
against the legality rules of the RISC-V Vector specification 1.0, Zvfh, Zvbb,
Zvbc and the element-group crypto extensions, executes ``vsetvl*`` and the forwarded CSR instructions itself, and
sends the legal vector instructions to the sequencer and the LSU. It gives every
instruction an instruction identifier (iid), reports every instruction to the
core in program order, grants write permission and discards the instructions
behind a trap. It also keeps the layout tag of every vector register and
places a reshuffle ahead of an instruction that needs a register in another
layout.

The unit is a four-entry issue FIFO whose head is the decode stage, then the
tag stage, which allocates the report-queue entry, and a two-entry register
stage towards the sequencer and the LSU. The report queue has 32 entries.

.. list-table::
   :header-rows: 1

   * - Module
     - Contents
   * - ``spw_decode_stage``
     - Decode stage: ``spw_decode`` (encoding to operand shapes),
       ``spw_legality`` (groups, overlaps, vtype and vstart rules),
       ``spw_vset_exec`` (``vsetvl*``), scalar operands, layout needs and
       scratch copies
   * - ``spw_csr_file``
     - Speculative and committed ``vtype``, ``vl`` and ``vstart``, the
       forwarded CSRs and the flag accrual
   * - ``spw_layout_tags``
     - Speculative and committed layout tags, reshuffle selection
   * - ``spw_report_queue``
     - iid allocation, report order, permission, discard and freeing
   * - ``spw_dispatch``
     - The issue FIFO (decode register and a three-entry ``spw_fifo``), the
       tag stage, the register stage (a two-entry ``spw_fifo``) and the
       send logic

Ports
-----

The port types are defined in ``spw_if_pkg``. Their meaning at the block
boundary is given in the interface document, and the table lists what this
unit does with them.

.. list-table::
   :header-rows: 1

   * - Port
     - Direction
     - Type
     - Use
   * - ``issue_valid_i``, ``issue_ready_o``, ``issue_i``
     - in, out, in
     - 1, 1, ``issue_t``
     - One instruction per cycle. Ready is a flop, high when at most two
       issue FIFO entries were occupied in the cycle before. It is low in
       reset and in the first cycle after reset, and high from the cycle
       after a trap report's handshake while the old stream is dropped.
   * - ``report_valid_o``, ``report_ready_i``, ``report_o``
     - out, in, out
     - 1, 1, ``report_t``
     - One report per accepted instruction, in program order
   * - ``flush_i``
     - in
     - 1
     - Ends the drop of the old stream after a trap report
   * - ``insn_valid_o``, ``insn_ready_i``, ``insn_o``
     - out, in, out
     - 1, 1, ``vinsn_t``
     - Instructions and reshuffles to the sequencer, from the register stage
   * - ``mem_valid_o``, ``mem_ready_i``, ``mem_o``
     - out, in, out
     - 1, 1, ``mem_insn_t``
     - Memory instructions to the LSU, in the same cycle as ``insn_o``
   * - ``mem_in_dispatch_o``, ``stores_in_dispatch_o``
     - out, out
     - 1, 4
     - Whether a memory instruction is in the issue handshake, the issue
       FIFO, the tag stage or the register stage, and how many of them are
       stores (at most 8), for the drain and the store count in trap
       control. The handshake cycle and the issue FIFO go by the major
       opcode only.
   * - ``mem_report_valid_i``, ``mem_report_i``
     - in
     - 1, ``mem_report_t``
     - Translation outcome of a memory instruction
   * - ``complete_valid_i``, ``complete_i``
     - in
     - 1, ``complete_t``
     - Completion from the sequencer, in any order, with the flags to accrue
   * - ``scalar_valid_i``, ``scalar_i``
     - in
     - 1, ``scalar_result_t``
     - Scalar result of ``vmv.x.s``, ``vfmv.f.s``, ``vcpop.m`` and
       ``vfirst.m``, taken unchanged into the report
   * - ``permit_o``
     - out
     - ``iid_mask_t``
     - Write permission per iid
   * - ``discard_o``
     - out
     - ``iid_mask_t``
     - One-cycle pulse naming the iids younger than a trap
   * - ``err_record_i``, ``err_clear_o``
     - in, out
     - ``err_record_t``, 1
     - AXI error record for ``spwerraddr`` and ``spwerrinfo``, and its clear

Instruction flow
----------------

An accepted instruction enters the issue FIFO. When the FIFO is empty it goes
straight into the decode stage, the FIFO's head register, so it is decoded in
the next cycle. There it
is decoded and checked against the speculative ``vtype``, ``vl`` and
``vstart``, the current ``frm`` is captured with ``vxrm``, and a ``.vf``
scalar is NaN-box checked at SEW. A ``vsetvl*`` updates the speculative
``vtype`` and ``vl`` when it leaves the stage, so the next instruction is
checked against them. Every instruction that leaves the stage as a legal
vector instruction sets the speculative ``vstart`` to 0.

In the tag stage the instruction first places the copies and reshuffles it
needs, one per cycle, then the fold of a split reduction (see Reductions
below), and then itself, into the register stage. Each of them takes the next
iid and a report-queue entry as it enters. An instruction that does not enter
the sequencer (an illegal one, a ``vsetvl*`` or a CSR access) takes its entry
without entering the register stage and is complete at once. The tag stage
holds while the report queue is full or both register-stage entries are
taken, and decode holds behind it.

The register stage offers its oldest entry to the sequencer in the next
cycle. A memory instruction is sent to the sequencer and the LSU in the same
cycle, and only when both are ready. The tag stage decides from flops alone
(the register stage's fill and the report queue's state), so the sequencer's
and the LSU's ready never reach decode or the tag stage. An instruction
accepted at issue in cycle t reaches the sequencer's input in cycle t+3 at the
earliest.

The issue FIFO is filled and drained as described in the interface document.
``issue_ready_o`` for the next cycle is set from the number of occupied
entries (the decode register and the three-entry ``spw_fifo`` behind it),
which keeps the decode, hold and window terms off the ready flop. Four entries
are the fewest that keep decode busy when a stall ends, because ready rises
again only three cycles after decode resumes.

A non-memory instruction without a scalar result is reported three cycles
after its issue handshake when nothing older blocks it. A memory instruction
is reported when its ``mem_report`` arrives, and ``vmv.x.s``, ``vfmv.f.s``,
``vcpop.m`` and ``vfirst.m`` when their scalar arrives. Dispatch waits for
the scalar of every ``vmv.x.s`` and ``vfmv.f.s`` whatever ``vl`` and ``vstart`` are, so the
permute unit must return element 0 in every case.

Reports, permission and discard
-------------------------------

The report queue keeps four pointers into its 32 entries. Entries are
allocated in program order, reported in program order, commit their layout
tags in order once they hold permission, and are freed in order once reported
and complete. A full queue takes a new allocation in the cycle it frees its
oldest entry, which hides the register stage from the window: the sequencer
can be offered a new instruction for an iid two cycles after it reports that
iid complete. A reshuffle counts as reported when it reaches the report
pointer and is skipped there in one cycle without a report. An entry holds
permission (``permit_o``) from the cycle in which every older
entry has been reported without a trap until it is freed.

.. list-table:: Report contents
   :header-rows: 1

   * - Instruction
     - ``status``
     - ``cause``, ``tval``, ``vstart``
     - ``result``
   * - Legal, not memory
     - ``RPT_DONE``
     - 0
     - ``vsetvl*``: new ``vl``. CSR access: old CSR value. Scalar moves,
       ``vcpop.m`` and ``vfirst.m``: ``scalar_i.value``
   * - Illegal
     - ``RPT_ILLEGAL``
     - 2, instruction word, 0
     - none
   * - Memory, clean
     - ``RPT_DONE``
     - 0
     - none
   * - Memory, trapped
     - ``RPT_MEM_TRAP``
     - from ``mem_report_i``
     - none

The ``vstart`` field is zero in every report except a memory trap, also for
an illegal instruction, whose ``vstart`` CSR keeps its value.

The report handshake is the commit point. After the handshake of a trap
report, ``discard_o`` pulses in the next cycle for every entry younger than
the trap, and their iids are given back at once. The issue FIFO, the tag
stage and the register stage are emptied in that cycle, and every instruction
issued from then on is accepted and dropped until ``flush_i`` is seen in a
later cycle. A flush in the handshake cycle itself, or while no trap report
is pending, has no effect. While the old stream is dropped, the speculative
``vtype``, ``vl``, ``vstart`` and layout tags are copied from their committed
versions in every cycle.

A completion that arrives in the cycle of the discard pulse for a discarded
iid is ignored, as are scalar results and memory reports for entries that
do not wait for them. A discarded iid can be allocated again three cycles
after the discard pulse and offered to the sequencer one cycle later at the
earliest, so the sequencer and the LSU must not report anything for it after
the pulse, and the sequencer must hold ``insn_ready_i`` low while it still
drains the old entry.

vsetvl, vsetvli and vsetivli
----------------------------

The new ``vtype`` is checked in every bit. Reserved ``vlmul``, ``vsew`` of 4
or more, fractional LMUL below SEW/ELEN, nonzero bits 8 to 62 and a set
``vill`` bit in the ``vsetvl`` operand all give ``vill`` with ``vl`` = 0. The
new ``vl`` follows the AVL.

.. list-table::
   :header-rows: 1

   * - Form
     - AVL
   * - ``vsetivli``
     - the 5-bit immediate
   * - ``rs1`` not ``x0``
     - the value of ``rs1``
   * - ``rs1`` = ``x0``, ``rd`` not ``x0``
     - all ones, so ``vl`` = VLMAX
   * - ``rs1`` = ``x0``, ``rd`` = ``x0``
     - the current ``vl``

``vl`` is AVL when AVL is at most VLMAX, and VLMAX otherwise. The form with
``insn[31:30]`` = 10 and a nonzero ``insn[29:25]`` is illegal. Every
``vsetvl*`` sets ``vstart`` to 0. The committed ``vtype`` and ``vl`` follow
when it is reported. After reset ``vtype`` holds ``vill`` and ``vl`` is 0, so
vector instructions are illegal until the first ``vsetvl*``.

Forwarded CSRs
--------------

A SYSTEM instruction waits in the decode stage until every older instruction
has been reported, and an access to ``fflags``, ``fcsr``, ``vxsat`` or
``vcsr`` until every older instruction has completed. A legal CSR access then
reads the CSR and applies its write in the same cycle, and younger
instructions follow it. Illegal SYSTEM instructions wait in the same way,
because that keeps the full decode off the ``issue_ready_o`` path. A CSR access
behind a trap is dropped with the rest of the old stream and never takes
effect. ``csrrs`` and ``csrrc`` with ``x0``, and their immediate forms with
0, do not write.

.. list-table::
   :header-rows: 1

   * - CSR
     - Number
     - Access
     - Contents
   * - ``fflags``
     - 0x001
     - read-write
     - Vector share of the flags, ORed from every completion
   * - ``frm``
     - 0x002
     - read-write
     - Copy of the rounding mode, captured by every instruction at decode
   * - ``fcsr``
     - 0x003
     - read-write
     - ``frm`` in bits 7:5, ``fflags`` in bits 4:0
   * - ``vstart``
     - 0x008
     - read-write
     - Bits 8:0
   * - ``vxsat``
     - 0x009
     - read-write
     - Bit 0, ORed from every completion
   * - ``vxrm``
     - 0x00A
     - read-write
     - Bits 1:0
   * - ``vcsr``
     - 0x00F
     - read-write
     - ``vxrm`` in bits 2:1, ``vxsat`` in bit 0
   * - ``spwerraddr``
     - 0x7C0
     - read-only
     - Physical address of the first AXI error, aligned to its 32-byte read
       beat or to the first beat of its write burst
   * - ``spwerrinfo``
     - 0x7C1
     - read, write 1 to bit 0
     - Error record fields below. A ``csrrw`` or ``csrrs`` (or an
       immediate form) whose operand has bit 0 set pulses ``err_clear_o``.
       A ``csrrc`` never does, and neither does a set whose operand leaves
       bit 0 clear while the record is valid.
   * - ``vl``, ``vtype``, ``vlenb``
     - 0xC20, 0xC21, 0xC22
     - read-only
     - ``vlenb`` reads 64

.. list-table:: spwerrinfo fields
   :header-rows: 1

   * - Bits
     - Field
   * - 0
     - ``valid``
   * - 1
     - ``overflow``
   * - 2
     - ``is_write``
   * - 4:3
     - ``resp`` (2 SLVERR, 3 DECERR)
   * - 15:8
     - ``tag`` of the instruction that caused the error

A write to a read-only CSR, an unknown CSR number and a SYSTEM instruction
with ``funct3`` of 0 or 4 are illegal. The same numbers and fields are in
``include/spw_csr.h``.

The committed ``vstart`` becomes 0 when a legal vector instruction or a
``vsetvl*`` is reported, takes the element of a memory trap, and keeps its
value for an illegal instruction. A memory report with ``trim`` set changes
``vl`` to ``new_vl`` when that instruction is reported, and the speculative
``vl`` with it.

A fault-only-first load holds every younger instruction in the decode stage
from the cycle it reaches the tag stage until it has been reported. The
younger instruction is therefore checked in the cycle after the report, against
the trimmed ``vl``, and a ``vsetvl*`` behind the load reads the trimmed value
as its current ``vl``.

Legality rules
--------------

Every rule raises an illegal-instruction report. The check covers every
instruction of the Vector 1.0 listing, and every legal instruction is sent on
for execution.

* Encodings that the listing leaves empty, wrong ``vm`` for instructions
  with a fixed ``vm``, a nonzero ``vs2`` where the listing requires ``v0``,
  ``mew`` = 1, load and store widths other than 8, 16, 32 and 64, a width
  other than 8 for whole-register stores, ``vlm.v`` and ``vsm.v``, reserved
  ``lumop`` and ``sumop`` values, and whole-register counts other than 1, 2,
  4 and 8.
* ``vill`` for every instruction that depends on ``vtype``. Whole-register
  loads, stores and moves do not, and a move under ``vill`` takes SEW = 8.
* EEW above 64, EMUL above 8 or below 1/8, more than 8 registers in a
  segment group, and a group that runs past ``v31``.
* FP operands at a SEW without an FP type: single-width FP needs SEW of 16,
  32 or 64, widening FP and ``vfncvt.f.f``, ``vfncvt.f.x[u]`` and
  ``vfwcvt.f.f`` need 16 or 32, and ``vfwcvt.f.x[u]`` and ``vfncvt.x[u].f``
  also allow 8.
* Group bases not aligned to their EMUL.
* Destination and source overlap, with the overlaps of section 5.2 of the
  specification allowed: equal EEW, a narrower destination at the base of the
  source group, and a wider destination whose highest registers hold a source
  of EMUL at least 1. Masks count as EEW 1. Slides up, gathers, compress,
  ``viota``, ``vmsbf``, ``vmsif``, ``vmsof`` and indexed segment loads allow
  no overlap at all, and reductions allow any.
* A masked instruction writing ``v0``, except compares, ``vmadc``,
  ``vmsbc`` and reductions. ``vadc``, ``vsbc`` and ``vmerge`` count as masked.
* A nonzero ``vstart`` for reductions, ``vcpop.m``, ``vfirst.m``,
  ``vmsbf.m``, ``vmsif.m``, ``vmsof.m``, ``viota.m`` and ``vcompress``.
* ``frm`` of 5, 6 or 7 for an FP instruction that rounds: add, subtract,
  multiply, divide, square root, the multiply-adds, ``vfrec7``, the sum
  reductions and the conversions other than the ``rtz`` and ``rod`` forms and
  the exact widening ones. ``vfmin``, ``vfmax``, compares, ``vfclass``,
  sign injection, merges, moves and ``vfrsqrt7`` do not check ``frm``.

Immediates are sign-extended, except for shifts, ``vnsrl``, ``vnsra``,
``vnclip[u]``, ``vssrl``, ``vssra``, ``vrgather.vi``, the slides and
``vwsll.vi``, which take the zero-extended immediate, and ``vror.vi``, which
takes a 6-bit unsigned immediate (see below).

BF16 instructions
-----------------

Dispatch also decodes the vector instructions of the RISC-V BF16 extensions
(Zvfbfmin and Zvfbfwma). Each one is reserved unless SEW is 16, and at SEW 16
it follows every rule of its FP16 counterpart, so the decode table gives it
the counterpart's operand shapes with only SEW 16 allowed. The interface
document lists the operation code and flags that each one is sent with.

.. list-table::
   :header-rows: 1

   * - Instruction
     - Encoding
     - FP16 counterpart
     - Checks ``frm``
   * - ``vfwcvtbf16.f.f.v``
     - OPFVV, ``funct6`` 010010 (VFUNARY0), ``vs1`` 01101
     - ``vfwcvt.f.f.v``
     - no, the conversion is exact
   * - ``vfncvtbf16.f.f.w``
     - OPFVV, ``funct6`` 010010 (VFUNARY0), ``vs1`` 11101
     - ``vfncvt.f.f.w``
     - yes
   * - ``vfwmaccbf16.vv``
     - OPFVV, ``funct6`` 111011
     - ``vfwmacc.vv``
     - yes
   * - ``vfwmaccbf16.vf``
     - OPFVF, ``funct6`` 111011
     - ``vfwmacc.vf``
     - yes

BF16 data uses the EEW-16 layout, so a BF16 register carries the e16 tag and
no new reshuffle is needed. A legal overlap that reads one register in two
layouts is served by a scratch copy, as for ``vfwmacc.vv``. For example,
``vfwmaccbf16.vv v8, v1, v9`` at e16 and m1 reads ``v9`` as an e16 source and
as the upper half of the e32 accumulator, so ``v9`` is copied to slot 0 first.

The scalar of ``vfwmaccbf16.vf`` is NaN-box checked as BF16. It is bits 15:0
of ``frs1`` when bits 63:16 are all ones, and the BF16 canonical NaN 0x7FC0
otherwise. Decode picks this check by the ``funct6`` of the instruction, not
by SEW, because the FP16 substitute 0x7E00 would read as the BF16 number
+2^125.

Bit manipulation and carry-less multiply
----------------------------------------

Dispatch decodes every instruction of the Zvbb and Zvbc chapters of the RISC-V
vector cryptography specification. They are ordinary element-wise integer
instructions, so masking, ``vstart``, ``vl`` = 0, ``vill``, group alignment,
the ``v0`` rule and the tail follow the integer rules above, and their
sources and destinations take part in layout tags, reshuffles and scratch
copies exactly as those of ``vadd`` and ``vwaddu`` do. Each one is sent to the
integer unit with the operation code in the table. ``vs2`` is the data
operand, and ``vs1``, the scalar or the immediate is the second operand, as
for ``vsub``.

.. list-table::
   :header-rows: 1

   * - Instruction
     - Encoding
     - Operation
     - SEW
   * - ``vandn.vv``, ``vandn.vx``
     - OPIVV and OPIVX, ``funct6`` 000001
     - ``INT_ANDN``
     - 8 to 64
   * - ``vbrev8.v``
     - OPMVV, ``funct6`` 010010 (VXUNARY0), ``vs1`` 01000
     - ``INT_BREV8``
     - 8 to 64
   * - ``vrev8.v``
     - OPMVV, ``funct6`` 010010, ``vs1`` 01001
     - ``INT_REV8``
     - 8 to 64
   * - ``vbrev.v``
     - OPMVV, ``funct6`` 010010, ``vs1`` 01010
     - ``INT_BREV``
     - 8 to 64
   * - ``vclz.v``
     - OPMVV, ``funct6`` 010010, ``vs1`` 01100
     - ``INT_CLZ``
     - 8 to 64
   * - ``vctz.v``
     - OPMVV, ``funct6`` 010010, ``vs1`` 01101
     - ``INT_CTZ``
     - 8 to 64
   * - ``vcpop.v``
     - OPMVV, ``funct6`` 010010, ``vs1`` 01110
     - ``INT_CPOP``
     - 8 to 64
   * - ``vrol.vv``, ``vrol.vx``
     - OPIVV and OPIVX, ``funct6`` 010101
     - ``INT_ROL``
     - 8 to 64
   * - ``vror.vv``, ``vror.vx``
     - OPIVV and OPIVX, ``funct6`` 010100
     - ``INT_ROR``
     - 8 to 64
   * - ``vror.vi``
     - OPIVI, ``funct6`` 01010 followed by immediate bit 5
     - ``INT_ROR``
     - 8 to 64
   * - ``vwsll.vv``, ``vwsll.vx``, ``vwsll.vi``
     - OPIVV, OPIVX and OPIVI, ``funct6`` 110101
     - ``INT_WSLL`` with ``wide_dst``
     - 8 to 32
   * - ``vclmul.vv``, ``vclmul.vx``
     - OPMVV and OPMVX, ``funct6`` 001100
     - ``INT_CLMUL``
     - 64
   * - ``vclmulh.vv``, ``vclmulh.vx``
     - OPMVV and OPMVX, ``funct6`` 001101
     - ``INT_CLMULH``
     - 64

The unary forms share VXUNARY0 with ``vzext`` and ``vsext``. Only the six
``vs1`` values in the table are added, and every other unused ``vs1`` value,
the OPMVX form of ``funct6`` 010010 and OPIVI with ``funct6`` 000001 stay
illegal. ``funct6`` 010101 is ``vrol`` in OPIVV and OPIVX but ``vror.vi`` in
OPIVI, because the immediate form keeps bit 5 of its 6-bit rotate amount in
bit 0 of ``funct6``. Dispatch sends that amount, 0 to 63, in ``scalar``, and
the integer unit uses its low log2(SEW) bits. A ``.vx`` form sends ``rs1``
whole.

``vwsll`` follows every rule of ``vwaddu``. Its destination has EEW 2*SEW and
EMUL 2*LMUL, so it is illegal at SEW 64 and at LMUL 8, its destination must
be aligned to 2*LMUL, and a source may overlap the destination only in the
highest-numbered half of the destination group and only when the source EMUL
is at least 1. For example, at e16 and m1 ``vwsll.vv v8, v9, v2`` is legal and
``vwsll.vv v8, v8, v2`` is illegal. Both sources are read at SEW, and the
sequencer splits the instruction into widening micro-ops as for ``vwaddu``.
``vclmul`` and ``vclmulh`` are reserved at every SEW other than 64, whatever
LMUL is.

Element-group instructions
--------------------------

Dispatch decodes the element-group instructions of the RISC-V vector
cryptography specification (Zvkned, Zvknha and Zvknhb, Zvkg, Zvksed and Zvksh)
from the OP-VE major opcode (1110111). Every one of them uses OPMVV in
``funct3`` and is sent whole to the cross-lane stream, which hands it to the
crypto unit. The round number of a ``.vi`` form is sent zero-extended in
``scalar``, out-of-range values included, because the crypto cores map them as
the specification states.

.. list-table::
   :header-rows: 1

   * - Instruction
     - ``funct6``
     - ``vs1`` field
     - Operation
     - ``vd`` read
   * - ``vaesef.vv``, ``vaesef.vs``
     - 101000, 101001
     - 00011
     - ``XLN_AESEF_VV``, ``XLN_AESEF_VS``
     - yes
   * - ``vaesem.vv``, ``vaesem.vs``
     - 101000, 101001
     - 00010
     - ``XLN_AESEM_VV``, ``XLN_AESEM_VS``
     - yes
   * - ``vaesdf.vv``, ``vaesdf.vs``
     - 101000, 101001
     - 00001
     - ``XLN_AESDF_VV``, ``XLN_AESDF_VS``
     - yes
   * - ``vaesdm.vv``, ``vaesdm.vs``
     - 101000, 101001
     - 00000
     - ``XLN_AESDM_VV``, ``XLN_AESDM_VS``
     - yes
   * - ``vaesz.vs``
     - 101001
     - 00111
     - ``XLN_AESZ_VS``
     - yes
   * - ``vgmul.vv``
     - 101000
     - 10001
     - ``XLN_GMUL``
     - yes
   * - ``vsm4r.vv``, ``vsm4r.vs``
     - 101000, 101001
     - 10000
     - ``XLN_SM4R_VV``, ``XLN_SM4R_VS``
     - yes
   * - ``vaeskf1.vi``
     - 100010
     - round number
     - ``XLN_AESKF1``
     - no
   * - ``vaeskf2.vi``
     - 101010
     - round number
     - ``XLN_AESKF2``
     - yes
   * - ``vsm4k.vi``
     - 100001
     - round number
     - ``XLN_SM4K``
     - no
   * - ``vsm3c.vi``
     - 101011
     - round number
     - ``XLN_SM3C``
     - yes
   * - ``vsm3me.vv``
     - 100000
     - ``vs1``
     - ``XLN_SM3ME``
     - no
   * - ``vghsh.vv``
     - 101100
     - ``vs1``
     - ``XLN_GHSH``
     - yes
   * - ``vsha2ms.vv``
     - 101101
     - ``vs1``
     - ``XLN_SHA2MS``
     - yes
   * - ``vsha2ch.vv``
     - 101110
     - ``vs1``
     - ``XLN_SHA2CH``
     - yes
   * - ``vsha2cl.vv``
     - 101111
     - ``vs1``
     - ``XLN_SHA2CL``
     - yes

These rules raise illegal instruction, in addition to ``vill`` and the group
range and alignment rules above:

* ``vm`` = 0, another ``funct3`` than OPMVV, a ``funct6`` outside the table,
  and a ``vs1`` code outside the table under ``funct6`` 101000 and 101001
  (``vaesz`` has no ``.vv`` form and ``vgmul`` no ``.vs`` form).
* SEW other than 32, or other than 32 and 64 for ``vsha2ms``, ``vsha2ch`` and
  ``vsha2cl``.
* A speculative ``vl`` or ``vstart`` that is not a multiple of EGS, which is 8
  for ``vsm3me`` and ``vsm3c`` and 4 for the others.
* A ``.vs`` form whose ``vd`` group overlaps ``vs2``, ``vsm3me`` and ``vsm3c``
  whose ``vd`` group overlaps ``vs2``, and ``vsha2ms``, ``vsha2ch`` and
  ``vsha2cl`` whose ``vd`` group overlaps ``vs1`` or ``vs2``. Every other
  overlap of equal EEW is legal, so ``vaesem.vv v8, v8`` and
  ``vghsh.vv v8, v8, v8`` are accepted.

The ``vs2`` of a ``.vs`` form holds the scalar element group and is one
register whatever LMUL is (EMUL 1). Dispatch resolves it with the element-0
shape, so it needs no alignment, takes part in the overlap check as one
register, is sent with ``emul_log2`` = 0 and is reshuffled as one register. For
example, ``vaesem.vs v16, v1`` at e32 and m4 is legal, and
``vaesem.vs v8, v10`` at m4 is illegal because ``v10`` lies in ``v8`` to
``v11``. Every other operand is a group of LMUL registers at EEW = SEW. LMUL
times VLEN is never below EGW at VLEN 512 for a legal ``vtype``, so that rule
cannot fire.

The crypto unit reads every source in the EEW = SEW layout. A source whose tag
differs, and ``vd`` whenever it is read or only partly written, is reshuffled
first, from the speculative tags that already include the instruction just
ahead. For example, ``vle8.v v2`` followed in the next cycle by
``vaesz.vs v8, v2`` at e32 and m4 sends ``vle8.v``, a reshuffle of ``v2``
alone from e8 to e32, and then ``vaesz.vs``. The destination is tagged with
SEW. ``vl`` = 0 and a ``vstart`` at or past ``vl`` are legal when they are
multiples of EGS, and the crypto unit then writes nothing.

Sequencer and LSU fields
------------------------

``insn_o`` carries the decoded operands with the physical base register,
element width and group size of each. Masks set ``mask_layout``, and a fractional group has
``emul_log2`` = 0. ``vfmerge.vfm`` and ``vfmv.v.f`` go to the integer unit as
``INT_MERGE`` and ``INT_MV`` with the checked scalar. ``vl`` and ``vstart``
are the speculative values at decode, ``vlmax`` is VLEN*LMUL/SEW of the
speculative ``vtype`` (also for fractional LMUL), and ``evl`` depends on the
class.

.. list-table::
   :header-rows: 1

   * - Class
     - ``evl``
   * - Most instructions
     - ``vl``
   * - Whole-register load and store
     - NFIELDS * 512 / EEW
   * - ``vmv<nr>r.v``
     - NREG * 512 / SEW
   * - ``vlm.v``, ``vsm.v``
     - ceil(``vl`` / 8)
   * - Reshuffle and copy
     - 512 / EEW of the target layout, 512 for the mask layout

``mem_o`` has the data ``eew`` and ``emul_log2`` of the access, ``nf``,
``vm``, ``rs1`` as ``base`` and ``rs2`` as ``stride``. Its layouts are the
tags at send time: ``data_layout`` is the destination layout for a load and
the tag of the data register for a store, ``index_layout`` the tag of ``vs2``
and ``mask_layout`` the tag of ``v0``.

Layout tags
-----------

Every architectural register has a tag (``LAYOUT_E8`` to ``LAYOUT_E64`` or
``LAYOUT_MASK``), all ``LAYOUT_E8`` after reset. The speculative tags change
when an instruction or reshuffle is sent, and the committed tags when that
entry receives permission. Before an instruction, and after its scratch
copies, the tag stage sends a reshuffle (``XLN_RESHUFFLE``, ``vd`` = ``vs2`` =
the register, ``src_layout`` the old tag, ``dst_layout`` the needed one) for
each register, lowest number first, that needs one. A copied source group
takes no part in these rules.

* A register that the FMA, FPU or integer unit reads at another width than
  its tag, with ``v0`` needing the mask layout when the instruction is
  masked (also for ``vadc``, ``vsbc`` and ``vmerge``). Slides, gathers,
  ``vcompress``, ``viota``, ``vcpop.m``, ``vfirst.m``, ``vmsbf``, ``vmsif``,
  ``vmsof`` and every reduction are treated the same way, because the permute
  and reduction units and the reduction folds read their operands in the
  layout their ``vopnd_t`` names.
* A destination register that is only partly written and has another tag.
  A register is fully written when the instruction is unmasked, its group is
  not fractional, ``vstart`` is at or below the register's first element and
  ``evl`` covers its last element. Mask destinations, ``vmv.s.x``,
  ``vfmv.s.f`` and reductions always count as partly written. A masked
  reduction into ``v0`` keeps ``v0`` in the mask layout, which its mask
  needs, and its element 0 is written in that layout.
* Every destination register of a load whose tag differs, whatever ``vl``
  and the mask are.
* Every register of the index group of an indexed load or store whose tag
  differs from the index EEW, because the LSU converts the whole group with
  the tag of its first register. Where the index group overlaps the data
  group, it is brought to the data layout (SEW) instead, so that no register
  needs two layouts.
* Store data and ``vmv<nr>r.v`` sources whose registers carry different
  tags. They are brought to the access EEW (SEW for the move), and
  otherwise the LSU and the permute unit convert from the common tag.

After the send, the destination registers take the instruction's layout.
``vmv<nr>r.v`` copies the source tag, except that a move resumed with a
nonzero ``vstart`` first brings both groups to SEW. Whole-register loads use
their encoded EEW.

``vlm.v`` loads in the mask layout when ``vstart``, ``evl`` and the base
address in ``rs1`` are all multiples of 4 bytes, and in the e8 layout
otherwise. A lane byte of the mask
layout holds four register bytes, and the LSU fills the disabled bits of a
written lane byte with ones, so only the e8 layout keeps the prestart and tail
bytes that share a lane byte with the body. An unaligned base does the same to
the bytes beside a fault or an error beat.

Scratch copies
--------------

Some legal instructions need one register in two layouts at once. A source
can overlap a partly written destination of another width (``vwadd.vv v8,
v9, v10`` at ``vl`` below VLMAX), a narrow source can lie inside a wide source
(``vnsra.wv v8, v18, v19``) or in the highest register of a widening
accumulator (``vfwmacc.vv v14, v15, v16``), and a masked instruction can also
read ``v0`` as data (``vmerge.vvm v16, v20, v0, v0``). Dispatch serves these
by copying one source group into hidden scratch registers and pointing that
operand at the copy.

The register file holds 16 scratch registers after ``v31``
(``num_scratch_vregs`` in ``spw_cfg_t``), in two slots of eight. Software
cannot name them. Decode works with 5-bit architectural numbers, and from the
tag stage on every operand base is a 6-bit physical register number.

.. list-table::
   :header-rows: 1

   * - Slot
     - Registers
     - Holds
   * - 0
     - v32 to v39
     - The copy of ``vs2``, also read as ``vs1`` when both name the same group
       in the same layout
   * - 1
     - v40 to v47
     - The copy of ``vs1``

Decode first collects the fixed uses of a lane instruction: ``v0`` in the
mask layout when it is masked, and the partly written destination registers
and the accumulator in the destination layout. A fixed use is never moved,
because the lanes take the mask from their ``v0`` shadow and write the
destination in place. A source group is copied when one of its registers has
a fixed use in another layout. When ``vs1`` and ``vs2`` overlap in different
layouts and neither must move, the group with fewer registers is copied, and
``vs1`` on a tie. The instruction's ``vs2`` or ``vs1`` base then names the
first register of its slot.

In the tag stage the copies are sent first, one register per cycle, slot 0
before slot 1 and lowest register first. Each is an ``XLN_RESHUFFLE`` with
``vs2`` the architectural register, ``src_layout`` its current tag, ``vd`` the
scratch register and ``dst_layout`` the layout the source needs. A copy is
sent even when the two layouts are equal. The in-place reshuffles of the
remaining uses follow, and then the instruction. A copy takes an iid and an
internal report-queue entry like a reshuffle, so the core never sees it.
Scratch registers have no tag, so a copy changes no tag and a discarded copy
only leaves stale scratch contents. The sequencer orders a copy like any
other entry, which covers the write-after-read against readers of the
previous copy in the same slot.

Two slots of eight are enough, because only ``vs2`` and ``vs1`` can move and
neither spans more than eight registers. They are also needed.
``vmseq.vv v8, v8, v0, v0.t`` at e8 and m8 reads ``v8`` to ``v15`` under the
mask destination ``v8`` and ``v0`` to ``v7`` under the mask, so it sends 16
copies. The fixed uses never disagree with each other, because a masked
instruction may write ``v0`` only when its destination is a mask, so once the
clashing sources are copied every remaining use of a register wants the same
layout.

Reductions
----------

Integer and unordered FP reductions are split in the tag stage. After the
copies and reshuffles, dispatch sends the fold instruction, an internal entry
like a copy, and then the reduction itself as the combine instruction. The
fold takes the source group, ``vm``, ``vl`` and ``frm`` of the reduction and
writes accumulator ``v48`` or ``v49``, which successive reductions use in turn
(``NUM_ACC_VREGS`` and ``ACC_VREG_BASE`` in ``spw_pkg``). Its ``scalar`` field
carries the identity at the accumulator width. The combine reads the same
accumulator as its ``vs2``. The widening reductions have ``vd`` and ``vs1`` at
2*SEW and ``wide_dst`` set. The ordered sums ``vfredosum`` and ``vfwredosum``
are sent whole. The interface document lists the fold operations and
identities.

Known weaknesses
----------------

* Each copy is a cross-lane entry of its own, and the permute unit runs one
  entry at a time, so an instruction with copies waits about one permute
  pass per copied register.
* Loads reshuffle a differently tagged destination even when they overwrite
  it completely, which costs one reshuffle per register.
* The register stage costs a cycle of latency, so an instruction enters the
  sequencer's window four cycles after its issue handshake at the earliest.
  Issue throughput is not affected, and the report queue keeps the cycle out
  of the window's turnaround by reusing an entry in the cycle it is freed.
* The unit has not been placed or routed with the issue FIFO, the register
  stage and the Zvbb and Zvbc decode. With that decode, ``make
  synth-unit-spw_dispatch`` gives 51,568 ASAP7 cells and +398.3 ps of WC
  setup slack (+760.8 ps BC) after synthesis. The worst path runs from the
  decode register through decode into the tag-stage register, 43 cells deep.
  The same run without the Zvbb and Zvbc decode gave 52,339 cells and
  +563.4 ps, with +566.3 ps on that path, so the new decode costs about
  170 ps there and leaves about 150 ps above the 250 ps that the design aims
  for. The tightest output at BC is ``stores_in_dispatch_o`` (+760.8 ps from
  ``issue_valid_i``).

Verification
------------

``make test-dispatch`` builds a Verilator testbench of ``spw_dispatch``
alone. It drives the issue port as the core does, takes reports with random
backpressure, flushes after every trap report, and models the sequencer, the
LSU and the permute unit with random ready, random result delays and
completions out of order. Expected values come from the testbench's own
tables and from the reference model, never from the design.

The directed part covers reset with an instruction waiting, the first cycle
after reset, a reset in mid-traffic, the ``vsetvl*`` forms and unsupported
``vtype`` values, the three-cycle report, operand and scalar fields, each
decode item of the robustness list (reserved encodings, illegal EEW and EMUL,
illegal overlaps, ``vill``, ``vl`` = 0, ``vstart`` at or past ``vl``,
improperly NaN-boxed scalars, reserved rounding modes), the legal widening
overlap in the highest register, design-review cases DR-05, DR-07 and DR-08,
memory traps with discard and the ``vstart`` record, the ``vstart`` field of
illegal and resumed reports, the trim hook, 32 iids in flight, every CSR,
layout tags and reshuffles including the restore after a discard, scratch
copies for a source under a partly written destination, a narrow source in a
widening accumulator, ``v0`` as data and mask, two full slots and a shared
copy, ``vmv.s.x``
and ``vmv.x.s`` at e64 on a group copied by ``vmv4r.v`` with an e16 tag, the
layout of ``vlm.v``, the fold and combine of every reduction kind with their
accumulators and identities, the fault-only-first hold, and pipelined
traffic with backpressure everywhere. A monitor checks the ``vstart`` field of every report in every part.

The issue FIFO test first issues 24 instructions without stalls and checks
that they are accepted and sent in consecutive cycles, three cycles apart
from issue to the sequencer. It then fills and empties the FIFO at random
for 40 rounds, with ``issue_valid_i`` held high across every fall of ready
and the window filled by held completions, forwarded CSR accesses, random
ready on the sequencer and the LSU and random report backpressure. Every
instruction must be reported once, in order. A monitor compares every send
with the order in which the register stage was filled and checks
``stores_in_dispatch_o`` and ``mem_in_dispatch_o`` in every cycle against
its own count of stores and memory instructions between the issue and LSU
handshakes. Finally a trap is reported while the tag stage and the FIFO are
full, once behind a full window and once behind a stalled sequencer with the
register stage full. Only the trap may be reported, the waiting instructions
are accepted and dropped, dispatch must hold nothing, and the stream after
the flush runs in order.

The sweep runs 100,000 random encodings of the OP-V, LOAD-FP and STORE-FP
opcodes (random ``funct6``, ``vm``, width, ``mew``, ``nf`` and registers)
under random ``vtype`` values, reserved ones included, with ``vstart`` of 0
and nonzero and occasional reserved ``frm``. Before each one it executes a
``vsetvl``, ``vsetvli`` or ``vsetivli`` and compares its ``vl`` with
``spw_ref_pkg::vsetvl_exec``. It
compares the report verdict with ``spw_ref_pkg::legal`` and the decode
stage's own verdict with the model for every encoding. The sweep would count
a legal encoding of a class that dispatch does not execute as skipped, and
there are none. Among the 100,000 encodings, 2,002 are Zvbb or Zvbc encodings
and 585 of those are legal.

.. list-table:: Results of ``make test-dispatch`` (seed 7)
   :header-rows: 1

   * - Part
     - Outcome
   * - Directed tests
     - every check passed
   * - ``vsetvl*`` results against the model
     - 100,000 compared, no mismatch
   * - Report verdicts against the model
     - 100,000 compared, none skipped, no mismatch
   * - Decode-stage verdicts against the model
     - 100,000 compared, no mismatch

The BF16 part issues each of the four BF16 instructions at every SEW and
LMUL, with misaligned groups, legal and illegal overlaps (``v31`` included),
masked writes to ``v0``, reserved ``frm`` values, ``vl`` = 0, ``vill`` and
``vstart`` inside and past ``vl``. It checks the operation codes and flags
that reach the sequencer, the ``.vf`` scalar for eight ``frs1`` values, and
the scratch copies of ``vfwmaccbf16.vv v8, v1, v9`` after ``vle16.v v9`` and
of sources in ``v31``. A BF16 sweep then runs 20,000 random BF16 encodings
under random ``vtype``, ``vstart`` and ``frm``. The expected verdict of a BF16
encoding, here and in the main sweep, is the model's verdict for its FP16
counterpart when SEW is 16 and illegal otherwise, which is how the BF16
specification defines these instructions.

.. list-table:: Results of the BF16 part (seed 7)
   :header-rows: 1

   * - Part
     - Outcome
   * - Directed BF16 tests
     - every check passed
   * - BF16 sweep, report and decode-stage verdicts
     - 20,000 compared (4,342 legal), no mismatch

The Zvbb and Zvbc part issues each of the 20 forms at every SEW, unmasked
and masked, and checks the unit, the operation code, ``wide_dst`` and the
other flags, the operand widths and groups, ``vm``, ``vl`` and the scalar that
the sequencer receives. The scalar is ``rs1`` whole for a ``.vx`` form, the
6-bit amount for ``vror.vi`` (13, 32, 45 and 63 are issued) and the
zero-extended immediate for ``vwsll.vi`` (16, 29 and 31). The part then
checks every form at every LMUL, ``vclmul`` and ``vclmulh`` at SEW 8, 16 and
32, ``vwsll`` at SEW 64 and LMUL 8, its misaligned destinations and every
legal and illegal overlap at m1, m2, m4 and mf2 (``v31`` included), masked
writes to ``v0``, unused VXUNARY0 ``vs1`` values and neighbouring reserved
categories, ``vill``, ``vl`` = 0 and ``vstart`` inside and past ``vl``. The
layout test checks that ``vbrev.v`` at e16 after ``vle32.v`` reshuffles its
source and its partly written destination, that ``vwsll.vv`` writes the e32
layout, that ``vclmul.vv`` at e64 reshuffles the e32 pair it reads, that a
masked ``vror.vx`` brings ``v0`` to the mask layout, and that ``vwsll.vv v8,
v9, v2`` at ``vl`` below VLMAX copies ``v9`` into a scratch slot. Expected
values are written from the two chapters in the testbench's own tables. A
sweep then runs 20,000 random encodings, half of them new forms and half any
category of the new ``funct6`` values, under random ``vtype`` (a quarter of
them at e64) and ``vstart``, and compares the report and decode-stage verdicts
with ``spw_ref_pkg::legal``.

.. list-table:: Results of the Zvbb and Zvbc part (seed 7)
   :header-rows: 1

   * - Part
     - Outcome
   * - Directed Zvbb and Zvbc tests
     - every check passed
   * - Zvbb and Zvbc sweep, report and decode-stage verdicts
     - 20,000 compared (4,231 legal, 3,739 of them Zvbb or Zvbc), no mismatch

The element-group part issues each of the 21 forms at e32 with LMUL 1 and 4,
and the SHA-2 forms also at e64 with LMUL 2, and checks the unit, the
operation code, ``vd_is_src``, the operand groups (``vs2`` of a ``.vs`` form
as one register, here the unaligned ``v13`` at m4), the round number in
``scalar`` (0, 9, 15 and 31 included), ``vl`` and the legal ``vd`` equal to a
source. For every form it then checks ``vm`` = 0, SEW 8 and 16 at three
LMULs, SEW 64, ``vl`` of EGS + 2, ``vstart`` of 2, 4 and 8, misaligned
``vd``, ``vs2`` and ``vs1`` at m2, ``vs2`` inside and equal to ``vd``, ``vs1``
equal to ``vd`` and ``vill``, with the verdict written from the reserved
encodings of each chapter. Unused ``vs1`` codes under ``funct6`` 101000 and
101001, unused ``funct6`` values and every ``funct3`` other than OPMVV must be
illegal. The layout test issues ``vle8.v v2`` and ``vaesz.vs v8, v2`` at e32
and m4 back to back and checks that exactly one reshuffle of ``v2`` from e8
to e32 is sent between them, that a ``.vv`` source group loaded at e8 in its
first register is reshuffled in that register only, and that a crypto result
is read in place at e32. An OP-VE sweep then runs 20,000 encodings, drawn from
the forms with ``vm``, ``funct3``, ``funct6`` or the ``vs1`` field disturbed
one time in sixteen each, under random SEW, LMUL, ``vl`` and ``vstart`` (mostly
multiples of 4), and compares the report and decode-stage verdicts with
``spw_ref_pkg::legal``, which hands OP-VE encodings to the crypto legality of
the reference model. The main sweep does not draw OP-VE encodings.

.. list-table:: Results of the element-group part (seed 7)
   :header-rows: 1

   * - Part
     - Outcome
   * - Directed element-group tests
     - every check passed
   * - OP-VE sweep, report and decode-stage verdicts
     - 20,000 compared (1,971 legal), no mismatch

With every part, ``make test-dispatch`` counts 646,413 passed checks and no
failure.

The simulation runs in about 17 seconds. Add ``+trace`` to the simulation
command to print every send, allocation, completion, discard and report.
