Reference model
===============

The reference model is a SystemVerilog package, ``spw_ref_pkg``, that
executes one vector instruction at a time on architectural state. It is
written from the RISC-V V specification 1.0, Zvfh, the RISC-V BF16
extensions specification, the RISC-V vector cryptography specification
(Zvbb and Zvbc) and IEEE 754-2019, never from the RTL, and it is the
source of expected values for every checker that compares the block's
registers, memory, reports and error record. It has the configuration of the
block: VLEN 512, ELEN 64, Zvfh, Zvfbfmin, Zvfbfwma, Zvbb and Zvbc.

You compile it with the file list ``dv/ref/ref.f``, which pulls in the shared
packages of ``rtl/pkg`` and then the three model packages:

.. list-table::
   :header-rows: 1

   * - Package
     - Contents
   * - ``spw_ref_fp_pkg``
     - IEEE 754 arithmetic for bf16, f16, f32 and f64 on wide integers
   * - ``spw_ref_dec_pkg``
     - Decode, every legality rule and ``vset{i}vl{i}`` (class ``ref_dec``)
   * - ``spw_ref_pkg``
     - The memory callback class, the report struct, ``legal``,
       ``vsetvl_exec`` and the model class ``ref_model``

Using the model
---------------

You supply memory and translation by extending ``ref_mem_cb``:

.. list-table::
   :header-rows: 1

   * - Method
     - Returns
   * - ``translate(vaddr, is_store, paddr)``
     - 0 for success with ``paddr`` set, 1 for a page fault, 2 for an access
       fault. Pages are 4 KiB
   * - ``read_byte(paddr, value)``
     - 1 when the byte gets an AXI error (SLVERR or DECERR)
   * - ``write_byte(paddr, value)``
     - 1 when the byte gets an AXI error, in which case the callback must not
       store it
   * - ``error_resp(paddr)``
     - The response code of an erroring byte (``2'b10`` SLVERR or ``2'b11``
       DECERR). A callback that does not override it reports SLVERR
   * - ``beat_error(paddr, is_write)``
     - 1 when a beat that carries no byte of the access gets an AXI error. A
       callback that does not override it asks ``read_byte``, which must then
       change no memory

Then you create ``ref_model`` with your callback, and call ``step`` for every
instruction the core issues, in program order, with the operands the core
gave at issue (``rs1``, ``rs2``, ``frs1`` and the tag). ``step`` returns a
``ref_report_t`` that you compare with the block's report for that tag. The
instructions that the block discards after a trap report, up to the flush,
must not be stepped. The model state is public, so you compare registers and
CSRs directly.

.. list-table:: ref_model state
   :header-rows: 1

   * - Member
     - Meaning
   * - ``vreg[r][j]``
     - Byte ``j`` of architectural register ``v<r>``, in the memory layout of
       the specification (not the lane layout)
   * - ``vtype``, ``vl``, ``vstart``
     - Vector configuration
   * - ``vxrm``, ``vxsat``, ``frm``, ``fflags``
     - Fixed-point and FP CSRs (``fflags`` is the vector share)
   * - ``err_addr``, ``err_info``
     - The error record, as read through ``spwerraddr`` and ``spwerrinfo``
   * - ``mem``
     - The callback object

``reset()`` gives the state after reset: ``vtype`` with only ``vill`` set,
``vl`` and ``vstart`` zero, ``vxrm``, ``vxsat``, ``frm`` and ``fflags`` zero,
and the error record clear. Register bytes keep their values, so you must
copy the block's initial register contents into ``vreg`` (or write every
register) before you compare them. ``err_pending()`` returns the valid bit of
the record, which is the expected level of ``err_irq_o``.

The package functions ``legal(insn, vtype, vl, vstart, frm)`` and
``vsetvl_exec(...)`` are the same checks that ``step`` uses, for testbenches
that only need the decision or the new ``vtype`` and ``vl``.

.. list-table:: ref_report_t
   :header-rows: 1

   * - Field
     - Value
   * - ``status``
     - 0 done, 1 illegal instruction, 2 memory trap (as ``report_status_e``)
   * - ``cause``
     - 2 for illegal, 4 or 6 misaligned, 13 or 15 page fault, 5 or 7 access
       fault
   * - ``tval``
     - The instruction word for illegal, the faulting virtual address for a
       memory trap, otherwise 0
   * - ``vstart``
     - The trapping element (segment) index for a memory trap, otherwise 0
   * - ``result_valid``, ``result``
     - Scalar result of ``vset{i}vl{i}`` (new ``vl``), ``vmv.x.s``,
       ``vfmv.f.s``, ``vcpop.m``, ``vfirst.m`` and every CSR instruction (the
       old CSR value)

Execution rules
---------------

