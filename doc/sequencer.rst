Sequencer and scoreboard
========================

``spw_sequencer`` turns the instructions that dispatch sends into lane
micro-ops, load write grants, LSU register reads and whole cross-lane
instructions, and it issues each one only when every older instruction that
touches the same register words allows it. It holds a window of 32 entries
indexed by the instruction identifier (iid) and issues from seven in-order
streams that run independently of each other. The hazard state lives in
``spw_scoreboard``, which is written against ``spw_cfg_t`` so that it can be
instantiated with two registers and two lanes.

A dependent micro-op leaves the sequencer two cycles after the lane's
writeback grant of its producer's result, and an SGEMM loop of ``vle32`` and eight ``vfmacc.vf`` keeps the
FMA port busy in every cycle when the lanes and the LSU do not stall. You
connect it as in ``spw_vpu``, between dispatch, the four lanes, the LSU and
the permute unit.

Ports
-----

Every port is synchronous to ``clk_i``. The types are defined in
``spw_if_pkg``. All outputs towards the lanes, the LSU and the permute unit
come straight from flops.

.. list-table::
   :header-rows: 1

   * - Port
     - Direction
     - Type
     - Meaning
   * - ``insn_valid_i``, ``insn_ready_o``, ``insn_i``
     - in, out, in
     - 1, 1, ``vinsn_t``
     - Instructions in program order. ``insn_ready_o`` is low while the
       input stage holds an instruction whose iid is still occupied.
   * - ``permit_i``
     - in
     - ``iid_mask_t``
     - Write permission per iid
   * - ``discard_i``
     - in
     - ``iid_mask_t``
     - One-cycle pulse naming the iids to drop
   * - ``complete_valid_o``, ``complete_o``
     - out
     - 1, ``complete_t``
     - One completion per cycle at most, in any order, with the ORed
       ``fflags`` and ``vxsat`` of the instruction
   * - ``fma_uop_valid_o``, ``fma_uop_o``
     - out
     - 1, ``uop_t``
     - Micro-ops for the FMA port of every lane
   * - ``fpu_uop_valid_o``, ``fpu_uop_o``
     - out
     - 1, ``uop_t``
     - Micro-ops for the FP add, compare, convert and divide port
   * - ``int_uop_valid_o``, ``int_uop_o``
     - out
     - 1, ``uop_t``
     - Micro-ops for the integer port
   * - ``lane_report_i``
     - in
     - ``lane_report_t`` per lane
     - Read and write reports of every lane. A write report arrives in the
       cycle after its writeback grant, which is the cycle of its bank write
   * - ``ldw_count_i``
     - in
     - ``ldw_count_t`` per iid
     - EGs of each load, in grant order, whose data the LSU holds. A load is
       granted an EG only below this count
   * - ``ldw_valid_o``, ``ldw_ready_i``, ``ldw_o``
     - out, in, out
     - 1, 1, ``ldw_grant_t``
     - Lane write grant for one EG of a load
   * - ``lsu_rd_valid_o``, ``lsu_rd_ready_i``, ``lsu_rd_o``
     - out, in, out
     - 1, 1, ``lsu_rd_req_t``
     - Register read for the LSU (mask, index or store data word)
   * - ``store_done_valid_i``, ``store_done_iid_i``
     - in
     - 1, ``iid_t``
     - The store has received every write response
   * - ``xln_valid_o``, ``xln_ready_i``, ``xln_o``
     - out, in, out
     - 1, 1, ``vinsn_t``
     - Whole instruction for the permute unit
   * - ``xln_done_valid_i``, ``xln_done_iid_i``, ``xln_done_words_i``,
       ``xln_done_fflags_i``
     - in
     - 1, ``iid_t``, 5 bits, ``fflags_t``
     - The permute unit has finished, wrote this many words and raised these
       flags

Window
------

An instruction first enters a one-entry input stage, where its micro-op range
is worked out. In the next cycle it takes the window entry of its iid, as
soon as that entry is free. An entry is in one of three states.

.. list-table::
   :header-rows: 1

   * - State
     - Meaning
   * - ``ENTRY_FREE``
     - The iid can be taken by a new instruction.
   * - ``ENTRY_LIVE``
     - The instruction is being issued, executed or waits to be reported as
       complete.
   * - ``ENTRY_DRAIN``
     - The instruction was discarded while LSU register reads of it were in
       flight. The entry becomes free once every one of them has been
       reported by the lanes, so that a late report never lands on a new
       instruction with the same iid.

