Crypto unit and cores
=====================

The element-group instructions of the vector cryptography extensions (AES,
SHA-2, SM3, SM4 and GHASH) run in five algorithm cores under ``rtl/crypto/``.
Each core is a pipeline with valid in and valid out and no stall. It takes the
operands of one destination element group in a cycle and returns the new
``vd`` group a fixed number of cycles later, so the unit that feeds it can
schedule its writes from the issue cycle alone. The latency is the same for
every instruction of a core and depends on no operand, immediate or element
width, which is what Zvkt asks of these instructions.

The crypto unit ``spw_crypto_unit`` feeds the cores. It reads the operands
through the permute unit's reader and writes the results through the lanes'
raw write port. ``spw_permute_unit`` instantiates it as its fourth sub-unit,
and dispatch decodes the element-group instructions and sends them on the
cross-lane stream. The cores are listed in ``rtl/crypto/crypto.f``, and
``rtl/crypto/crypto_unit.f`` adds the unit to them. ``rtl/permute/permute.f``
includes ``rtl/crypto/crypto_unit.f``, so both lists are part of
``rtl/spw_vpu.f``.

.. list-table::
   :header-rows: 1

   * - Module
     - Contents
   * - ``spw_crypto_unit``
     - Operand reads, core requests, result FIFO and lane writes of one
       instruction
   * - ``spw_crypto_aes``
     - ``vaesef``, ``vaesem``, ``vaesdf`` and ``vaesdm`` (``.vv`` and
       ``.vs``), ``vaesz.vs``, ``vaeskf1`` and ``vaeskf2`` on two 128-bit
       groups
   * - ``spw_crypto_sha2``
     - ``vsha2ms``, ``vsha2ch`` and ``vsha2cl`` at SEW 32 and 64
   * - ``spw_crypto_sha2_path``
     - SHA-2 pipeline of one word width, instantiated for 32 and 64 bits
   * - ``spw_crypto_sm3``
     - ``vsm3me`` and ``vsm3c``
   * - ``spw_crypto_sm4``
     - ``vsm4k`` and ``vsm4r`` (``.vv`` and ``.vs``) on two 128-bit groups
   * - ``spw_crypto_ghash``
     - ``vghsh`` and ``vgmul``
   * - ``spw_crypto_clmul``
     - Carry-less multiplier with a chosen number of Karatsuba levels
   * - ``spw_crypto_aes_sbox``, ``spw_crypto_sm4_sbox``
     - S-boxes built on a shared GF(2^8) inverter
   * - ``spw_crypto_tower_inverse``
     - GF(2^8) inverse in the tower field GF((2^4)^2)
   * - ``spw_crypto_pkg``
     - Request type, latencies and helpers
   * - ``spw_crypto_field_pkg``
     - Generated basis changes of the S-boxes

Ports
-----

Every core has the same ports. The request and result types are type
parameters whose defaults come from ``spw_crypto_pkg``.

.. list-table::
   :header-rows: 1

   * - Port
     - Direction
     - Type
     - Use
   * - ``clk_i``
     - in
     - ``logic``
     - Clock
   * - ``rst_ni``
     - in
     - ``logic``
     - Asynchronous active-low reset of the valid pipeline
   * - ``valid_i``
     - in
     - ``logic``
     - The request carries operands this cycle
   * - ``req_i``
     - in
     - ``req_t`` (``crypto_req_t``)
     - Operation and operands, described below
   * - ``valid_o``
     - out
     - ``logic``
     - ``result_o`` holds a result this cycle
   * - ``result_o``
     - out
     - ``eg_t`` (``crypto_eg_t``)
     - New ``vd`` group, in the operand layout

.. list-table::
   :header-rows: 1

   * - Field of ``crypto_req_t``
     - Width
     - Use
   * - ``op``
     - 7
     - ``xlane_op_e`` code, ``XLN_AESEF_VV`` to ``XLN_SM3C``
   * - ``sew``
     - 2
     - ``ew_e``, ``EW32``, or ``EW64`` for SHA-512
   * - ``uimm``
     - 5
     - Round number of ``vaeskf1``, ``vaeskf2``, ``vsm3c`` and ``vsm4k``
   * - ``vd``, ``vs2``, ``vs1``
     - 256 each
     - Operand groups, element ``i`` at bits ``[i*SEW +: SEW]``