Every legal instruction that completes sets ``vstart`` to 0, including
``vset{i}vl{i}``. An illegal instruction changes nothing. Forwarded CSR
instructions leave ``vstart`` alone unless they write it.

Only body elements (``vstart <= i < vl``) that are active are written. Tail
and inactive elements, including tail mask bits, are always left undisturbed,
which the agnostic policies allow. ``vmerge``, ``vfmerge``, ``vadc``,
``vsbc``, ``vmadc`` and ``vmsbc`` use v0 as an operand and write every body
element. The classes that use another effective length are:

.. list-table::
   :header-rows: 1

   * - Instruction
     - Effective length
   * - Whole-register loads and stores
     - NFIELDS * VLEN / EEW
   * - ``vmv<nr>r.v``
     - NREG * VLEN / SEW (SEW 8 when ``vill`` is set)
   * - ``vlm.v``, ``vsm.v``
     - ceil(vl / 8) bytes

``vmv.x.s`` and ``vfmv.f.s`` return element 0 whatever ``vl`` and ``vstart``
are. ``vfmv.f.s`` fills the bits above SEW with ones. At ``vl`` = 0,
``vcpop.m`` returns 0 and ``vfirst.m`` returns -1 (all ones).

FP scalars of ``.vf`` forms, ``vfmv.v.f``, ``vfmv.s.f``, ``vfmerge`` and
``vfslide1*`` that are not properly NaN-boxed become the canonical NaN.
Flags are ORed over active elements into ``fflags``. Saturating fixed-point
operations set ``vxsat``.

Memory accesses
---------------

Elements are accessed in index order, and for segment accesses every field
of a segment is checked before any of them is accessed. For each active
element the model checks alignment first (an address not a multiple of the
element size traps with cause 4 or 6), then translates (one call per field),
then moves the bytes. At the first trapping element ``k`` the model stops,
sets ``vstart`` to ``k`` and reports the trap. Elements below ``k`` are
complete, and no field of segment ``k`` is touched. Masked-off elements are
never accessed and never trap.

A fault-only-first load traps only at element 0. A fault at a later element
sets ``vl`` to that element's index and the load completes without a trap.

A byte that gets an AXI error leaves its whole element undisturbed (loads) or
is lost (stores), and the load or store completes normally. The first error
sets the record: ``err_addr`` is the physical address rounded down to the
32-byte AXI beat, and ``err_info`` holds the fields below. Further errors set
the overflow bit. Bytes of one beat within one instruction count as one
error. A unit-stride access without segments also moves the beats of its
inactive elements (interface document, section AXI4 use), so for each
inactive element that is aligned and whose page translates cleanly the model
asks ``beat_error`` and records an error in element order.

.. list-table:: spwerrinfo
   :header-rows: 1

   * - Bits
     - Field
   * - 0
     - valid
   * - 1
     - overflow
   * - 2
     - is_write
   * - 4:3
     - response code of the first error beat, from ``error_resp``
   * - 15:8
     - tag of the instruction

The block sees AXI transactions, not bytes, so one case can differ from the
model. A write burst of up to eight beats gets one response, so the block
records its burst address and one error where the model records the first
failing beat and may set the overflow bit. A checker should compare
``err_addr`` and the overflow bit only for loads and single-beat stores.

The record is cleared by a ``csrrw``, ``csrrs``, ``csrrwi`` or ``csrrsi`` to
``spwerrinfo`` whose source operand has bit 0 set. ``csrrc`` and ``csrrci``
never clear it.

Legality
--------

``legal`` returns 0 for exactly these cases:

* any encoding that the V specification or Zvfh does not define, including
  ``mew`` = 1, reserved ``lumop`` and ``sumop`` values, unit-stride stores
  with ``sumop`` 10000, non-zero ``vs2`` or ``vs1`` fields where the
  specification requires v0, and masked forms that must be unmasked
  (``vmv.x.s``, ``vmv.s.x``, the FP scalar moves, mask logicals,
  ``vcompress``, ``vmv<nr>r.v``, whole-register and mask accesses)
* any instruction that depends on ``vtype`` while ``vill`` is set
  (everything except ``vset{i}vl{i}``, whole-register loads, stores and
  moves, and CSR instructions)
* an operand EMUL above 8 or below 1/8, or a register group not aligned to
  its EMUL, including widening at LMUL 8, narrowing sources, extension
  sources, indexed-access indices and ``vrgatherei16`` indices
* segment accesses with NFIELDS * EMUL above 8 or with registers past v31,
  and whole-register accesses whose NFIELDS is not 1, 2, 4 or 8 or whose
  ``vd`` is not aligned to it
* source and destination overlap against the rules of section 5.2 of the V
  specification: legal when the EEWs are equal, when a narrower destination
  (mask destinations count as EEW 1) starts at the source base, and when a
  wider destination overlaps a source of EMUL at least 1 only in its highest
  registers
