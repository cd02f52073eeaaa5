Load-store unit and trap control
================================

``spw_lsu`` moves vector data between the lanes and the AXI4 port, and
``spw_trap_ctrl`` passes its translation reports to dispatch, keeps the AXI
error record and answers the drain handshake. Dispatch hands a memory
instruction to the LSU in the cycle it hands it to the sequencer's input
stage, one cycle before the instruction enters the window. A translation
walker looks up their pages in program order, and the translated pages feed
two independent pipelines, one for loads and one for stores. Loads read memory
without waiting for permission and hold their data in a load buffer until the
sequencer grants each element-group write. Stores read their register data
through the sequencer and write only while they hold permission.

The LSU is built from these modules.

.. list-table::
   :header-rows: 1

   * - Module
     - Contents
   * - ``spw_lsu``
     - Instruction queue, mask slots, error merge, status outputs
   * - ``spw_lsu_xlate``
     - Page walker, translation port, misalignment check, reports
   * - ``spw_lsu_walk``
     - Element walker, element and field addresses, mask bits, page reuse
   * - ``spw_lsu_elem_hold``
     - Element records held until every field of their segment is translated
   * - ``spw_lsu_index_buf``
     - Index words of indexed accesses, one element group per slot
   * - ``spw_lsu_load``
     - Load page records, element records, read slots, ``AR`` and ``R``, load buffer, ready counts, lane writes
   * - ``spw_lsu_assembly``
     - Element groups of element-wise loads, assembled from single elements
   * - ``spw_lsu_lane_rd``
     - Register reads for store data, indices and masks, lane read credits
   * - ``spw_lsu_store``
     - Store page records, store data buffer, bursts, ``AW``, ``W`` and ``B``, store completion
   * - ``spw_lsu_store_elem``
     - Element store queue, buffer position of each element, element write checks
   * - ``spw_axi_id_tracker``
     - Outstanding AXI IDs, written against ``spw_cfg_t`` so that formal can run it small
   * - ``spw_lsu_rdbuf``
     - Element-group buffer stored as even and odd halves of four 64-bit arrays
   * - ``spw_lsu_credit``
     - Credits of one raw lane port
   * - ``spw_trap_ctrl``
     - Report register, fault-only-first trim, error record, drain and store count

Sizes
-----

.. list-table::
   :header-rows: 1

   * - Resource
     - Size
     - Allocated
     - Freed
   * - Instruction queue
     - 16 instructions
     - On the ``mem_valid_i`` handshake
     - In order, once finished or discarded and no slot, record or read refers to it
   * - Read slots (``ARID``)
     - 32 single-beat reads
     - In program order, one per 32-byte block or per active element
     - In order, once the beat is back and, for a block, the grant of every element group that needs it is taken
   * - Assembly buffer
     - 8 element groups
     - In grant order, ``nf + 1`` at a time, by the first record of an element group
     - On the grant of the group, or once its reads are back when its load is discarded
   * - Mask slots
     - 4 pairs of v0 words
     - On the ``mem_valid_i`` handshake of a masked access
     - With the queue entry
   * - Index buffer slots
     - 16 element groups
     - In program order, on the ``rd_valid_i`` handshake of an index read
     - In order, once the walker has taken the last index of the group, or has left the access
   * - Element record hold
     - 8 records
     - When a field translates cleanly
     - On the record handshake with the load or store pipeline
   * - Load page records
     - 8
     - One per translated page of a load
     - Once every read of the page has returned
   * - Store page records
     - 8
     - One per translated page of a store
     - Once every burst of the page has its write response
   * - Store data buffer
     - 16 element groups
     - On the ``rd_valid_i`` handshake of a store data read
     - In order, once every beat or element that uses the group has left on ``W``
   * - Write slots (``AWID``)
     - 16 bursts or element writes
     - Lowest free ID
     - On the write response
   * - Raw port credits
     - 8 per port
     - One per lane access
     - When all four lanes have pulsed ``read_done`` or ``write_done``

The load buffer holds one 256-bit beat per read slot, and the store data
buffer one element group per entry. Both are split into four arrays of 64-bit
words, and each array into its even and odd entries, so no array exceeds
1,024 bits. An element group that spans two blocks always reads one even and
one odd entry, so each half needs a single read port. The store data buffer
holds 16 groups, the most that one access can have. A group stays in it for
the lane read round trip, the wait for the rest of its burst and the burst
itself. The copy rate of ``test-lsu`` was 91.6% of 32 bytes per cycle with 16
groups and 91.7% with 32, because the copy is limited by the instruction queue
rather than by this buffer.

Translation and reports
-----------------------

The walker takes queued instructions strictly in program order. Unit-stride,
whole-register, mask and unit-stride fault-only-first accesses are page-wise.
Strided, indexed and every segment access (``nf`` above 0) are element-wise
and go to the element walker described in the next section. For a page-wise
access the walker first checks the special cases in this priority: nothing to
do (``vstart >= evl``) and a misaligned element address. Otherwise it sends one lookup per page from the page of the first active
byte to the page of the last byte, one per cycle, and records each lookup in
an item queue. Responses are buffered because the TLB cannot be stalled, and
every item is resolved in order once its response is there. When no response
is buffered, the oldest item is resolved in the cycle its response arrives.

A clean page becomes a page record for the load or store pipeline. A faulting
page ends the instruction with a trap at its first active element. The report
carries the cause (4 or 6 misaligned, 5 or 7 access, 13 or 15 page fault), the
faulting element as ``vstart`` and its virtual address as ``tval``. The pages
below the fault are kept, so the elements below the fault complete. Misaligned
accesses trap at their first active element, ahead of any translation fault.
Dispatch sends only the seven named memory modes, so the LSU has no path for
the eighth code. The assertion ``known_memory_mode`` of ``spw_lsu`` checks that
it never arrives.