A 128-bit group sits in bits ``[127:0]``. The AES and SM4 cores take a second
128-bit group in bits ``[255:128]`` of every operand, which is the layout of
one 256-bit register word group at EEW 32. For a ``.vs`` form they apply the
scalar group in ``vs2[127:0]`` to both groups, so the unit can present the
held scalar group in the low half alone. A core that returns a single 128-bit
group (SHA-256 and GHASH) drives bits ``[255:128]`` of ``result_o`` to zero.
Results are registered, and ``result_o`` is defined only while ``valid_o`` is
asserted.

.. list-table::
   :header-rows: 1

   * - Instruction
     - ``vd``
     - ``vs2``
     - ``vs1``
     - ``uimm``
   * - AES rounds
     - State
     - Round key, or the scalar key group
     - Unused
     - Unused
   * - ``vaesz.vs``
     - State
     - Scalar key group
     - Unused
     - Unused
   * - ``vaeskf1``
     - Unused
     - Current round key
     - Unused
     - Round number
   * - ``vaeskf2``
     - Previous round key
     - Current round key
     - Unused
     - Round number
   * - ``vsha2ms``
     - ``W[3:0]``
     - ``W[11:9]``, ``W[4]``
     - ``W[15:12]``
     - Unused
   * - ``vsha2ch``, ``vsha2cl``
     - ``c``, ``d``, ``g``, ``h``
     - ``a``, ``b``, ``e``, ``f``
     - Message schedule plus constants
     - Unused
   * - ``vsm3me``
     - Unused
     - ``W[15:8]``
     - ``W[7:0]``
     - Unused
   * - ``vsm3c``
     - State
     - Message words
     - Unused
     - Round number
   * - ``vsm4k``
     - Unused
     - Current round keys
     - Unused
     - Round group number
   * - ``vsm4r``
     - State
     - Round keys, or the scalar key group
     - Unused
     - Unused
   * - ``vghsh``
     - Partial hash
     - Hash subkey
     - Cipher output
     - Unused
   * - ``vgmul``
     - Multiplier
     - Hash subkey
     - Unused
     - Unused

Latency and rate
----------------

The latency is counted from the cycle in which ``valid_i`` is asserted to the
cycle in which the matching ``valid_o`` is asserted. Every core accepts a
request in every cycle.

.. list-table::
   :header-rows: 1

   * - Core
     - Instructions
     - Latency
     - Groups per cycle
   * - ``spw_crypto_aes``
     - Every AES instruction
     - 3
     - Two 128-bit groups
   * - ``spw_crypto_sha2``
     - ``vsha2ms``, ``vsha2ch``, ``vsha2cl``, SEW 32 and 64
     - 5
     - One 128-bit or one 256-bit group
   * - ``spw_crypto_sm3``
     - ``vsm3me``, ``vsm3c``
     - 5
     - One 256-bit group
   * - ``spw_crypto_sm4``
     - ``vsm4k``, ``vsm4r.vv``, ``vsm4r.vs``
     - 5
     - Two 128-bit groups
   * - ``spw_crypto_ghash``
     - ``vghsh``, ``vgmul``
     - 3
     - One 128-bit group

The latencies are ``CRYPTO_AES_LATENCY`` and its siblings in
``spw_crypto_pkg``. Each is well inside the eight cycles that the
architecture allows between the last operand word and the result.

The operand reader delivers one 256-bit register word group per cycle, and a
form with one vector source (the ``.vs`` rounds, ``vaeskf1`` and ``vsm4k``)
must write one destination word group per cycle. At EEW 32 that word group
holds two AES or SM4 element groups, so the AES and SM4 cores process both
groups of a word group in the same cycle, with two round datapaths side by
side. The key schedule instructions reuse the round S-boxes of bytes 0 to 3
of each group instead of S-boxes of their own, which is possible because a
key schedule request never shares a cycle with a round.

The other cores are sized to the slower forms that feed them. The SHA-2
instructions have three sources, so a word group arrives at most every third
cycle, and one group per cycle in either width covers both SHA-256 groups of a
word group. GHASH takes one 128-bit group per cycle, which matches ``vgmul``
at one word group per two cycles. The SM3 core takes one 256-bit group per
cycle, twice the rate that two-source ``vsm3c`` and ``vsm3me`` can deliver,
because the two rounds are cheap enough to pipeline and this avoids an
issue interval that the unit would have to track.