* the explicit no-overlap rules of ``vslideup``, ``vslide1up``,
  ``vfslide1up``, ``vrgather``, ``vrgatherei16``, ``vcompress`` (also with
  ``vs1``), ``viota``, ``vmsbf``, ``vmsif``, ``vmsof`` and indexed segment
  loads
* a masked instruction whose non-mask, non-reduction destination includes
  v0, ``vadc``, ``vsbc``, ``vmerge`` and ``vfmerge`` writing v0, masked
  loads into v0, and masked ``vmsbf``, ``vmsif`` or ``vmsof`` writing v0
* a non-zero ``vstart`` for reductions, ``vcompress``, ``vcpop.m``,
  ``vfirst.m``, ``vmsbf``, ``vmsif``, ``vmsof`` and ``viota``
* an FP operand width without a format: FP instructions at SEW 8 except
  ``vfwcvt.f.x[u].v`` and ``vfncvt[.rtz].x[u].f.w``, widening FP at SEW 64,
  ``vfwcvt.f.f.v`` and FP-producing narrowing converts at SEW 8, and the
  four BF16 instructions at any SEW other than 16
* ``vclmul`` and ``vclmulh`` at any SEW other than 64, and ``vwsll`` at
  SEW 64 (see Zvbb and Zvbc instructions)
* an ``frm`` of 5, 6 or 7 for instructions whose result can depend on the
  rounding mode: FP add, subtract, multiply, divide, square root, every FMA,
  ``vfrec7``, FP and integer conversions that round (not the ``rtz`` and
  ``rod`` forms, and not the exact widening ``vfwcvt.f.f.v``,
  ``vfwcvtbf16.f.f.v`` and ``vfwcvt.f.x[u].v``) and the FP sum reductions
* a CSR number outside the forwarded set, and any write to ``vl``,
  ``vtype``, ``vlenb`` or ``spwerraddr``

The reserved use of an invalid ``frm`` by FP instructions that do not round is
allowed by the model. ``vstart`` values past the largest element index are
not checked either, so such an instruction writes nothing. ``vlm.v`` and
``vsm.v`` need a valid ``vtype`` because they read ``vl``.

``vset{i}vl{i}`` sets ``vl`` to min(AVL, VLMAX). With ``rs1`` = x0 and
``rd`` != x0 the AVL is VLMAX, and with both x0 it is the old ``vl``. Any
unsupported ``vtype`` (reserved bits, SEW above 64, LMUL encoding 100, or a
fractional LMUL below SEW/ELEN) sets ``vtype`` to ``vill`` alone and ``vl`` to
0. ``vstart`` is writable in its low 9 bits.

FP arithmetic
-------------

``spw_ref_fp_pkg`` holds each operand as an exact integer significand and an
exponent, computes sums, products and quotients exactly (with a sticky bit
where bits are shifted out far below the rounding point) and rounds once. It
implements all five rounding modes and round-to-odd, detects tininess after
rounding, returns the canonical NaN for every NaN result and sets the five
flags as RISC-V does. Minimum and maximum are minimumNumber and maximumNumber
with -0 below +0. ``vmfeq`` and ``vmfne`` are quiet and the orderings are
signaling. ``vfrec7`` and ``vfrsqrt7`` follow the algorithm and tables of
sections 13.9 and 13.10 of the V specification.

BF16 instructions
-----------------

The model executes the two instructions of Zvfbfmin and the two of
Zvfbfwma. Each is reserved unless SEW is 16, and otherwise follows every
legality rule of its FP16 counterpart (``vfwcvt.f.f.v``, ``vfncvt.f.f.w``,
``vfwmacc.vv`` and ``vfwmacc.vf``): widening LMUL at most 4, group
alignment, the overlap rules, v0 for masked writes and the ``frm`` rule
above. BF16 elements use EEW 16 and the FP32 elements EEW 32.

.. list-table::
   :header-rows: 1

   * - Instruction
     - Result
     - Flags
   * - ``vfwcvtbf16.f.f.v vd, vs2``
     - ``vs2`` widened to FP32 exactly, subnormals included. A NaN gives
       0x7FC00000
     - NV for a signaling NaN
   * - ``vfncvtbf16.f.f.w vd, vs2``
     - ``vs2`` rounded to BF16 by ``frm``, with BF16 subnormal results. A NaN
       gives 0x7FC0. Overflow gives infinity or the largest finite value by
       the rounding direction
     - NV, OF, UF (tininess after rounding) and NX
   * - ``vfwmaccbf16.vv vd, vs1, vs2``
     - ``vs1 * vs2 + vd``, with the exact product of the two BF16 operands
       added to the FP32 accumulator and rounded once to FP32 by ``frm``
     - As ``vfmacc`` at FP32, NV also for infinity times zero with a quiet
       NaN accumulator
   * - ``vfwmaccbf16.vf vd, rs1, vs2``
     - As ``.vv`` with the BF16 scalar from ``frs1``
     - As ``.vv``