Masked-off elements never fault. When a masked instruction meets a faulting
page or a misaligned base, the walker waits for its two v0 words and searches
the page's element range for the first active element. The search picks the
32-bit chunk of the mask that holds the first element of the range, or the
next chunk with an active bit, and compares the element it finds with the end
of the range afterwards. If there is none, the
page becomes a skip record, which takes read slots or beats without any AXI
traffic, and the instruction goes on. An unmasked or fault-free instruction
never waits for its mask in translation.

Every report of a fault-only-first load carries ``trim``. ``spw_trap_ctrl``
turns a trap past element 0 into a clean report with ``new_vl`` set to the
faulting element, and drops ``trim`` everywhere else. The LSU itself treats the
trimmed load like a trapped one, so the elements below the fault complete.

Reports leave in program order, one per instruction, about four cycles after
the last TLB response. The walker stalls when the item queue is full or when
no page record is free for the lookup, which bounds how far translation runs
ahead of data.

An item is resolved in two register stages after it leaves the item queue.
The mask of its range is searched for the first active element in the cycle
it leaves the queue. In the next cycle the outcome stage finds the fault,
pushes the page or element record and updates the translation state, and one
cycle later the report stage registers the report. The item carries the
entry's direction, mask flag and mask slot from the walker, and the report
stage copies the entry when the outcome stage passes the item on, so neither
stage reads the entry multiplexer. The copies cannot go stale, because an
entry is written only when it is allocated, and it stays busy in translation
until its last item has left the outcome stage. The search result is used
only for a misaligned or faulting masked item, which leaves the queue only
once both mask words are in or its instruction is discarded.

Element walker
--------------

``spw_lsu_walk`` turns an element-wise access into one item per field, in
access order: segment by segment from ``vstart`` to ``evl``, and fields 0 to
``nf`` within a segment. It produces one item per cycle. For a segment access
``vstart``, ``evl`` and every element index in this section count segments.
Field ``f`` of segment ``i`` is at the address below, where ``eb`` is the
element size in bytes (SEW for indexed accesses).

.. list-table::
   :header-rows: 1

   * - Access
     - Address of segment ``i``, field ``f``
   * - Strided (any stride, including zero and negative)
     - ``base + i * stride + f * eb``
   * - Unit-stride segment, fault-only-first included
     - ``base + i * (nf + 1) * eb + f * eb``
   * - Indexed, ordered or not
     - ``base + zext(index[i]) + f * eb``

All addresses come from one 64-bit adder, one per cycle. Field 0 of a segment
adds the stride to the previous segment's address, or the index to the base,
and every further field adds ``eb`` to the field before. A strided access
resumed with ``vstart`` above 0 needs ``base + vstart * stride``, which the
walker builds on the same adder over 11 cycles, one ``vstart`` bit per cycle
from the top, before its first item. Index EEW and data width are independent,
so every pairing from 8 to 64 bits is supported.

The walker holds the entry fields that its element stage reads every cycle
(``evl``, the mask flag, the mode, both widths and ``nf``) in registers loaded
at the start of the walk. Translation selects the walked entry through its own
copy of the queue index (``walk_sel_q``), which steps together with
``walk_qidx_q``. The entry multiplexer gives that copy a fanout of several
thousand inputs, and keeping it apart keeps its buffer tree off the stall and
index pop paths of the walker, which use ``walk_qidx_q`` through small
selects only.

An item needs no lookup when its page equals the page of the last lookup of
the same instruction, and then reuses that lookup's response when it is
resolved. Elements that share a page therefore cost one cycle each, and
elements on different pages cost one lookup each, at one lookup per cycle.
The item queue holds four items, which covers the two-cycle TLB latency at
full rate.

A masked access waits for its two v0 words before its first item. A masked-off
segment gives one skip record per field, without a lookup, and never faults.
Each active field is checked for alignment before translation. A misaligned
field ends the walk and traps with cause 4 (load) or 6 (store), so it takes
priority over a fault of any later field. A field whose lookup faults traps
with cause 13 or 15 (page fault) or 5 or 7 (access fault). In both cases the
report carries the segment index as ``vstart`` and the field's virtual address
as ``tval``, and ``fault_elem`` in the translation state holds the same
segment index. Fault-only-first segment loads carry ``trim`` like the
unit-stride ones.

Translated fields become element records (``elem_rec_t``) in
``spw_lsu_elem_hold``, a queue of eight records. A record may leave only once
the last field of its segment has translated cleanly. A trap drops the held
fields of the faulting segment, so no record of that segment ever reaches a
pipeline, and the segments below it complete. Records leave in order through
the valid and ready pair of the load or the store pipeline, one per cycle. A
record of a discarded instruction leaves without a handshake, unless it is
already offered. An offered record stays valid and unchanged until it is
taken, so each pipeline must accept records of discarded instructions. The translation state of an
element-wise access shows ``done`` only after its last record has left.

Page records of a younger access are held back until every element record of
an older access has left, so each pipeline receives its records in program
order. An element-wise access never produces a page record.

Translation treats the ordered indexed forms like the unordered ones. It may
run ahead of their requests, because a lookup has no effect outside the VPU,
and the load and store pipelines keep one request of an ordered access
outstanding at a time.

Index buffer
------------