Program order among live entries is the order of the iids, counted
circularly from the entry after the one taken last. The streams find their
oldest entries with this order, and the completion port picks any finished
entry.

Streams
-------

.. list-table::
   :header-rows: 1

   * - Stream
     - Instructions
     - What it issues
     - Needs permission
   * - FMA
     - ``UNIT_FMA``
     - One ``uop_t`` per destination word on ``fma_uop_o``
     - yes
   * - FPU
     - ``UNIT_FPU``
     - One ``uop_t`` per destination word on ``fpu_uop_o``
     - yes
   * - INT
     - ``UNIT_INT``
     - One ``uop_t`` per destination word on ``int_uop_o``
     - yes
   * - Load write
     - ``UNIT_LOAD``
     - One ``ldw_grant_t`` per destination EG, in ascending order
     - yes
   * - Load read, store read
     - ``UNIT_LOAD``, ``UNIT_STORE``
     - ``lsu_rd_req_t`` for the v0 mask words (masked accesses), then the
       index words (when ``vs2`` is valid), then the store data words
     - no
   * - Cross-lane
     - ``UNIT_XLANE``
     - The whole ``vinsn_t`` on ``xln_o``
     - yes

Loads and stores each have their own read stream, and the two share
``lsu_rd`` with the older request first. The lane streams keep their three
oldest candidates in registers and the memory streams their two oldest, so
they move from the last micro-op of one instruction to the first micro-op of
the next without a gap. Every stream takes its heads from ``spw_seq_heads``,
which registers the iids of the oldest candidates and offers the oldest one
that is still waiting and is not already being issued. The stream then reads
only the fields it needs from that window entry. Only one cross-lane instruction is in
the permute unit at a time, and the next one is sent once the previous has
completed.

A load's write grants also wait until the load's own mask and index reads
have been reported, because the destination of an indexed load may overlap
its index register. The LSU needs those reads before the data anyway. In the
other direction, a store sends no register read while an older load still
has reads to send. The LSU may hold store data until an older load has its
indices, and a store read waiting in the port would then keep those indices
out. Likewise, a load sends no index read while an older store still has
reads to send, because the LSU gives index buffer room in program order and a
refused index read stays in the port.

Mask destinations share one accumulator per lane, so only one mask
instruction runs in the lanes at a time. The accumulator is handed out in
program order. A compare or mask logical takes it only when every older mask
instruction has finished, because a younger one that took it first could
issue its first micro-ops and then wait for a word that an older mask
instruction, waiting for the accumulator, has still to write.

Hazard rule
-----------

Progress is kept in absolute register words, where word ``2r + w`` is EG
``w`` of physical register ``r``. Registers 32 to 47 are the scratch copies
that dispatch inserts and registers 48 and 49 the reduction accumulators, so
there are 100 words, and copies and folds are ordered like any other entry.

For every live entry the scoreboard keeps three spans of words, each a valid
bit and a lowest and highest word, and one bit for a read of v0. A span holds
every word from its low bound to its high bound. The high bound is fixed when
the entry enters, and the low bound moves up as the entry makes progress.

.. list-table::
   :header-rows: 1

   * - Span
     - Lane instruction
     - Load or store
     - Cross-lane instruction
   * - Write
     - Destination words from the first to the last micro-op (both
       accumulator words for a fold)
     - Destination words of a load, from EG ``first_eg`` of field 0 to
       ``seg_last_eg``
     - The ``vd`` group
   * - Read A
     - ``vs1`` words (the source group of a widening fold)
     - Index words
     - The ``vs1`` group
   * - Read B
     - ``vs2`` words (the source group of a single-width fold)
     - Data words of a store, laid out like the destination of a load
     - The ``vs2`` group
   * - v0
     - ``vm = 0``
     - ``vm = 0``
     - ``vm = 0``

The spans cover only the micro-op range, so a word below ``vstart`` or past
the tail is never pending. A cross-lane instruction that reads ``vd`` needs
no read span for it, because its write span holds the same words for as long.

The element-group crypto instructions are cross-lane instructions and use
these spans unchanged. Dispatch sends the ``vs2`` of a ``.vs`` form with
``emul_log2`` = 0, so its read span is the two words of that one register at
every LMUL, although the crypto unit reads only word 0. For example,
``vaesem.vs v16, v1`` at e32 and m4 holds write words 32 to 39 and read words
2 and 3, so it neither waits for an older writer of ``v2`` nor holds back a
younger one.