The ``.vf`` scalar is bits 15:0 of ``frs1`` when bits 63:16 are all ones, and
otherwise the BF16 canonical NaN 0x7FC0. The substitute depends on the
instruction and not on SEW, because the FP16 substitute 0x7E00 read as BF16
is the number 2^125. For example, ``vfwmaccbf16.vf`` with ``frs1`` =
0xFFFFFFFF_3F800000 and ``vs2`` all 0x3F80 gives 0x7FC00000 in every active
element and no flag.

Inside ``spw_ref_fp_pkg`` BF16 is the constant ``REF_FMT_BF16``, code 0 of
``fp_fmt_e``, which the block never uses. Every format routine accepts it,
so the conversions are ``fp_convert`` and the multiply-add is ``fp_fma``
with a BF16 source format and an FP32 destination.

Zvbb and Zvbc instructions
--------------------------

The model decodes and executes every instruction of Zvbb (which contains
Zvkb) and Zvbc. They are masked, use ``vstart`` and ``vl`` and leave tail
and inactive elements undisturbed like every integer instruction, and
``vill`` makes them illegal. Single-width forms need aligned groups and allow
any overlap of ``vd`` with a source. ``vwsll`` takes exactly the rules of
``vwaddu``: SEW at most 32, LMUL at most 4, ``vd`` aligned to twice LMUL,
and a source may overlap ``vd`` only in its highest registers and only at
LMUL 1 or more. ``vclmul`` and ``vclmulh`` are reserved unless SEW is 64.

.. list-table::
   :header-rows: 1

   * - Instruction
     - funct6
     - funct3
     - ``vs1`` field
     - Result of element ``i``
   * - ``vandn.vv``, ``.vx``
     - 000001
     - OPIVV, OPIVX
     - ``vs1`` or ``rs1``
     - ``vs2[i] & ~op1``, with ``rs1`` truncated to SEW
   * - ``vbrev8.v``
     - 010010
     - OPMVV
     - 01000
     - the bits of each byte reversed
   * - ``vrev8.v``
     - 010010
     - OPMVV
     - 01001
     - the bytes of the element reversed
   * - ``vbrev.v``
     - 010010
     - OPMVV
     - 01010
     - the bits of the element reversed
   * - ``vclz.v``, ``vctz.v``
     - 010010
     - OPMVV
     - 01100, 01101
     - leading or trailing zero count, SEW for zero
   * - ``vcpop.v``
     - 010010
     - OPMVV
     - 01110
     - number of set bits
   * - ``vrol.vv``, ``.vx``
     - 010101
     - OPIVV, OPIVX
     - ``vs1`` or ``rs1``
     - ``vs2[i]`` rotated left by the amount modulo SEW
   * - ``vror.vv``, ``.vx``
     - 010100
     - OPIVV, OPIVX
     - ``vs1`` or ``rs1``
     - ``vs2[i]`` rotated right by the amount modulo SEW
   * - ``vror.vi``
     - 01010 and immediate bit 5
     - OPIVI
     - immediate bits 4:0
     - ``vs2[i]`` rotated right by the 6-bit immediate modulo SEW
   * - ``vwsll.vv``, ``.vx``, ``.vi``
     - 110101
     - OPIVV, OPIVX, OPIVI
     - ``vs1``, ``rs1`` or a 5-bit unsigned immediate
     - ``vs2[i]`` zero-extended to 2*SEW and shifted left by the amount
       modulo 2*SEW
   * - ``vclmul.vv``, ``.vx``
     - 001100
     - OPMVV, OPMVX
     - ``vs1`` or ``rs1``
     - low 64 bits of the carry-less product
   * - ``vclmulh.vv``, ``.vx``
     - 001101
     - OPMVV, OPMVX
     - ``vs1`` or ``rs1``
     - high 64 bits of the carry-less product

``vandn`` and ``vrol`` have no ``.vi`` form, so funct6 000001 of OPIVI
stays reserved, and funct6 010101 of OPIVI is ``vror.vi`` with immediate bit
5 set. The ``vs1`` values under funct6 010010 of OPMVV that neither the V
specification nor Zvbb uses (01011 and 01111, for example) stay reserved.

Reductions
----------

Integer reductions give the same result in any order. ``vfredosum`` and
``vfwredosum`` add the active elements one at a time in element order,
starting from ``vs1[0]``.