Index words reach the LSU through ``LSU_RD_INDEX`` reads, which the sequencer
sends for the element groups from the one holding ``vstart`` to the one
holding the last element, in ascending order, after the mask reads and before
any data read of the same access. ``spw_lsu_lane_rd`` converts them to memory
order with the layout tag of the index register (``index_layout``) and writes
them into ``spw_lsu_index_buf``. The buffer is a ring of 16 slots, each one
element group. A slot is allocated on the read handshake, and ``rd_ready_o``
stays low for index reads while the ring is full. Slots are filled in the same
order as they were allocated, because the lane words come back in request
order.

Index buffer room is given out in program order. The sequencer holds the
reads of a store while an older load still has register reads to send, and
the index reads of a load while an older store still has reads to send. Index
reads therefore arrive in program order of their accesses, and the slots in
the ring follow the same order. Mask reads of a load may still pass an older
store's reads, because mask words go to the mask slot taken on entry.

The instruction being walked always owns the head slot, because the slots of
every older instruction are freed once the walker leaves it. The buffer
compares the owner of every slot with ``walk_qidx_q`` one cycle ahead
(``walker_owns_q``), so the head check needs no compare in the cycle of use.
This is safe because the walker reads the buffer one cycle after
``walk_qidx_q`` moves at the earliest, and a slot is filled at least one cycle
after it is allocated.

The walker reads the head slot, picks the 64-bit word and the bytes of the
next index, and zero-extends it. It frees the slot once it has taken the last
index of the group, or the last index of the access, and the head moves to the
next slot in the same cycle, so a new group costs no idle cycle. Slots of an instruction
that the walker has left, after a trap or a discard, are freed wherever they
sit once they are filled, and the head moves over freed slots one per cycle.
While the walker finishes one access, the index reads of the next one fill the
freed slots.

The ring holds 16 groups, the most one access can have, because a store reads
all of its index groups before its first data group. A refused index read
stays in the sequencer's read port and blocks every read behind it. If a
younger load could take slots while an older store still had index or data
reads to send, the store's records would wait for data that could not reach
the LSU, and the younger load's slots would never be freed, because the walker
takes instructions in program order (the ``index_buffer_full`` test).

The rule a testbench must keep on the register read port is the following.
Index reads of different accesses arrive in program order, and no index read
of an access is sent while an older store still has reads to send. The ready
for an index read depends only on a free slot. Two assertions in
``spw_lsu_index_buf`` check the rule. ``head_owned_by_walker`` fails when a
filled slot of another live instruction sits at the head while the walked
instruction has slots behind it, and ``pop_own_slot`` fails when the walker
frees a slot that is not its own.

Order holds
-----------

Element requests are not checked against the page records of other
instructions. Instead, ``spw_lsu`` holds back every AXI request of an entry
while an older access that it could meet on an address is unfinished, as
listed below. An access is unfinished while it is in the queue, not discarded
and not done. You can see the holds on ``order_hold_i`` of both pipelines.

.. list-table::
   :header-rows: 1

   * - Entry
     - Sends no request while
   * - Element-wise load
     - An older store is unfinished
   * - Element-wise store
     - An older load or an older store is unfinished
   * - Page-wise load
     - An older element-wise store is unfinished
   * - Page-wise store
     - An older element-wise load or store is unfinished

The holds are registered, so a release reaches the pipelines one cycle after
the older access finishes. A new entry cannot send in its first cycle, because
it needs at least one lookup response first. The rule is conservative: an
element-wise store waits for all older loads to be written back, not only for
their read data. The page-wise pipelines keep their own block checks among
page-wise accesses.

Load pipeline
-------------

Each load page record is cut into 32-byte blocks, and each block takes the
next read slot of a 32-entry ring. Slots are allocated in program order, so an
older load never waits for a younger one's slot. Reads leave in slot order
with ``ARLEN`` 0, ``ARSIZE`` 5 and the slot number as ``ARID``. ``RREADY`` is
always high, and each returning beat is written into the load buffer at its
``RID``, in any order.

The send stage counts the allocated slots it has not yet reached and sends
nothing while that count is zero. The sent bit of a slot is not enough to
tell, because a slot that is dropped instead of sent (a skip slot, or a slot
of a discarded load) keeps the bit clear. In a full ring the send position
then sits on such a slot at the tail, and without the count it would take the
slot again, move past the tail and never send the read that is allocated
there next. The assertion ``send_behind_tail`` checks that the count never
exceeds the slots in use.

The sequencer grants each element group of a load in order once the load holds
permission, the group's hazards are clear and the LSU holds its data. The LSU
publishes the last condition from registers as a count per iid
(``ldw_count_o``), so ``ldw_ready_o`` depends only on the raw write credits
and never on the grant offered. The sequencer grants an element group only
while the number of groups it has granted to the load is below the count.
A group needs one block, or two when the base is not 32-byte aligned.

.. list-table::
   :header-rows: 1

   * - iid holds
     - ``ldw_count_o``
   * - A load with grants left, evaluated
     - Element groups, in grant order from the group of ``vstart``, that have no active bytes or whose blocks are all back and whose mask words are in
   * - A load with grants left, not yet evaluated
     - 0
   * - A load accepted in the cycle before
     - 0
   * - Anything else
     - ``LDW_COUNT_ALL`` (all ones)

The sequencer grants loads in program order, so only the two oldest loads
with grants left are evaluated, each by one group per cycle. The second one
covers the cycles in which the last grant of the first is still on its way.
The pick and the queue fields it reads are registered for timing, so a load
is evaluated from the third cycle after it becomes one of the two. A load has
no grants left once the group holding its last element has been
granted, once it is finished or discarded, or once a younger load has taken a
grant. A beat that arrives in cycle c counts from cycle c+1, so the earliest
grant reaches the LSU in cycle c+2. A grant for an iid that shows the
all-ones count (a group past a fault, or an instruction the LSU no longer
holds) is written with all byte enables low. The assertion
``grant_waits_for_data`` checks that every other grant finds its data.