The spans shrink as follows.

.. list-table::
   :header-rows: 1

   * - Event
     - Effect
   * - A lane write retires (not a mask destination or a fold)
     - The write span starts at the word after the one written.
   * - A load grant of field 0 retires
     - The write span starts at the word after the one granted.
   * - A lane micro-op's reads retire
     - Read span A starts at the ``vs1`` word of the next micro-op, and read
       span B at its ``vs2`` word.
   * - A store data read of field 0 retires
     - Read span B starts at the word after the one read.
   * - The last write of an entry retires
     - The write span is cleared.
   * - The last read of an entry retires
     - Both read spans and the v0 bit are cleared.
   * - The entry finishes, is discarded or is free
     - Everything is cleared.

Because every unit writes and reads each operand in ascending word order,
every word below a low bound is done. A segment access works through every
field of one EG before the next EG, so only field 0 moves its span, and the
words of the later fields that are already done stay in the span until the
last grant or read. They only hold back younger instructions. Reads are
counted from the lanes' reports of the bank reads, not from issue, so a
younger writer never passes a read that is still waiting in an operand
collector.

Each stream head queries the scoreboard with its iid, the words its next
micro-op reads (up to two spans and v0) and the word it writes. The answer is
a single block bit. It is set when an entry older than the querying one has a
write span that overlaps a word read or written, or a read span or v0 bit
that overlaps the word written. An entry is older when it lies between the
window's oldest position (``start``) and the querying entry, going round the
window, because the iids are taken in circular order. A report moves the spans at the end of the cycle in
which it arrives, so the queries see it one cycle later (section Chaining and
timing). The queries are listed below.

.. list-table::
   :header-rows: 1

   * - Stream
     - Reads
     - Writes
   * - FMA, FPU, INT
     - ``vs1_word``, ``vs2_word`` (and the next word when narrowing), v0
     - ``vd_word``
   * - Load read, store read
     - The word of the request
     - none
   * - Load write
     - none
     - The word of the grant
   * - Cross-lane
     - The ``vs1`` and ``vs2`` groups, v0
     - The ``vd`` group

A micro-op then issues when:

* the query is not blocked,
* the entry holds ``permit_i`` (for every micro-op that writes),
* the port has a credit and an in-flight slot free,
* for a mask destination, the mask accumulator is free or already held by
  the entry.

Micro-op expansion
------------------

A lane instruction gives one micro-op per EG ``g`` of its micro-op space,
from the EG that holds element ``vstart`` to the EG that holds element
``evl - 1``. An instruction with ``vstart >= evl`` has no micro-ops and
completes at once. The element shift of the EG space is set by the
instruction class.

.. list-table::
   :header-rows: 1

   * - Class
     - EG of element ``i``
     - ``vd_word``
     - ``vs1_word``
     - ``vs2_word``
     - ``src_part``
   * - Plain
     - ``i >> (5 - vd.eew)``
     - ``2vd + g``
     - ``2vs1 + g``
     - ``2vs2 + g``
     - 0
   * - Widening (``wide_dst``)
     - ``i >> (5 - vd.eew)``
     - ``2vd + g``
     - ``2vs1 + g/2``
     - ``2vs2 + g/2``, or ``2vs2 + g`` with ``wide_vs2``
     - ``g mod 2``
   * - Narrowing (``narrow``)
     - ``i >> (5 - vd.eew)``
     - ``2vd + g``
     - ``2vs1 + g``
     - ``2vs2 + 2g`` (and the word after it)
     - 0
   * - Extension (``ext_ratio`` = f)
     - ``i >> (5 - vd.eew)``
     - ``2vd + g``
     - not read
     - ``2vs2 + (g >> f)``
     - ``g mod 2^f``
   * - Compare, ``vmadc``, ``vmsbc``
     - ``i >> (5 - sew)``
     - ``2vd + (g >> (3 + sew))``
     - ``2vs1 + g``
     - ``2vs2 + g``
     - 0
   * - Mask logical (``vs2`` in mask layout)
     - ``i >> 8``
     - ``2vd + g``
     - ``2vs1 + g``
     - ``2vs2 + g``
     - 0