``vfredusum``, ``vfwredusum``, ``vfredmin`` and ``vfredmax`` follow the
fixed order of the interface document (section Reduction order) bit for bit,
because the block's results and flags depend on it. The model keeps two
accumulator words of ``64 / W`` slots per lane (``W`` is SEW, or 2*SEW for
``vfwredusum``), all at the identity: -0.0 for the sums, +0.0 for the sums
in round-down, and the canonical NaN for minimum and maximum. Each active
element is folded into the slot that holds it in the lane layout. A
single-width element of EG ``k`` goes to word ``k mod 2``, and a widening
element goes to the word of the half of its source word, widened exactly.
The 8 * ``64 / W`` slots are then listed word by word, lane by lane and
slot by slot, and combined in pairs level by level into one value ``T``.
The result is ``vs1[0] op T``, with the flags of every operation ORed.

For every FP reduction, ordered or not, an instruction with no active
element copies ``vs1[0]`` into ``vd[0]`` unchanged and sets no flag, and
one at ``vl`` = 0 writes nothing.

Crypto instructions
-------------------

The element-group instructions of the RISC-V vector cryptography
specification (Zvkned, Zvknha, Zvknhb, Zvkg, Zvksed and Zvksh) are executed
by a package of their own, ``spw_ref_crypto_pkg``
(``dv/ref/spw_ref_crypto_pkg.sv``), written from the Sail code of each
instruction in that specification. ``dv/ref/ref.f`` lists it before
``spw_ref_pkg``, and it imports only ``spw_if_pkg``, whose ``xlane_op_e``
codes name the operations.

.. list-table::
   :header-rows: 1

   * - Function
     - Use
   * - ``crypto_eg(op, sew, vd, vs2, vs1, uimm)``
     - The new destination element group of one instruction for one element
       group
   * - ``crypto_decode(insn)``
     - The ``crypto_dec_t`` of an OP-VE word: ``valid``, ``op``, the
       register fields, ``uimm``, ``scalar`` for a ``.vs`` form and
       ``vs1_reg`` when ``vs1`` names a register
   * - ``crypto_legal(insn, vtype, vl, vstart)``
     - 1 when the instruction is legal
   * - ``crypto_exec(insn, vtype, vl, vstart, vreg)``
     - Executes a legal instruction on a register file of type
       ``crypto_vrf_t``, which is ``vreg`` of ``ref_model``
   * - ``crypto_step(insn, vtype, vl, vstart, vreg)``
     - ``crypto_legal``, then ``crypto_exec`` and ``vstart`` = 0. An
       illegal instruction returns 0 and changes nothing

An element group is a ``crypto_eg_t`` of 256 bits with element ``i`` at bits
``i*SEW +: SEW``. A 128-bit group uses bits 127:0 of each operand, and the
result has bits 255:128 at zero. For a ``.vs`` form you pass the scalar
element group as ``vs2``. Operands that an instruction does not read are
ignored.

.. list-table::
   :header-rows: 1

   * - Operation codes
     - Instructions
     - SEW
     - EGS
     - Operands read
   * - ``XLN_AESEF_VV`` to ``XLN_AESDM_VS``, ``XLN_AESZ_VS``
     - ``vaesef``, ``vaesem``, ``vaesdf``, ``vaesdm`` (``.vv`` and ``.vs``),
       ``vaesz.vs``
     - 32
     - 4
     - ``vd``, ``vs2``
   * - ``XLN_AESKF1``, ``XLN_AESKF2``
     - ``vaeskf1.vi``, ``vaeskf2.vi``
     - 32
     - 4
     - ``vs2``, ``uimm`` (and ``vd`` for ``vaeskf2``)
   * - ``XLN_SHA2MS``, ``XLN_SHA2CH``, ``XLN_SHA2CL``
     - ``vsha2ms.vv``, ``vsha2ch.vv``, ``vsha2cl.vv``
     - 32 (SHA-256) or 64 (SHA-512)
     - 4
     - ``vd``, ``vs2``, ``vs1``
   * - ``XLN_GHSH``, ``XLN_GMUL``
     - ``vghsh.vv``, ``vgmul.vv``
     - 32
     - 4
     - ``vd``, ``vs2`` (and ``vs1`` for ``vghsh``)
   * - ``XLN_SM4K``, ``XLN_SM4R_VV``, ``XLN_SM4R_VS``
     - ``vsm4k.vi``, ``vsm4r.vv``, ``vsm4r.vs``
     - 32
     - 4
     - ``vs2``, ``uimm`` for ``vsm4k``, ``vd`` and ``vs2`` for ``vsm4r``
   * - ``XLN_SM3ME``, ``XLN_SM3C``
     - ``vsm3me.vv``, ``vsm3c.vi``
     - 32
     - 8
     - ``vs2`` and ``vs1``, or ``vd``, ``vs2`` and ``uimm``

Round numbers are never reserved. ``vaeskf1`` reads ``uimm[3:0]`` and maps 0
and 11 to 15 into range by inverting bit 3, so 0 acts as 8 and 11 as 3.
``vaeskf2`` maps 0, 1 and 15 the same way, to 8, 9 and 7. ``vsm4k`` reads
``uimm[2:0]`` and ``vsm3c`` all five bits.

