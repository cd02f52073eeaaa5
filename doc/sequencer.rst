Sequencer and scoreboard
========================

``spw_sequencer`` turns the instructions that dispatch sends into lane
micro-ops, load write grants, LSU register reads and whole cross-lane
instructions, and it issues each one only when every older instruction that
touches the same register words allows it. It holds a window of 32 entries
indexed by the instruction identifier (iid) and issues from six in-order
streams that run independently of each other. The hazard state lives in
``spw_scoreboard``, which is written against ``spw_cfg_t`` so that it can be
instantiated with two registers and two lanes.

A dependent micro-op leaves the sequencer two cycles after its producer's
bank write, and an SGEMM loop of ``vle32`` and eight ``vfmacc.vf`` keeps the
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
     - Read and write reports of every lane, one cycle after the event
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
   * - Load and store read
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
which registers the oldest candidates and offers the oldest one that is still
waiting and is not already being issued. Only one cross-lane instruction is in
the permute unit at a time, and the next one is sent once the previous has
completed.

A load's write grants also wait until the load's own mask and index reads
have been reported, because the destination of an indexed load may overlap
its index register. The LSU needs those reads before the data anyway. In the
other direction, a store sends no register read while an older load still
has reads to send. The LSU may hold store data until an older load has its
indices, and a store read waiting in the port would then keep those indices
out.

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
every word mask has 100 bits and copies and folds are ordered like any other
entry. For every live entry the scoreboard keeps two word
masks.

.. list-table::
   :header-rows: 1

   * - Mask
     - Set when the entry enters
     - Cleared
   * - Pending writes
     - Every destination word that one of its micro-ops, grants or the
       permute unit will write
     - Word by word as all four lanes report the write, and completely with
       the last write. A mask destination, a fold's accumulator and a
       cross-lane destination clear only with the last write.
   * - Pending reads
     - Every source word it will read, including v0 words 0 and 1 for a
       masked instruction and the data words of a store
     - For lane micro-ops, a source word once the lanes have reported the
       read of the last micro-op that reads it. For store data, word by word.
       Mask and index words, and everything else, with the last read.

When an entry enters, it records two hazard bits against every other live
entry: a write hazard if that entry has a pending write on any word the new
entry reads or writes, and a read hazard if it has a pending read on any word
the new entry writes. Since every entry that is already live is older, the
bits form the hazard vector over the older window. A bit is cleared when its
iid is taken again.

Each stream head queries the scoreboard with its iid and gets back the union
of the pending writes of its write-hazard entries and the union of the
pending reads of its read-hazard entries. Reports that arrive in the same
cycle are already applied to these unions. A micro-op then issues when:

* none of the words it reads has a pending older write,
* the word it writes has neither a pending older write nor a pending older
  read,
* the entry holds ``permit_i`` (for every micro-op that writes),
* the port has a credit and an in-flight slot free,
* for a mask destination, the mask accumulator is free or already held by
  the entry.

Because every unit writes and reads each source in ascending word order, a
word that is no longer pending will not be touched again by the older entry.
Reads are counted from the lanes' reports of the bank reads, not from issue,
so a younger writer never passes a read that is still waiting in an operand
collector. A word that lies inside an older group but outside its micro-op
range (below ``vstart`` or past the tail) is never pending.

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

A lane writes its bank in cycle W and its ``write_done`` reaches the
sequencer in cycle W+1. In that cycle the report clears the word in the
scoreboard's query result, the stream head sees its operands ready, and the
micro-op is loaded into the output register, so it leaves in cycle W+2. This
path, from ``lane_report_i`` through the query union and the issue decision,
is the longest in the unit. The query rows, the candidate heads and the next
micro-op are all prepared in earlier cycles, and the comparisons of a new
entry against the window use the registered pending masks.

Verification
------------

You run ``make test-sequencer`` to build the testbench in
``dv/unit/sequencer`` with Verilator and run every test below with assertions on and random initial
state. The testbench models four lanes with a register file of word versions,
each port reading and writing in order at random delays and skews, an LSU
and a permute unit with random backpressure, and dispatch with in-order
permission and random discards. Every lane read checks that it sees the
version of the youngest older writer, every lane write checks that it
replaces the version of the previous writer, and the final register file is
compared with the program. Every micro-op, grant and LSU read is compared
with an expansion written independently in the testbench, and every kept
instruction must complete once with the ORed flags. To rerun one test, pass
``+test=<name>`` to the simulator. ``+seed_offset=<n>`` draws other random
programs, ``+count=<n>`` sets their length, and ``+trace_iid=<n>`` prints the life of one iid.

.. list-table::
   :header-rows: 1

   * - Test
     - What it shows
   * - ``chaining``
     - LMUL=8 ``vfmul.vv`` then dependent ``vfadd.vv``. The first dependent
       micro-op leaves 2 cycles after the producer's first bank write.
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
       and chains on it within 2 cycles.
   * - ``dr04_mask_once``
     - Compares into v0 and v1 and their mask consumers (masked add,
       ``vcpop.m``, mask logical) wait for the whole mask.
   * - ``mask_order``
     - A younger compare that reads the destination of an older compare,
       whose own stream is held up, waits for the older one to finish
       instead of taking the mask accumulator first.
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

The last run passed all 19 tests. The chaining latency was 2 cycles and both
SGEMM loops kept the FMA port busy in 100% of the cycles. These figures come
from the unit testbench with ideal lanes and LSU, and the top-level targets
are measured separately.

At the top level (``perf_sgemm``, seed 91) the FMA port is busy in 93.2% of
the cycles. The table accounts for every cycle between the first and the
last ``vfmacc`` micro-op.

.. list-table::
   :header-rows: 1

   * - Cycles
     - Count
   * - FMA micro-op issued
     - 4,096
   * - First ``vfmacc`` after a load waits for the lane write of its B row
     - 298
   * - FMA port out of credits
     - 0
   * - Total
     - 4,394

The waits come from the window, not from the FMA. A load can enter the window
only once the instruction 32 places before it has completed, and a ``vfmacc``
entry stays about 14 cycles after its last micro-op. From entry to the issue
of its first consumer, a load then takes about 44 cycles: 9 to its AXI read,
30 in memory, 2 to the lane write and 3 to the consumer. Each cycle removed
from either path lets the loads run further ahead.

Limitations
-----------

* A cross-lane instruction holds all of its source and destination words
  until it completes, so nothing chains through the permute unit, and only
  one cross-lane instruction runs at a time.
* A fold waits for its own writes two micro-ops back, so one fold takes about
  one lane round trip per two source EGs.
* A masked micro-op counts as reading both v0 words, so it waits for both
  to be written.
* The unit has been elaborated with Yosys but not synthesized for timing.