``eg`` carries ``g``. For compares it is the source EG, from which the lane
finds the mask bit offset. ``rd_vs1`` is set for a valid ``vs1`` that is not
a scalar, ``rd_vs2`` for a valid ``vs2``, and ``rd_vd`` when ``vd_is_src`` is
set or on a micro-op with ``mask_first``. ``mask_first`` marks the first
micro-op that touches a mask word and ``mask_last`` the last one. For mask
logicals both are set on every micro-op. ``masked`` is ``!vm``, and ``sew``,
``scalar_op``, ``scalar``, ``frm``, ``vxrm``, ``vstart``, ``vl`` and the
widening and narrowing flags are copied from the instruction.

Loads and stores use the EG of element ``i`` at the data EEW,
``i >> (5 - vd.eew)``, between ``vstart`` and ``evl - 1``. Index reads use
the same range at the index EEW. A segment access (``nf`` above zero) has
``nf + 1`` fields, and field ``f`` starts ``f * EMUL`` registers after
``vd`` (one register for a fractional EMUL). Its grants and data reads go
through every field of one EG before the next EG: EG ``j`` of field 0, EG
``j`` of field 1 and so on to field ``nf``, then EG ``j + 1`` of field 0.
Their ``eg`` counts words from ``vd`` across the whole segment group,
``f * (2 << vd.emul_log2) + j``, so the word is ``2vd + eg`` as for any other
access. ``ldw_count_i`` counts grants in the same order. The pending words
of a segment access span from EG ``first_eg`` of field 0 to ``seg_last_eg``,
the EG of ``evl - 1`` in field ``nf``. The grants and reads of one memory
instruction are listed below.

.. list-table::
   :header-rows: 1

   * - Request
     - ``kind``
     - ``eg``
     - ``word``
   * - Mask read (``vm = 0``)
     - ``LSU_RD_MASK``
     - 0, then 1
     - 0, then 1
   * - Index read (``vs2`` valid)
     - ``LSU_RD_INDEX``
     - index EG
     - ``2vs2 + eg``
   * - Store data read
     - ``LSU_RD_DATA``
     - data EG
     - ``2vd + eg``
   * - Load write grant
     - not applicable
     - data EG
     - ``2vd + eg``

A memory instruction with ``vstart >= evl`` issues no reads and no grants.

Reduction folds
---------------

Dispatch sends every integer and unordered FP reduction as a fold instruction
(``fold`` set, in the FPU or INT stream) followed by the combine instruction
in the cross-lane stream. The fold's ``vd`` is one of the two accumulator
registers, and its accumulator operand is ``vs1`` for single-width folds and
the wide ``vs2`` for widening folds. Its ``vd.eew`` is the accumulator width,
so fold step ``g`` runs from 0 to the EG of element ``vl - 1`` at that width.

.. list-table::
   :header-rows: 1

   * - Micro-op
     - ``eg``
     - ``vd_word``
     - Source word
     - Other fields
   * - Start 0 and 1
     - 0, 1
     - ``2vd + eg``
     - not read
     - ``INT_MV`` or ``FPU_MV``, ``scalar_op`` with the identity from
       ``insn.scalar``, ``sew`` the accumulator width, ``masked`` clear,
       ``vstart`` 0 and ``vl`` = 64 >> ``sew``
   * - Fold step ``g``
     - ``g``
     - ``2vd + (g mod 2)``, also the accumulator operand word
     - ``2vs2 + g``, or ``2vs1 + g/2`` with ``src_part = g mod 2`` when
       widening
     - the fold's own ``op``, ``sew``, ``vm``, ``vl`` and widening flags

A fold step reads the accumulator word that the micro-op two places before it
wrote, and the scoreboard does not order an entry against itself. The stream
therefore issues a fold step only when every micro-op on its port except the
last one issued has retired its write. The fold's pending writes cover both
accumulator words until its last write, and its pending reads cover the source
group as for any lane instruction. The combine waits for the fold like any
reader, and the next fold into the same accumulator waits for that combine.
A fold with ``vl`` = 0 has no micro-ops.

Lane reports and credits
------------------------

Each lane port that the sequencer follows has an in-flight record per issued
micro-op, grant or LSU read. A per-lane counter notes which lanes have
reported the oldest record, so lanes may drift apart by up to 15 reports, and
the record retires once all four lanes have reported it. The records are
kept as follows.

