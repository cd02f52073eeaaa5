Permute, mask and reduction units
=================================

``spw_permute_unit`` executes every instruction of the cross-lane stream:
slides, register gathers, compress, ``viota.m``, ``vcpop.m``, ``vfirst.m``,
``vmsbf.m``, ``vmsif.m``, ``vmsof.m``, the combine step of integer and
unordered FP reductions, the ordered FP sums, scalar moves, whole-register
moves, the reshuffles that dispatch inserts and the element-group crypto
instructions. It takes one instruction at a
time from the sequencer, whole, once every register word the instruction
reads has been written and every older reader and writer of its destination
has finished. It reads register words through the cross-lane raw read port,
converts them from lane order to element order with the shared stripe
network, operates, and writes the destination back in ascending word order
through the raw write port, with byte enables that keep tail and inactive
elements undisturbed.

The unit routes each instruction to one of four sub-units, which share the
read data queues, the write credits and the output registers of the top. The
route is chosen from the operation code: ``XLN_AESEF_VV`` and above go to the
crypto unit, ``XLN_RED_SUM`` and above to the reduction unit,
``XLN_SLIDEUP`` and above to the engine, and the rest to the move sub-unit.
Only the sub-unit that owns the current instruction sees the read window, the
read data and the write credits.

.. list-table::
   :header-rows: 1

   * - Module
     - Contents
   * - ``spw_permute_unit``
     - Routing, one 8-word read data queue per lane, read window, write
       credits per lane, completion and scalar output registers
   * - ``spw_perm_move``
     - Reshuffles, scratch copies, ``vmv.x.s``, ``vfmv.f.s``, ``vmv.s.x``,
       ``vfmv.s.f`` and ``vmv<nr>r.v``
   * - ``spw_perm_engine``
     - Slides, gathers, compress, ``viota.m`` and the mask instructions, with
       the source group buffer
   * - ``spw_perm_slide``
     - Window of one destination element group (EG) of a slide
   * - ``spw_perm_mask_eg``
     - Set-before-first, population count and find-first over one 256-bit
       mask group
   * - ``spw_perm_reader``
     - Read sequencer over up to four operand segments, shared by the engine
       and the reduction unit
   * - ``spw_reduce_unit``
     - Reduction combine tree and ordered sums
   * - ``spw_reduce_int_alu``
     - Packed integer add, logic, minimum and maximum of the integer tree
   * - ``spw_crypto_unit``
     - Element-group crypto instructions and the five algorithm cores, listed
       in ``rtl/crypto/crypto_unit.f`` and described in the crypto document

Operand reads
-------------

Each instruction reads its operands as up to four segments, always in the
order below, and the data comes back in request order. The unit keeps at
most eight reads in flight, so a lane's queue never overflows.

.. list-table::
   :header-rows: 1

   * - Segment
     - Engine
     - Reduction unit
   * - 1
     - v0, both words, when ``vm`` = 0 (not for ``vcompress``)
     - v0, both words, when ``vm`` = 0
   * - 2
     - the ``vcompress`` mask (``vs1``) or the old mask destination, both
       words
     - word 0 of ``vs1``
   * - 3
     - the source: the whole ``vs2`` group, or both words of the mask
       source
     - word 0 of the old ``vd`` when element 0 goes into a mask-layout v0
   * - 4
     - the ``vrgather.vv`` and ``vrgatherei16.vv`` indices, from the EG of
       ``vstart`` to the EG of ``vl`` - 1
     - both accumulator words (combine) or the source EGs up to the one
       holding ``vl`` - 1 (ordered sums)

Every operand must be in the layout its ``vopnd_t`` names: the element width
layout of ``eew``, or the mask layout when ``mask_layout`` is set, with v0 in
the mask layout. A destination register that is only partly written must be
in the destination's layout. Dispatch guarantees this with reshuffles and
scratch copies. The accumulator words of a combine are read raw, because the
lanes keep them in their own slot order. The source group, v0 and the mask
operands are held in element order in flop buffers (4,096 bits for the
source, 512 bits each for v0 and the auxiliary mask), and the gather indices
and the ordered-sum elements are used straight from the head of the read
queues.

