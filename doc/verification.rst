Sparwood-VPU top-level verification
===================================

The top-level testbench places the whole block (``spw_vpu``) between three
bus-functional models and checks it against the reference model
(``spw_ref_pkg``). It is module-based SystemVerilog with tasks, built with
Verilator, and it sees the block only at its ports and at the few top-level
nets listed under Measurements.

.. list-table:: Testbench parts
   :header-rows: 1

   * - File
     - Content
   * - ``dv/tb/tb_top.sv``
     - Top level, checker, probes and run control
   * - ``dv/tb/spw_top_tests.svh``
     - Directed, random and measurement tests, included in ``tb_top``
   * - ``dv/tb/spw_robust_tests.svh``
     - The robustness stream (``random_robust``), included in ``tb_top``
   * - ``dv/tb/spw_core_bfm.sv``
     - Core model: issue, reports, traps, flush and resume
   * - ``dv/tb/spw_order_monitor.sv``
     - Memory-order invariant monitor and per-instruction FP flags
   * - ``dv/tb/spw_tlb_bfm.sv``
     - Translation model with latency, backpressure and faults
   * - ``dv/tb/spw_axi_mem_bfm.sv``
     - AXI4 memory with latency, backpressure, reordering and errors
   * - ``dv/tb/spw_tb_pkg.sv``
     - Instruction encoders, memory and page-map classes, random stream generator
   * - ``dv/tb/spw_bfm_selftest.sv``
     - Self-test of the AXI and TLB models
   * - ``dv/tb/run_top.sh``
     - Builds the testbench, runs the test list in parallel and prints the summary
   * - ``dv/tests/cases/top_tests.txt``
     - Test list, one test name and seed per line
   * - ``dv/tests/cases/known_failures.txt``
     - Tests that fail because of the design, with a reason each

Running the tests
-----------------

Run ``make test-top``. It builds the BFM self-test and the testbench around
the full design in ``build/tb``, runs every line of the test list on all
cores, and prints one line per test, the measurements and a closing
``N passed, M failed`` line. The logs are in ``build/tb/logs``. A test in the
known-failure list is printed as a known failure and does not fail the
target. Every other failure does, and so does a build that fails, in which
case every test is counted as failed.

You can run one test by hand with
``build/tb/obj/Vtb_top +test=NAME +seed=N +verilator+rand+reset+2``. The
build carries coverage, so such a run writes ``coverage.dat`` into the
current folder unless you name another file with
``+verilator+coverage+file+FILE``.

Every run starts from random state (``+verilator+rand+reset+2``) with
assertions enabled (``--assert``). The seed selects the random streams and the
BFM randomness, so a run is repeatable.

Test groups
~~~~~~~~~~~

The test tasks are kept in groups, one included file per group, and every
group has its own initial block in ``tb_top``. Verilator inlines every task
into the process that calls it, so each group becomes one C++ coroutine.
Verilator's output splitting places these coroutines in separate files, which
compile in parallel. ``run_top.sh`` and ``soak.sh`` compile the files that
hold the initial blocks of ``tb_top`` at ``-O0`` and start them first.

After reset the main initial block offers the test name to the groups one at
a time, in the order of ``test_group_e``. Each group's dispatch task (for
example ``run_bf16_test``) either runs the test of that name and sets
``found``, or clears ``found``, and the turn passes on until a group has run
the test. A name that no group knows ends the run with ``unknown test``. The
process random state (``get_randstate``) is handed on with the turn, so a
test draws the same ``$urandom`` values and object seeds as it would in a
single process.

To add a test file (``spw_zvbb_tests.svh``, for example):

#. Write its dispatch task, ``run_zvbb_test(string name, output bit found)``,
   with a ``case`` on the name that ends in ``default: found = 1'b0;``. It
   must not call the dispatch task of another group, because Verilator would
   then inline that group's tests into this group's coroutine.
#. Add ``GroupZvbb`` to ``test_group_e`` in ``tb_top.sv``, before
   ``GroupCount`` and at the place where its names are to be tried.
