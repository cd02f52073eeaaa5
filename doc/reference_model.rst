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

``vfrec7`` and ``vfrsqrt7`` are swept against Spike by ``sw_estimate_sweep``
in ``make test-sw``, which is part of ``make test``. It takes Spike from the
``SPIKE`` variable that ``.ci/run`` sets. The divide, square root and
conversion files above cover every form the V specification defines at every
SEW, FP16 included, in all five rounding modes (round-to-odd for
``vfncvt.rod.f.f.w``), so no form was missing.