.. list-table::
   :header-rows: 1

   * - Port
     - Records
     - Retired by
   * - FMA, FPU, INT
     - 32 micro-ops, of which 8 may wait for their read
     - ``read_done`` (reads, returns the credit) and ``write_done`` (writes)
   * - LSU_RD
     - 16 requests, in ``lsu_rd`` order
     - ``read_done``
   * - LSU_WR
     - 16 grants, in grant order
     - ``write_done``
   * - XLN_WR
     - a count for the one instruction in the permute unit
     - ``write_done``

``read_done`` and ``write_done`` of the other raw ports are ignored.
``fma_fflags``, ``fpu_fflags`` and ``int_vxsat`` are collected per micro-op
and lane as each lane reports its write, and are ORed into the entry when the
micro-op retires.

Completion and discard
----------------------

.. list-table::
   :header-rows: 1

   * - Stream
     - An entry is finished when
   * - FMA, FPU, INT
     - the reads and the write of its last micro-op have retired
   * - Load
     - its last grant has retired and its LSU reads have all retired
   * - Store
     - ``store_done`` has named it and its LSU reads have all retired
   * - Cross-lane
     - ``xln_done`` has arrived and as many XLN_WR writes have retired as it
       named. Its ``xln_done_fflags`` are ORed into the completion flags
   * - Any
     - it has no micro-ops, grants or reads (``vstart >= evl``)

A finished entry no longer holds pending words. One finished entry per cycle
is reported on ``complete_o`` and its entry becomes free. When no entry is
waiting to be reported, an FMA, FPU or INT instruction is reported in the
cycle after its last write retires, without first being marked finished. This
frees its entry one cycle sooner, which matters because the window, not the
FMA, sets the pace of the SGEMM loop. When ``store_done``
arrives, a store's remaining data reads are dropped, so the LSU can end a
store that faulted without reading all of its data.

``discard_i`` moves every named live entry to ``ENTRY_DRAIN`` at once and
drops an instruction of a named iid that waits in the input stage. A
discarded entry never held permission, so only its LSU reads can be in
flight. Discarded entries are never reported on ``complete_o``. A completion
that was picked in the cycle before the discard can still appear in the
cycle of the discard pulse, so dispatch must ignore ``complete_o`` for an iid
that it discards in the same cycle.

If you build or change the LSU, note the following rules. A request that
still waits in the ``lsu_rd`` port when its instruction is discarded is withdrawn (``lsu_rd_valid_o`` falls without a handshake),
because its iid may name a new instruction in the LSU soon after. This is the
only case in which a valid request is taken back. The LSU must accept every
other ``lsu_rd`` request, also one of a faulted store, and each accepted
request, even one accepted in the cycle of a discard, must produce exactly
one ``read_done`` on the LSU_RD port of every lane. It must pulse ``store_done``
for every store that is not discarded, including a store without elements.
A ``store_done`` that arrives while its store is still in the input stage is
kept.

Chaining and timing
-------------------

A lane grants the producer's write in cycle G, loads ``write_done`` into its
output slice at the end of that cycle and writes the bank in cycle G+1. In
cycle G+1 the report retires the producer's write record in its stream, and
the stream sends the scoreboard a write clear that moves the entry's write
span past the word. The scoreboard lets a write clear from the entry's own
stream act on the queries of the same cycle, so the stream head's query sees
its operand word outside the producer's span and the micro-op issues in cycle
G+1. ``uop_valid_o`` is high from cycle G+2. The dependent micro-op therefore
leaves the sequencer two cycles after the producer's writeback grant, which
is the most that the chaining target allows, and one cycle after the bank
write, so the lane never reads the word before it is written. This holds for
the writes of the three lane streams and of loads.

Each query compares the write span of every entry twice, once as it is held
and once as the clear of the entry's own port leaves it. The clear's valid
bit picks one of the two hits of the entry that the clear names, and the hits
of all entries are then ORed into the block bit. The clear's iid, low bound
and last bit come from registered state, in a lane stream from a register
that holds a copy of its oldest write record and in the memory stream from
its grant FIFO, and the entry's port comes from its registered unit
(``write_port``). The lane reports therefore drive only that select and the
OR over the entries. The scoreboard also moves the span at the end of the
cycle. Read clears act from
the next cycle, so a younger writer leaves two cycles after the read report
arrives, and so would a write clear from another stream, which the streams
never send. A read block that a report has already lifted lasts one cycle
more and never longer, so it can delay an issue but never lose one.

The window itself is not delayed. Completion, the release of the mask
accumulator and the return of credits act on a report in the cycle it
arrives, because the window, not the FMA, sets the pace of the SGEMM loop. An
entry that finishes is dropped from the block bits in the same cycle, so the
scoreboard never holds a finished entry longer than the window does.