Datapaths
---------

No path through a pipeline stage passes more than one carry-propagate add of
up to 64 bits. Sums of more than two terms are kept in carry-save form and
resolved by one add in the next stage.

The AES core substitutes bytes in its second stage and shifts rows, mixes
columns and adds the round key in its third. Shift rows commutes with the
byte substitution, so every S-box sees the same byte position in both
directions. The decrypt rounds set the S-boxes to their inverse.

The AES and SM4 S-boxes invert in GF((2^4)^2) with GF(2^4) modulo
``y^4 + y + 1``, between two bit-matrix multiplications that change the basis
and fold in the affine steps. This takes far fewer cells than a table. The
matrices and the GF(2^4) inverse table are in ``spw_crypto_field_pkg.sv``,
which ``rtl/crypto/gen_field_maps.py`` writes. Run
``python3 rtl/crypto/gen_field_maps.py`` to write it again. The script checks
the AES and SM4 S-boxes it describes against the first row of each
specification table, and the AES inverse S-box against the forward one.

The SHA-2 core runs SHA-256 and SHA-512 in two instances of one pipeline and
selects the result by width. Each of the two rounds (or each pair of schedule
words) takes a compression stage and an add stage.

The SM3 core swaps the bytes of every word on the way in and out. Each round
takes two stages, one for ``SS1`` and one for ``TT1`` and ``TT2``. The
rotated round constants are formed from the immediate ahead of the input
register. ``vsm3me`` is computed in the first stage and carried to the output.

The SM4 core runs one round per stage. ``vsm4k`` uses the same rounds with
the constants of its round group as round keys and its own linear transform.

The GHASH core reverses the bits of every byte, multiplies in its second
stage with three Karatsuba levels (27 products of 16 by 16 bits), and reduces
modulo ``x^128 + x^7 + x^2 + x + 1`` in its third.

Out-of-range round numbers are mapped as the specification states.
``vaeskf1`` and ``vaeskf2`` ignore ``uimm[4]`` and invert ``uimm[3]`` out of
range, ``vsm4k`` uses ``uimm[2:0]``, and ``vsm3c`` uses all five bits.

Crypto unit
-----------

``spw_crypto_unit`` feeds the five cores from the cross-lane stream. It runs
one element-group instruction at a time, reads its operand words through the
permute unit's reader, starts each destination EG on the instruction's core
and writes the results through the lanes' raw write port. Its ports are those
of ``spw_perm_engine`` and ``spw_reduce_unit``, so ``spw_permute_unit`` can
hand it the shared read data queues, write credits and output registers like
any other sub-unit.

Operation
~~~~~~~~~

The unit works on the destination EGs from the one that holds element
``vstart`` to the one that holds element ``vl`` - 1. For each of them it
requests the EG of ``vd`` when ``vd`` is a source, then the EG of ``vs2``,
then that of ``vs1``, and pops the returned words in the same order. A
``.vs`` form first requests word 0 of ``vs2`` and keeps the low 128 bits of
it in element order, which is element group 0 of the key register, for the
whole instruction. Every word is converted from lane order with
``spw_stripe`` in the layout of SEW, which dispatch guarantees for every
source.

.. list-table::
   :header-rows: 1

   * - Instructions
     - Words read per EG
     - Core
     - EGs per cycle
   * - ``vaesef.vs``, ``vaesem.vs``, ``vaesdf.vs``, ``vaesdm.vs``,
       ``vaesz.vs``, ``vsm4r.vs``
     - ``vd``, after the key group
     - AES or SM4
     - 1
   * - ``vaeskf1``, ``vsm4k``
     - ``vs2``
     - AES or SM4
     - 1
   * - ``vaesef.vv``, ``vaesem.vv``, ``vaesdf.vv``, ``vaesdm.vv``,
       ``vaeskf2``, ``vsm4r.vv``
     - ``vd``, ``vs2``
     - AES or SM4
     - 1/2
   * - ``vgmul``
     - ``vd``, ``vs2``
     - GHASH
     - 1/2
   * - ``vsm3c``
     - ``vd``, ``vs2``
     - SM3
     - 1/2
   * - ``vsm3me``
     - ``vs2``, ``vs1``
     - SM3
     - 1/2
   * - ``vsha2ms``, ``vsha2ch``, ``vsha2cl``
     - ``vd``, ``vs2``, ``vs1``
     - SHA-2
     - 1/3
   * - ``vghsh``
     - ``vd``, ``vs2``, ``vs1``
     - GHASH
     - 1/3