Two cycles after the grant the group goes to the lanes through
``spw_unstripe`` with these byte enables:

* bytes in the body ``vstart`` to ``evl``, and below the fault,
* of active elements, from v0,
* from a block whose beat returned OKAY.

The read slots of a group are released in the cycle its grant is taken, one
cycle before the buffer is read. This holds at any memory latency, including
one cycle. A freed slot is allocated again in the next cycle at the earliest,
its read leaves through the ``AR`` register one cycle after that, and AXI
returns a beat only after its address handshake, so the new beat is written at
least three cycles after the buffer read. The assertion
``grant_slot_holds_block`` checks that every block a grant reads is still in
its slot at the grant, and ``buffer_read_before_reuse`` checks that at the
buffer read the slot holds the same block or is free, with no read of it on
``AR``. The test ``fast_slot_reuse`` recycles every slot with a memory that
answers in one cycle. A read slot whose request is never sent (a skip slot,
or a slot of a discarded load) is marked bad, so its stale buffer data is
never enabled. The byte
enables already exclude such data, because a skip page holds only inactive
elements and a discarded load never receives a grant. The assertion
``unsent_slots_disabled`` checks this without the bad mark.

For mask-layout writes (``vlm.v``) a lane byte holds bits of four
architectural bytes, so only boundaries at multiples of four bytes can be kept
exactly. Dispatch therefore sends a ``vlm.v`` whose ``vstart``, ``evl`` or
base address is not a multiple of four bytes in the e8 layout (``data_layout``
is ``LAYOUT_E8``), and the LSU writes it like any byte load. In the mask layout
a lane byte is written when any of its bits is enabled, and its disabled bits
are set to 1. With a base that is a multiple of four bytes, every fault and
error boundary falls between lane bytes, so the fill is never visible.

Element-wise loads
~~~~~~~~~~~~~~~~~~

A strided, indexed or segment load arrives as element records from the walker
instead of page records. The load pipeline takes them into a one-record input
register, so ``load_elem_ready`` depends only on that register. Each record
that is not a skip takes the next read slot. Page blocks and element records
share the ring in program order: a record waits while an older load still has
page blocks to allocate, and page blocks wait behind an older record. The read
is one beat (``ARLEN`` 0, ``ARSIZE`` 5) of the aligned block holding the
element, even when the next element is in the same block.

The data is assembled in ``spw_lsu_assembly``, a ring of eight element groups
allocated in the grant order of the sequencer. The first record of a new
element group of a load opens ``nf + 1`` entries, one per field, and waits
until that many are free. Field ``f`` of element ``i`` then goes to the
entry of field ``f``, at byte ``(i * eb) mod 32``. The assembly buffer keeps
the entry, the element width, the byte position and the rotation of every
element read by its read slot. The rotation is the element's block offset
minus the byte position. Every ``R`` beat reaches the buffer unchanged, and
the buffer takes the beats of its open slots, rotates each one and merges
only the element's bytes, so no beat data is kept per slot. A slot is open
from the record to its beat, or to the cycle its unsent read is dropped. An
SLVERR or DECERR beat merges nothing and leaves the element undisturbed, and
it reaches the error record like any read error. Element slots are released
once their beat is back.

An entry is complete when no read is pending for it and its group is closed.
A group closes when a record of another group waits in the input register, or
when translation of the load is done. A scan pointer passes the entries in
ring order, one per cycle, and each complete entry raises the published count
of its load by one. The count therefore follows the grant order, and
``ldw_count_o`` shows it through the same evaluators as for page-wise loads.
A grant of an element-wise load takes the entry at the head of the ring,
which always belongs to it, and writes the entry's data through
``spw_unstripe`` with the entry's byte enables. Elements below ``vstart``,
masked-off elements (skip records), elements past the end or the fault, and
elements of error beats are therefore never written. The load is done once its
translation is done and it holds no record and no entry. Any later grant, for
the groups past a fault, finds the all-ones count and writes nothing. The
assertion ``elem_grant_finds_entry`` checks that every grant of a load that is
not done takes an entry.

The head entry is released when the ``iid`` of its load equals the ``iid`` of
the grant. A load that holds an entry is never done, and only one live queue
entry has a given ``iid``, so this gives the same answer as the search for the
granted load, without the translation state on the release path. The
assertion ``elem_grant_matches_search`` checks this.

The ordered indexed loads (``vloxei``) send an element's read only when no
read of the pipeline is outstanding or waiting on ``AR``, which puts one
element in flight at a time. ``order_hold_i`` of an entry stops every read of
that entry, page-wise or element-wise, at the head of the send order, so
younger reads wait behind it.

A discarded load drops its records from the input register. Its entries are
skipped by the scan and are freed once their pending reads have returned, so
a late beat never lands in an entry of another load.

.. list-table::
   :header-rows: 1

   * - Test
     - Access
     - Rate (target 85%)
   * - ``rate_strided_load`` (``make test-lsu``)
     - Eight back-to-back ``vlse32.v`` of 128 elements, 30-cycle latency
     - 91.8% of one element per cycle
   * - ``rate_indexed_load`` (``make test-lsu``)
     - Eight back-to-back ``vluxei32.v`` of 128 elements, 30-cycle latency
     - 91.8%
   * - ``perf_strided_load`` and ``perf_indexed_load`` (``make test-top``)
     - The same accesses at the top level
     - 91.8% each

A read slot of an element is held from its allocation to the cycle after its
beat returns, about 35 cycles, so 32 slots carry about 92% of one element per
cycle.