``crypto_legal`` returns 0 for exactly these cases:

* an OP-VE word that is no element-group instruction: ``funct3`` other
  than OPMVV, ``vm`` = 0, an unused ``funct6``, or a ``vs1`` field of the
  ``vaes*`` space (``funct6`` 101000 and 101001) outside the specification's
  table, which includes ``vaesz`` in the ``.vv`` space and ``vgmul`` in the
  ``.vs`` space
* ``vill`` set
* SEW other than 32, or other than 32 and 64 for ``vsha2*``
* LMUL times VLEN below EGW, which a legal ``vtype`` never gives at VLEN 512
* ``vl`` or ``vstart`` not a multiple of EGS
* ``vd``, a vector ``vs2``, or the ``vs1`` of ``vghsh``, ``vsha2*`` and
  ``vsm3me``, not aligned to LMUL
* a ``.vs`` form whose ``vd`` group contains ``vs2``, a ``vsha2*`` whose
  ``vd`` group overlaps ``vs1`` or ``vs2``, and a ``vsm3me`` or ``vsm3c``
  whose ``vd`` group overlaps ``vs2``

The ``vs2`` of a ``.vs`` form is one register at any LMUL (EMUL 1 in the
specification), for alignment and overlap alike. ``vaesem.vs v16, v1`` at
LMUL 4 is therefore legal and reads only ``v1``. ``vd`` may equal any source
of the other forms.

``crypto_exec`` writes element groups ``vstart/EGS`` to ``vl/EGS - 1`` and
leaves every other byte as it was. It reads every operand from a copy of the
register file taken before the instruction. Element group ``i`` of a register
group covers bytes ``i*EGW/8`` to ``(i+1)*EGW/8 - 1`` of the group in the
memory layout, so the scalar element group is the low 16 bytes of ``vs2``.

``step`` hands every OP-VE (1110111) word to ``crypto_step`` with its own
``vtype``, ``vl``, ``vstart`` and ``vreg``, and reports illegal instruction
when it returns 0. ``spw_ref_pkg::legal`` answers with ``crypto_legal`` for
the same words.

Tests
-----

``make test-ref_fp`` builds ``ref_tb`` in ``build/ref`` and runs three parts.
The first compares results and flags bit for bit with softfloat vectors,
3,000 per file across all five rounding modes:

* 51 files from ``dv/tests/gen_fp_vectors.py``, one for each operation,
  format, widening form and ``.w`` form
* 44 files from ``dv/unit/ref_fp/gen_ref_fp_extra.py`` for divide, square
  root, FP widening and narrowing (also round-to-odd), FP to integer at 8 to
  64 bits and integer to FP
* 3 files from ``dv/unit/ref_fp/gen_ref_bf16.py``, with expected values
  from ``bf16_to_f32``, ``f32_to_bf16`` and ``f32_mul_add`` on the two
  widened BF16 operands: all 65,536 BF16 encodings widened, 420 FP32
  boundary values narrowed (ties, the overflow threshold, the subnormal
  range and NaNs, both signs, every rounding mode) and 3,000 random ones,
  and 2,200 products of BF16 subnormals and limits into zero, tiny, huge,
  infinite and NaN accumulators followed by 3,000 random multiply-adds

The second part runs 100 vectors per operation and SEW from
``dv/unit/ref_fp/gen_ref_int_vectors.py`` through ``step`` for 89 integer,
widening, narrowing, fixed-point, Zvbb and Zvbc operations and forms (32,200
vectors with random ``vxrm`` and carry, ``vclmul`` and ``vclmulh`` at SEW 64
only). Their expected values come from the formulas of the specification
evaluated on unbounded integers in Python. The Zvbb and Zvbc forms are
written there a second time, with string and byte reversals, ``bit_length``
and a shift-and-XOR product, and their ``.vx`` forms take all 64 bits of
``rs1`` so that amounts at and past SEW and 2*SEW occur. It then runs 300
cases of each FP reduction from ``dv/unit/ref_fp/gen_ref_red_vectors.py``
through ``step`` (1,800 in all), at SEW 16 to 64, LMUL 1/2 to 8, random
``vl``, masks (some with no active element), all five rounding modes and
one case in four rich in NaNs. The script computes the expected result and
flags with softfloat, in element order for the ordered sums and in the fold
and tree order above for the others. Last in this part,
``dv/unit/ref_fp/gen_ref_int_groups.py`` gives 1,472 cases of the 32 multiply,
divide and fixed-point operations and the 20 Zvbb and Zvbc forms over whole
register groups, at every SEW and LMUL 1/8 to 8 (4 for widening and
narrowing), with random ``vl``,
``vstart`` (also at and past ``vl``), masks and ``vxrm``, and edge operands
in a third of the elements. The script applies the formulas of the
integer vectors to the active body elements and leaves every other byte of
the destination group as it was, and the testbench compares all eight
destination registers and ``vxsat``. The third part checks
``legal`` and ``vsetvl_exec`` against cases worked by hand from the
specification, each tagged with its section, runs short programs through
``step`` (loads, traps, resume, fault-only-first, AXI errors, CSRs, NaN
boxing) and checks the worked examples of the specification (``viota``,
``vmsbf``, ``vfrec7``, ``vfrsqrt7`` and others). The BF16 cases cover every
reserved SEW, LMUL 8, alignment, overlap, masked v0 and ``frm`` rule of the
four instructions, the improperly boxed ``.vf`` scalar above, a subnormal
and a signaling NaN widened, and a tie at the largest finite value narrowed
in RNE and RTZ. The Zvbb and Zvbc cases check every encoding of the table
above at every SEW, the neighbouring reserved encodings, ``vill``, masked
writes of v0, alignment at LMUL 4 and 8, and each legal and illegal
``vwsll`` overlap. Last, it runs 20,000 random
instruction words on random state with faulting pages and an error beat, and
checks that every illegal instruction changes nothing, that every completed
instruction leaves ``vstart`` at 0, that every trap has a memory cause and
sets ``vstart``, and that ``vl`` never exceeds VLMAX.