No register may be added between the lane's writeback grant and the
scoreboard query, because one more would make the dependent micro-op leave
three cycles after the grant.

The issue path starts at flops on every input:

#. the query words of the stream head, the registered spans, the
   scoreboard's own copy of ``start``, the drop of each entry (``drop``, from the entry state and
   the finish flags), the oldest write record of each stream and the lanes'
   report slices,
#. one overlap compare per span and one age decode per entry, and for the
   write span a second compare with the bound that this cycle's clear
   leaves,
#. the AND over the four lanes that retires a write record, which picks the
   write hit of the entry that the clear names, and the OR over the entries
   into the block bit,
#. the AND of the block bit with permission, credit and the mask accumulator
   into the issue,
#. the issue's own endpoints: ``uop_valid_o``, the ring tail, the entry's
   issue flag (``issue_fin_q`` or ``read_issue_fin_q``) and the valid bit of
   the mask owner.

Word bounds go through a compare chain (``word_le``), which starts at the
lowest bit and costs one XOR and one multiplexer per bit. The age of an entry
needs no subtraction. An entry is older than the query when its iid is at or
above ``start`` and below the query's iid, and when the query's iid is below
``start`` either of the two is enough. The hazard compare stays in one stage.

Everything else that an issue changes is loaded without it. The output
micro-op (``uop_o``) is loaded whenever a micro-op waits, because the lanes
ignore it without ``uop_valid_o``. The free ring slot at the tail is written
whenever a micro-op waits and the ring has room, and its flags are cleared
while it is free. The issue then claims the slot by moving the tail. The
issue flags are decoded from each stream's iid and last bit
(``vec_last_uop``) before the issue is known. The mask owner's iid is loaded
from ``mask_turn_q``, because only the stream working on that iid can
take the accumulator.

A memory read that issues is added to its entry's count of reads in flight
(``reads_out_q``) one cycle later, so the count is not at the end of this
path. Until then the read counts as outstanding, so the entry can neither
finish nor leave ``ENTRY_DRAIN`` in that cycle.

The sequencer is laid out in blocks (physical design document, section Place
and route), and every block boundary carries the port budgets of the SDC, so a
path from an input port to an output port of one block has only about 890 ps.
The age compares of the scoreboard query and of the memory stream's read
arbiter end at such an output in the cycle of the issue. Both blocks
therefore keep their own copy of ``start``, loaded from every allocation as
the window's own is, and the compares start at a flop of the block. The
table gives the synthesis figures of the blocks (``make flow-finish
FLOW_DESIGN=<block> FLOW_STEPS=synth FLOW_STAGE=1_synth``).

.. list-table::
   :header-rows: 1

   * - Block
     - Cells
     - WC setup slack (ps)
     - BC setup slack (ps)
     - Worst WC path
   * - ``spw_scoreboard``
     - 40,747
     - +206.4
     - +561.4
     - ``write_clear_id_i`` to ``query_block_o``
   * - ``spw_seq_vec_stream``
     - 21,013
     - +272.6
     - +722.2
     - ``start_i`` to ``u_heads.head_id_q``
   * - ``spw_seq_mem_stream``
     - 14,235
     - +213.6
     - +572.8
     - ``discard_i`` to ``read_issue_valid_o``
   * - ``spw_seq_xlane_stream``
     - 17,054
     - +311.2
     - +616.7
     - ``entry_i`` to ``query_o``
   * - ``spw_sequencer_glue``
     - 64,812
     - +447.9
     - +674.3
     - ``discard_i`` to ``insn_ready_o``

Verification
------------

You run ``make test-sequencer`` to build the testbench in
``dv/unit/sequencer`` with Verilator and run every test below with assertions on and random initial
state. The testbench models four lanes with a register file of word versions,
each port reading and writing in order at random delays and skews. Like the
lanes, the lane model pulses ``write_done`` in the cycle of its bank write,
which it takes as one cycle after the writeback grant, and it pulses
``read_done`` in the cycle after its bank read. It also models an LSU
and a permute unit with random backpressure, and dispatch with in-order
permission and random discards. In ``segment_order`` and ``random_skew`` the
LSU model also publishes ``ldw_count_i`` for every load, raising it one grant
at a time at random, and every grant must stay below the published count. Every lane read checks that it sees the
version of the youngest older writer. A read in the cycle of that writer's
bank write still sees the old version, so a consumer that reads a word in or
before the cycle of its producer's bank write fails. Every lane write checks
that it replaces the version of the previous writer, and the final register
file is compared with the program. Every micro-op, grant and LSU read is compared
with an expansion written independently in the testbench, and every kept
instruction must complete once with the ORed flags. To rerun one test, pass
``+test=<name>`` to the simulator with the name the test reports, for
example ``+test=dr01_reshuffle``. ``+seed_offset=<n>`` draws other random
programs, ``+count=<n>`` sets their length, and ``+trace_iid=<n>`` prints the life of one iid.