Each popped word is held in a register of its source. In the cycle after the
last word of an EG is popped, the operands go to the core, with the held key
group in place of ``vs2`` for a ``.vs`` form and the round number taken from
bits 4:0 of the instruction's ``scalar`` field. The SHA-2 core at SEW 32 and
the GHASH core take one 128-bit group per cycle, so the unit sends the lower
group of the EG and then the upper one in the next cycle, and joins the two
results. The upper half of ``vd`` is copied aside as the lower group is
sent, because the ``vd`` word of the next EG can be popped in that cycle.

Results are converted back to lane order with ``spw_unstripe`` and queued in
a result FIFO of eight EGs. The cores cannot stall, so the last operand word
of an EG is popped only while the FIFO has an entry that no EG in flight has
reserved. An entry is reserved from that pop until the EG is written. Eight
entries cover the SM4 latency of five cycles and the two cycles into and out
of the FIFO, so the reservation holds back no instruction while write credits
are free.

Writes leave in ascending EG order, one per cycle when a credit is free. At
SEW 32 an EG holds two element groups of four elements, the lower one in bits
31:0 of every lane word and the upper one in bits 63:32. The byte enables of
a group are set when its first element is at or above ``vstart`` and below
``vl``. At SEW 64, and for ``vsm3c`` and ``vsm3me``, an EG holds exactly one
element group. Because dispatch only passes ``vl`` and ``vstart`` that are
multiples of EGS, the element groups below ``vstart`` and at or past ``vl``
stay undisturbed. An instruction whose ``vstart`` is at or past ``vl`` reads
and writes nothing.

``done_o`` is asserted for one cycle after the last write, or in the cycle
after ``start_i`` when nothing is written. ``spw_permute_unit`` counts the
writes for ``done_words``. The words read, the cycle of every core request
and the order of the writes depend only on the operation, SEW, ``vl``,
``vstart`` and the credits, never on an operand value, as Zvkt requires.

Ports
~~~~~

Every output is qualified in the same cycle by the matching ready input, as
in the other sub-units of ``spw_permute_unit``.

.. list-table::
   :header-rows: 1

   * - Port
     - Direction
     - Type
     - Use
   * - ``clk_i``
     - in
     - ``logic``
     - Clock
   * - ``rst_ni``
     - in
     - ``logic``
     - Asynchronous active-low reset of all control state
   * - ``start_i``
     - in
     - ``logic``
     - Take ``insn_i``, only while the unit is idle
   * - ``insn_i``
     - in
     - ``vinsn_t``
     - The instruction. The unit uses ``iid``, ``op``, ``sew``, ``vl``,
       ``vstart``, the ``base`` of ``vd``, ``vs2`` and ``vs1``, and
       ``scalar[4:0]`` as the round number
   * - ``rd_valid_o``
     - out
     - ``logic``
     - A word read is sent this cycle
   * - ``rd_word_o``
     - out
     - ``word_idx_t``
     - Register word to read
   * - ``rd_ready_i``
     - in
     - ``logic``
     - The read window has room
   * - ``data_valid_i``
     - in
     - ``logic``
     - Every lane's read data queue holds a word
   * - ``data_i``
     - in
     - ``lane_word_t [4]``
     - Head words of the read data queues
   * - ``data_pop_o``
     - out
     - ``logic``
     - Pop the head words
   * - ``wr_valid_o``
     - out
     - ``logic``
     - An EG write is sent this cycle
   * - ``wr_o``
     - out
     - ``raw_wr_t [4]``
     - One word per lane with its byte enables
   * - ``wr_ready_i``
     - in
     - ``logic``
     - Every lane has a write credit
   * - ``done_o``
     - out
     - ``logic``
     - The instruction has finished

.. list-table::
   :header-rows: 1

   * - Parameter
     - Default
     - Use
   * - ``req_t``
     - ``crypto_req_t``
     - Core request type
   * - ``eg_t``
     - ``crypto_eg_t``
     - Core result type
   * - ``ResultDepth``
     - 8
     - Entries of the result FIFO

Latency and reset
~~~~~~~~~~~~~~~~~