``make test-ref_mem`` builds ``dv/ref/ref_mem_tb.sv`` and checks the memory
accesses against values worked from the addressing rules of the
specification (sections 7.5 to 7.9), with memory bytes that are a fixed
function of their address. It covers the following cases:

* ``vlse`` and ``vsse`` at EEW 8 to 64 with strides of zero, a negative
  multiple of the element size, a positive one and minus one element, where
  a zero-stride store leaves the last element in memory
* ``vluxei`` and ``vsoxei`` at every index EEW with every data SEW, and an
  index with its top bit set, which must be zero-extended
* unit-stride, strided (negative stride) and indexed segment loads with 2
  to 8 fields, field ``f`` in the group ``f`` times EMUL after ``vd``, and a
  strided segment store
* ``vle16ff`` trimming at elements 1, 5 and 31, ``vle64ff`` trapping at
  element 0, ``vle32ff`` resumed at ``vstart`` 3 with the fault at element 3,
  a masked ``vle8ff`` whose inactive element 0 sits on the faulting page,
  ``vlseg<nf>e8ff`` trimming inside a segment (every field of that segment
  undisturbed) and ``vlseg4e32ff`` trapping in field 1 of segment 0
* segment loads and a segment store trapping in a later field of segment 2
  or 1, with every field of that segment unwritten, then resumed
* a misaligned element ahead of a later page fault, a page fault ahead of a
  later misaligned element, a misaligned element of an ordered store,
  masked-off elements on a faulting page and masked-off misaligned
  elements, a resume from ``vstart`` 3 and ``vstart`` equal to ``vl``
* a load over a DECERR beat and a store over a SLVERR beat, which set the
  error record with the first response code and then the overflow bit
* a masked ``vse16`` and ``vle16`` whose first beat holds only an inactive
  element and fails, which set the record, and masked ``vle32`` accesses
  whose failing beat is on a faulting page or misaligned, which set nothing

The review against the specification found no disagreement in the memory
accesses, so the model was not changed. Each of two deliberate faults in
the model (a fault-only-first trim only past element 1, and a field offset
off by one byte past field 2) made the checks fail.

``make test-ref_crypto`` first runs ``dv/tests/cases/crypto/gen_crypto_kat.py``,
which writes the known answers into ``build/ref_crypto/kat``, and then builds
and runs ``ref_crypto_tb``. The generator draws keys, messages, counters and
the GCM nonce from seed 1 and pads the hash messages itself. Every expected
output comes from Python's ``cryptography`` package (AES in ECB, counter mode
and GCM, SM4 in ECB) or from ``hashlib`` (SHA-256, SHA-512 and SM3). The SHA-2
round constants and initial values are computed from the primes as FIPS
180-4 defines them, and the SM3 initial value is typed in from GB/T
32905-2016. If the installed OpenSSL lacks an algorithm, the generator names
it and exits with an error, and the target fails. The testbench counts a
missing file or field as a failure. It runs three parts and ends with the
total passed and failed:

* worked examples from FIPS 197 (the AES-128 key expansion of appendix A.1,
  the cipher of appendix B and its inverse, and two AES-256 expansion steps
  of appendix A.3), out-of-range round numbers, and GHASH multiplication by
  the unit element