.. list-table::
   :header-rows: 1

   * - Test
     - What it shows
   * - ``chaining``
     - LMUL=8 ``vfmul.vv`` then dependent ``vfadd.vv``. The first dependent
       micro-op must leave exactly 2 cycles after the lane model's writeback
       grant of the word it reads, as ``perf_chain`` measures at the top
       level. Fewer would mean it left before the write report arrived.
   * - ``dr01_reshuffle``
     - A reshuffle entry of v8 waits for an older FPU reader and is waited for
       by a younger FMA reader and a load.
   * - ``scratch_copy``
     - A copy of v8 into v32 waits for the producer of v8, a reader of v32
       waits for the copy, and a second copy into v32 waits for that reader.
   * - ``dr02_read_progress``
     - With FMA operand reads delayed by 25 cycles, the load into v8 is
       granted only after the lanes have reported the read.
   * - ``dr03_word_offset``
     - An LMUL=4 reader of v12 waits for word 24 of an LMUL=8 producer of v8
       and leaves exactly 2 cycles after the writeback grant of that word.
   * - ``dr04_mask_once``
     - Compares into v0 and v1 and their mask consumers (masked add,
       ``vcpop.m``, mask logical) wait for the whole mask.
   * - ``mask_order``
     - A younger compare that reads the destination of an older compare,
       whose own stream is held up, waits for the older one to finish
       instead of taking the mask accumulator first.
   * - ``v0_war_lane_writer``
     - A masked ``vfdiv.vv`` at e64 and LMUL=8, whose FPU writes the lane
       model holds for the 20 cycles of an FP64 divide, then an unmasked
       ``vadd.vv v0`` at e8. The writer must issue after the divide's last
       bank read and no more than 2 cycles after its report, which clears
       the divide's v0 bit, without waiting for the divide's writes.
   * - ``dr08_vstart_evl``
     - ``vstart`` at ``vl``, ``vl`` = 0, a whole-register load resumed at
       element 300 with ``vl`` = 4 (7 grants), and a store with ``vstart``
       past ``vl``.
   * - ``mixed_lmul``
     - Overlapping groups of LMUL 1, 2, 4 and 8, widening into the highest
       part of its own source and narrowing into the lowest part.
   * - ``segment_order``
     - A three-field segment load at EMUL=2 resumed at element 9, an add that
       reads fields 1 and 2, a masked eight-field store at a fractional EMUL,
       an indexed two-field load and a two-field store overwritten by a later
       load. The grant and read words are also compared with hand-worked
       values.
   * - ``reduction_fold``
     - Folds and combines of a single-width reduction chained on an LMUL=8
       producer, a masked widening reduction, a reduction at ``vl`` = 0 and a
       second use of an accumulator. Every fold step reads its accumulator
       word after exactly the writes before it, and each combine reads the
       accumulator only after the last fold write.
   * - ``sgemm_vfmacc``, ``sgemm_vfwmacc``
     - 64 iterations with the B row alternating between v8 and v9. The FMA
       port must be busy in at least 90% of the cycles.
   * - ``reset_mid_traffic``
     - Reset after 400 cycles of random traffic, then a fresh random
       program.
   * - ``crypto_key_span``
     - ``vaesem.vs v16, v1`` at e32 and LMUL 4 behind a writer of ``v1`` and
       a slow FMA writer of ``v2``. It is sent after the ``v1`` write and
       before the ``v2`` write, so its key span is the one register ``v1``,
       and a younger writer of ``v1`` issues after it is sent.
   * - ``random_plain``, ``random_discard``, ``random_skew``,
       ``random_discard_heavy``, ``random_fast``
     - 600 random instructions each over v0 to v15 with mixed SEW and LMUL,
       widening, narrowing, extension, compares, mask logicals, masked
       operations, plain, indexed, segment and whole-register loads and stores,
       slides, reshuffles, copies into scratch registers and lane reads of
       them, split reductions with single-width and widening folds, ordered
       sums, ``vstart`` and ``vl`` = 0, with
       different delays, backpressure, permission rates, discards and
       stores cut short.