Instructions
------------

An instruction whose ``vstart`` is at or past ``vl`` reads and writes
nothing. ``vcpop.m`` then returns 0 and ``vfirst.m`` returns -1.

.. list-table::
   :header-rows: 1

   * - Instructions
     - Destination EGs written
     - Rate
   * - ``vslideup``, ``vslidedown``, ``vslide1up``, ``vslide1down``,
       ``vfslide1up``, ``vfslide1down``
     - EG of ``vstart`` to EG of ``vl`` - 1
     - one EG per cycle
   * - ``vrgather.vv``, ``.vx``, ``.vi``, ``vrgatherei16.vv``
     - EG of ``vstart`` to EG of ``vl`` - 1
     - one element per cycle, after the whole source group has arrived
   * - ``vcompress.vm``
     - EG 0 to the EG of the last packed element
     - one source element per cycle
   * - ``viota.m``
     - EG 0 to EG of ``vl`` - 1
     - one element per cycle
   * - ``vmsbf.m``, ``vmsif.m``, ``vmsof.m``
     - mask EG 0, and EG 1 when ``vl`` > 256, written whole
     - one mask EG per cycle
   * - ``vcpop.m``, ``vfirst.m``
     - none, the result goes to dispatch as a scalar
     - one mask EG per cycle

A slide builds each destination EG from two source EGs of the buffer. The
offset is clamped to VLMAX first, which gives the same result, so the byte
distance never exceeds the 512 bytes of an LMUL=8 group. A destination byte
whose source lies below element 0 (``vslideup``) is not written, and one
whose source lies at or past VLMAX (``vslidedown``) is written as zero.
``vslide1up`` and ``vfslide1up`` place the scalar in element 0, and the
down forms place it in element ``vl`` - 1. The floating-point forms take the
scalar that dispatch has already checked for NaN-boxing. A destination EG is
built as soon as the highest source EG its window can touch has arrived, and
it is written from the assembly register in the next cycle, so reading and
writing overlap and a slide moves one EG per cycle.

A gather takes one destination element per cycle. The index is the scalar
operand or the next element of the index EG at the head of the read queue,
at ``eew`` 16 for ``vrgatherei16``. An index at or past VLMAX gives zero.
The element is placed into an assembly register, which is written when the
next element falls into another EG and after the last element.

``vcompress.vm`` walks the source elements below ``vl`` and appends every
element whose mask bit is set. The elements past the last packed one stay
undisturbed, so the EGs above it are not written at all.

``viota.m`` writes the count of active set mask bits below each active
element. ``vmsbf.m``, ``vmsif.m`` and ``vmsof.m`` compute a log-depth prefix
OR over each mask EG and carry the found flag to EG 1. The old destination is
read and merged bit by bit, so inactive and tail mask bits stay undisturbed.
Each result EG goes through the assembly register like a slide EG and is
written in the cycle after it is computed.

``done_words`` counts the raw writes the instruction sent.

Reductions
----------

The lanes fold every integer and unordered FP reduction into two
accumulator words per lane. The combine instruction then reads both words
raw, ``vs1`` element 0 and, for a masked reduction, v0. It combines the 8S
accumulator values in the pair tree of the section Reduction order of the
interface document and finally computes ``vs1[0] op T``. Each level of the
tree is issued as packed 64-bit chunks, one per cycle, into one FP adder
(``spw_fp_add_unit``, two cycles) or the integer ALU (also two cycles), and
the next level starts when all results of the previous one have returned.
The first level has four chunks, the second two and every later level one. The
FP flags of the slots that hold a real operation are ORed and returned with
the completion on ``done_fflags_o``.

``vfredosum`` and ``vfwredosum`` stream the source elements in element order
through the same adder, starting from ``vs1[0]``. An active element takes
three cycles (issue, two cycles of latency), because each sum depends on the
previous one, and an inactive element takes one cycle. The widening form
converts each element exactly to 2*SEW inside the adder.