Store pipeline
--------------

Store data reads (``LSU_RD_DATA``) are accepted when a raw read credit is free
and the store data buffer has room. The LSU forwards each read to the lanes,
collects the four lane words in per-lane queues, converts them to memory order
with ``spw_stripe`` from the register's layout tag, and fills the buffer. Mask
reads (``LSU_RD_MASK``) for v0 words 0 and 1 need no buffer space and fill the
instruction's mask. Index reads (``LSU_RD_INDEX``) fill the index buffer.
The room checks go by the kind of the read alone, so ``rd_ready_o`` never
waits for the search for the read's instruction.

A masked access takes one of the four mask slots when it is accepted and
frees it with its queue entry. While all four are taken, ``mem_ready_o`` is
low for every instruction, so that it never depends on the instruction
offered.

Bursts are cut at every 256-byte boundary, so they hold at most eight beats
and never cross a 4 KiB page. A burst is sent when the store holds permission,
all its data and its mask are in the buffer, a write slot is free and no
ordering rule below holds it back. ``W`` beats follow the ``AW`` order, and
each beat is assembled from two buffered groups when the base is not aligned.
``BREADY`` is always high.

The data check clips the burst at the last element group of the whole access
(``eg_end`` of the queue entry), not at a fault, because a page record never
reaches past the faulting block. The assertion ``send_clip_ignores_fault``
checks that the fault would never have changed the check.

A buffered group is freed once every beat that uses it has left, which the
store tracks as a count of blocks done per access, counted from its first
block. A skip record adds its blocks to that count, so it waits until every
burst that its access sent before it has completed. Otherwise the count would
run ahead of beats still held on ``W`` and free their groups to a younger
store (``store_page_skip_held``).

The store pulses ``store_done_valid_o`` once it has
been reported, holds permission, has no burst outstanding and has sent every
beat below its fault. A store with nothing to write completes the same way.

Element-wise stores
~~~~~~~~~~~~~~~~~~~

Strided, indexed and segment stores write one single-beat burst per active
element (``AWLEN`` 0, ``AWSIZE`` 5) to the 32-byte block that holds the
element, with ``WSTRB`` set for exactly the element's bytes. Element records
from the walker enter ``spw_lsu_store_elem``, a queue of four records whose
ready is low only while the queue is full. On entry, each record gets its
place in the store data buffer and its byte rotation.

The data reads of an element-wise store arrive in segment order (group ``j``
of field 0 to field ``nf``, then group ``j + 1``), starting at the group that
holds ``vstart``. Field ``f`` of element ``i`` is therefore found at this
offset from the instruction's first buffer entry, without a search:

.. list-table::
   :header-rows: 1

   * - Quantity
     - Value
   * - Group of element ``i``
     - ``j = (i * eb) / 32``
   * - Buffer offset
     - ``(j - j0) * (nf + 1) + f``, where ``j0`` is the group of ``vstart``
   * - Byte rotation
     - ``(paddr - i * eb) mod 32``

Here ``eb`` is the element size in bytes (SEW for indexed stores). One
instruction has at most 16 groups in the buffer, so the offset fits the
16-entry ring. The ``W`` stage reads the entry and rotates it with the
shifter of the burst path, so element stores add no data path of their own.
When no burst is waiting for ``W``, an element's beat is sent in the same
cycle as its ``AW`` request.

The record at the head of the queue is sent when all of the following hold:

* the store holds permission and ``order_hold_i`` is low for it;
* its buffer entry has been filled;
* no outstanding write overlaps the element's bytes;
* for an ordered store (``vsoxei`` and its segment forms), no write of the
  same store is outstanding;
* a write slot is free.

An element write goes ahead of a burst. The order holds never let an
element-wise and a page-wise store write at the same time, which the assertion
``writes_never_compete`` checks, so the priority never decides anything.

Skip records and records of discarded stores leave the queue without a write.
Element writes take their ``AWID`` from the same 16 write slots as bursts.
The overlap check compares byte ranges within the block, so elements that
share a block but not a byte, as in a strided store with a small stride, are
in flight together. Elements that write the same bytes, as in a stride of
zero or repeated indices, are sent one after the other in element order, and
the last one wins. The page number is compared on its low eight bits only, so
two elements on different pages can wait for each other, which costs time
but never order.

Buffer entries of an element-wise store are freed in order once every element
that reads them has left on ``W``. The store completes once it is reported,
holds permission, its translation state shows ``done``, none of its records
is left in the queue or on ``W``, and every write has its response. The store
count and ``store_done_valid_o`` keep their meaning. An error response goes
into the error record with the block address of the element, as for bursts.

With 16 write slots and a 30-cycle response latency, a slot returns about 32
cycles after it was taken, so an element store reaches about half an element
per cycle. ``rate_strided_store`` and ``rate_indexed_store`` in ``make
test-lsu`` each write 1,024 elements in 2,214 cycles, 46.25% of one element per
cycle against their target of 45%. The order holds add one response latency between two element
stores in a row.

Ordering rules
--------------

The rules below are checked on physical addresses at block granularity when a
request leaves. Translation runs in program order, so the page records of
every older instruction exist before a younger one's requests are formed.

.. list-table::
   :header-rows: 1

   * - Requests that meet on one block
     - Outcome
   * - Read of a load, older store not yet answered
     - The read waits until the store's page record retires, which is after every burst of that page has its write response
   * - Write of a store, older load not yet answered
     - The burst waits until the load's page record retires, which is after all its read data is back
   * - Two writes
     - A burst waits while any outstanding burst overlaps it
   * - Two reads of different loads, either order
     - The younger read waits until the older one's data is back, so two loads of one address never observe another agent's write in reverse order
   * - Two reads of one element-wise load
     - Free order, except for ordered indexed loads
   * - Younger store, older load to another block
     - Free order
   * - Reads of different loads to different blocks
     - Free order, and returns are taken in any order across IDs