With a free write credit, an EG is written the core latency plus two cycles
after its last operand word is popped, and one cycle more on the SHA-2 core
at SEW 32 and the GHASH core, which take the EG in two halves. The longest
case is SHA-256 at eight cycles. ``spw_permute_unit`` adds its output
register.

An asynchronous reset clears every control register, the valid pipelines of
the cores and the result FIFO, so the unit is idle in the first cycle after
reset and can take an instruction then. The operand and result registers are
not reset. The read data queues and credits of ``spw_permute_unit`` are reset
together with the unit, so no word of an interrupted instruction is popped
later.

Connecting the unit
~~~~~~~~~~~~~~~~~~~

``spw_permute_unit`` routes every code from ``XLN_AESEF_VV`` up to the unit,
tested ahead of the reduction route, which takes every code from
``XLN_RED_SUM`` up. Its ports connect like those of ``spw_reduce_unit``, with
``rd_ready_i``, ``data_valid_i`` and ``wr_ready_i`` gated by its owner bit, no
scalar result and zero flags, and the crypto codes are part of the
``only_known_ops`` assertion. The sequencer hands the instruction over whole
once its sources are written, with ``vs2`` of a ``.vs`` form as one register
and the round number in ``scalar[4:0]``.

Verification
------------

Run ``make test-crypto``. It lints each core alone with Verilator ``-Wall``
and slang (the waivers and their reasons are in ``rtl/crypto/crypto.vlt``),
builds ``dv/unit/crypto/tb_spw_crypto.sv`` with all five cores and the
reference package ``dv/ref/spw_ref_crypto_pkg.sv``, and runs it on a fixed
seed. From a clean build it takes about 64 seconds on an idle machine, of
which the simulation is about 5.

The testbench runs these phases on every core in parallel:

- every round number 0 to 31 of ``vaeskf1``, ``vaeskf2``, ``vsm3c`` and
  ``vsm4k``, four requests each, back to back;
- 4,000 random requests per core with ``valid_i`` in every cycle;
- 4,000 random requests per core with an idle cycle at 50% before each;
- a reset in mid-traffic, then 200 requests per core from the first cycle
  after reset.

Each operand is all zeros or all ones in one draw of ten and random
otherwise. The expected group comes from ``crypto_eg`` of the reference
package, called once per 128-bit group for the AES and SM4 cores. Every
result must match and must arrive exactly at the core's latency, and no
result may appear without a request or during reset. The last line reads
``N passed, M failed``. On seed 17 the run gives 41,591 passed, 0 failed.

Run ``make test-crypto_unit`` for the unit. It lints ``spw_crypto_unit``
with Verilator ``-Wall`` and slang, builds
``dv/unit/crypto_unit/tb_spw_crypto_unit.sv`` with the reference package and
runs it on seed 23. It takes about a minute from a clean build, nearly all
of it the build. The testbench keeps the read data queues, the read window
and the write credits exactly as ``spw_permute_unit`` does. Behind them, four
lane models hold the register file in the layout of SEW, return each read
two to five cycles after the request, in order per lane, and report each
write one to 25 cycles after it, which runs the credits out.

.. list-table::
   :header-rows: 1

   * - Phase
     - Cases
     - Check
   * - Rate
     - ``vaesem.vs`` at LMUL 8, ``vl`` = 128, reads after two cycles, no
       write backpressure
     - At least 90% of the cycles from the first to the last EG write carry
       a write (binding)
   * - Zvkt
     - Every operation at LMUL 8, twice with other data, reads after three
       cycles and no write backpressure
     - The cycle of every write and of ``done_o`` is the same in both runs
   * - Sweep
     - Every operation at every legal SEW and LMUL from 1/2 to 8, three
       times each
     - Register file against the reference model
   * - Random
     - 600 instructions, a third of them with heavy write backpressure
     - Register file against the reference model
   * - Reset
     - 20 resets 1 to 30 cycles into an LMUL 8 ``vsha2ch``, each followed
       by a random instruction that starts in the first cycle after the
       release cycle
     - No request, pop, write or completion as reset ends, and the next
       instruction passes