#. Include the file in ``tb_top.sv`` and place an initial block after the
   include, as the BF16 group does:

   .. code-block:: systemverilog

      `include "spw_zvbb_tests.svh"
      initial begin
        bit found;
        take_turn(GroupZvbb);
        run_zvbb_test(test_name, found);
        pass_turn(found);
      end

#. Add the tests to ``dv/tests/cases/top_tests.txt``.

How the checking works
----------------------

The core model issues the test's instruction stream, one instruction per
cycle at most and with up to 32 instructions unreported, as the core does at
its commit point. Each report handshake retires the oldest instruction. The
checker then steps the reference model with the same instruction word and
scalar operands and compares the report.

.. list-table:: Report checks
   :header-rows: 1

   * - Field
     - Compared
   * - ``tag``
     - With the oldest unreported instruction (in the core model)
   * - ``status``
     - Always
   * - ``cause``, ``tval``
     - On a trap report
   * - ``vstart``
     - Always, since it is zero in every report but a memory trap
   * - ``result_valid``, ``result``
     - Always, the result where it is valid

The model keeps its own memory image, which starts equal to the AXI model's
memory and changes only through the model's own stores. Both read the same
page map, and the model sees the same AXI error ranges, so a read of an
erroring block leaves the destination undisturbed in both and a store to it is
lost in both.

Registers are compared through memory. Every test begins by loading all 32
registers with ``vl8re8.v`` from random data, so the model and the block agree
whatever reset left behind. At a checkpoint the stream stores all registers
with four ``vs8r.v`` into a fresh area. At the end of a test the core model
waits for the last report, the testbench raises ``drain_req_i`` until
``drain_ack_o``, and then compares:

* the last checkpoint with the model's registers, byte by byte;
* every byte that either memory has written (this covers every checkpoint and
  every ordinary store);
* ``store_count_o`` (zero), ``err_irq_o`` (equal to the model's error record)
  and the translation port (nothing outstanding).

Every test must end with a checkpoint that is compared. A test fails with
``no register dump was compared`` when it made none, when its last
checkpoint was never compared, or when instructions were issued after the
last comparison. A test that cannot store its registers at the end calls
``skip_final_dump`` with the reason, which the log prints as
``no final register dump:`` and the reason, and the test plan gives it too.
No test of the list needs it.

Traps and resume
~~~~~~~~~~~~~~~~

After a trap report the core model stops issuing, counts the instructions it
had issued after the trapping one as discarded, and pulses ``flush_i`` one or
more cycles later. It issues again from the cycle after the flush.

.. list-table:: Resume rules
   :header-rows: 1

   * - Report
     - Core model
     - Testbench
   * - Page or access fault
     - Re-issues the trapping instruction, which continues from the ``vstart`` the block recorded
     - Clears the fault of the page in ``tval``, as a handler that maps the page
   * - Misaligned element
     - Skips the instruction and issues ``csrrwi vstart, 0`` first
     - Nothing
   * - Illegal instruction
     - Skips the instruction
     - Nothing

An instruction that traps four times at the same element is skipped.

Bus-functional models
---------------------

The AXI model (``spw_axi_mem_bfm``) is a sparse byte memory. Unwritten bytes
read as a fixed function of their address. Each response waits a random
number of cycles between the set minimum and maximum after its request
handshake, responses of different IDs come back in random order, and beats of
one ID keep their order. Ready on AR, AW and W, and valid on R and B, drop at
random with the set probability. An error range gives SLVERR or DECERR for
every 32-byte block it touches. Erroring write beats are not stored. In fixed
mode every response comes exactly the set number of cycles after its request,
with no backpressure and no reordering.

.. list-table:: AXI model controls
   :header-rows: 1

   * - Task or function
     - Effect
   * - ``set_seed(seed)``
     - Seed of the model's own generator
   * - ``set_latency(min, max)``
     - Response latency range in cycles
   * - ``set_backpressure(ar, aw, w, r, b)``
     - Stall probability per channel, in percent
   * - ``set_reorder(on)``
     - Reordering across IDs
   * - ``set_fixed_latency(cycles)``
     - Fixed latency, no backpressure, no reordering
   * - ``add_error_range(base, limit, resp)``, ``clear_error_ranges()``
     - Error injection by physical address
   * - ``write_byte``, ``read_byte``, ``byte_error``, ``clear_memory``
     - Memory access without bus traffic
   * - ``idle()``, ``wait_idle(cycles, ok)``
     - Nothing outstanding

Its assertions check that the manager holds valid and payload stable until
ready on AR, AW and W, that WLAST marks exactly the last beat, that bursts are
INCR, no wider than the bus and inside one 4 KiB page, and that no valid is
high in reset. The model checks the same rules on its own R and B channels
and gives exactly one response per request.

The model also checks two ordering rules of the interface document, and
``end_test`` turns every violation into a mismatch. A write beat whose
strobed bytes overlap a write of another ID that has not had its response
taken is counted in ``overlap_count``, in every test, because two overlapping
writes are never outstanding together. With ``set_serial_check(1)``, a read
sent while another read is outstanding, or a write sent while another write
is outstanding, is counted in ``serial_count``. A test turns this on only
around a stream whose memory instructions are all ordered indexed accesses,
which must send each element after the previous element's response.

The TLB model (``spw_tlb_bfm``) answers in request order after a set latency
(2 cycles by default) and can hold ``req_ready_o`` low at random. A page maps
to ``ppn = vpn[43:0] xor pattern``. ``set_fault(vpn, kind, stores_only)``
gives a page fault (kind 1) or an access fault (kind 2), optionally for
stores only, and ``translate`` gives the reference model the same mapping.

The core model (``spw_core_bfm``) has ``set_max_unreported``,
``set_issue_gaps``, ``set_report_stalls``, ``set_flush_delay``,
``set_issue_in_reset`` and ``set_extra_flushes``. The last one also pulses
flush in the cycle of a trap report's handshake and at random times outside a
trap, both of which the block must ignore.

Boundary assertions
~~~~~~~~~~~~~~~~~~~

``tb_top`` asserts that no issue is accepted and no report or translation
request is valid in reset or in the first cycle after its release, that
``RREADY`` and ``BREADY`` are high once the block is out of reset, that a
report stays stable until taken, that control outputs are never unknown out of
reset, and that ``drain_ack_o`` is never high while an AXI transaction is
outstanding.

Invariants
----------

The requirements name four invariants. Each is carried by the checks in the
table below, and the sections after it describe the ones that belong to the
top-level testbench.

.. list-table::
   :header-rows: 1

   * - Invariant
     - Carried by
   * - 1. No younger instruction writes the register file or sends a store
       before an older memory instruction's translation outcome is reported
     - The order monitor (``spw_order_monitor``) in every top-level test,
       which fails in the cycle of the write. The register and memory
       comparison with the model catches the cases in which the older
       instruction then traps.
   * - 2. A chained read never sees an element group before its producer
       writes it, and no group is overwritten before every older reader has
       it
     - The scoreboard proof of ``make formal`` and its bind assertions
       (``older_write_blocks``, ``older_access_blocks``) in
       ``test-sequencer`` and ``test-top``, and the register and memory
       comparison with the model, which a group read too early or
       overwritten too soon makes differ
   * - 3. Every AXI request receives exactly one response, and the
       outstanding counts return to zero
     - The AXI model, which answers each request once and asserts that no
       response comes without an outstanding request, the ID tracker proof
       and its bind assertions, the acknowledge checks below at every drain,
       and the final drain of every test
   * - 4. Each FP result is rounded exactly once, bit-exact in all five
       rounding modes, with flags ORed per element
     - The comparison of every register and stored byte with the reference
       model, whose FP arithmetic ``test-ref_fp`` checks bit for bit against
       softfloat vectors in all five rounding modes, the FP unit testbenches,
       and the per-instruction flag check below

Order monitor
~~~~~~~~~~~~~

``spw_order_monitor`` is instantiated in ``tb_top`` and so runs in every
top-level test. It stops the run with an ``order monitor`` error in the cycle
in which a lane writes a register-file word, or the block presents an AW
request or a W beat, for an instruction that is younger than a memory
instruction whose report has not yet been taken at the report port.

Program order is the order of the core model's issue handshakes. A memory
instruction is any instruction with the LOAD-FP or STORE-FP major opcode and a
vector width, from its issue handshake until the handshake of its report. One
that turns out to be illegal is therefore held to the same rule until its
illegal report. After a trap report, whether a memory trap or an illegal
instruction, every younger instruction counts as discarded, and instructions
issued before the flush that follows are left out.

The monitor reads a few signals inside the block by hierarchy to tie each
write to its instruction:

.. list-table::
   :header-rows: 1

   * - Signals
     - Use
   * - Allocation port of the report queue in dispatch
     - The iid of every entry, with its core tag, or the mark of an internal
       entry (reshuffle, scratch copy or reduction fold)
   * - Micro-op and raw write inputs of the lanes
     - The iid of each result, queued per lane and writeback source
   * - ``wb_done`` and ``wb_entry`` of each lane, and the write ports of
       ``spw_lane_vrf``
     - The cycle and word of each register-file write with a byte enable set,
       and the source whose writeback grant in the cycle before it wrote it
   * - ``any_fire`` and ``fire_qidx`` of ``spw_lsu_store``
     - The store that starts each AXI write, whose AW request and W beats
       then follow in order
   * - Completion port of the sequencer
     - The FP flags of each instruction

An internal entry is placed just after the last reported instruction
allocated before it. A reshuffle inserted for a load is therefore older than
that load and may write before the load's report, while a reshuffle, scratch
copy or fold inserted for a later instruction is held to the rule like that
instruction. Writes to the hidden scratch and accumulator registers are
checked like any other. The monitor also stops the run on a write by an
instruction discarded behind a trap, and on any write, AW request or W beat
that it cannot tie to an allocated instruction.

It cannot see the following:

* a write whose byte enables are all low, which changes nothing;
* the mask accumulator of a lane taking a result before the last micro-op of
  a mask word, which is not a register-file write;
* AXI reads, which need no permission;
* instructions issued in the cycle of a flush or between a trap report and
  its flush, which the block drops;
* the stronger rule of the interface document, under which an instruction
  waits for the reports of every older instruction, since only memory
  instructions are waited for here.

Each test prints an ``order monitor`` line with the number of register-file
writes, AW requests and W beats checked, the number of these checked while
some memory instruction was unreported, and the number of flag sets compared.
In ``smoke``, 314 of 411 checked writes came while a memory instruction was
unreported, and in ``dr06_slow_translation`` nearly all of them did.

Two deliberate test bugs in copies of the tree (rows M92 and M93 of the
mutant table, see the mutant README) show the monitor at work. Under M92,
which gives write permission to the entry just after the report queue's head,
the monitor fires in ``xlate_queue_full``, ``segment_resume``,
``random_mem`` and ``dr06_indexed``, each of which otherwise passes, so only
the monitor sees the fault there. Under M93, which lets the store path use
the permission of the iid before each store, it fires in ``random_mem`` seed
32 on the AW request of a store discarded behind a trap, and that test also
passes otherwise.

Counts and flags
~~~~~~~~~~~~~~~~

At every drain acknowledge, whether raised by ``drain()``, the locator or a
test of its own, ``store_count_o`` must be zero and no AXI read or write may
be outstanding in the AXI model, as the interface document requires (Drain and
store count). At the end of every test that has no mismatch so far,
``end_test`` waits until the core model is quiet, drains once more and
requires the store count, both outstanding counts and the AXI model's queues
to be empty.

An assertion of ``tb_top`` also requires, in every cycle out of reset, that
``drain_ack_o`` is high only while ``drain_req_i`` is high in that cycle and
in the cycle before, as the interface document's rule says.
``reset_first_cycle`` raises the request with the reset release, so a
register that came out of reset acknowledging would fail there.

FP flags are compared per instruction. The checker steps the model for each
report from clear flags, so that the model's flags afterwards are those of
that instruction alone, and ORs them back into the model's accrued flags.
Instructions with the SYSTEM major opcode (the forwarded CSR accesses) are left
out, because they read and write the accrued flags themselves. The monitor
ORs the flags of the instruction's completion on the sequencer's completion
port with those of the internal entries allocated just before it (the fold
of a split reduction), and compares them with the model's once both the
completion and the report have been seen. A difference counts as a mismatch
of the test. At the end of the test, an instruction that reported without a
trap and whose expected flags are nonzero must have completed.

Test plan
---------

The block executes every instruction class of the specification, and
every test below is in the list. The random streams of the first classes
are in ``dv/tb/spw_top_tests.svh``, those of divide and conversion,
multiply and fixed point, permute and the element-wise accesses in
``dv/tb/spw_class_tests.svh``, the directed element-wise tests in
``dv/tb/spw_elem_tests.svh``, and the vector crypto tests in
``dv/tb/spw_crypto_tests.svh``. A status of "run" means that the test passed
in the last run given under Results.

The random generator draws every configuration change over all SEW and
LMUL values. The two corner-shape tests (``random_intmul_e64`` and
``random_permute_mf8``) narrow the draw with the generator's ``held_sew``,
``lmul_floor`` and ``lmul_ceiling`` after the random numbers are taken, so
every other random test keeps its stream.

Add ``+show_illegal`` to a run to print every instruction that the model
finds illegal. A directed test should print none, except where it tests a
legality rule.

.. list-table:: Tests
   :header-rows: 1

   * - Test
     - What it checks
     - Cover points
     - Status
   * - ``smoke``
     - The real path end to end: ``vsetvli``, ``vle32``, ``vadd``, ``vse32``, ``vmv.x.s``
     - unit-stride load and store, scalar result
     - run
   * - ``reset_first_cycle``
     - An instruction presented during reset and in the first cycle after release is not accepted then, and runs afterwards. A drain request that rises with the release is not acknowledged in its first cycle
     - issue valid in reset, issue in the first cycle after release
     - run
   * - ``reset_mid_traffic``
     - Reset in the middle of random memory and ALU traffic, at a page lookup in flight if one starts within 2,000 cycles of the chosen cycle, then a clean random stream presented from the first cycle after release
     - reset with AXI and TLB requests outstanding, reset with reports pending
     - run
   * - ``reset_mid_write``
     - Random traffic in which seven instructions in ten are loads and stores, under an AXI latency of 20 to 80 cycles. Reset is asserted between clock edges once the AXI model holds a write whose response has not been taken, for 1 to 5 cycles, and the test fails if no write is outstanding within 20,000 cycles. A second stream is presented from inside reset and stores a ``vid.v`` result among its first instructions
     - reset with an AXI write outstanding
     - run, seeds 305 and 306
   * - ``csr_forward``
     - Every forwarded CSR, all six CSR instruction forms, read-only CSRs, ``vstart`` before an instruction, the error CSRs
     - write to a read-only CSR, ``vcsr`` field packing, ``fcsr`` and ``frm``
     - run
   * - ``vsetvl_forms``
     - ``vsetvli``, ``vsetivli`` and ``vsetvl`` over every SEW and LMUL, AVL below, at and above VLMAX, the ``x0`` forms, reserved ``vtype`` values and ``vill``
     - keep-``vl`` form, VLMAX form, ``vill`` then a vector instruction
     - run
   * - ``illegal_encodings``
     - Reserved encodings, group alignment, widening and narrowing overlaps, masked writes over v0, SEW 8 FP, reserved rounding modes, ``vstart`` rules, ``vill``
     - each legality rule of the classes executed
     - run
   * - ``scalar_moves``
     - ``vmv.x.s``, ``vmv.s.x``, ``vfmv.f.s``, ``vfmv.s.f`` and ``vmv<nr>r.v`` at every SEW, at ``vl`` = 0 and with ``vstart`` past ``vl``, NaN-boxing of results and of improperly boxed scalars
     - element 0 at ``vl`` = 0, whole-register move at ``vl`` = 0
     - run
   * - ``random_int``
     - Random integer ALU streams with memory operations and configuration changes, with backpressure everywhere
     - every integer operation and form, masked and unmasked, every SEW and LMUL
     - run, two seeds
   * - ``random_fp``
     - Random FP add, compare, sign, classify, widening and FMA streams on pages rich in special values, with improperly boxed scalars and reserved rounding modes
     - NaNs, infinities, subnormals at every width, all five rounding modes
     - run, two seeds
   * - ``random_mem``
     - Random unit-stride, whole-register and mask accesses with random page faults, access faults, store-only faults, AXI errors and backpressure
     - fault at any element, misaligned element, error beat, masked-off elements
     - run, two seeds
   * - ``random_mixed``
     - Random streams of every executed class together with faults and errors
     - chaining across streams, traps with younger instructions in flight
     - run, two seeds
   * - ``mem_traps``
     - Page and access faults at chosen elements of loads, stores, whole-register and mask accesses, misaligned elements, faults under masked-off elements
     - resume from ``vstart``, store fault with earlier elements stored
     - run
   * - ``axi_errors``
     - SLVERR on a load and DECERR on a store, the error record, its overflow bit, ``err_irq_o``, a ``csrrsi`` and a ``csrrci`` of ``spwerrinfo`` that must leave the record, and its clear
     - error read beat, lost error write, second error sets overflow
     - run
   * - ``drain``
     - Drain request during store traffic with slow write responses, ``store_count_o``
     - acknowledge held off while busy, count above zero during stores
     - run
   * - ``widening_overlap``
     - Widening destinations overlapping the highest-numbered source register (legal) and the lowest (illegal), integer and FP, at several LMUL
     - requirements corner case
     - run
   * - ``fwmacc_subnormal``
     - ``vfwmacc``, ``vfwnmsac`` and ``vfwmul`` with FP16 subnormal inputs into FP32 accumulators in all five rounding modes, with the flags read back
     - requirements corner case
     - run
   * - ``layout_*``
     - One instruction that needs one register in two layouts: ``vwadd.vv v8,v9,v10`` at e16 ``vl`` = 24 with an undisturbed tail, ``vnsrl.wi v8,v8,0`` at a partial ``vl``, masked ``vmseq.vv v8,v8,v9``, ``vmadc.vv v24,v23,v24``, ``vwadd.wv v4,v4,v6`` at e32 m2, ``vnsra.wv v8,v18,v19``, ``vfwmacc.vv v14,v15,v16`` at e16, ``vmerge.vvm v16,v20,v0,v0``, ``vminu.vx v26,v0,a0,v0.t`` and ``vfwsub.wv v6,v0,v9,v0.t``
     - every class of two-layout operand found so far
     - run
   * - ``vmvnr_vstart``
     - ``vmv2r.v`` resumed at ``vstart`` = 5, whose elements below ``vstart`` must stay undisturbed
     - whole-register move with ``vstart``
     - run
   * - ``random_mem32_vmadc``, ``random_mixed41_vfrsub``, ``random_mixed42_vfwadd``, ``reset_mid3_vnsrl``
     - The shortest sequences that failed in ``random_mem`` seed 32, ``random_mixed`` seeds 41 and 42 and ``reset_mid_traffic`` seed 3 before the two-layout fix, each a ``vsetvli`` and one instruction after the register load, with the seed of the stream it came from
     - regression of the random failures
     - run
   * - ``random_fdiv``
     - Random ``vfdiv``, ``vfrdiv``, ``vfsqrt``, ``vfrec7``, ``vfrsqrt7`` and every single-width, widening and narrowing conversion, mixed with FP add and FMA, on registers loaded from pages in which three values in eight are subnormal and a quarter are NaNs, with ``frm`` changes
     - every rounding mode, reserved ``frm``, improperly boxed ``.vf`` scalars, masks, SEW 8 conversions
     - run, seeds 201 and 202
   * - ``random_intmul``
     - Random multiply, high-half multiply, multiply-add, widening multiply and multiply-add, divide and remainder, saturating add and subtract, averaging add and subtract, ``vsmul``, scaling shifts and ``vnclip[u]``, with ``vmv.v.x`` fills of 0, 1, -1 and the extreme values and the same values as ``.vx`` scalars
     - every SEW, every ``vxrm``, masks, saturation, overflow, divide by zero
     - run, seeds 211 and 212
   * - ``random_intmul_e64``
     - The ``random_intmul`` stream with every configuration change held at SEW 64 and LMUL 1 to 8, so that the widening and narrowing forms are reported illegal
     - averaging add and subtract and scaling shifts at SEW 64
     - run, seed 213
   * - ``random_permute``
     - Random slides, ``vslide1*``, ``vfslide1*``, ``vrgather`` in all three forms, ``vrgatherei16``, ``vcompress``, ``viota``, ``vmsbf``, ``vmsif``, ``vmsof``, ``vcpop.m``, ``vfirst.m`` and every integer and FP reduction, with integer ALU and FP instructions around them so that results chain in and out
     - LMUL 1/8 to 8, every SEW, masks, ``vstart`` above zero (illegal for reductions and ``vcompress``), slide offsets and gather indices past VLMAX
     - run, seeds 221 and 222
   * - ``random_permute_mf8``
     - The ``random_permute`` stream with every configuration change held at SEW 8 and LMUL 1/8 (VLMAX 8) and without the FP register loads, so that the FP forms are reported illegal
     - LMUL 1/8
     - run, seed 223
   * - ``random_mem_ext``
     - Random strided accesses (zero, negative, page-sized and misaligned strides), unordered and ordered indexed accesses with their index setup, segment accesses with two to eight fields in all three addressing modes (nine in ten sized to fit the register file), single and segment fault-only-first loads and a quarter of unit-stride, whole-register and mask accesses, with page faults, access faults, store-only faults, AXI errors, backpressure and reordering
     - fault in mid-segment, misaligned element, error beat, ``vl`` trim
     - run, seeds 231 and 232
   * - ``dr05_vfdiv_flags``
     - ``vfdiv.vv`` by zero at e64 m8, then ``csrwi fflags, 0`` and ``csrr fflags``, a second divide read back directly, ``vfdiv.vf`` by zero with an ``fcsr`` read, and ``vfsqrt`` of -1 followed by a ``csrrw fcsr``
     - DR-05 with the divider's long latency
     - run
   * - ``vxsat_order``
     - Saturating ``vsadd``, ``vssubu``, ``vsmul`` and ``vnclip`` at every SEW, each followed by ``csrr vxsat``, ``csrwi vxsat, 0`` and ``vcsr`` reads, and ``vaadd`` under ``vxrm`` 3
     - DR-05 for ``vxsat``
     - run
   * - ``subnormal_formats``
     - Add, multiply, divide, square root, both estimates and ``vfcvt.x.f.v`` on subnormal operands in FP16, FP32 and FP64 in all five rounding modes, ``vfwcvt.f.f.v`` of FP16 and FP32 subnormals, and ``vfncvt.f.f.w`` and ``vfncvt.rod.f.f.w`` into the subnormal range, with ``fflags`` read after each group
     - requirements corner case, widening of FP16 subnormals
     - run
   * - ``int_div_edges``
     - ``vdiv``, ``vdivu``, ``vrem`` and ``vremu`` by zero and the most negative value divided by -1, in ``.vv`` and ``.vx`` forms and masked, plus ``vmulh`` and ``vsmul`` of the most negative value, at every SEW
     - divide by zero, signed overflow
     - run
   * - ``vfredosum_nan``
     - ``vfredosum`` (unmasked and masked), ``vfredusum`` and ``vfwredosum`` at FP16, FP32 and FP64 over data with quiet and signaling NaNs at random positions, with ``vl`` of 13, a random value that is not a multiple of four and VLMAX - 1, under changing ``frm``
     - requirements corner case
     - run
   * - ``vrgather_past_vlmax``
     - ``vrgather.vv`` with indices from VLMAX - 5 upwards, ``vrgather.vx`` at VLMAX, VLMAX - 1 and 2**63, ``vrgather.vi`` 31 and ``vrgatherei16.vv`` at e8 and e16, at LMUL 1 and 8 and every SEW
     - requirements corner case
     - run
   * - ``segment_resume``
     - ``vlseg8e8.v`` and ``vlseg8e32.v`` faulting at field 3 of a segment, a masked ``vlseg8e32.v`` faulting at field 5, ``vlsseg8e16.v`` and ``vsseg8e16.v`` faulting in mid-segment, ``vluxseg8ei16.v`` faulting at field 5 and ``vlsseg8e8.v`` with a stride of -4200 faulting at field 6, each resumed from the reported segment index
     - requirements corner case, store-only fault
     - run
   * - ``segment_trap_hold``
     - Unit-stride, strided and indexed segment loads and stores (``vsoxseg2ei32.v`` among them) faulting in a later field of a segment, and a masked ``vlseg4e16.v`` whose first segment on the faulting page is inactive. The faults are never cleared, so the core model gives up after five traps and skips the instruction, and the final state shows what the trapping access left behind
     - no field of the trapping segment written, in registers or memory
     - run
   * - ``fault_only_first_segment``
     - ``vlseg<nf>e<eew>ff.v`` with 2, 3, 4, 5 and 8 fields at every EEW trimming ``vl`` at the segment whose fields straddle a page boundary, a fault in field 2 of segment 0 that traps, a masked segment load whose first segment on the faulting page is inactive, ``vle<eew>ff.v`` at every EEW trimming at the page boundary, and ``vle32ff.v`` started at ``vstart`` 3 with the fault at element 3. Each is followed by ``csrr vl`` and, for the first group, an add and a store that use the new ``vl``
     - ``vl`` trim inside a segment, access faults, ``vstart`` above zero
     - run
   * - ``model_ordered_load``
     - ``vloxei32.v`` with one element on each of 16 pages, ``vloxei16.v`` at e64 with one element per block, and a masked ``vloxseg3ei32.v``, each run alone with random latency, reordering and the AXI model's serial check on
     - counterexample of the element ordering model (ordered load)
     - run
   * - ``model_ordered_store``
     - ``vsoxei32.v`` with one element on each of 16 pages, ``vsoxei32.v`` with 16 elements on four words of one block, and a masked ``vsoxseg2ei32.v``, each run alone with the serial check on
     - counterexample of the element ordering model (ordered store), last element wins on one address
     - run
   * - ``model_fof_hold``
     - ``vle32ff.v`` at m4 trimming at elements 3, 17, 40 and 63 and a ``vlseg3e16ff.v`` trimming at segment 5, behind a 30-cycle TLB with issue every cycle, each followed at once by instructions and a store that use the new ``vl``
     - counterexample of the element ordering model (fault-only-first hold)
     - run
   * - ``elem_order_hold``
     - Unit-stride, strided (also negative and zero strides) and indexed loads and stores meeting on the same bytes and blocks in every order (store then load, load then store, two stores), three rounds with random latency up to 80 cycles and reordering, seeds 257 and 258
     - the order-hold rules between element-wise and page accesses
     - run, seeds 257 and 258
   * - ``elem_traps``
     - Strided and indexed loads and stores with a page fault or store-only access fault at a chosen element (resumed), a misaligned element ahead of a later page fault, a page fault ahead of a later misaligned element, misaligned elements of stores, masked-off elements on faulting pages and masked-off misaligned elements
     - precise traps of element-wise accesses, trap priority by element order
     - run
   * - ``index_buffer_full``
     - ``vsuxei64.v``, ``vsoxei64.v``, ``vluxei64.v`` and ``vloxei64.v`` at e8, each with 64-bit indices in sixteen element groups (the size of the index buffer), back to back in two rounds
     - index buffer full while a store waits for its data
     - run
   * - ``strided_resume_far``
     - ``vlse8.v`` and ``vsse8.v`` at m8 with a stride of -3, faulting at element 400 (a page fault, and a store-only access fault) and resumed
     - restart address ``base + vstart * stride`` with many ``vstart`` bits set
     - run
   * - ``fault_only_first``
     - ``vle32ff.v`` at m4 trimming ``vl`` at elements 7, 23 and 40 and trapping at element 0, ``vle8ff.v`` at m8 trimmed at element 300 by an access fault, and a masked ``vle16ff.v``, each followed by ``csrr vl`` and an instruction that uses the new ``vl``
     - ``vl`` trim at several elements and across a page, younger instructions see the trimmed ``vl``
     - run
   * - ``dr06_indexed``
     - ``vluxei32.v`` and ``vloxei32.v`` at e32 m8 with one element on each of 128 pages, behind a TLB of 40 cycles
     - DR-06 for indexed loads
     - run
   * - ``indexed_self_overlap``
     - ``vluxei32.v v8, (a0), v8`` at e8 whose element 5 faults, resumed, so the resumed part must read its indices from the 32-bit layout
     - R2-2
     - run
   * - ``ordered_store``
     - ``vsoxei32.v`` of data and flag elements on different blocks and pages, ``vloxei32.v``, and ``vsoxei32.v`` and ``vsoxei8.v`` with several elements on one address, with random latency and reordering and the AXI model's serial check on
     - R2-3, last element wins on one address
     - run
   * - ``elem_shapes``
     - ``vlse`` and ``vsse`` at every EEW, with a stride of -12 and of 0, indexed loads and stores at every index EEW and data SEW in the unordered and ordered forms, and unit-stride, strided and indexed segment loads and stores with two to eight fields, none faulting
     - access kind by EEW, index EEW by data SEW, ``nf`` by addressing mode, ordered forms, negative and zero strides
     - run
   * - ``elem_faults``
     - Unit-stride, strided and indexed segment loads faulting in field 1 or 2 of a segment, a segment store with a store-only access fault in field 1, each resumed, ``vlseg3e16ff.v`` trimmed at a segment whose field 1 faults, misaligned elements of ``vlse32.v``, ``vsse16.v``, ``vluxei32.v`` and ``vsoxei16.v``, masked strided loads and stores whose inactive elements lie on faulting pages, an SLVERR beat on element 3 of ``vlse64.v`` and a DECERR response to element 5 of ``vsuxei32.v``
     - fault past field 0, misaligned element, resumed segment access, trim inside a segment, error beat and error response, masked-off elements on a faulting page
     - run
   * - ``store_page_skip``
     - Eight ``vse32.v`` at e32 m4 that start 8 to 224 bytes before a faulting page (page faults, access faults and store-only access faults), with W held off nine cycles in ten and an 8-cycle TLB, each resumed
     - the store's W beats stalled, or already done, when its translation reaches the faulting page
     - run, without reaching the LSU branch it was written for
   * - ``store_page_skip_held``
     - Six masked ``vse`` at e8 to e64 (``vl`` 32 to 256) that start 5 to 224 bytes before a faulting page (page faults, access faults and a store-only access fault) and have no active element on it, each run alone, then four masked ``vse32.v`` of the same kind issued back to back. W is held off entirely until the faulting lookups have been answered and the clean parts sent on AW, and for 40 cycles more
     - a faulting page skipped by a masked unit-stride store while none of its W beats is accepted, stores queued behind an older store whose W beats stall
     - run
   * - ``xlate_queue_full``
     - Strided loads and stores at e32 whose sixteen elements lie on sixteen pages, behind an 8-cycle TLB with issue every cycle, each followed at once by a ``vle32.v`` or ``vse32.v`` with a misaligned base or a ``vle32.v`` started at ``vstart`` 20 past ``vl`` 16
     - an access that needs no lookup meeting a full translation queue
     - run
   * - ``stress_reset_elem``
     - 40 random rounds of strided, indexed (ordered and unordered) and segment (``nf`` 2 to 8) loads and stores with chained ``vadd``, ``vxor`` and ``vmul`` on the loaded data, under random latency, reordering and backpressure. Reset is asserted between clock edges at a random cycle once an AXI transaction is outstanding, for 1 to 5 cycles. A second stream is presented from inside reset, starts with ``vlse32``, ``vsse32``, ``vsoxei32``, ``vlseg2e32`` and ``vsseg2e32`` and runs 12 more rounds
     - reset of each kind of element-wise access in flight, an element-wise access in the first cycle after reset, outputs idle in reset
     - run, seed 301 in CI and seeds 302 to 304 in ``make soak``
   * - ``stress_axi_error_elem``
     - SLVERR and DECERR blocks inside ordered indexed stores (single and segment), followed by ordered and unordered indexed loads of the same bytes, and inside unit-stride, strided, indexed and fault-only-first segment loads at ``nf`` 2 to 8 with chained users of the loaded data. Segment stores over error blocks, ``err_irq_o`` checked, the record cleared after the drain and clean traffic after it
     - error write inside ``vsoxei``, error read beat inside a segment load, no hang after an error, ``err_irq_o``
     - run, seeds 311 and 5000 in CI and seeds 312, 5001 and 5002 in ``make soak``
   * - ``stress_drain_elem``
     - 30 rounds of element-wise loads and stores under a latency of 20 to 90 cycles while ``drain_req_i`` rises and falls at random, then 15 rounds with ``drain_req_i`` held high throughout. At every acknowledge the store count must be zero, the request high in this and the previous cycle, and no AXI transaction outstanding
     - drain with element-wise stores outstanding, issue while a drain is requested
     - run, seed 321 in CI and seed 322 in ``make soak``
   * - ``stress_index_overlap``
     - 24 back-to-back ``vsuxei``, ``vsoxei``, ``vluxei`` and ``vloxei`` at e8 to e32 with 16-bit and 32-bit indices on twelve shared slots that straddle a page boundary, with unit-stride segment loads and strided stores over the same bytes
     - ordered and unordered indexed accesses sharing bytes, repeated indices of ordered stores
     - run, seed 331 in CI and seed 332 in ``make soak``
   * - ``stress_mem_chain``
     - 120 random rounds (SEW 8 to 64, LMUL 1 or 2, random ``vl``) of an element-wise load, ``vadd``, ``vxor``, ``vsub`` or ``vmul`` on the loaded group, element-wise stores of the result and of the loaded group, and an immediate read back, with resumed page faults and backpressure
     - long element-wise mixes with chaining, segment fault-only-first trim
     - run, seed 341 in CI and seeds 342 and 343 in ``make soak``
   * - ``index_ring_behind_store``
     - An LMUL=8 ``vfdiv.vv`` at e32, a ``vse32.v`` of one register of its result, then two ``vluxei64.v`` at e8 whose index groups fill all sixteen index buffer slots each
     - index reads of younger loads while an older store's data reads wait on a slow producer
     - run
   * - ``random_robust``, ``random_robust_reset``
     - One random stream that draws every bad input of the requirements' robustness list among ordinary instructions of every class, with page faults, AXI errors, stray flushes and random drains. ``random_robust_reset`` also asserts reset at random points of two segments (see Robustness stream)
     - one per item of the robustness list: illegal instruction (reserved encoding, EEW and LMUL, overlap), configuration edge (``vill``, ``vl`` = 0, ``vstart`` at or past ``vl``), NaN and boxing, subnormal input (every width and widening), misaligned element, translation fault (element 0, later element, fault-only-first trim), AXI error (SLVERR and DECERR on reads and writes, record read back)
     - run, seeds 401 and 402
   * - ``fast_slot_reuse``
     - Eight rounds at e32 m8 of ``vfdiv.vv``, a ``vfadd.vv`` on its result, three ``vle32.v`` (two of them unaligned) whose lane writes wait for the divide chain, a ``vse32.v`` of the sum, ``vlse32.v`` and a read back of the stored bytes, with the AXI model answering every read in one cycle. The test counts read slots taken again in the cycle after their release and sent within three cycles of it, and fails if there are none
     - a read slot recycled while the buffer entry of its last group is read, at the shortest memory latency
     - run, seed 351: 1,174 slots taken again in the cycle after their release, 1 of them sent within three cycles
   * - ``masked_fault_inactive``
     - Masked ``vle32.v`` and ``vse32.v`` of 32 elements across a page boundary, with every element on the faulting page masked off: twice with the masked-off elements first and active ones on the next page, twice with the active elements first and none after the boundary. None may trap (vector extension 1.0, section 7.4), and the test fails on any trap
     - masked-off elements on a faulting page, with and without an active element after them
     - run, seed 352
   * - ``perf_strided_load``, ``perf_indexed_load``, ``perf_strided_store``, ``perf_indexed_store``
     - Rates of strided and indexed accesses (see Measurements)
     - DR-11
     - run, measured
   * - ``spike_saxpy``, ``spike_intmask``, ``spike_intmul``, ``spike_fdiv_cvt``, ``spike_memory``, ``spike_permute``
     - RV64GCV programs run on Spike, their vector stream replayed into the block
     - whole programs
     - see Spike comparison
   * - ``bf16_shapes``
     - The four BF16 instructions at LMUL 1/4 to 4 with a tail, masked and unmasked, each shape in its own rounding mode, results stored and ``fflags`` read
     - every BF16 instruction at every legal LMUL
     - run, seed 601
   * - ``bf16_vstart``
     - BF16 consumers behind ``vle16`` loads that fault at elements 20 and 5 and are resumed, then each instruction started at ``vstart`` 3 to 31
     - ``vstart`` resume next to a trapping load
     - run, seed 602
   * - ``bf16_subnormal``
     - BF16 subnormal products and widenings into small FP32 accumulators in all five rounding modes, narrowed back, flags read
     - BF16 subnormals feeding an FP32 accumulator
     - run, seed 603
   * - ``bf16_nan``
     - Signaling and quiet NaNs in each BF16 operand and accumulator, infinity times zero
     - signaling NaNs
     - run, seed 604
   * - ``dr15_bf16_unboxed``
     - ``vfwmaccbf16.vf v8,fa0,v4`` with ``fa0`` = 0xFFFFFFFF_3F800000 and four other boxed or unboxed scalars, v4 all 0x3F80 or 0x4180, v8 zero
     - DR-15
     - run, seed 605
   * - ``bf16_narrow_limits``
     - ``vfncvtbf16.f.f.w`` of FP32 values at the overflow threshold, at ties and in the subnormal range in all five modes, masked and unmasked
     - narrowing overflow and underflow
     - run, seed 606
   * - ``bf16_illegal``
     - Each BF16 instruction at SEW 8, 32 and 64, at LMUL 8, misaligned, with illegal overlaps, masked into v0, with ``frm`` 5 and 7, and under ``vill``
     - reserved BF16 shapes
     - run, seed 607
   * - ``dr18_bf16_overlap``
     - ``vfwmaccbf16.vv v8,v1,v9`` at e16 m1 after ``vle16.v v9``, and the ``.vf``, ``vfwcvtbf16`` and LMUL 2 forms of the overlap in the highest-numbered register
     - DR-18
     - run, seed 608
   * - ``bf16_chain``
     - ``vfwmaccbf16`` and ``vfwcvtbf16`` chained on ``vle16`` producers at LMUL 1 and 4 in the measurement setting
     - chaining on a load
     - run, seed 609
   * - ``random_bf16``
     - 300 random instructions: the four BF16 forms, ``vle16`` and ``vse16``, other loads and stores, FP operations, ``frm`` changes and unboxed scalars
     - mixed BF16 streams
     - run, seeds 610 and 611
   * - ``perf_sgemm_bf16``, ``spike_bf16``
     - The BF16 SGEMM loop (see Measurements) and the BF16 Spike program
     - budget, whole program
     - run
   * - ``zvbb_shapes``
     - Every Zvbb and Zvbc instruction and form at SEW 8 to 64 and LMUL 1 to 8 (``vwsll`` to 4, ``vclmul`` and ``vclmulh`` at SEW 64), unmasked and masked, with a tail, each result stored
     - every new instruction at every legal SEW and LMUL
     - run, seed 801
   * - ``zvbb_fractional``
     - The Zvbb forms at LMUL 1/8 to 1/2, ``vwsll`` widening into one register
     - fractional LMUL
     - run, seed 802
   * - ``zvbb_amounts``
     - ``vrol.vx``, ``vror.vx`` and ``vwsll.vx`` with amounts SEW-1, SEW, SEW+1, 2*SEW-1, 2*SEW, 63, 64 and -1, amounts from memory up to 255, every ``vror.vi`` immediate 0 to 63, and ``vclz``, ``vctz`` and ``vcpop.v`` of zero, all ones and single bits
     - amounts at and past SEW, immediate bit 5, counts of zero
     - run, seed 803
   * - ``zvbb_vstart``
     - Zvbb and Zvbc consumers behind ``vle32`` and ``vle64`` loads that fault at elements 5 and 3 and are resumed, then each instruction started at ``vstart`` 3 to 31
     - ``vstart`` resume next to a trapping load
     - run, seed 804
   * - ``zvbb_vl0``
     - Every form at ``vl`` = 0, and with ``vstart`` equal to and past ``vl``
     - ``vl`` = 0 and ``vstart`` at or past ``vl``
     - run, seed 805
   * - ``zvbc_illegal``
     - ``vclmul`` and ``vclmulh`` at SEW 8, 16 and 32, ``vwsll`` at SEW 64 and LMUL 8, each illegal ``vwsll`` overlap (source in the low half of ``vd``, a fractional source), misaligned groups, masked writes of v0 and ``vill``, with legal instructions between them
     - reserved Zvbb and Zvbc shapes
     - run, seed 806
   * - ``zvbb_wide_overlap``
     - ``vwsll.vv v30, v31, v29`` at e8 m1, and the legal overlap of ``vs2`` or ``vs1`` in the upper half of ``vd`` at LMUL 1, 2 and 4
     - the legal widening overlap in the highest-numbered register
     - run, seed 807
   * - ``zvbb_eew_source``
     - ``vle8.v v4`` then ``vrev8.v v8, v4`` at e32, and Zvbb and Zvbc sources last written at EEW 8, 16 and 32 or by ``vl1re8.v``, back to back
     - sources of another layout tag
     - run, seed 808
   * - ``random_zvbb``
     - 400 random instructions: every Zvbb and Zvbc form, configuration changes over every SEW and LMUL, ``vstart`` writes, integer instructions, loads and stores
     - mixed Zvbb and Zvbc streams
     - run, seeds 809 and 810
   * - ``crypto_kat_aes``
     - The known-answer programs of the crypto model test for AES-128, AES-192 and AES-256: encryption and decryption in ``.vv`` and ``.vs`` form, and counter mode at LMUL 1 to 8 (see Crypto known answers)
     - Zvkned, whole algorithms
     - seed 701
   * - ``crypto_kat_sha256``, ``crypto_kat_sha512``, ``crypto_kat_sm3``
     - Every generated message hashed with ``vsha2ms``, ``vsha2ch`` and ``vsha2cl`` at e32 and e64, or with ``vsm3me`` and ``vsm3c``
     - Zvknhb, Zvksh, whole algorithms
     - seeds 702 to 704
   * - ``crypto_kat_sm4``, ``crypto_kat_gcm``
     - SM4 with ``vsm4k`` key expansion, encryption with ``vsm4r.vs`` and decryption with ``vsm4r.vv``. An AES-128-GCM ciphertext and tag with ``vghsh`` and ``vgmul``, under random latency and backpressure
     - Zvksed, Zvkg, whole algorithms
     - seeds 705 and 706
   * - ``dr19_crypto_key_load``
     - ``vl1re8.v v2`` then ``vaesz.vs v8,v2`` in the next issue cycle at e32 m4, with ``vaesem.vs`` and ``vsm4r.vs`` keys loaded the same way, then once more under random memory latency
     - DR-19
     - seed 707
   * - ``dr20_crypto_key_unaligned``
     - ``vaesem.vs v16,v1`` and the other ``.vs`` forms with keys in odd registers (v1 to v31) at LMUL 4 and 8
     - DR-20
     - seed 708
   * - ``crypto_lmul8``, ``crypto_fractional``
     - Every element-group form at e32 m8 (and the SHA-2 forms at e64 m8), and every form at e32 mf2 with ``vl`` of one and two element groups
     - register group sizes
     - seeds 709 and 710
   * - ``crypto_vd_source``
     - ``vd`` equal to ``vs2`` in each ``vaes*.vv``, ``vsm4r.vv``, ``vgmul.vv``, ``vaeskf1``, ``vaeskf2`` and ``vsm4k``, and equal to ``vs1`` or to both sources in ``vghsh.vv`` and to ``vs1`` in ``vsm3me.vv``, at LMUL 1 and 2
     - destination as a source
     - seed 711
   * - ``crypto_key_vle8``
     - ``.vs`` keys last written by ``vle8.v``, ``vle16.v`` and ``vle64.v``, so their layout tag is not EEW 32
     - key reshuffle
     - seed 712
   * - ``crypto_round_range``
     - ``vaeskf1``, ``vaeskf2``, ``vsm4k`` and ``vsm3c`` at round numbers 0, 1, 10, 11, 14, 15, 16 and 31
     - out-of-range round numbers
     - seed 713
   * - ``crypto_sha_mixed``
     - SHA-512 at e64 m2 and SHA-256 at e32 m1 alternating on neighbouring registers
     - both SHA-2 widths
     - seed 714
   * - ``crypto_vl0``
     - Every form at ``vl`` = 0, one with ``vstart`` = 4, and ``vsha2ch`` at e64
     - ``vl`` = 0
     - seed 715
   * - ``crypto_vstart``
     - Crypto consumers behind a ``vle32.v`` that faults at element 16 and is resumed, then every form at e32 m8 started at a random nonzero multiple of EGS
     - ``vstart`` resume next to a trapping load
     - seeds 716 and 717
   * - ``crypto_trap_window``
     - Four loads that take page or access faults, each followed by 24 crypto instructions issued back to back, which are discarded and issued again
     - trap and discard with crypto work in the window
     - seeds 718 and 719
   * - ``crypto_reset_mid``
     - Reset while the lanes' raw write port carries a crypto result, then a clean crypto stream presented from reset
     - reset in the middle of a crypto instruction
     - seeds 720 and 721
   * - ``crypto_illegal_vm0``, ``crypto_illegal_sew``, ``crypto_illegal_sha_sew``, ``crypto_illegal_vl_egs``, ``crypto_illegal_vstart_egs``, ``crypto_illegal_vs_overlap``, ``crypto_illegal_sha2_overlap``, ``crypto_illegal_sm3_overlap``, ``crypto_illegal_unused``
     - One reserved case each, for every form it applies to: ``vm`` = 0, SEW 8, 16 and 64 outside SHA-2, SEW 8 and 16 for SHA-2, ``vl`` and ``vstart`` not a multiple of EGS, a ``.vs`` key inside the ``vd`` group, ``vsha2*`` with ``vd`` on ``vs1`` or ``vs2``, ``vsm3*`` with ``vd`` on ``vs2``, and unused OP-VE encodings (unused ``funct6``, unused ``vs1`` codes of the ``vaes*`` space, ``vaesz`` in the ``.vv`` space, ``vgmul`` in the ``.vs`` space, other ``funct3``). The test fails if the crypto model finds one of its words legal
     - every reserved case raises illegal instruction
     - seeds 722 to 730
   * - ``crypto_lmul_sweep``
     - Every element-group form at e32 with LMUL 1/2, 1, 2, 4 and 8, and the SHA-2 forms also at e64 with LMUL 1 to 8, each at VLMAX and at a shorter ``vl`` in whole element groups, with the whole destination group stored after every instruction. The test fails unless every form is accepted at the issue port with the OP-VE major opcode (1110111) and reported done
     - every form at every LMUL, DR-22
     - seed 735
   * - ``crypto_not_aligned``
     - ``vd``, ``vs2`` (where it is a group) or ``vs1`` (``vghsh``, ``vsha2*``, ``vsm3me``) off its LMUL alignment, one operand at a time, in every form at e32 LMUL 2, 4 and 8 and in the SHA-2 forms at e64. Every word must be reported illegal, no bank write or AXI request may happen while they run, and the register dumps before and after them must be identical
     - misaligned register groups raise illegal instruction
     - seed 736
   * - ``crypto_zvkt``
     - One stream run twice from reset in the measurement setting, with other register contents, memory data, round keys and data scalars: every element-group form, every Zvbb and Zvbc instruction, and base instructions of the Zvkt list (add, logic, shift, multiply, compares, mask logic, moves, ``vrgather`` with fixed indices, slides by a fixed amount) with one load and one store. The cycle of every issue, report, lane bank write and AXI AR, AW and W handshake, counted from the first issue, must be the same in both runs (see the crypto document, Top-level tests)
     - Zvkt
     - seeds 737 and 738
   * - ``perf_crypto_aesem``, ``perf_crypto_aes_ctr``, ``perf_crypto_sha256``, ``perf_crypto_ghash``
     - Crypto rates (see Measurements)
     - crypto performance target
     - seeds 731 to 734
   * - ``issue_ready_window_full``
     - 40 independent ``vfadd.vv`` at e32 m8 issued back to back with ``issue_valid_i`` held across every fall of ``issue_ready_o``, then random e32 m8 FP and integer streams that fill the window again and again. The test fails if the stream never met a full block
     - DR-14
     - run, seeds 501 and 502
   * - ``issue_ready_holds``
     - The full-window stream with every dispatch hold in it: ``csrw vxrm``, fault-only-first loads (one trims ``vl``), ``fflags``, ``vxsat``, ``vcsr`` and ``fcsr`` accesses, back-to-back ``vsetvl*``, every scalar-result instruction, a reshuffle, and an illegal instruction and a translation fault with flush and resume
     - DR-14 with each hold
     - run, seeds 503 and 504
   * - ``chain_wb_delay``
     - ``vfmul.vv`` then a dependent ``vfadd.vv`` at e32 m8, with integer, FP and load work on v0 to v7 whose writes meet the producer's in the banks. The test prints how many producer writes were delayed and the largest lag of a waiting consumer group
     - DR-16, a reader never sees an old word
     - run, seeds 505 to 507
   * - ``chain_hazards``
     - At e32 in the measurement setting: ``vse32.v v8`` chained on ``vfmul.vv v8`` at LMUL 8, ``vfmul.vv v8`` followed by a younger ``vadd.vv v8``, ``vfadd.vv v8`` or ``vle32.v v8`` (the load behind a ``vfdiv.vv`` that holds the FMA back) and then a reader of ``v8``, ``vadd.vv v8`` and ``vxor.vv v8`` behind an FMA and a store reading ``v8``, ``vslidedown.vi`` and ``vrgather.vv`` readers of an FMA result, and 16 dependent chains of ``vfmul.vv``, ``vfadd.vv``, ``vadd.vv`` and ``vse32.v`` at LMUL 1 with ``vl`` of 1 to 8. Every lane must write a twice-written word twice before its reader leaves, and the registers and stored bytes are compared with the model. The test prints the cycles from the first writeback grant of ``v8`` word 0 to the first store data request that reads it, and the same for the cross-lane reads and the first short chain
     - a store, cross-lane and short-``vl`` consumer at the write report boundary, write-after-write from a faster path, write-after-read behind a store
     - run, seed 510: the store data request left 2 cycles after the grant
   * - ``v0_war_turnaround``, ``v0_war_masked_load``
     - A masked ``vdiv.vv`` and a masked load, each followed by ``vmflt.vf v0,...``, beside the same streams unmasked. The v0 writer must start within the divide's fixed latency (18 cycles at e32) and within the 30-cycle AXI latency of the load's first read
     - write-after-read on v0 (top-level mutant M81)
     - run, seeds 508 and 509

Every top-level test also checks that each accepted tag is reported exactly
once and in program order, with no report for a tag that was never accepted.

Crypto known answers
~~~~~~~~~~~~~~~~~~~~

The known-answer tests reuse the programs of the crypto model test
(``dv/unit/ref_crypto/ref_crypto_kat_tb.sv``), which is instantiated in
``tb_top``. ``run_top.sh`` runs ``dv/tests/cases/crypto/gen_crypto_kat.py``
with seed 1 into ``build/tb/kat`` before the tests and passes the folder with
``+kat_dir``. Each program runs three times:

1. On the model test's own model, where its words and starting memory are
   captured and its outputs compared with the generator's files.
2. Through the core model into the block, from the captured memory, with the
   usual report checking and register and memory comparison against
   ``tb_top``'s model.
3. On the model test again, which now takes the block's memory instead of
   running and compares it with the generator's files.

A missing or unreadable known-answer file fails the test.

Robustness stream
~~~~~~~~~~~~~~~~~

The requirements list the bad inputs on which the block must never hang or
corrupt state. ``random_robust`` draws all of them in one stream, in
``dv/tb/spw_robust_tests.svh`` with the generator functions at the end of
``dv/tb/spw_tb_pkg.sv``. The test runs six segments of 50 slots. Each slot
holds one bad input (45%) or one ordinary instruction (55%).
An ordinary instruction is a configuration change or CSR access, an integer
ALU, FP, memory, strided, indexed or segment, divide and conversion, multiply
and fixed-point, or permute and reduction instruction from the generators of
the other random tests, so every class runs at every SEW and LMUL that the
configuration changes reach. Each segment ends with ``csrrwi vstart, 0`` and a
checkpoint. The testbench then drains, compares the registers, every written
byte, ``store_count_o`` and ``err_irq_o`` with the model, reads
``spwerraddr`` and ``spwerrinfo`` back through the stream and clears the
record seven times in ten.

.. list-table:: Bad inputs and how the stream draws them
   :header-rows: 1

   * - Item
     - Drawn as
   * - Reserved encodings
     - Random OP-V words (any ``funct6``, ``vm``, register fields and minor opcode but OPCFG), loads and stores with ``mew`` set, reserved ``lumop`` and ``sumop`` values, a unit-stride store with the fault-only-first code, whole-register accesses with 3, 5, 6 or 7 fields, a width or a mask, mask accesses that are wide, masked or segmented, and masked forms of ``vmv.x.s``, ``vcompress``, ``vmv<nr>r.v`` and the mask logicals
   * - Illegal EEW and LMUL combinations
     - A ``vsetvli`` and then a unit-stride, strided or fault-only-first access with a data EMUL above 8, a segment group above eight registers, an index EMUL above 8, widening at LMUL 8, FP widening and any narrowing at SEW 64, narrowing at LMUL 8, an extension whose source EEW would be below 8, ``vrgatherei16`` at e8 m8, FP at SEW 8, or a register group not aligned to LMUL
   * - Illegal source and destination overlaps
     - A widening destination over the lowest part of a source, a narrowing destination over the upper half of its source, masked writes over v0 (arithmetic, a masked load, ``vadc``, ``vmerge``, ``vsbc``), ``vslideup``, ``vslide1up``, ``vrgather``, ``vcompress``, ``viota`` and ``vmsbf`` over their sources, a mask destination inside a source group above its base, and indexed loads over their index
   * - ``vill``
     - ``vsetvl`` with LMUL encoding 100, SEW 128 and above, a reserved upper bit, a fractional LMUL below SEW/ELEN or ``vill`` set, or ``vsetvli``/``vsetivli`` with a reserved immediate bit, then one to four instructions (vector instructions and ``vmv.x.s``, which are illegal, whole-register accesses and moves and CSR reads, which are not), then a valid ``vsetvli``
   * - ``vl`` = 0
     - ``vsetvli`` or ``vsetivli`` with an AVL of 0 at a random shape, then one to four instructions of every kind, loads, stores, fault-only-first, scalar and whole-register moves included
   * - ``vstart`` at or past ``vl``
     - ``csrrwi`` or ``csrrw`` of ``vstart`` to ``vl`` plus 0 to 7, or to a value from VLMAX to 511, then one instruction of any class
   * - Signaling NaNs and improperly boxed ``.vf`` scalars
     - ``.vf`` and ``.wf`` forms of add, compare, FMA and widening operations, ``vfmerge``, ``vfmv.v.f``, ``vfslide1*`` and ``vfmv.s.f`` with a scalar that is a signaling NaN or a subnormal, boxed correctly, with random upper bits, or an FP16 value boxed as FP32
   * - Subnormals in every format, widening inputs included
     - Two ``vle`` of a page per FP width in which four values in ten are subnormal and two are signaling NaNs, then FP arithmetic, compares, square root, estimates, conversions, widening arithmetic and conversions and reductions on the two loaded groups
   * - Misaligned element addresses
     - Unit-stride loads and stores, segment loads and whole-register loads with a misaligned base, strided accesses whose stride is not a multiple of the element size, and indexed accesses with one odd offset
   * - Page faults at any element
     - A page or access fault (one in five for stores only) on a page of the data area, met at a random element by a unit-stride, strided, segment (fault in a random field), whole-register, mask or indexed access, or by a fault-only-first load, single or segment, that trims ``vl``. The generator's memory instructions meet the same faults and one more random fault per segment
   * - SLVERR and DECERR
     - Three segments in four begin with one erroring 32-byte block on a page of its own and one access that meets it exactly once: a unit-stride load over it, a strided load or store with one element in it, a unit-stride store inside it, or an indexed load with one element in it. Successive blocks give SLVERR to a load, DECERR to a load, SLVERR to a store and DECERR to a store, in turn. The rest of the segment runs behind the access

The access that meets the error block is the first of its segment, so no
trap can discard it, and the error pages lie 4 MiB above the data area, out
of reach of every other access of the stream. The first error of the record
is therefore defined. The record is compared in full. The AXI model tells the
reference model the response of each erroring byte through the memory
callback's ``error_resp``, so ``spwerrinfo`` carries SLVERR or DECERR in
both. A record that was not cleared meets the next segment's error, which
sets the overflow bit in both.

Two processes run beside the stream. The core model pulses ``flush_i`` in the
cycle of every trap report and at random cycles outside traps (1% to 4% of
cycles), both of which the block must ignore. ``drain_req_i`` rises and falls
at random, three cycles in ten on average, with the checks of
``stress_drain_elem`` on every acknowledge. The timing draws come from a
generator of their own, so a design change never changes the stream.

``random_robust_reset`` runs the same stream and asserts reset between
clock edges in two of the first five segments, once the core model has
issued up to a random position, for 1 to 5 cycles. The model then restarts
from the memory the block left, and the next segment, which loads every
register first, is presented while reset is still asserted.

Design-review findings
~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Finding
     - Test
     - Status
   * - DR-01
     - ``dr01_reshuffle``: ``vmseq.vx v0`` at e8, then ``vsetivli`` e64 and ``vmv.x.s`` of v0, a masked ``vle32`` after a whole-register restore of v0, and layout changes between the integer and FMA streams on one register
     - run. The indexed-load form is not yet runnable.
   * - DR-02
     - ``dr02_single_b``: single-register SGEMM with backpressure, the accumulators must see each iteration's B row
     - run
   * - DR-03
     - ``dr03_word_progress``: ``vfmacc.vv`` at m8 then ``vfadd.vv`` at m4 reading the producer's upper half, and narrowing shifts of a wide producer
     - run. The slide form is not yet runnable.
   * - DR-04
     - ``dr04_mask_accumulate``: ``vmflt.vf v0`` at e32 m8, then a masked add, mask logicals and ``vsm.v``
     - run. The ``vcpop.m`` form is not yet runnable.
   * - DR-05
     - ``dr05_flag_order``: long FMA raising overflow, then ``csrwi fflags, 0`` and reads of ``fflags`` and ``fcsr``
     - run. The ``vfdiv`` and ``vsadd`` forms are ``dr05_vfdiv_flags`` and ``vxsat_order``, which run as well.
   * - DR-06
     - ``dr06_slow_translation``: LMUL=8 loads across pages with a 40-cycle TLB, so lane writes must start before the report
     - run. The ``vluxei32`` and ``vloxei32`` forms over 128 pages (``dr06_indexed``) also run.
   * - DR-07
     - ``dr07_flush``: flush pulsed in the trap report's own cycle and at random other times, forwarded CSR writes behind illegal instructions
     - run
   * - DR-08
     - ``dr08_effective_length``: ``vl8re8.v`` at ``vl`` = 4 faulting at byte 300 and resumed, ``vmv2r.v``, ``vmv.x.s`` and ``vfmv.f.s`` at ``vl`` = 0
     - run
   * - DR-09
     - ``perf_sgemm`` and ``perf_sgemm_wide``
     - run, measured
   * - DR-10
     - ``perf_copy``
     - run, measured
   * - DR-11
     - ``perf_strided_load``, ``perf_indexed_load``, ``perf_strided_store`` and ``perf_indexed_store``
     - run, measured. The loads and the stores meet their targets (see Measurements)
   * - DR-12
     - ``dr12_lmul8_banks``: back-to-back LMUL=8 ``vfmacc.vv`` on v0, v8, v16 and v24, FMA micro-ops per cycle
     - run, measured without a target
   * - DR-13
     - ``dr13_unreported``: reports held back while the core model would issue 40, at most 32 may be accepted, then steady issue
     - run
   * - R2-1
     - ``widening_overlap``: ``vwadd.vv v8,v9,v10`` class of cases, a partly written destination overlapping a source of another width (here ``vfwmacc.vv v14,v15,v16``)
     - run
   * - R2-2
     - ``indexed_self_overlap``: ``vluxei32.v v8,(a0),v8`` at e8 faulting at element 5 and resumed, which must read its remaining indices correctly
     - run
   * - R2-3
     - ``ordered_store``: ``vsoxei32.v`` writing data to one block and a flag to another, with the AXI model completing writes out of order, where the flag must never land first
     - run. The ordering-model tests ``model_ordered_store`` and ``model_ordered_load`` pass as well
   * - R2-4
     - Two loads of one block with another agent's write between their returns (``test-lsu``, ``model_same_block_loads``)
     - run
   * - R2-5
     - Operand reads of a later micro-op completing before an earlier one's under bank contention, followed by a load that overwrites the earlier word (``test-sequencer`` random streams with lane skew, ``make formal``)
     - run
   * - R2-6
     - ``perf_copy`` with load writes and store reads on separate lane ports
     - run, measured

Measurements
------------

The measurement tests set the AXI model to a fixed 30-cycle latency without
backpressure, the TLB model to 2 cycles, and the core model to issue every
cycle with up to 32 unreported instructions. Besides the ports, they read
the sequencer's micro-op outputs (``u_vpu.fma_uop_valid``, ``u_vpu.fpu_uop_valid``,
``u_vpu.int_uop_valid`` and their micro-ops), the LSU read requests
(``u_vpu.lsu_rd_valid`` and ``u_vpu.lsu_rd``), the raw lane reads of the LSU
and the permute unit (``u_vpu.lane_lsu_rd`` and ``u_vpu.lane_xln_rd`` with
their valid bits), ``u_vpu.lane_xln_wr_valid``
and the write port of each lane's register file (``wr_en_i`` and
``wr_row_i`` of ``u_vpu.g_lane[n].u_lane.u_vrf``). Each prints a
``PERF`` line with its figure, its target and ``met``, ``MISS`` or
``reported``. A miss is also a mismatch, so the test fails on it. A test
that misses its target on the current design stays in the list and is
entered in the known-failure list with the figure. The figures without a
target (``perf_sgemm_single`` and ``dr12_lmul8_banks``) are only reported.

.. list-table::
   :header-rows: 1

   * - Test
     - Stream
     - Figure
     - Target
   * - ``perf_sgemm``
     - e32, LMUL=1, 256 iterations of ``vle32`` into v8 and v9 alternately and eight ``vfmacc.vf``
     - FMA busy: cycles with ``fma_uop_valid`` over the cycles from the first to the last FMA micro-op
     - at least 90%
   * - ``perf_sgemm_wide``
     - e16, 256 iterations of ``vle16`` and eight ``vfwmacc.vf`` into FP32 accumulator pairs
     - FMA busy, as above
     - at least 85%
   * - ``perf_sgemm_bf16``
     - e16, 256 iterations of ``vle16`` into v8 and v9 alternately and eight ``vfwmaccbf16.vf`` into FP32 accumulator pairs
     - FMA busy, as above
     - at least 85%
   * - ``perf_sgemm_single``
     - As ``perf_sgemm`` with the B row always in v8
     - FMA busy, as above
     - none
   * - ``perf_chain``
     - e32, LMUL=8 ``vfmul.vv`` then a dependent ``vfadd.vv``
     - Cycles from the first writeback grant of ``v8`` word 0 (register word 16) in any lane to the first ``fpu_uop_valid``. The word must also be written to its bank before that micro-op
     - at most 2
   * - ``chain_paths``
     - e32, one producer for each lane write source and a dependent consumer in another stream: ``vfmul.vv`` then ``vfadd.vv``, ``vfadd.vv`` then ``vfmul.vv``, ``vle32.v`` then ``vfadd.vv``, all at LMUL=8 and reading word 16, and ``vadd.vv`` at LMUL=8 then ``vsub.vv`` at LMUL=1 reading ``v15`` (word 30)
     - For each pair, cycles from the first writeback grant of the word in any lane to the first micro-op that reads it, with the bank write before that micro-op
     - at most 2 for each pair
   * - ``chain_permute``
     - As ``chain_paths`` with a permute unit write: ``vslidedown.vi`` then ``vadd.vv`` at LMUL=8, reading word 16
     - As ``chain_paths``
     - at most 2
   * - ``perf_copy``
     - e32, LMUL=8, 64 pairs of ``vle32`` and ``vse32`` through v8
     - Bytes written over 32 times the cycles from the first AR handshake to the last W handshake
     - at least 80%

The crypto rate tests use the same setting. ``perf_crypto_aesem`` loads
every register at e32 so that no reshuffle runs, then issues one
``vaesem.vs v16,v1`` at e32 m8. It counts the cycles in which
``lane_xln_wr_valid`` is high. The instruction must write 16 EGs, and the
figure is 16 over the cycles from the first to the last of those writes. The
other three are measured from the issue of the first instruction of the
stream to the last report, divided by the number of blocks.

.. list-table::
   :header-rows: 1

   * - Test
     - Stream
     - Figure
     - Target
   * - ``perf_crypto_aesem``
     - One ``vaesem.vs`` at e32 m8, ``vl`` = 128
     - Destination EGs per cycle from the first to the last raw write
     - at least 90%
   * - ``perf_crypto_aes_ctr``
     - Eight passes at e32 m8 of ``vle32``, ``vaesz.vs``, nine ``vaesem.vs``, ``vaesef.vs``, ``vle32``, ``vxor.vv`` and ``vse32`` (256 blocks)
     - AES-128 counter mode, cycles per block
     - none
   * - ``perf_crypto_sha256``
     - Eight blocks at e32 m1 with 16 ``vsha2cl``, 16 ``vsha2ch`` and 12 ``vsha2ms`` each, and the constant loads, adds and merges between them
     - SHA-256, cycles per 64-byte block
     - none
   * - ``perf_crypto_ghash``
     - 64 dependent ``vghsh.vv`` at e32 m1
     - GHASH, cycles per block
     - none

The four access-rate tests give each of 128 elements at e32 and LMUL 8 its
own 64-byte stride, so every element is one AXI beat, and run eight such
instructions back to back. A load rate is the element count over the cycles
from the first AR handshake to the last R handshake, and a store rate the
element count over the cycles from the first AW handshake to the last W
handshake. The register dump runs after the measured window, and a window
whose beat count differs from the element count (1,024) is a mismatch.

.. list-table::
   :header-rows: 1

   * - Test
     - Stream
     - Target
   * - ``perf_strided_load``
     - ``vlse32.v`` with a 64-byte stride
     - at least 85% of one element per cycle
   * - ``perf_indexed_load``
     - ``vluxei32.v`` with offsets ``64 * i``
     - at least 85% of one element per cycle
   * - ``perf_strided_store``
     - ``vsse32.v`` with a 64-byte stride
     - at least 45% of one element per cycle
   * - ``perf_indexed_store``
     - ``vsuxei32.v`` with offsets ``64 * i``
     - at least 45% of one element per cycle

The architecture states about one element per cycle for these loads and
about half an element per cycle for the stores. The load threshold is 32
read slots over a round trip of about 33 cycles (0.94 elements per cycle)
less a margin for the first round trip of the stream. The store threshold is
16 write slots over about 31 cycles (0.52 elements per cycle) less the same
margin.

Note that the lanes never refuse a micro-op, so a cycle with
``fma_uop_valid`` is a cycle in which every lane's FMA accepts one.

The chaining figures count from the cycle in which a lane's register file has
the write of the watched word enabled (``wr_en_i`` of its bank with
``wr_row_i`` at its row), taking the earliest of the four lanes, to the
cycle in which a micro-op that reads the word leaves the sequencer. Every
lane must have written the word exactly once by then, and a reader in or
before the cycle of the first write is a mismatch. ``chain_paths`` and
``chain_permute`` first
brings ``v0``, ``v8``, ``v16`` and ``v24`` to the e32 layout, so that no
reshuffle writes a watched word, and compares the registers with the model
after every pair. The integer pair reads the producer's last register,
because both instructions run in the integer stream, whose first consumer
micro-op leaves only after the producer's last one and so would never wait
for the write of the producer's first word.

Spike comparison
----------------

RV64GCV programs in ``dv/tests/cases/spike`` are built with
``riscv64-unknown-elf-gcc`` (Debian package ``gcc-riscv64-unknown-elf``) and
run on Spike with ``--log-commits``. Spike comes from the PyPI package
``spike``, which carries the full simulator. It needs ``dtc`` from the Debian
package ``device-tree-compiler``. The programs run bare-metal from
``0x80000000`` and end through ``tohost``.

``run_top.sh`` builds each program and runs ``dv/sw/spike_trace.py`` on it,
the same script that the software reference flow uses (see the software flow
document). The trace holds every vector instruction, and every CSR
instruction on a CSR the core forwards, with the values of its ``rs1``,
``rs2`` and ``frs1`` registers at that point and the scalar register Spike
wrote, if any. It also holds the program's memory image, Spike's final vector
registers and the last value of every byte that a vector store wrote. The
test ``spike_NAME`` zeroes every register as Spike starts, preloads the image
at the same virtual addresses, replays the stream through the core model with
reordering across AXI IDs and checks:

* every report against the reference model, as in every other test;
* that every report is clean, because Spike completed every instruction;
* every scalar result against the register Spike wrote;
* every final vector register and every stored byte against Spike's.

The test ``spike_trace`` replays the trace named by ``+trace=FILE``. The
software reference flow runs its own programs through it.

Six programs are in the list. ``saxpy.S`` is a strip-mined FP32 SAXPY followed
by FP16 products accumulated into FP32 with the widening forms, a compare, a
merge and the scalar moves. ``intmask.S`` covers byte and halfword integer
work: compares into v0, masked adds, ``vid``, mask logicals, ``vsm.v`` and
``vlm.v``, widening, narrowing and extension, whole-register moves and CSR
reads. The other four cover divide and conversion, multiply and fixed
point, permute, and the strided, indexed and segment accesses.

.. list-table::
   :header-rows: 1

   * - Test
     - Program content
   * - ``spike_fdiv_cvt``
     - ``vfdiv``, ``vfrdiv`` and ``vfsqrt`` in RNE and RDN, both estimates with a Newton step, FP16 and FP64 division of subnormals, and conversions in every direction including round-to-odd and the SEW 8 widening form
   * - ``spike_intmul``
     - Multiply, high halves, multiply-add, widening multiply-add, divide and remainder with zero and overflow cases, saturating and averaging arithmetic, scaling shifts and ``vnclip`` under every ``vxrm``, ``vxsat`` and ``vcsr`` reads
   * - ``spike_permute``
     - Slides, ``vslide1*``, ``vfslide1down``, gathers inside and past VLMAX, ``vrgatherei16``, ``vcompress``, ``viota``, ``vmsbf``, ``vmsif``, ``vmsof``, ``vcpop.m``, ``vfirst.m``, integer reductions and FP reductions on exact data
   * - ``spike_memory``
     - Strided loads and stores with positive, negative and zero strides, masked strided accesses, unordered and ordered indexed accesses, unit-stride, strided and indexed segment accesses (``vlsseg2e64.v`` with a negative stride, ``vloxseg3ei8.v``, ``vsoxseg3ei8.v``, ``vsuxseg2ei16.v``), and a single and a segment fault-only-first load that do not fault

The FP sums of ``spike_permute`` add small integers, so every order gives
the same result, because Spike adds ``vfredusum`` in element order and the
block in its tree order. The reference model agrees with Spike on all four
programs (``tb_sw_ref`` run on their traces).

Note that Spike refuses vector arithmetic with a nonzero ``vstart``, which the
specification allows, so the programs do not rely on it. Scalar stores that
vector loads later read are not replayed, so the programs keep their vector
input data in initialized sections.

Results
-------

The figures below come from ``make test-top`` on the current tree. That run
passed 188 of its 189 tests and the BFM self-test. ``chain_permute`` failed,
because it misses the chaining target, and it is in the known-failure list
(Known issues). Every other measurement meets its target. The test lines and
the closing count are printed by every run of ``make test-top``, so check
the log of your own run for the current state.

.. list-table:: Measurements
   :header-rows: 1

   * - Figure
     - Measured
     - Target
     - Verdict
   * - SGEMM ``vfmacc.vf`` FMA busy
     - 92.1%
     - at least 90%
     - met
   * - SGEMM ``vfwmacc.vf`` FMA busy
     - 96.1%
     - at least 85%
     - met
   * - SGEMM ``vfwmaccbf16.vf`` FMA busy (``perf_sgemm_bf16``)
     - 96.1%
     - at least 85%
     - met
   * - SGEMM single B register FMA busy
     - 58.7%
     - none
     - reported
   * - LMUL=8 ``vfmul.vv`` to ``vfadd.vv`` chaining (``perf_chain``)
     - 2 cycles
     - at most 2 cycles
     - met
   * - Chaining from each lane write source (``chain_paths``): FMA, FP add, load and integer
     - 2 cycles each
     - at most 2 cycles
     - met
   * - Chaining from a permute unit write (``chain_permute``, ``vslidedown.vi`` to ``vadd.vv``)
     - 19 cycles
     - at most 2 cycles
     - MISS
   * - LMUL=8 ``vle32`` and ``vse32`` copy
     - 80.9% of 32 bytes per cycle
     - at least 80%
     - met
   * - LMUL=8 ``vfmacc.vv`` FMA micro-ops per cycle (DR-12)
     - 56.5%
     - none
     - reported
   * - LMUL=8 ``vfmacc.vv`` with two accumulators, FMA busy at e16, e32 and e64 (``perf_fmacc_vv``)
     - 99.6% at each SEW
     - at least 90%
     - met
   * - v0 writer after a masked ``vdiv.vv`` at e32 (``v0_war_turnaround``)
     - 7 cycles
     - at most 18 cycles
     - met
   * - v0 writer after a masked load's first AR, m1 and m8 (``v0_war_masked_load``)
     - 5 cycles
     - at most 30 cycles
     - met
   * - Largest lag of a chained group under bank contention (``chain_wb_delay``)
     - 2 cycles, with 19 to 22 producer groups delayed
     - none
     - reported

.. list-table:: Access rates
   :header-rows: 1

   * - Test
     - Measured
     - Target
     - Verdict
   * - ``perf_strided_load``
     - 91.8%
     - at least 85%
     - met
   * - ``perf_indexed_load``
     - 91.8%
     - at least 85%
     - met
   * - ``perf_strided_store``
     - 46.3%
     - at least 45%
     - met
   * - ``perf_indexed_store``
     - 46.3%
     - at least 45%
     - met

Together the two seeds of ``random_robust`` in the list hit every bin of its
cover points. Seed 402 alone misses DECERR on a write, because it draws only
three error accesses.

Checks that fail on a miss
~~~~~~~~~~~~~~~~~~~~~~~~~~

A measurement that misses its target, or a test whose final register dump is
not compared, fails its test (Measurements, How the checking works). The
failing side was shown on a copy of the tree under ``build/``, with
deliberate test bugs that exist only in that copy:

.. list-table::
   :header-rows: 1

   * - Deliberate test bug in the copy
     - Run
     - Result
   * - Strided-load threshold raised from 85% to 95%, above the measured 91.8%
     - ``perf_strided_load`` seed 96
     - ``PERF strided_load_e32_rate 91.8 % of one element per cycle target >= 95.0 MISS``, then the mismatch and ``TEST FAILED perf_strided_load: 1 mismatches``
   * - ``add_dump`` removed from ``smoke``
     - ``smoke`` seed 1
     - ``no register dump was compared, and the test gives no reason``, and ``TEST FAILED smoke: 1 mismatches``
   * - LSU testbench copy-rate threshold raised from 80% to 95%
     - ``make test-lsu``
     - ``copy rate 0.916 below 0.95``, ``test copy_rate: FAIL``, and the testbench ended with ``61 passed, 1 failed``
   * - The skip of a two-layout case removed from the permute testbench
     - ``make test-permute PERMUTE_COUNT=400``
     - 21 cases failed with ``the case ended without a verdict``, and the testbench ended with ``376 passed, 21 failed``
   * - Sequencer testbench lane model writing each word to its bank 4 cycles after the ``write_done``
     - ``make test-sequencer``
     - ``chaining`` read a latency of -2 cycles and failed with ``read #1 (vfadd.vv v0,v8,v8 m8) lane 0 read word 16 from #-1, expected #0``, and the testbench ended with ``5 passed, 16 failed``

The ``copy_rate`` case of the LSU testbench fails below 80% in the same
way.

Run time
~~~~~~~~

The tests run on the coverage build, which is compiled at ``-O1`` except the
initial blocks of ``tb_top`` (see Test groups) at ``-O0``. In the clean-clone
``.ci/run`` of the tree before the test groups were split (README, Measured
results), the build took 1,331 s, the 136 top-level tests 109 s on eight
jobs, and the longest test ``stress_drain_elem`` seed 321 110 s. The build
then set the length of CI, because one generated file of 33 MB held every
test task as one coroutine and was compiled alone at ``-O0``.

The table gives cold builds of ``make tb-top`` with ``JOBS=3`` and without
``ccache`` (``CCACHE_DISABLE=1 JOBS=3 make tb-top`` from an empty
``build/tb``), taken with ``/usr/bin/time -v`` on the shared 8-core machine
at a load of 12 to 19. The wall-clock time follows that load, so the CPU
time (user and system) compares better. Peak memory is the largest
resident size of one process.

.. list-table:: Coverage build of ``tb_top`` at ``JOBS=3``
   :header-rows: 1

   * - Structure
     - Wall clock
     - CPU
     - Peak memory
     - Largest test file
   * - Every test task in one initial block
     - 965 s
     - 1,417 s
     - 3.7 GiB (gcc on the test file)
     - 33 MB, 329 s of CPU at ``-O0`` when compiled alone
   * - One initial block per test group, first build
     - 1,165 s
     - 1,324 s
     - 1.9 GiB (Verilator)
     - 8.6 MB
   * - One initial block per test group, as committed
     - 870 s
     - 1,318 s
     - 1.9 GiB (Verilator)
     - 8.6 MB, 46 s of CPU at ``-O0``

The two grouped builds differ only in the order of the includes in
``tb_top.sv``. In the committed build, Verilator took 195 s of CPU, the 425
compiles 1,115 s, and the eight test-group files 149 s together. A build
with ``-j8`` has not been measured on the split structure.

Compiled alone at ``-O1``, the largest test-group file took 260 s of CPU
against 46 s at ``-O0``, so the test groups stay at ``-O0``. Verilator with
``--verilate-jobs 2`` wrote exactly the same C++ in 178 s (172 s of CPU)
against 214 s (195 s of CPU) in the committed build, at a different load.
It was not adopted.

On the committed build, ``JOBS=3 bash dv/tb/run_top.sh build/tb`` ended
with 137 passed and 0 failed (136 tests and the BFM self-test), and the log
of every one of the 136 tests was identical to its log on the one-block
build. ``make coverage`` gave the same report (99.7% of lines, 98.1% of
branches, 110 of 110 cover points), and ``make test-sw`` passed 7 of 7.
After ``random_mixed`` seed 9143 joined the list, the same command printed
it as a known failure and ended with 137 passed and 0 failed, and
``make coverage`` on its 137 data files gave the same figures.

Verilator's ``no_inline`` control-file command with ``-task`` stops with
``Unsupported: no_inline for tasks`` in version 5.052. The
``/*verilator no_inline_task*/`` metacomment is accepted, but every test
task that reads or writes a module variable then stops with ``IMPURE``, and
Verilator's manual warns that a simulation with that warning waived may
differ from other simulators. Neither was used.

Soak
----

``make soak`` runs the seeded random and stress tests of the test list over
fresh seeds, outside CI, to find the failures that the fixed seeds miss. It
takes every ``random_*`` and ``stress_*`` name of
``dv/tests/cases/top_tests.txt`` except the three streams cut from failing
seeds (``random_mem32_vmadc``, ``random_mixed41_vfrsub`` and
``random_mixed42_vfwadd``), which run a fixed program whatever their seed.
Counting up from ``SOAK_BASE``, each test gets the next ``SOAK_COUNT`` seeds
(``SOAK_STRESS_COUNT`` for a stress test) that the list does not already hold
for it. ``SOAK_TESTS`` limits the run to the names given.

The soak also runs, first, the seeds of ``dv/tests/cases/soak_tests.txt``.
These are stress seeds taken out of the CI list to keep CI within its time,
because each takes 10 to 25 minutes on the coverage build. CI keeps at least
one seed of every test, so a seed moves there only when its test has another
in the CI list, and fresh seeds skip the seeds of both lists.

.. code-block:: sh

   make soak SOAK_BASE=5000 SOAK_COUNT=30 SOAK_STRESS_COUNT=4

The runs go seed by seed across the tests, the stress tests first in each
round, ``SOAK_JOBS`` (3) at a time at ``nice 19``. Each prints ``PASS`` or
``FAIL`` with its time as it ends, and the logs are in ``build/soak/logs``.
A run fails when it exits nonzero, crashes, prints no ``TEST PASSED`` line or
runs past ``SOAK_TIMEOUT`` (5,400 s). At the end every failure is printed as
``test:seed``, followed by the counts per test and a closing
``N runs, N failed`` line, and the target fails when any run failed. When a
soak seed fails, add it to the test list, and list it in
``dv/tests/cases/known_failures.txt`` until the design is fixed.

The soak builds its own ``tb_top`` in ``build/soak``, without coverage and
with the C++ at ``-O1`` (``SOAK_OPT``), and with its own main
(``dv/tb/soak_main.cpp``), which ends a run on a failed assertion exactly as
the coverage build does. The objects of the ``tb_top`` initial blocks, which
hold the test groups, are compiled at ``-O0`` as in the coverage build. When
every test task was still in one initial block, gcc had not finished that
file (22 MB in the soak build) after 18 CPU minutes at ``-O1``.

Build and run time
~~~~~~~~~~~~~~~~~~

The figures were taken on the shared 8-core machine at a load of 20 to 40,
while every test task was still in one initial block and with every build
and run at ``nice 19``, so the wall-clock times are long and only the CPU
times compare well.

.. list-table:: Soak build against the coverage build
   :header-rows: 1

   * - Step
     - Coverage build, ``-O0`` (``make tb-top``)
     - Soak build, ``-O1`` (``make soak``)
   * - Verilator
     - included in the build time
     - about 6.5 minutes
   * - Whole build
     - 1,167 s at one job, with most objects from the shared ``ccache``
     - about 80 minutes at 3 jobs, of which the C++ took about 70
   * - The single test-task file of the earlier build alone
     - not measured
     - 255 s of CPU at ``-O0``, more than 18 CPU minutes at ``-O1``
   * - ``random_int`` seed 11
     - 51.2 s of CPU
     - 6.3 s of CPU
   * - ``random_fp`` seed 21
     - 45.2 s of CPU
     - 8.0 s of CPU
   * - ``random_mem`` seed 31
     - 71.2 s of CPU
     - 13.4 s of CPU
   * - ``random_permute`` seed 221
     - 107.7 s of CPU
     - 10.3 s of CPU

A test runs 5 to 10 times faster on the soak build. A ``-O2`` build was not
measured.

Soak results
~~~~~~~~~~~~

The soak of the release tree ran 20 fresh seeds of every random test, three
of every stress test and the ten seeds of ``dv/tests/cases/soak_tests.txt``,
on the soak build at ``-O1`` with ``SOAK_JOBS=2``.

.. list-table:: Soak of the release tree
   :header-rows: 1

   * - Command
     - Runs
     - Failed
   * - ``make soak SOAK_BASE=8000 SOAK_COUNT=20 SOAK_STRESS_COUNT=3``
     - 265
     - 0

The soak of the current tree ran in three parts on one soak build at
``-O1``, each with ``SOAK_JOBS=2``. The first two also ran the ten seeds of
``dv/tests/cases/soak_tests.txt``. The third was limited with ``SOAK_TESTS``
to the thirteen random tests.

.. list-table:: Soak of the current tree
   :header-rows: 1

   * - Command
     - Fresh seeds
     - Runs
     - Failed
     - CPU time
   * - ``make soak SOAK_BASE=9000 SOAK_COUNT=30 SOAK_STRESS_COUNT=4 SOAK_JOBS=2``
     - 9000 to 9029 of every random test, 9000 to 9003 of every stress test
     - 420
     - 0
     - 2,550 s
   * - ``make soak SOAK_BASE=9100 SOAK_COUNT=45 SOAK_STRESS_COUNT=6 SOAK_JOBS=2``
     - 9100 to 9144 of every random test, 9100 to 9105 of every stress test
     - 625
     - 1 (``random_mixed`` seed 9143)
     - 3,474 s
   * - ``make soak SOAK_BASE=9200 SOAK_COUNT=8 SOAK_STRESS_COUNT=0 SOAK_JOBS=2 SOAK_TESTS="..."``
     - 9200 to 9207 of every random test
     - 104
     - 0
     - 434 s

Together the runs took 6,457 s of CPU (107.6 minutes) and the soak build
1,115 s (13.1 minutes of wall-clock time at two jobs), so the soak used 126
minutes of machine time in all. The failing seed was run once more and
failed in the same way, and it is now in the test list and the
known-failure list (see Known issues). The closing summary of the first
part was not printed, because ``dv/tb/soak.sh`` was changed on disk while
the runs went on and bash reads a script as it runs it. Its counts come from
``build/soak/results_9000.txt``, which holds one ``PASS`` line for each of
the 420 runs. Do not edit ``dv/tb/soak.sh`` while a soak runs.

Known issues
------------

Each line of ``dv/tests/cases/known_failures.txt`` names a test that fails
against the current design and why. ``make test-top`` prints these as known
failures and does not fail on them. The list holds two lines. One is
``netlist-reset-sequencer`` (Gate-level simulation), which ``make test-top``
does not run. The other is ``chain_permute``, a ``vslidedown.vi v8, v16, 1``
at e32 and LMUL=8 followed by ``vadd.vv v0, v8, v16``. It reads 19 cycles
from the first writeback grant of ``v8`` word 0 to the first ``vadd.vv``
micro-op, against at most 2, because the sequencer holds every word of a
cross-lane instruction until the instruction completes (sequencer document,
Limitations), so the consumer waits for the last EG of the slide.

``random_mixed`` seed 9143 came from the soak and failed until dispatch gave
the destination of ``vlm.v`` and ``vsm.v`` an EEW of 8. Before that, the
operand took SEW as its EEW, so the sequencer counted the element groups of a
mask access in elements of SEW while the LSU counted them in bytes. With
``vstart`` at or past one element group of SEW (four elements at e64), the
sequencer started its grants at a later group than the one holding
``vstart``, and the bytes of the first group were never written or stored.
The failing ``vlm.v v14`` ran at e64 with ``vl`` 64 and ``vstart`` 5, so its
only group was skipped. ``mask_access_vstart`` repeats the case with loads
at e64, e32 and e16, in the e8 and the mask layout, and a store at e64.

Watchdogs
~~~~~~~~~

A test fails as a hang when no report comes for 20,000 cycles, or when a
drain is not acknowledged within 20,000 cycles. Both limits grow by 1,024
times the sum of the AXI model's longest latency and 8 cycles (512 element
fields at twice that sum each), because an ordered access of 512
element fields sends each element only after the previous response, and
reports and drains only after the last. At a latency of 20 to 90 cycles the
limits are 120,352 cycles. ``stress_drain_elem`` seed 321 needs this, because
its ordered indexed segment store (e8, ``vl`` 128, ``nf`` 4) reports after
about 28,000 cycles, and it passes with the scaled limits.

Finding the first difference
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Add ``+locate`` to a run to find the first instruction after which the block
and the model differ. The core model then issues one stream instruction at a
time. After each report the testbench raises ``drain_req_i`` until
``drain_ack_o`` and waits another 100 cycles so that the lanes finish their
writes. It then compares every byte that either memory has written, stores
every register with four ``vs8r.v`` into an area of its own and compares that
area with the model's registers. These dumps are left out of the AXI model's
serial check, which a test of ordered accesses may have switched on. At the
first difference it prints
``LOCATE`` lines and stops the stream:

* the instruction, its scalar operands and the model's ``vtype`` and ``vl``
  after it;
* every differing register, with its first differing element at the model's
  SEW and the observed and expected bytes (most significant first), and the
  list of differing elements;
* the differing memory bytes (physical addresses);
* the last ten stream instructions with their status, SEW, ``vl`` and
  ``vstart``.

Only registers written by a whole-register load since the start of the test
or the last reset are compared, because the others hold what reset left. The
registers are not stored while ``vstart`` is nonzero after a trap, so the
resumed instruction still starts at its ``vstart``. They are compared after
the next instruction instead.

The locator sees what one instruction does to architectural state: a wrong
layout conversion, a wrong element, tail or mask policy, a wrong store or a
lost trap. It cannot see a fault that needs two instructions in flight
together, because it changes the timing completely. Chaining, hazards
between the streams, full queues and discards of younger instructions never
occur under it, so such a bug may disappear. Note also that its register
dump is itself a store, which reads each register through the layout tag,
so it sees a register as the store path does. When ``+locate`` finds no
difference in a failing test, the failure depends on timing. Reduce the
stream with plain runs instead.

Two more options help to cut a failing stream down:

* ``+list_stream`` prints every instruction of the test program as a
  ``STREAM`` line with its position, encoding, operands and text.
* ``+keep=FILE`` runs only the positions listed in ``FILE``, one number or
  range (``a-b``) per line, with the same seed, memory, faults and register
  contents. Keep the first four positions (the register load) and the last
  four (the final checkpoint), or nothing is compared.

``+trace_every=N`` stores every register after each N instructions of the
stream while the core model keeps issuing at its normal rate. When the test
fails, it prints the first checkpoint at which the block and the model differ
and the instruction just before it.

Gate-level simulation
---------------------

The central units can be checked at gate level in two ways, both outside CI
and both on the ASAP7 synthesis netlists (``1_2_yosys.v``) that ``make
synth`` writes for each unit. Each target runs the flow's synthesis step
of its units first, which does nothing when a netlist is up to date, so you
need ``FLOW_HOME`` set. The unit-level targets ``make netlist-test`` and
``make netlist-reset`` are described in the physical design document
(Gate-level simulation).

Top-level tests on netlists
~~~~~~~~~~~~~~~~~~~~~~~~~~~

To run top-level tests with the netlists of ``spw_dispatch``,
``spw_trap_ctrl`` and ``spw_sequencer`` in place of their RTL, run::

   make netlist-top

The lanes, the LSU and the permute unit stay RTL.
``dv/netlist/netlist_top.sh`` builds ``tb_top`` in ``build/netlist/top`` with Verilator and the cell models
of ``make netlist-test`` (the ``*RVT*.v`` files of the platform except the
sequential one, ``empty.v`` and ``dv/netlist/asap7_flops.v``). It then
writes the crypto known answers as ``make test-top`` does, runs each entry
of ``NETLIST_TOP_TESTS`` (a test name, which takes its first seed in the test
list, or ``name:seed``) and prints ``PASS`` or ``FAIL`` and a closing ``N
passed, M failed`` line. The logs are
in ``build/netlist/top/logs``. ``NETLIST_TOP_UNITS`` chooses the units (any of
``dispatch``, ``trap_ctrl``, ``sequencer`` and ``lsu``). Icarus cannot be
used, because it does not compile the classes of ``tb_top``.

For each unit, ``dv/netlist/netlist_shadow.py`` writes three files into
``build/netlist/top/gen``:

.. list-table::
   :header-rows: 1

   * - File
     - Content
   * - ``<unit>_gates.v``
     - The netlist, with ``_gates`` appended to the name of every module it
       defines
   * - ``<unit>_rtl.sv``
     - The unit's RTL file, with the module renamed ``<unit>_rtl``
   * - ``<unit>_wrapper.sv``
     - A module with the unit's name and RTL port list, which drives every
       output from the netlist and runs the RTL beside it as a shadow on the
       same inputs

The wrapper compares each output of the netlist with the shadow's at every
falling clock edge from the first reset on. A payload is compared only while
its valid is high (``insn_o`` with ``insn_valid_o``, for example), and the
AXI request field by field under ``aw_valid``, ``w_valid`` and
``ar_valid``. A difference fails the test with an error that names the port,
in the cycle in which it appears, whether or not a check of the testbench
would have caught it later. At the end, each wrapper prints the number of
cycles it compared. ``+netlist_compare_off`` turns the compare off.

Probes
^^^^^^

A netlist keeps none of the internal names that the testbench reads, so the
wrapper gives the same hierarchical names from the shadow, in named generate
blocks (``dv/netlist/spw_dispatch_probes.svh`` and ``spw_lsu_probes.svh``):

.. list-table::
   :header-rows: 1

   * - Probe
     - Read by
     - In the gate-level build
   * - ``u_dispatch.u_report_queue``: allocation valid and ready, iid, tag
       and ``internal``
     - ``spw_order_monitor``
     - From the dispatch shadow
   * - ``u_lsu.u_store``: ``any_fire``, ``fire_qidx``, ``ent_i``
     - ``spw_order_monitor``
     - RTL, or from the LSU shadow when the LSU is a netlist
   * - ``u_lsu.u_load``: AR valid and ID, slot allocation and release
     - ``fast_slot_reuse`` in ``spw_fix_tests.svh``
     - RTL, or from the LSU shadow when the LSU is a netlist
   * - ``spw_scoreboard_sva``, bound to ``spw_scoreboard``
     - Bind in ``dv/sva``
     - Binds to the sequencer shadow's scoreboard, because the netlist's
       scoreboard module is renamed
   * - ``spw_axi_id_tracker_sva``, bound to ``spw_axi_id_tracker``
     - Bind in ``dv/sva``
     - RTL, or the LSU shadow's tracker when the LSU is a netlist

The nets of ``spw_vpu`` that ``tb_top`` reads for the measurements
(``u_vpu.fma_uop_valid`` and the others under Measurements) stay, because the
top level is RTL, and they carry the netlists' outputs.

The gate-level build therefore loses these checks:

* The order monitor sees the report queue's allocations as the dispatch RTL
  makes them. A netlist fault that changes an allocation without changing a
  port of dispatch is not seen, but one that does is caught by the compare.
* The concurrent assertions at the end of each replaced module, and the
  scoreboard's bind module, check the shadows only. The netlists carry no
  assertions.
* No coverage is collected, because the build has no coverage.

Results
^^^^^^^

The results below are from ``make netlist-top NETLIST_JOBS=2`` with the
netlists of ``make synth`` of the current tree. Every test passed, and no
wrapper found a difference between a netlist and its shadow. The measurement
tests printed the same figures as on the RTL.

.. list-table::
   :header-rows: 1

   * - Test and seed
     - What it runs
     - Cycles compared
     - Result
   * - ``smoke`` 1
     - ``vsetvli``, unit-stride ``vle32.v`` and ``vse32.v``, ``vadd.vv`` and
       ``vmv.x.s``
     - 298
     - Passed
   * - ``vsetvl_forms`` 6
     - ``vsetvli``, ``vsetivli`` and ``vsetvl`` over AVL, SEW and LMUL, with
       their scalar results
     - 1,501
     - Passed
   * - ``scalar_moves`` 8
     - Scalar moves at ``vl`` 0, with ``vstart`` past ``vl``, NaN-boxing and
       whole-register moves
     - 1,282
     - Passed
   * - ``mem_traps`` 51
     - Page and access faults at chosen elements and misaligned elements (11
       traps), faulting instructions re-issued from the recorded ``vstart``
     - 931
     - Passed
   * - ``axi_errors`` 52
     - SLVERR on a load beat and DECERR on a store, the error record, its
       overflow and its clear
     - 481
     - Passed
   * - ``drain`` 53
     - A drain request during store traffic and the store count
     - 969
     - Passed
   * - ``perf_chain`` 94
     - ``vfadd.vv`` chained behind ``vfmul.vv`` at LMUL 8 (2 cycles, as on
       the RTL)
     - 499
     - Passed
   * - ``perf_fmacc_vv`` 96
     - Dependent ``vfmacc.vv`` at LMUL 8 on two accumulators at e16, e32 and
       e64 (FMA busy 99.6% at each, as on the RTL)
     - 3,003
     - Passed
   * - ``perf_strided_load`` 96
     - Strided ``vlse32.v`` loads (91.8% of one element per cycle, as on the
       RTL)
     - 1,410
     - Passed

The same build then ran every other line of the test list except the seven
``spike_*`` programs, which need Spike traces, and Spike is not installed on
the machine that ran them. These 173 runs (147 more tests at their first seed
and 26 further seeds of the list) were made with
``dv/netlist/netlist_top.sh build/netlist/top run-only`` and
``NETLIST_TOP_TESTS`` set to them, in four parts side by side. 172 passed,
and ``chain_permute`` failed on its figure of 19 cycles as on the RTL (Known
issues). No wrapper found a difference. The measurement tests among them
printed the same figures as in the README's Performance table. The longest
run was ``stress_drain_elem`` seed 321, at 102 s with four runs on the machine
at once.

The build took 1,450 s with nothing else running. Verilator took 800 s and
5.5 GB at its peak, and the C++ compile the rest at two jobs. Each of the
nine tests ran in 1 second or less. A build with the dispatch and trap
controller netlists alone took 6 minutes and 2.6 GB to verilate.

The LSU netlist was not run in ``tb_top``. Scaled by cells from the two
builds above, its 284,774 cells would add about 33 minutes and 4.4 GB to
the verilation, which makes about an hour and 10 GB, and about a quarter of
an hour of compile. The shared machine did not have that time and memory free
beside the lane synthesis and a layout, so the build was not tried. The
wrapper and the probe file for the LSU were checked with ``verilator
--lint-only`` against the RTL standing in for the netlist.

Deliberate test bug
^^^^^^^^^^^^^^^^^^^

``make netlist-top-fault`` shows that a netlist fault fails the top-level
tests. It copies the dispatch netlist to
``build/netlist/fault/spw_dispatch.v`` with ``dv/netlist/stuck_at.py``, which
disconnects the one cell output that drives ``report_o[147]`` (bit 0 of the
report's tag) and ties the net to 0. It builds ``tb_top`` with that copy as
the only netlist and runs ``smoke`` twice, once with the compare and once with
``+netlist_compare_off``. The target passes only when both runs fail. The
fault exists in that copy alone and never in the product.

.. list-table::
   :header-rows: 1

   * - Run of ``smoke`` seed 1 on the faulty copy
     - Result
   * - With the compare
     - Failed 17 cycles after reset, at the first report with an odd tag:
       ``netlist spw_dispatch: report_o is 000...0, the RTL shadow has
       008...0``
   * - With ``+netlist_compare_off``
     - Failed at the same report, in the order monitor (``report of tag 0,
       which was never accepted, was discarded or was already reported (tag
       1, issue 2, is next)``) and in the core model (``core: report tag 0,
       expected 1``)

The fault build took 13 minutes to compile at three jobs. Verilator did not
run again, because an earlier build of the same copy, stopped during its
compile, had already verilated the same files.

Reset from X of the sequencer and the LSU
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``make netlist-reset-sequencer`` and ``make netlist-reset-lsu`` start the two
netlists from X in Icarus, like the other units of ``make netlist-reset``
(physical design document, Reset from X), with two additions:

* ``dv/netlist/reset_flops.py`` lists every flop of the netlist, and the
  testbench checks at the rising edge of ``rst_ni`` that every flop with a
  reset pin (``DFFASRHQNx1``) is known. It also counts the flops without a
  reset pin (``DFFHQx4``) that are still X, for information.
* Icarus cannot read the packages, so ``dv/netlist/reset_encodings.sv``
  runs once in Verilator and prints the widths and the few packed values
  that the testbenches drive and compare as macros
  (``build/netlist/reset/encodings.svh``).

.. list-table::
   :header-rows: 1

   * - Target
     - Flops with reset known at release
     - First operations
     - Result
   * - ``netlist-reset-sequencer``
     - 1,733 of 1,733 (13,113 of the 13,128 flops without reset X)
     - ``vadd.vv`` at e32 with ``vl`` 4, which must send one integer micro-op
       with its iid and complete once every lane reports its read and write
     - Known failure, see below
   * - ``netlist-reset-lsu``
     - 3,764 of 3,764 (34,591 flops without reset, all X)
     - ``vle32.v`` of 16 elements from one page, which must send the page
       lookup, report a clean translation and read from the translated page
     - Passed, 73 cycles, 12 results

``netlist-reset-lsu`` checks ``mem_ready_o``, ``report_valid_o``,
``tlb_req_valid_o``, ``ldw_ready_o``, ``rd_ready_o``, ``lane_rd_valid_o``,
``lane_wr_valid_o``, ``store_done_valid_o``, ``err_valid_o``, ``idle_o``,
``store_count_o``, ``ldw_count_o`` and the five AXI valids and readies. None
was X. The Icarus compile took 76 s and 3.0 GB, and the run 34 s and 1.1 GB.

In the sequencer netlist every flop with a reset is known at the release,
but ``complete_valid_o`` is X from the first clock edge after it, and
``int_uop_valid_o`` is X once the ``vadd.vv`` arrives. The RTL computes each
window entry's ``finished`` bit as the entry's ``live`` bit ANDed with terms
of its fields, and the fields have no reset. In the netlist the fields reach
``complete_valid_o`` through logic that the cell models cannot resolve while
the fields are X. The run counts 427 failures over 217 cycles, one for each
X output in each cycle and one for each wrong result. The target is listed in
``dv/tests/cases/known_failures.txt``, so ``make netlist-reset`` prints it as
a known failure. Its compile took 22 s and 1.8 GB, and its run 14 s and
0.7 GB.

To check that the first of these X values is only pessimism of the
simulation, run::

   make netlist-prove-sequencer

``dv/netlist/reset_prove.py`` writes a Yosys script that flattens the
netlist with the functions of the Liberty cells, holds every flop with a
reset at its reset value and the inputs idle, leaves every other flop and
``insn_i`` free, and proves with ``sat`` that the data input of the
``complete_valid_o`` flop is 0. The proof succeeded in about 2 minutes with
2.8 GB, so the X in the first cycle after reset is pessimism. The later
cycles and ``int_uop_valid_o`` were not proved. The same testbench passes on
the RTL in Verilator from random state (run once by hand, without the flop
check), and ``netlist-top`` compares the sequencer's outputs with its RTL in
every cycle after reset.

Not run
~~~~~~~

These gate-level runs were not made on the current tree:

* ``make netlist-top`` with the LSU netlist (Results above), and the seven
  ``spike_*`` tests on any netlist.
* ``make netlist-test`` and the ``netlist-reset`` targets of ``fp_add``,
  ``fma``, ``fdiv``, ``fcvt``, ``int`` and ``reduce``, whose figures in the
  physical design document are of the release 1.0 RTL.
* Any simulation with cell or wire delays. Every run above is zero-delay on
  the synthesis netlists, and no routed netlist was simulated.
* ``spw_vpu`` from X, and the lanes and the permute unit as netlists in
  ``tb_top``.

Formal properties in simulation
-------------------------------

``make formal`` proves the scoreboard at two registers and two lanes and the
AXI ID tracker at four read IDs. The harnesses in ``dv/formal`` use immediate
assertions, because Yosys takes no other form. Each of their assertions is
also written as a concurrent assertion in a bind module, so that the
Verilator runs check it at full size on real traffic. You find the bind
modules in ``dv/sva``, one per bound module. Each rebuilds the harness's
reference state from the ports of the module it is bound to. The scoreboard's
reference window (``dv/formal/spw_scoreboard_window.sv``) is one module that
the proof harness and the bind module both instantiate.

.. list-table:: Harness assertions and their simulation form
   :header-rows: 1

   * - Property
     - Harness line
     - Assertion
     - Run by
   * - A query is blocked by every older live entry whose write, still pending
       after this cycle's write clears, covers a word that the query reads
     - ``spw_scoreboard_formal.sv`` 243
     - ``spw_scoreboard_sva``: ``older_write_blocks``
     - ``test-sequencer``, ``test-top``
   * - A query is blocked by every older live entry whose write, still pending
       after this cycle's write clears, or whose read, pending at the start of
       the cycle, covers a word that the query writes
     - ``spw_scoreboard_formal.sv`` 244
     - ``spw_scoreboard_sva``: ``older_access_blocks``
     - ``test-sequencer``, ``test-top``
   * - No ID has more than one request outstanding
     - ``spw_axi_id_tracker_formal.sv`` 101
     - ``spw_axi_id_tracker_sva``: ``id_outstanding_once``
     - ``test-lsu``, ``test-top``
   * - ``busy_o`` shows the IDs with a request outstanding and no others
     - ``spw_axi_id_tracker_formal.sv`` 102
     - ``spw_axi_id_tracker_sva``: ``busy_matches_outstanding``
     - ``test-lsu``, ``test-top``
   * - ``error_o`` is never asserted
     - ``spw_axi_id_tracker_formal.sv`` 104
     - ``spw_axi_id_tracker_sva``: ``tracker_no_error``
     - ``test-lsu``, ``test-top``
   * - The count equals the number of busy IDs
     - ``spw_axi_id_tracker_formal.sv`` 105
     - ``spw_axi_id_tracker``: ``count_matches_busy`` (in the RTL)
     - ``test-lsu``, ``test-top``
   * - ``free_valid_o`` is high if and only if the count is below the number of IDs
     - ``spw_axi_id_tracker_formal.sv`` 106
     - ``spw_axi_id_tracker_sva``: ``free_valid_matches_count``
     - ``test-lsu``, ``test-top``
   * - ``free_id_o`` names an idle ID
     - ``spw_axi_id_tracker_formal.sv`` 107
     - ``spw_axi_id_tracker_sva``: ``free_id_idle``
     - ``test-lsu``, ``test-top``

The design has one ID tracker, for the write IDs of the store path, so the
simulations check the tracker at 16 write IDs while the proof runs it at four
read IDs. ``test-sw`` builds the same ``tb_top`` from ``dv/tb/tb.f``, so its
replays carry the bind modules too.

The harness assumptions about the environment are checked as well where the
design keeps them. Allocation into a free entry (``alloc_into_free_entry``),
allocations that keep the live entries in the same circular order from the
new start, which a rollback of discarded iids also does
(``alloc_keeps_order``), requests on ``free_id_o`` only
(``request_takes_free_id``) and responses on outstanding IDs only
(``response_to_outstanding_id``) are simulation assertions. Three harness
assumptions do not hold in the sequencer and are handled differently:

* The sequencer drops every free entry in every cycle. A drop of an entry that
  holds nothing changes neither the scoreboard nor its reference, so it is
  allowed.
* Lane reads of a store that was discarded still retire while its entry
  drains, and their clears reach an entry that is no longer live. These
  clears change nothing either, and they are allowed.
* A stream head can keep querying an entry that has left the window and then
  ignores the answer. The hazard assertions check a query only when it names
  a live entry that is neither dropped nor allocated in that cycle.

Each assertion of the harness table above was shown to fire by a one-line
fault in a copy of the RTL, built into the unit testbench that runs it. These
faults are deliberate test bugs, applied to the copies only and never to the
design. The three scoreboard faults each compare a read B span with the bounds
of read A, in the query, in an older entry or in the recheck after a read
clear of the same cycle, and so miss a hazard of an older entry. Without a
fault, the same ``test-sequencer`` build passes its 19 tests. The third fault
matters only when a read clear moves the low bound of read B of an entry in
the cycle that a write query hits it, so the first 13 tests pass with it.

.. list-table:: Planted faults
   :header-rows: 1

   * - Fault
     - Testbench
     - Assertion that fails first
   * - Read B of the query compared with the bounds of its read A against older writes
     - ``test-sequencer`` (``scratch_copy``)
     - ``older_write_blocks``
   * - Read B of an older entry compared with the bounds of its read A against the query's write
     - ``test-sequencer`` (``dr02_read_progress``)
     - ``older_access_blocks``
   * - A read clear's new low bound of read A used to keep the read B hit
     - ``test-sequencer`` (``reset_mid_traffic``)
     - ``older_access_blocks``
   * - ID 0 always offered as free
     - ``test-lsu``
     - ``free_id_idle``, then ``id_outstanding_once``
   * - A response does not clear its busy bit
     - ``test-lsu``
     - ``busy_matches_outstanding``, with ``count_matches_busy`` in the same cycle
   * - ``error_o`` raised by a request on an idle ID
     - ``test-lsu``
     - ``tracker_no_error``, with the store path's ``ids_consistent`` in the same cycle
   * - A response does not decrement the count
     - ``test-lsu``
     - ``count_matches_busy``
   * - ``free_valid_o`` high only while ID 0 is free
     - ``test-lsu``
     - ``free_valid_matches_count``
   * - ``free_id_o`` one above the lowest free ID
     - ``test-lsu``
     - ``free_id_idle``

Note that ``id_outstanding_once`` cannot fail first. A second request on one
ID needs ``free_id_o`` to name a busy ID, which ``free_id_idle`` reports a
cycle or more before.

The bind modules are part of every build of ``test-sequencer``,
``test-lsu`` and ``tb_top``. In the release run given in the README, ``test-sequencer``
passed its 19 tests, ``test-lsu`` its 62 cases, ``test-top`` its 114 tests and
the BFM self-test, and ``test-sw`` its 7 replays, with no bind assertion
failing.