A load waits only for older stores and a store only for older loads, so
neither pipeline ever waits on a younger instruction. Ordered indexed accesses
(``vloxei``, ``vsoxei`` and their segment forms) must send each element's
request only after the previous element's response has arrived, because the
L2 may complete different IDs in any order. Element-wise requests are kept
apart from page-wise ones by the order holds above, an ordered load keeps at
most one read outstanding and an ordered store at most one write. The rule is
checked in the second ordering model below.

The two read checks of the load pipeline compare fewer bits than the block
number, so that the 32-slot comparison stays small. A read is compared with
the outstanding reads on the low 12 bits of its block number and with the
store page records on the low 12 bits of its page number. Blocks that differ
only above these bits are treated as overlapping, which may delay a read but
never reorders one.

Discard, traps and reset
------------------------

When dispatch discards an instruction, the LSU marks its queue entry.
Discarded loads stop allocating slots, their unsent reads are dropped, and
their outstanding reads drain and are thrown away before the slot is reused.
Discarded stores never send, because they never held permission. The entry is
freed once nothing refers to it, so a reused ``iid`` always gets a new entry.
Reports of instructions that are discarded after they left the LSU reach
dispatch, which drops them.

Reset is asynchronous, clears all control state and leaves buffer contents
alone. ``mem_ready_o``, ``rd_ready_o``, ``ldw_ready_o``, ``RREADY`` and
``BREADY`` stay low in reset and in the first cycle after it.

AXI errors
----------

Every SLVERR or DECERR beat or response produces an ``err_valid_o`` event in
the next cycle, with the direction, the response, the instruction's tag and
the block's physical address. An error read beat leaves its elements
undisturbed, because its bytes get low enables. An error write is lost. Every
other transaction completes normally.

At most one read error and one write error arrive per cycle. When both arrive
together, they leave as one event that carries the read error with
``overflow`` set. The record in ``spw_trap_ctrl`` then takes the read error as
the first and the write error as a later one. It would keep no more of two
separate events, so no error is lost and no queue is needed. An event also
holds ``idle_o`` low in its cycle, which keeps a drain acknowledge from
overtaking an error.

An error therefore reaches the record two cycles after its response arrives
on ``R`` or ``B``. A clear in cycle c takes effect at the end of that cycle,
so the record after it holds the first error whose response arrived in cycle
c-1 or later.

Trap and drain control
----------------------

.. list-table::
   :header-rows: 1

   * - Output
     - Behaviour
   * - ``report_valid_o``, ``report_o``
     - The LSU report one cycle later, with the fault-only-first trim applied. The payload keeps the last report, including the ``vstart`` of the last trap
   * - ``err_record_o``
     - The first error since the last clear, with ``overflow`` set by any later one. A clear and a new error in the same cycle leave the new error recorded
   * - ``err_irq_o``
     - High while the record is valid, until ``err_clear_i``
   * - ``drain_ack_o``
     - ``drain_req_i``, LSU idle and no memory instruction in dispatch, registered, and gated with the current ``drain_req_i`` so that it falls in the cycle the request falls. The LSU is idle when its queue is empty, no AXI transaction or lane access is outstanding and no error event is in flight
   * - ``store_count_o``
     - Store instructions held by the LSU and neither discarded nor done, plus the stores in dispatch, registered

The LSU sees a memory instruction only a few cycles after its issue
handshake, when it leaves dispatch. Dispatch therefore also reports the memory
instructions in its decode and tag stages and in the cycle of the handshake
(``mem_in_dispatch_i``), with the number of stores among them
(``stores_in_dispatch_i``). The decode stage and the handshake cycle go by the
major opcode alone, which keeps the decoder out of this path, so an illegal
load or store counts until it reaches the tag stage. An instruction is counted
by dispatch up to the cycle of the LSU handshake and by the LSU from the next
cycle, so it is never missed or counted twice.

Ordering model
--------------

The ordering protocol was model-checked with Murphi before the LSU ordering
logic was written. You run it with ``make model``, which builds the two models
in ``dv/model`` with rumur and runs them, then switches each check off in turn
and expects a counterexample. ``lsu_order.m`` explores 1,429,308 states in
about 12 seconds, and the whole target takes about 30 seconds.

The model holds two instructions, each a load or a store of two 32-byte
blocks, overlapping in one or both blocks. Each block is its own page, at most
one lookup faults, and a faulting program is discarded, flushed and resumed
from the faulting element. It has two read slots in a ring, one write slot, an
in-order TLB, AXI channels that answer in any order across IDs, and another
agent that writes the shared block once. A response for an ID that is not
outstanding, a translation response without a request and a report that
dispatch does not expect are errors.

.. list-table::
   :header-rows: 1

   * - Check
     - Property
   * - Ownership
     - No read slot is allocated twice, no ``ARID`` is reused while in flight, at most one write is outstanding
   * - Data
     - A load returns the value of the youngest older store to its block, never a younger or discarded store's value
   * - Order
     - No store leaves before every older instruction is reported, two loads of one block never see writes in reverse order, discarded stores never write
   * - Deadlock
     - No reachable state is stuck before the end of the program