When no element is active (``vl`` > 0 and v0 clear below ``vl``), element 0
of ``vd`` receives ``vs1[0]`` unchanged and no flag is set. At ``vl`` = 0
nothing is read or written. Every NaN result of the adder is the canonical
NaN.

A masked reduction whose ``vd`` is v0 keeps v0 in the mask layout, and
dispatch marks this with ``dst_layout`` = ``LAYOUT_MASK``. The reduction unit
then reads the old word 0 of v0, replaces the bits of element 0 and writes the
whole EG back.

Crypto instructions
-------------------

The crypto unit runs one element-group instruction at a time, reads the
operands of each destination EG in the EEW = SEW layout and writes every EG
from the one holding ``vstart`` to the one holding element ``vl`` - 1 in
ascending order. It returns no scalar result and no flags, and
``done_words`` counts its writes like those of the other sub-units. The
crypto document gives its operation, rates and latencies.

Measured times
--------------

``make test-permute`` first times single instructions from acceptance to
``done_valid_o``, with lanes that return one read per cycle after a fixed
delay. The times include reading every operand.

.. list-table::
   :header-rows: 1

   * - Instruction
     - Work
     - Cycles
   * - ``vslidedown`` e8, LMUL 8, offset 5
     - 16 EGs
     - 24
   * - ``vslideup`` e64, LMUL 8, offset 3
     - 16 EGs
     - 26
   * - ``vrgather.vx`` e8, LMUL 8
     - 512 elements
     - 534
   * - ``vrgather.vv`` e32, LMUL 8
     - 128 elements
     - 150
   * - ``vcompress.vm`` e8, LMUL 8
     - 512 elements
     - 521
   * - ``viota.m`` e8, LMUL 8
     - 512 elements
     - 520
   * - ``vmsbf.m``, ``vl`` = 512
     - 2 mask EGs
     - 12
   * - ``vredsum`` combine, 8-bit accumulators
     - 64 values
     - 42
   * - ``vfredusum`` combine, 64-bit accumulators
     - 8 values
     - 30
   * - ``vfredosum`` e32, LMUL 8, all active
     - 128 elements
     - 391

Verification
------------

``make test-permute`` builds ``tb_spw_permute`` in ``build/permute`` and runs
3,000 random cases on a fixed seed. The testbench holds four lanes of
register words behind the raw ports in the striped layout, returns reads and
write reports after random delays, and checks every register, the write
count, the scalar result and the flags after each instruction. Expected
values come from the reference model (``spw_ref_pkg``), except for the
combine step, whose accumulator words the testbench writes directly and
whose tree it computes with ``spw_ref_fp_pkg`` and integer arithmetic,
``vmsif.m``, which it computes from the specification, and the reshuffles,
whose expected bytes are the unchanged register. The cases cover every
SEW and LMUL including fractional LMUL, masks, ``vstart`` below, at and past
``vl``, offsets and indices at and past VLMAX, ``vl`` = 0, identity and
special FP values in the accumulators, the scalar and whole-register moves
with ``vstart`` (a copy from ``vstart`` = 0 takes the source layouts along),
reshuffles between every pair of layouts, and instructions issued back to
back.
Every 97th case resets the unit a few cycles into the instruction and checks
that it comes out of reset idle, and the next case must then pass. Cases
whose operands would need two layouts for one register, which dispatch
resolves with a scratch copy, are skipped. Every case is counted as passed,
failed, reset or skipped, and the skips are printed with their reason. A case
that ends without one of these verdicts fails, and so does a run whose counts
do not add up to the cases. ``make test-permute`` counts 3,001 cases, the
first-cycle ``vmv.x.s`` and 3,000 random ones: 2,842 passed, 0 failed, 28
reset in mid-instruction and 131 skipped for two layouts.
Add ``STOP_ON_FAIL=1`` to stop at the first failure.

The permute testbench issues no element-group instruction, so the crypto
route of ``spw_permute_unit`` is not exercised there. ``make test-crypto_unit``
tests the crypto unit alone behind the same read data queues and credits
(crypto document, section Verification).