Each case draws ``vl`` and ``vstart`` as multiples of EGS, including
``vl`` = 0, ``vl`` = VLMAX and ``vstart`` at or past ``vl``, and chooses
registers until ``crypto_legal`` of the reference package accepts them.
Without a scalar key, ``vd`` equals ``vs2`` or ``vs1`` in one case of four
where that is legal, and a
``.vs`` key may sit in any register outside the ``vd`` group, aligned or
not. One register in ten is all zeros or all ones. The expected register file
comes from ``crypto_exec`` on a copy, and all 2,048 bytes must match, so every
byte outside the written groups must be unchanged. The number of writes must
equal the number of EGs and exactly one completion must arrive. A monitor
also checks that writes rise in word order and carry the instruction's iid,
that nothing is requested or written outside an instruction, that the read
data queues never overflow and, whenever no credit ran out, that every EG is
written at most eight cycles after its last operand word is popped.

.. list-table::
   :header-rows: 1

   * - Result on seed 23
     - Value
   * - Cases
     - 1,059 passed, 0 failed
   * - ``vaesem.vs`` at LMUL 8
     - 16 EGs in 16 cycles from the first to the last write (100%)
   * - Every operation at LMUL 8, Zvkt phase
     - 16 EGs in 16 cycles with one vector source, 31 with two and 46 with
       three, from the first to the last write (SHA-2 at SEW 64)
   * - Longest EG without credit stalls
     - 8 cycles from the last operand pop to the write

Top-level tests
~~~~~~~~~~~~~~~

The top-level crypto tests are in ``dv/tb/spw_crypto_tests.svh`` and are
listed with their seeds in ``dv/tests/cases/top_tests.txt``. Each issues its
instructions from the core BFM through the issue port, and the testbench
compares every report, the register file and memory with the reference
model. The test plan in the verification document lists them all. Three of
them check the register group rules and Zvkt.

``crypto_lmul_sweep`` runs every element-group form at e32 with LMUL 1/2, 1,
2, 4 and 8, and the SHA-2 forms also at e64 with LMUL 1, 2, 4 and 8. Each
shape runs once at VLMAX and once at a shorter ``vl``, drawn in whole element
groups, and a whole-register store of the destination group follows every
instruction, so each result and its tail are compared with the model. A
probe on the issue and report ports records every word with the OP-VE major
opcode (1110111) that is accepted and reported done, and the test fails
unless all 21 forms are among them.

``crypto_not_aligned`` gives every form at e32 with LMUL 2, 4 and 8, and the
SHA-2 forms at e64, one misaligned operand at a time: ``vd``, ``vs2`` where
it is a register group (not the key of a ``.vs`` form), and ``vs1`` of
``vghsh``, ``vsha2*`` and ``vsm3me``. The offset is drawn from 1 to LMUL-1.
The test first checks that the crypto model finds each word illegal. Every
word must then be reported illegal with the model's cause, tval and
``vstart``, and while these words run no lane bank may be written and no AXI
request may be sent. The registers dumped after them must equal those dumped
before, byte for byte.

``crypto_zvkt`` runs one stream twice, each time from reset with the
measurement setting (AXI at a fixed 30 cycles, a two-cycle TLB, no
backpressure, issue in every cycle). Register contents, memory data, round
keys and the scalars of data operands differ between the runs, while
``vtype``, ``vl``, the mask, immediates, gather indices, slide amounts and
addresses are the same. ``vl`` is below VLMAX, so the tail elements differ
as well. The stream holds every element-group form (the SHA-2 forms at e32
and e64), every Zvbb and Zvbc instruction, and from the base
instructions on the Zvkt list add, logic, shift, multiply, multiply-add,
widening and narrowing forms, ``vsext``, compares, mask logic, ``vmerge``,
``vmv``, ``vrgather`` with fixed indices, slides by a fixed amount, and one
load and one store. For each run the testbench records, in cycles from the
stream's first issue, every issue handshake, every report (tag, status,
cause, ``vstart`` and whether a result is returned), every bank write of
every lane (bank and row), every AXI AR and AW handshake (address, ID and
length) and every W handshake. The two records must be identical event by
event, and both runs are compared with the model. The log gives the number of
events of each kind in each run.

In a full ``make test-top`` run (``JOBS=3``) all three tests passed on their
seeds. ``crypto_lmul_sweep`` (seed 735) issued 709 instructions and stored
48,640 result bytes. ``crypto_not_aligned`` (seed 736) got 150 illegal
reports, 123 at e32 and 27 at e64, with no bank write and no AXI request
while they ran. ``crypto_zvkt`` (seeds 737 and 738) recorded 1,592 events in
each run (96 issues, 96 reports, 1,297 bank writes, 3 AR, 1 AW and 3 W),
identical in both runs, and 1,727 of the 2,048 register bytes differed
between the runs at the end. ``make coverage`` on that run hit every bin of
``crypto_ops.instruction_at_lmul`` and the ``not_aligned`` bin of
``crypto_reserved.reserved_case``, and ``dv/coverage/known_misses.txt`` lists
neither.