.. list-table::
   :header-rows: 1

   * - Check switched off
     - Counterexample
     - Directed test
   * - Read waits for an older read of the same block
     - Two loads of one block, the other agent's write falls between them, the memory answers the younger read first
     - ``model_same_block_loads``
   * - Read waits for an older overlapping store
     - A store and a younger load of the same block, the load reads before the store's write
     - ``model_store_then_load``
   * - Write waits for an older overlapping load
     - A load and a younger store of the same block, the write lands before the load's read
     - ``model_load_then_store``
   * - Discarded reads drain before the slot is reused
     - A younger load is discarded with a read in flight, its slot is reused, the stale data arrives for an idle ID
     - ``model_discard_drains_reads``

Writing the model settled these choices, which the RTL follows.

* Translation runs in program order across loads and stores, which gives the
  rule that a load reads only after every older store is translated, and the
  converse, without any extra check.
* The LSU keeps reporting younger instructions after a trap. Dispatch must
  drop reports of instructions it is about to discard, which it does.
* Permission comes from the reports of older instructions only, so a store
  that traps at element k still writes its elements below k.
* A discarded load's slots stay allocated until its reads return.

The second model, ``lsu_element.m``, covers the element-wise rules of ordered
indexed and fault-only-first accesses. It was written before their RTL. It
holds one access of two elements, each on its own block and page, in one of
three kinds (ordered indexed load, ordered indexed store, fault-only-first
load), with a fault at element 0, at element 1 or none. Translation runs in
element order ahead of the data, the memory performs and answers requests of
different IDs in any order, and a younger instruction reads ``vl`` when
dispatch lets it go. Another agent writes block 1 and then block 0 while an
ordered load runs, and reads block 1 and then block 0 while an ordered store
runs. It explores 980 states.

.. list-table::
   :header-rows: 1

   * - Check switched off
     - Counterexample
     - Directed test
   * - An ordered load sends element i only after element i-1's data is back
     - The load sends both reads, the memory performs element 1's read before the agent's writes and element 0's after them, so the load sees the new block 0 with the old block 1
     - Assertion ``ordered_single_read`` of ``spw_lsu_load``
   * - An ordered store sends element i only after element i-1's write response
     - The memory performs element 1's write first, and the agent sees the new block 1 with the old block 0
     - Assertion ``ordered_one_write`` of ``spw_lsu_store_elem``
   * - Dispatch holds younger instructions until a fault-only-first load is reported
     - The younger instruction reads ``vl`` before the trim and uses the untrimmed length
     - Top-level tests of the fault-only-first hold
   * - A fault-only-first load writes no element at or past the fault
     - The load writes an element it never read after ``vl`` is trimmed below it
     - ``model_fof_stops_at_fault``

Writing this model settled these choices.

* Translation may run ahead of the ordered requests, because it has no effect
  outside the VPU. Only the AXI requests wait for the previous response.
* A fault at element 0 of a fault-only-first load traps, and a fault past
  element 0 gives a clean report with ``vl`` trimmed to the faulting element.
  The load's elements below the fault complete in both cases.
* Elements at or past a fault never reach memory, in every kind.

The model leaves out masks, more than two elements, resumption with
``vstart`` and AXI errors, which ``lsu_order.m`` and the testbench cover for
the unit-stride path.

``lsu_order.m`` leaves out data widths, masks, partial blocks, bursts, error
responses and more than two instructions. The LSU has no pipeline stage that
reads ordering state and writes it back later, because every check is made in
the cycle the request leaves, so no second model of the pipeline was needed.

Verification
------------

``make test-lsu`` builds ``dv/unit/lsu/spw_lsu_tb.sv`` with Verilator. It
connects the LSU and ``spw_trap_ctrl`` to the AXI memory and TLB models of the
verification environment and models dispatch, the sequencer and the lanes
itself. The sequencer model grants element groups and sends register reads
with the real hazard rules, so loads and stores chain on shared registers. The
expected state comes from an independent reference that executes each
instruction in program order when its report arrives, with its own layout
model and its own view of faults, masks and error blocks. Memory and every
register are compared at the end of each test, and every report is checked
against the reference outcome. The bus monitor checks that every AXI request
gets exactly one response, that outstanding counts stay within 32 and 16 and
return to zero, and that two reads of one block are never outstanding
together. In every test it also checks that ``drain_ack_o`` is never high
while an AXI transaction is outstanding or an instruction was in the dispatch
model in the cycle before. The dispatch model holds each instruction for a set
number of cycles before the LSU handshake (none outside ``drain_dispatch``) and
drives the dispatch inputs of ``spw_trap_ctrl``. It keeps a trapping
instruction in its window until the younger instructions are discarded,
because no instruction behind a trap may receive permission.