* 166 legality cases, which cover each reserved case above, every ``vs1``
  value of the ``vaes*`` space and every ``vaeskf2`` round number, and 17
  whole instructions on random register files at LMUL 1/2 to 8, with
  ``vstart`` and a partial ``vl``, ``vl`` = 0, ``vstart`` past ``vl``,
  ``vd`` equal to a source, and an illegal instruction that must change
  nothing. Their expected groups come from ``crypto_eg``, so they check
  group indexing, undisturbed bytes and ``vstart`` but not the algorithms
* 53 comparisons from the known-answer programs below

Each program is a list of instruction words, with the ``rs1`` value of each,
and the memory it starts from. OP-VE words go to ``crypto_step`` and every
other word to ``ref_model.step`` on a flat memory, so the same lists can be
issued at the top level. Results are read back from memory.

.. list-table::
   :header-rows: 1

   * - Program
     - Instructions under test
     - Compared with
   * - AES-128, AES-192 and AES-256, 16 blocks at LMUL 4
     - Key expansion by ``vaeskf1`` (AES-128) or ``vaeskf2`` (AES-256), then
       ``vaesz.vs``, ``vaesem.vs`` and ``vaesef.vs``, or ``vaesz.vs``,
       ``vaesdm.vs`` and ``vaesdf.vs``
     - ECB ciphertext, and plaintext after decryption
   * - The same, four blocks per instruction at LMUL 1
     - Key expansion in all four element groups, ``vxor.vv`` for round 0,
       then the ``.vv`` rounds
     - ECB ciphertext and plaintext
   * - AES counter mode, 70 blocks, each key size at LMUL 1, 2, 4 and 8
     - The ``.vs`` rounds, the last instruction of each at a ``vl`` below
       VLMAX
     - CTR ciphertext
   * - SHA-256 and SHA-512, eight messages each, 0 to 1,000 bytes
     - ``vsha2ms``, ``vsha2cl`` and ``vsha2ch`` at SEW 32 or 64, with
       ``vmerge.vvm`` forming {W11, W10, W9, W4}
     - Digest
   * - SM3, eight messages, 0 to 1,000 bytes
     - ``vsm3c`` fed by ``vslidedown.vi`` and ``vslideup.vi``, and
       ``vsm3me``
     - Digest
   * - SM4, 16 blocks
     - ``vsm4k``, then ``vsm4r.vs`` at LMUL 4, and ``vsm4r.vv`` at LMUL 1
       with the reversed round keys in every element group
     - ECB ciphertext and plaintext
   * - AES-128-GCM, 20 bytes of AAD and 160 of text
     - Counter blocks and H by the ``.vs`` rounds, powers of H by
       ``vgmul``, GHASH as four streams by ``vghsh`` at LMUL 1 and again
       block by block by ``vghsh`` with a final ``vxor.vv`` and ``vgmul``
     - Ciphertext, and the tag from both GHASH forms

The model does not execute Zvbb, so the programs swap bytes with
``vrgather.vv`` at EEW 8 where production code would use ``vrev8.v``. The
key expansion instructions implement only the AES-128 and AES-256 schedules,
and the specification gives no instruction sequence for AES-192, so the
AES-192 programs load round keys that the testbench expands in scalar code
(FIPS 197, section 5.2). The data setup also writes the counter blocks, with
128-bit increments, and the GCM length block.

Each of 12 deliberate faults in the package made the test fail: a wrong
rotation in the SHA-256 Sigma0 function and in the 64-bit rotate, the GHASH
reduction constant 0x85 for 0x87, an SM4 key constant one place off, the
odd and even rounds of ``vaeskf2`` swapped, the SM3 W' term taken from the
wrong word, an SM3 expansion tap one word off, ShiftRows in the wrong
direction, ``vsha2ch`` taking the low message words, EGS 4 for ``vsm3*``,
no ``.vs`` overlap check, and the scalar element group read per group.

Not yet covered by tests
------------------------

* The integer ALU operations other than multiply, divide and fixed point
  are checked at element 0 at ``vl`` = 1 only, unmasked, in the ``.vv`` form
  (``.vx`` for ``vrsub`` and ``vmsgt[u]``). Their masking, ``vstart``, tails
  and LMUL above 1 are covered by the worked examples, the random invariants
  and the top-level tests against the block.
* The permute, mask and integer reduction operations are checked by a few
  examples and by the Spike programs of the software flow. AXI errors in
  element-wise accesses are checked only at the top level. Disagreements
  with the block found by the top-level checker are settled against the
  specification.
* The crypto programs run on the model only, because the block does not
  execute the element-group instructions yet.

``vfrec7`` and ``vfrsqrt7`` are swept against Spike by ``sw_estimate_sweep``
in ``make test-sw``, which is part of ``make test``. It takes Spike from the
``SPIKE`` variable that ``.ci/run`` sets. The divide, square root and
conversion files above cover every form the V specification defines at every
SEW, FP16 included, in all five rounding modes (round-to-odd for
``vfncvt.rod.f.f.w``), so no form was missing.