``make formal`` proves the scoreboard with SymbiYosys (``abc pdr``, so the
proof is unbounded) at two registers and two lanes, which gives four words,
four entries, two report sources and one query. The harness keeps the exact
pending words of every entry, removed by free per-word done inputs, and
assumes only what the streams promise: a span moves up only past words that
are done, and a whole kind is cleared only when all of its words are done.
It proves that a query is blocked whenever an older live entry still has a
write pending after this cycle's write clears on a word the query reads, or
such a write, or a read pending at the start of the cycle, on a word it
writes, whatever the read clears of that cycle say. The harness leaves the
port of each entry free, so a write clear may or may not act in its own
cycle. Five deliberate test bugs, each applied by hand to a copy of the
scoreboard, made the proof fail: the same-cycle clear without its iid check,
with its last bit, its set bit or its valid bit taken as set, and the older
entries counted from the entry after ``start``. This is the scoreboard's share of the rule that a chained read
never sees an element group before its producer writes it, and that no group
is overwritten before every older reader has it. The proof does not show that
a query is never blocked without cause. The tests show progress instead,
because a wrong block would hang them or slow ``chaining`` down. The same two
properties run as concurrent SVA in ``dv/sva/spw_scoreboard_sva.sv``, bound
into the scoreboard in the unit and top-level testbenches, where the done
words are taken from the spans' own moves. Whether the streams keep their
promise is checked by the register file versions of the unit testbench.

The last run passed all 21 tests. In ``chaining`` and ``dr03_word_offset``
the consumer left 2 cycles after the writeback grant of the word it reads, and
both SGEMM loops kept the FMA port busy in 100% of the cycles. These figures come from
the unit testbench with ideal lanes and LSU, and the top-level targets are
measured separately.

The top-level perf tests of ``make test-top`` measure the figures below.

.. list-table::
   :header-rows: 1

   * - Test
     - Result
     - Target
   * - ``perf_chain``, from the producer's first writeback grant to the
       first dependent micro-op
     - 2 cycles
     - at most 2 cycles
   * - ``perf_sgemm`` (4,096 FMA micro-ops in 4,449 cycles)
     - 92.1%
     - at least 90%
   * - ``perf_sgemm_wide`` (``vfwmacc.vf``)
     - 96.1%
     - at least 85%
   * - ``perf_sgemm_single`` (one B register)
     - 58.7%
     - none
   * - ``perf_fmacc_vv`` at e16, e32 and e64
     - 99.6% at each SEW
     - at least 90%
   * - ``perf_copy``
     - 80.9% of 32 bytes per cycle
     - at least 80%

In ``perf_sgemm`` the first ``vfmacc`` after a load can wait for the lane
write of its B row. The lane grants a load's write in the cycle after its data
arrives (lane document, section Writeback), and the consumer leaves the
sequencer two cycles after that grant (``chain_paths``). These waits come from
the window, not from the FMA. A load can enter the window only once the
instruction 32 places before it has completed, and a ``vfmacc`` entry stays
about 14 cycles after its last micro-op. From entry, a load takes about 9
cycles to its AXI read and 30 in memory before its data reaches the lanes.
Each cycle removed from either path lets the loads run further ahead.

Limitations
-----------

* A cross-lane instruction holds all of its source and destination words
  until it completes, so nothing chains through the permute unit, and only
  one cross-lane instruction runs at a time. The consumer of an LMUL=8
  ``vslidedown.vi`` leaves 19 cycles after the slide's first writeback grant
  (``chain_permute``), against the 2 cycles of the chaining rule.
* A fold waits for its own writes two micro-ops back, so one fold takes about
  one lane round trip per two source EGs.
* A masked micro-op counts as reading both v0 words, so it waits for both
  to be written.
* In a segment access only field 0 moves the span, so a younger instruction
  that touches any later field waits for the last grant or data read. The
  ``segment_order`` test checks the order of such readers, not their
  latency.
* Each entry has two read spans. A cross-lane instruction that reads ``vd``
  relies on its write span for those words.
* The unit is above its budget of ASAP7 cells. The figures are in the
  physical design document, section Sequencer size.