.. list-table::
   :header-rows: 1

   * - Test
     - Covers
   * - ``unit_stride_basic``
     - Loads and stores at every EEW, aligned and unaligned bases
   * - ``store_layouts``
     - Stores of every EEW from registers of every layout tag
   * - ``model_*``
     - The four model counterexamples, with random latency and reordering
   * - ``traps_and_faults``
     - Page and access faults on later pages, store-only faults, misaligned loads and stores, fault-only-first trims, ``vstart >= evl`` and ``vl`` = 0, resumption with ``vstart``
   * - ``masked_fault_skip``
     - A faulting page that holds only inactive elements, and misaligned masked accesses whose elements are all inactive
   * - ``axi_errors``
     - SLVERR and DECERR on reads and writes, the error record, overflow and clear
   * - ``mask_load_bytes``
     - ``vlm.v`` in the e8 layout with tail, prestart, error and page-fault boundaries inside a lane byte of the mask layout
   * - ``drain_handshake``
     - Drain acknowledge only when idle, store count
   * - ``drain_dispatch``
     - Two stores and two loads, each accepted while the drain is acknowledged and held in dispatch for three cycles. The acknowledge must stay low from the cycle after the handshake until the instruction finishes, and the store count must include a store over the same cycles
   * - ``axi_error_burst``
     - Single-beat store errors between long load error bursts, so that read and write errors arrive in the same cycle at least six times, with a clear in the middle. Every error response must appear in an event. Before the clear the record must hold the first error on the bus, and after it the first error from the cycle before the clear onwards
   * - ``random_gentle``, ``random_stress_a``, ``random_stress_b``
     - About 300 random instructions each, with backpressure on every channel, cross-ID reordering, errors, faults and discards
   * - ``reset_mid_traffic``
     - Reset during traffic, no ready in reset or in the first cycle after it
   * - ``copy_rate``
     - LMUL=8 ``vle32.v`` and ``vse32.v`` copy at a fixed 30-cycle latency
   * - ``discarded_store_data_0`` to ``_3``
     - A load that page-faults, then 24 stores that read their data before dispatch discards them 12 cycles after the trap report, so that every queue entry and ``iid`` is reused
   * - ``mask_slots_full``
     - Twelve masked loads and stores in a row with slow, reordering memory, so that dispatch waits for a free mask slot
   * - ``model_fof_stops_at_fault``
     - Fault-only-first loads at every EEW that fault past element 0, at element 0 and with the trimmed element inactive, with reordering
   * - ``masked_skip_pages_0`` and ``_1``
     - Masked loads and stores whose faulting second or first page holds only inactive elements, with element groups that take one block from each page
   * - ``strided_*``, ``indexed_*``, ``segment_*``, ``elem_*``
     - Element-wise loads and stores: positive, zero, negative and page-crossing strides, unordered and ordered indexed accesses, unit-stride, strided and indexed segments, masks, misaligned elements, page faults, a segment fault and a resumed ``nf`` = 8 segment access, fault-only-first, AXI errors, discards, ``vstart``, random traffic with and without backpressure, and reset in mid-traffic
   * - ``rate_strided_load``, ``rate_indexed_load``, ``rate_strided_store``, ``rate_indexed_store``
     - 1,024 elements in eight back-to-back accesses at a fixed 30-cycle latency

All 62 tests pass (seed 5). The copy moves 32,768 bytes in 1,118 cycles, which
is 91.6% of 32 bytes per cycle against the target of 80%. At the top level the
same copy (``perf_copy`` in ``make test-top``, seed 95) reaches 80.4%, because
there each store data read also goes through the sequencer and a lane
collector, and each load write waits for the previous store's read of that
group. The SGEMM loop (``perf_sgemm``, seed 91) keeps the FMA units
90.6% busy against the target of 90%.

The published counts cost throughput, because a beat reaches its grant two
cycles later than with a ready computed from the grant. The read slots are
released at the grant instead of after the lane write, which wins back one of
the two cycles in the copy. A read slot is held for about 35 cycles, from its allocation through the read, the
30-cycle memory latency and the grant of its group, so 32 slots carry about
92% of one beat per cycle. SGEMM has little margin left, because its
loads run only about two iterations ahead and each one waits for its data.
The AXI ID tracker is proved with SymbiYosys at four read IDs (``make formal-axi_id_tracker``).

Both ``drain_dispatch`` and ``axi_error_burst`` were also run against the
earlier LSU, which queued error events, and a trap control that ignored
dispatch. The first failed because the acknowledge stayed high and the store
count was zero while the store was in dispatch. The second failed because the
record after the clear held an error that had arrived before it.

The random tests take a seed offset (``+seed_offset=N``) for longer sweeps
outside CI. A sweep of 25 offsets passes. The one hang such a sweep found,
on masked misaligned accesses without active elements, is covered by
``masked_fault_skip``.

Each of the four ordering checks was also removed from a copy of the RTL, one
at a time, and the ``model_*`` tests were run against it. Every removal made
its own directed test fail, through a data mismatch, the bus monitor or an
LSU assertion.

Timing
------

``spw_lsu`` is synthesized alone for ASAP7 with::

   make synth-unit-spw_lsu

The release RTL gives 284,774 cells and +269.2 ps of setup slack at the slow
corner (+795.0 ps at the fast corner), without wire parasitics and with
750 ps budgets on the ports. The worst path runs from the store pipeline's
``rec_send_q`` into its burst records ``bursts_q``.

The walker takes its fields from registers of its own, with a separate
``walk_sel_q`` and a registered ``walker_owns_q``, instead of from the queue
multiplexer. Synthesis builds the fanout tree of the queue index
(``walk_qidx_q``) as a chain of buffers, which would otherwise dominate every
path that starts there. The walker's 64-bit address add fits in one stage.

``spw_lsu_xlate`` synthesized alone with::

   make flow-finish FLOW_DESIGN=spw_lsu_xlate FLOW_STEPS=synth FLOW_STAGE=1_synth

gives 36,638 cells and +373.4 ps of setup slack at the slow corner (+642.4 ps
at the fast corner). The worst path runs from ``ent_discarded_i`` through the
element walker to ``index_pop_o``. The outcome and report stages take their
entry fields from flops, as described in Translation and reports. While the
mask search sat behind the entry multiplexer in the outcome stage, the path
to the record push outputs missed its port budget by 659.3 ps.

Known limitations
-----------------

* The order holds make an element-wise store wait until every older load has
  written its registers, which is later than the rule for reads and writes of
  one address requires.
* Reads leave in slot order, so while an ordered indexed load waits for its
  one read in flight, the reads of every younger load wait behind it.
* ``perf_sgemm`` meets its target with 0.6 points to spare, because the
  published counts add two cycles between a beat and its grant.