Synthesis
---------

Each core is synthesized alone with
``make flow-finish FLOW_DESIGN=spw_crypto_aes FLOW_STEPS=synth FLOW_STAGE=1_synth``
(and likewise for the other four), which takes its file list from the crypto
block of ``syn/config.mk``. Slack is taken at the register data pins and the
outputs, with the port delays of ``syn/constraint.sdc``. Hold is not timed
before clock tree synthesis.

.. list-table::
   :header-rows: 1

   * - Core
     - ASAP7 cells
     - Area (um2)
     - WC setup slack (ps)
     - BC setup slack (ps)
   * - ``spw_crypto_aes``
     - 18,918
     - 2,691
     - +1,283.0
     - +1,515.3
   * - ``spw_crypto_sha2``
     - 19,714
     - 3,368
     - +1,454.0
     - +1,580.0
   * - ``spw_crypto_sm3``
     - 9,417
     - 1,899
     - +1,406.0
     - +1,561.8
   * - ``spw_crypto_sm4``
     - 18,919
     - 2,675
     - +1,114.2
     - +1,536.0
   * - ``spw_crypto_ghash``
     - 17,885
     - 2,416
     - +1,372.0
     - +1,547.1
   * - Five cores
     - 84,853
     -
     -
     -
   * - ``spw_crypto_unit`` with the five cores
     - 94,301
     - 14,033
     - +797.7
     - +875.3

Every core is below the 40,000 cells up to which the flow takes a block
whole, and every endpoint has more than the 250 ps of WC setup slack that the
architecture asks for. The five cores leave 15,147 cells of the crypto
unit's 100,000 for its control.

The unit is synthesized the same way with
``FLOW_DESIGN=spw_crypto_unit``, flat with its cores. It takes 94,301 cells,
within its budget of 100,000, so its control and result FIFO take about 9,400.
Its worst WC endpoint is the output ``wr_valid_o``, which is ``wr_ready_i``
gated with the FIFO state, at +797.7 ps, and the worst register endpoint has
+1,022.5 ps. The unit has to be laid out core by core, because as one block
it is past the 40,000 cells up to which the flow takes a block whole.

``spw_permute_unit`` with the crypto unit inside was synthesized with
``make flow-finish FLOW_DESIGN=spw_permute_unit FLOW_STEPS=synth
FLOW_STAGE=1_synth``. It takes 214,101 cells and 28,481 um\ :sup:`2`, and its
worst setup slack is +571.2 ps at WC and +1,372.0 ps at BC. The worst WC path
runs from a read pointer of the read data queues into the FP adder of the
reduction unit, as without the crypto unit.

``make synth`` of the current tree puts the permute unit with the
crypto unit at 214,101 cells, +571.2 ps at WC and +1,342.0 ps at BC, with
the port delays that carry the skew between units, and the stitched design
keeps every WC endpoint above +250 ps (physical design document, Full
design).

The cores are laid out one at a time with ``make pnr PNR_DESIGNS=<core>``,
with cells padded by one site and the PDK's hold buffers, because every bit
of ``req_i`` loads a flop directly.

.. list-table::
   :header-rows: 1

   * - Core
     - Result
     - WC setup
     - BC hold
   * - ``spw_crypto_sm3``
     - Routed, 0 violations
     - +999.9 ps
     - +3.7 ps
   * - ``spw_crypto_ghash``
     - Routed, 0 violations
     - +1,065.5 ps
     - +6.3 ps
   * - ``spw_crypto_aes``
     - Routed, 0 violations, at the second attempt
     - +760.9 ps
     - -0.4 ps
   * - ``spw_crypto_sm4``
     - Stopped in detailed route for time
     - +492.6 ps after global route
     - +20.1 ps after global route
   * - ``spw_crypto_sha2``
     - Not laid out
     -
     -

The AES core misses BC hold by 0.4 ps on one register path into
``state_q``, after global route had estimated at least +8.7 ps. The control
of the unit outside the cores was not laid out, and the netlists of the
cores and of the unit were not simulated.
