Design review
=============

The architecture was reviewed before design work by engineers who had no part
in it. They worked concrete cases through the plan by hand. A second reading
of the plan added the cases marked R2, and a review of the timing-margin rule and of BF16
added DR-14 to DR-18, and a review of the vector crypto addition DR-19 to
DR-23. The table gives each failing case,
its severity, what was changed and the test or run that covers it. Nothing in
the reviews was simulated, so the last column is the only evidence.

The cases marked V were found in the finished tree, not in the plan. V-1 to
V-6 are checks of the testbench or of a make target that printed a miss and
still passed, or that were not run for a reason that no longer held. V-7 to
V-10 were found by comparing the documents with the RTL, by top-level
mutants and by a coverage run, V-11 by a soak of the release tree,
V-12 by measuring the chaining figure from the bank write, V-13 by
reading the timing scripts, and V-14 by measuring the chaining figure from
the writeback grant.

.. list-table::
   :header-rows: 1
   :widths: 6 30 8 30 26

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - DR-01
     - A reshuffle inserted for ``vmv.x.s`` after ``vmseq.vx v0`` at e8 could write only after the ``vmv.x.s`` report, which waited for the reshuffle, so the core hung. A reshuffle in the permute stream was also unordered against a younger reader in the FMA stream.
     - critical
     - A reshuffle is a window entry of its own, placed before the instruction that needs it, with full hazards. Write permission does not wait for an entry's own report. Stripe-network consumers convert on the fly.
     - ``test-sequencer`` (``dr01_reshuffle``), ``test-top`` (``dr01_reshuffle``)
   * - DR-02
     - Single-register SGEMM. Read progress counted at issue, so a load overwrote v8 before the last ``vfmacc`` collector had read it.
     - critical
     - Lanes report completed operand reads, and read progress counts those.
     - ``test-sequencer`` (``dr02_read_progress``), ``test-top`` (``dr02_single_b``)
   * - DR-03
     - ``vfmacc.vv v8`` at m8 then ``vfadd.vv v8,v8,v12`` at m4. Progress compared by EG index let the consumer read v12 before the producer wrote it.
     - critical
     - Progress is kept in absolute register words, and each micro-op maps to the exact words it touches.
     - ``test-sequencer`` (``dr03_word_offset``, ``mixed_lmul``), ``test-top`` (``dr03_word_progress``), ``formal`` (scoreboard)
   * - DR-04
     - ``vmflt.vf v0`` at e32, m8, then ``vcpop.m``. Sixteen micro-ops each produce two bits of one mask word, and the first partial write let the consumer chain on 8 of 128 bits.
     - critical
     - A per-lane mask accumulator writes each mask word once, and mask write progress completes only with the whole mask.
     - ``test-sequencer`` (``dr04_mask_once``, ``mask_order``), ``test-top`` (``dr04_mask_accumulate``)
   * - DR-05
     - ``vfdiv`` by zero, ``csrwi fflags,0``, ``csrr fflags``. The divide's flag landed after the clear.
     - major
     - Accesses to ``fflags``, ``fcsr``, ``vxsat`` and ``vcsr`` wait until every older instruction has completed.
     - ``test-dispatch`` (directed), ``test-top`` (``dr05_flag_order``, and ``dr05_vfdiv_flags`` with the divider, ``vxsat_order`` with saturating instructions)
   * - DR-06
     - ``vluxei32.v`` at m8 over 128 pages. Writes held until the load's own report filled the read slots, and the report needed all translations, so the load hung.
     - critical
     - Write permission needs every older instruction reported without a trap, not the entry's own report.
     - ``test-top``: ``dr06_slow_translation`` (unit-stride loads at m8 behind a 40-cycle TLB) and ``dr06_indexed`` (``vluxei32.v`` and ``vloxei32.v`` at m8 with one element on each of 128 pages behind the same TLB)
   * - DR-07
     - A trap report and a flush in the same cycle discarded the new stream, and a forwarded CSR write that had taken effect ran twice.
     - critical
     - The report handshake is the commit point. Flush only acknowledges a trap report in a later cycle. CSR writes take effect once every older instruction is reported without a trap.
     - ``test-dispatch`` (directed), ``test-top`` (``dr07_flush``)
   * - DR-08
     - ``vl8re8.v`` resumed at vstart 300 with vl 4 skipped the remaining bytes. ``vmv<nr>r.v`` and ``vmv.x.s`` did nothing at vl 0.
     - major
     - vstart is compared with each class's effective length. ``vmv.x.s`` and ``vfmv.f.s`` always return element 0.
     - ``test-dispatch`` (directed), ``test-sequencer`` (``dr08_vstart_evl``), ``test-top`` (``dr08_effective_length``)
   * - DR-09
     - SGEMM with two B registers. A load waited for the last reader of its destination before sending its read, which gave about 60% FMA busy.
     - critical
     - Loads are decoupled. Reads go out once translated, and only the lane write is hazard-checked.
     - ``test-top`` (``perf_sgemm``)
   * - DR-10
     - LMUL=8 ``vle32``/``vse32`` copy at about 41% of 32 bytes per cycle under the same coupling.
     - major
     - The same decoupling.
     - ``test-lsu`` (copy rate), ``test-top`` (``perf_copy``)
   * - DR-11
     - Indexed and strided stores through 16 write slots reach about 0.5 elements per cycle, not the one per cycle stated.
     - major
     - The plan states the real rates.
     - ``test-top``: ``perf_strided_store`` and ``perf_indexed_store`` (eight ``vsse32.v`` or ``vsuxei32.v`` of 128 elements, one block each) measure 46.3% of one element per cycle against the 45% target. ``perf_strided_load`` and ``perf_indexed_load`` measure 91.8% against 85%
   * - DR-12
     - Bank ``(r + w) mod 4`` put v0, v8, v16 and v24 in one bank, so LMUL=8 ``vfmacc.vv`` ran at 0.58 to 0.84 micro-ops per cycle.
     - minor
     - Word ``n`` goes to bank ``(n + n div 4 + n div 16) mod 4``.
     - ``test-top`` (``perf_fmacc_vv``) measures 99.6% FMA busy for LMUL=8 ``vfmacc.vv`` at e16, e32 and e64 and fails below 90%. ``dr12_lmul8_banks`` reads lower because its window includes the reshuffles of its operands
   * - DR-13
     - A core that waits for each report before the next issue caps the SGEMM loop far below its target.
     - minor
     - The core keeps up to 32 instructions unreported, and the core BFM does so in every performance test.
     - ``test-top`` (``dr13_unreported`` and the ``perf_*`` tests)
   * - DR-14
     - 40 independent ``vfadd.vv`` at e32 m8 issued one per cycle. Each holds its window entry for 16 micro-ops while its report comes within 3 cycles, so a ready computed from the report queue stays high, the window fills, and an instruction accepted in the cycle ready falls is lost. Every dispatch hold fails the same way.
     - critical
     - A four-entry issue FIFO sits in front of decode, with decode as its head and one entry in reserve. ``issue_ready_o`` is a flop set when at most two entries are full. Decode pops only when the tag stage moves, which needs room in the window and in the register stage and no dispatch hold. A two-entry register stage feeds the sequencer and the LSU, and the report queue takes a new entry in the cycle it frees its oldest.
     - ``test-dispatch`` (issue FIFO filled and emptied at random with valid held, traps with the FIFO and the register stage full), the assertions at the end of ``spw_dispatch``, ``test-top`` (``issue_ready_window_full``, ``issue_ready_holds``, the accepted-tag check in every test, and the ``perf_*`` tests)
   * - DR-15
     - ``fa0`` = 0xFFFFFFFF_3F800000, e16 m1, ``vfwmaccbf16.vf v8,fa0,v4`` with v4 all 0x3F80 and v8 zero. The FP16 boxing check substitutes 0x7E00, which as BF16 is +2^125, so the elements become 0x7E000000 instead of 0x7FC00000, and with v4 = 16.0 they overflow with OF and NX.
     - serious
     - The decode stage picks the BF16 check by the opcode (``funct6`` 111011), not by SEW: bits 15:0 of ``frs1`` when bits 63:16 are all ones, otherwise 0x7FC0. FP16 forms keep 0x7E00.
     - ``test-dispatch`` (eight ``frs1`` values, including this one, and ``vfwmacc.vf`` at e16 keeping 0x7E00), ``test-ref_fp`` (the unboxed case of the BF16 directed checks), ``test-top`` (``dr15_bf16_unboxed``, ``spike_bf16``)
   * - DR-16
     - A second register between the lane's write report and the scoreboard clear makes ``vfmul.vv`` then ``vfadd.vv`` at e32 m8 chain in 3 cycles against the 2 required.
     - major
     - The sequencer's registered queries spend one cycle, and the lanes send each write report from the writeback grant, one cycle before the bank write (doc/sequencer.rst, Chaining and timing). ``perf_chain`` reads 2 cycles from the bank write.
     - ``test-top`` (``perf_chain``, ``chain_paths``, ``chain_wb_delay``), ``test-sequencer``, ``formal`` (scoreboard)
   * - DR-17
     - One virtual-clock latency for every block, taken from the routed lane, gives a block with a shorter tree false skew credit on its port paths, and the stitched design with ideal clocks catches nothing.
     - major
     - Port delays count from a clock pin of one of the block's own registers (``-reference_pin``), so they follow the block's own insertion delay at each corner. Port paths carry 30 ps of skew between units as added uncertainty. That is the floor, because no clock tree report of the earlier layouts is kept to measure a larger one.
     - ``make pnr PNR_DESIGNS=spw_trap_ctrl`` (routed, +492.1 ps WC setup, +7.2 ps BC hold, tree at 101.3 to 118.7 ps at WC and 49.9 to 58.6 ps at BC) and ``make pnr PNR_DESIGNS=spw_fp_add_unit`` (routed, +119.5 ps WC setup, +6.7 ps BC hold, tree at 141.9 to 174.4 ps at WC and 84.5 to 105.9 ps at BC). The other layouts predate the change (doc/physical.rst, Place and route).
   * - DR-18
     - ``vfwmaccbf16.vv v8,v1,v9`` at e16 m1 after ``vle16.v v9``. v9 is read as an EEW-16 source and as the upper half of the EEW-32 accumulator, which one layout tag cannot serve.
     - minor
     - BF16 registers carry the EEW-16 tag, and dispatch serves the overlap with its scratch copies exactly as for ``vfwmacc.vv``.
     - ``test-dispatch`` (this case, a copy shared by both sources, and sources in v31), ``test-ref_fp`` (the legality case), ``test-top`` (``dr18_bf16_overlap``, ``spike_bf16``)
   * - DR-19
     - ``vl1re8.v v2,(a0)`` and, in the next cycle, ``vaesz.vs v8,v2`` at e32 m4. With the tags kept behind the register stage, decode saw v2 still tagged EEW 32, placed no reshuffle, and the key arrived permuted.
     - serious
     - Dispatch keeps the tags and updates them as an instruction leaves its tag stage. The crypto unit reads its operands in the EEW=SEW layout, and dispatch reshuffles any source whose tag differs, the one-register ``vs2`` of a ``.vs`` form included.
     - ``test-dispatch`` (key reshuffle cases), ``test-top`` (``dr19_crypto_key_load``, ``crypto_key_vle8``)
   * - DR-20
     - ``vaesem.vs v16,v1`` at e32 m4 with round keys in v1 to v11. Group rules with EMUL = LMUL reject v1 as misaligned, and ``vaesem.vs v8,v6`` gets a false overlap with ``vd``.
     - minor
     - The ``vs2`` of a ``.vs`` form is one register for alignment, overlap, hazards and tags, whatever LMUL is.
     - ``test-dispatch`` (alignment and overlap cases), ``test-sequencer`` (``crypto_key_span``), ``test-top`` (``dr20_crypto_key_unaligned`` at LMUL 4 and 8)
   * - DR-21
     - A crypto core of 45k cells is past the 40,000 cells up to which the flow takes a block whole.
     - minor
     - Each core is capped at 40k and the unit is laid out core by core. GHASH uses three Karatsuba levels.
     - ``make flow-finish FLOW_DESIGN=<core> FLOW_STEPS=synth FLOW_STAGE=1_synth`` for each core (every core under 20,000 cells, doc/crypto.rst). ``make pnr PNR_DESIGNS=<core>``: ``spw_crypto_sm3`` and ``spw_crypto_ghash`` routed with 0 violations and positive slack at both corners, ``spw_crypto_aes`` routed with 0 violations but -0.4 ps of BC hold slack at its second attempt (a miss), ``spw_crypto_sm4`` was stopped in detailed route for time and ``spw_crypto_sha2`` was not laid out (doc/physical.rst, Place and route)
   * - DR-22
     - A core built for Vector 1.0 raises illegal instruction itself on OP-VE (1110111), so ``vaesem.vs`` never reaches the block.
     - minor
     - The interface names OP-VE among the forwarded major opcodes, and the core BFM issues it.
     - ``test-top`` (``crypto_lmul_sweep`` fails unless all 21 element-group forms are accepted at the issue port with major opcode 1110111 and reported done, and every ``crypto_*`` test issues its instructions from the core BFM)
   * - DR-23
     - The plan left the lanes unchanged while the integer unit gains a carry-less multiplier and the Zvbb datapath, which would skip the lane's synthesis and layout.
     - minor
     - The lanes' ports do not change. Each lane grows by the carry-less multiplier and the Zvbb datapath, and the lane is synthesized again.
     - ``make synth`` (the lane 379,843 cells against 372,417 before, +699.3 ps WC, its integer unit 71,470 cells, and the stitched design +269.2 ps WC), ``make flow-finish FLOW_DESIGN=spw_int_unit FLOW_STEPS=synth FLOW_STAGE=1_synth`` (70,991 cells). ``make pnr`` of the integer unit was not run (README, Known issues)
   * - R2-1
     - ``vwadd.vv v8,v9,v10`` at e16, vl 24, with v9 tagged 16. The source must be read in the 16-bit layout while the partly written destination needs the 32-bit layout, so one tag cannot serve both.
     - major
     - Dispatch copies the source group into hidden scratch registers in the layout it needs, points the operand at the copy, and then reshuffles the destination in place. The same copy serves a narrow source inside a wide one and ``v0`` read as data beside the mask. Sixteen scratch registers are needed, because ``vmseq.vv v8, v8, v0, v0.t`` at m8 copies two LMUL=8 groups.
     - ``test-dispatch`` (directed copies), ``test-sequencer`` (``scratch_copy``), ``test-top`` (the ten ``layout_*`` cases, ``widening_overlap``, ``illegal_encodings``)
   * - R2-2
     - ``vluxei32.v v8,(a0),v8`` at e8 faulting at element 5. The load committed tag 8 for v8 while its remaining indices were still in the 32-bit layout, so the resumed load read wrong indices.
     - major
     - Every load reshuffles its destination first whenever the tag differs, whatever vl and the mask.
     - ``test-top`` (``indexed_self_overlap``: ``vluxei32.v v8,(a0),v8`` at e8 faulting at element 5 and resumed, which must read its remaining indices in the 32-bit layout)
   * - R2-3
     - ``vsoxei32.v`` writing data then a flag. Single-beat stores with different IDs may complete out of element order.
     - major
     - Ordered indexed accesses send each element after the previous one's response. The rule is in doc/lsu.rst and the test plan.
     - ``test-top`` (``ordered_store``, with the AXI model's serial check, and ``model_ordered_store``), ``make model`` (``lsu_element.m``)
   * - R2-4
     - Two loads of one address with different IDs, served in reverse order around another core's write.
     - major
     - A read whose block matches an older load's unsent or outstanding read waits until that data has returned.
     - ``make model`` (same-block read order), ``test-lsu`` (``model_same_block_loads``)
   * - R2-5
     - A collector that reads a later micro-op's operand first lets the sequencer count the earlier word as read, and a younger load overwrites it.
     - major
     - Collectors report reads in micro-op order, and a report moves the low bound of the entry's read span only to the source word of the next micro-op, so an early read of a later word never stands for an earlier one.
     - ``test-sequencer`` (random streams with lane skew), ``formal`` (scoreboard)
   * - R2-6
     - One cross-lane port carries both load writes and store reads, so the LMUL=8 copy reaches only 50% of 32 bytes per cycle.
     - major
     - Each lane has separate LSU read and LSU write ports beside the cross-lane read and write ports.
     - ``test-top`` (``perf_copy``)
   * - V-1
     - ``report_perf`` printed ``MISS`` and the test still passed, so an SGEMM loop at 89% FMA busy or a copy at 79% of 32 bytes per cycle would have passed ``make test-top``. Only ``perf_fmacc_vv`` failed on its figure.
     - major
     - A miss of any figure with a target is a mismatch, so the test fails.
     - ``test-top`` (``perf_sgemm``, ``perf_sgemm_wide``, ``perf_chain``, ``perf_copy``, ``perf_fmacc_vv``, ``perf_strided_load``, ``perf_indexed_load``, ``perf_strided_store``, ``perf_indexed_store``). A copy of the tree with the strided-load threshold raised to 95% fails ``perf_strided_load`` (doc/verification.rst, Checks that fail on a miss)
   * - V-2
     - ``make coverage`` printed ``MISSED`` for a line or branch total under 90% and for a missed cover point, and exited with 0.
     - major
     - The target fails on a total under 90% and on a missed cover point that ``dv/coverage/known_misses.txt`` does not list with a reason. A unit under 90% is printed.
     - ``make coverage``. The report of the data of a few tests fails, and crafted data checks every verdict (doc/coverage.rst, When the target fails)
   * - V-3
     - ``compare_registers`` returned without comparing when a test made no register dump, so ``perf_copy`` never compared its registers.
     - major
     - A test fails unless its last checkpoint was compared after its last instruction, or it prints why it cannot store its registers. ``perf_copy`` stores them after its measured window.
     - Every top-level test (``test-top``), ``perf_copy``. ``smoke`` fails in a copy of the tree without its dump (doc/verification.rst, Checks that fail on a miss)
   * - V-4
     - The permute testbench counted 2,842 passed, 0 failed and 28 resets of 3,000 cases. The passes included the first-cycle ``vmv.x.s``, and the other 131 random cases, which needed one register in two layouts, were counted nowhere.
     - minor
     - Each case is counted as passed, failed, reset or skipped with its reason, and a case without a verdict, or counts that do not add up, fail the testbench.
     - ``test-permute``. In a copy of the tree that drops the skip, the cases without a verdict fail
   * - V-5
     - ``make test-sw`` replayed only ``saxpy_fp`` and ``int_mix`` on the block. ``ref_mix`` (permutes, reductions, divides, conversions, strided, indexed and segment accesses) ran on the reference model only, because the block was said not to execute those classes, which it now does.
     - minor
     - Every program of ``dv/tests/cases/programs`` is replayed on the block.
     - ``test-sw`` (``sw_replay_ref_mix``), 7 passed and 0 failed
   * - V-6
     - ``make test-sequencer``, ``test-fma`` and ``test-fdiv`` passed on a closing ``0 passed, 0 failed`` line, so a run in which no case ran would have passed.
     - minor
     - The closing line must count at least one passed case.
     - ``test-sequencer``, ``test-fma``, ``test-fdiv``
   * - V-7
     - ``spwerrinfo`` cleared the error record whenever the new CSR value had bit 0 set, so a ``csrrs`` or ``csrrc`` of another bit while the record was valid cleared it. The interface document and the reference model clear it only on a write or set whose operand has bit 0 set.
     - minor
     - The CSR file clears the record only on ``csrrw``, ``csrrs`` and their immediate forms whose operand has bit 0 set.
     - ``test-top`` (``axi_errors``, which now sets and clears other bits of ``spwerrinfo`` while the record is valid and reads it back), ``test-dispatch``
   * - V-8
     - No test raised ``drain_req_i`` with the reset release, so a drain acknowledge register that came out of reset set (mutant M88) passed every top-level test.
     - minor
     - ``reset_first_cycle`` raises the request with the release and fails on an acknowledge in its first cycle. An assertion of ``tb_top`` checks in every test that the acknowledge is high only while the request is high in that cycle and the one before.
     - ``test-top`` (``reset_first_cycle``, every test through the assertion)
   * - V-9
     - No test had a masked access whose faulting page held no active element, so translation that took such a page as active (mutant M86) passed every test it ran.
     - minor
     - ``masked_fault_inactive`` issues four masked unit-stride accesses across a page boundary with every element on the faulting page masked off, and fails on any trap.
     - ``test-top`` (``masked_fault_inactive``)
   * - V-10
     - The cover point of a reset with a page lookup in flight was hit only by ``stress_reset_elem`` seeds that moved from CI to ``make soak``, so ``make coverage`` failed on the CI list.
     - minor
     - ``reset_mid_traffic`` waits for a lookup in flight, up to 2,000 cycles after its chosen cycle, before it asserts reset.
     - ``make coverage`` (``reset_mid_traffic`` seeds 3 and 4)
   * - V-11
     - The sequencer's assertion ``store_done_for_live_store`` required every ``store_done`` to name a live store entry. The sequencer also takes a ``store_done`` for a store that still waits in its input stage and keeps it for the new entry, as the sequencer document describes. ``random_mem_ext`` seed 7014 reached that case and stopped on the assertion.
     - minor
     - The assertion, now ``store_done_for_store``, also accepts a ``store_done`` for the store in the input stage. The design did not change.
     - ``test-top`` (``random_mem_ext`` seed 7014), ``make soak`` from seed 8000
   * - V-12
     - ``perf_chain`` counted from the FMA ``write_done`` at the lane output, which the lane loaded at the edge of the bank write, and the sequencer tests ``chaining`` and ``dr03_word_offset`` counted from the lane model's write report. All three read 2 cycles, while the dependent micro-op left 3 cycles after the producer's bank write.
     - major
     - The lane writes the bank one cycle after the writeback grant and loads ``write_done`` at the grant, so the report reaches the sequencer in the cycle of the bank write. The tests count from the bank write, ``perf_chain`` and ``chain_paths`` from the register file's write port, and the lane model reports a write in the cycle of its bank write.
     - ``test-top`` (``perf_chain``, ``chain_paths``), ``test-sequencer`` (``chaining``, ``dr03_word_offset``), ``test-lane``
   * - V-13
     - ``syn/timing.tcl`` left every ``RESETN`` and ``SETN`` pin out before placement, so the release of the one reset synchronizer, which drives 9,288 set and reset pins across every unit, was timed in no run, although the units rely on leaving reset at the same edge.
     - major
     - The stitched run builds a balanced ``BUFx4`` tree at a fanout of 16 into the netlist, adds a wire allowance of 920 ps at WC and 540 ps at BC to the late side, and times recovery and removal on every pin at both corners. ``syn/full_report.sh`` fails on a missing check or a pin count that differs from the netlists. Recovery has +1260.6 ps at WC and +1780.6 ps at BC, and removal +157.8 ps at WC and +54.5 ps at BC (doc/physical.rst, Reset timing).
     - ``make synth`` (``synth-stitch``)
   * - V-14
     - Counted from the writeback grant, after which a write can neither change nor be stopped, the dependent micro-op still left the sequencer 3 cycles after the producer's first write on every lane and load write path. The fix of V-12 had moved the bank write one cycle later, so the figure counted from the bank write read 2 while no chain got shorter.
     - major
     - A write clear from the entry's own stream acts on the scoreboard queries in its own cycle. Each query's hits are ORed per clear port with the write spans before and after the port's clear, and the clear's valid bit picks one, so the dependent micro-op leaves 2 cycles after the grant. Each lane stream keeps its oldest write record in a register of its own to keep the ring's multiplexer off that path. The tests count from the writeback grant and read 3 on the tree before the fix. The scoreboard proof and its SVA require a block on every write still pending after the cycle's write clears.
     - ``test-top`` (``perf_chain``, ``chain_paths``, ``chain_hazards``), ``test-sequencer`` (``chaining``, ``dr03_word_offset``), ``make formal`` (``scoreboard``)

Documents against the release RTL
---------------------------------

Every document under ``doc/`` was read against the RTL of the release, and
the register header against the CSRs that the RTL decodes. The table gives
what was compared and what was not. The fixes went into the documents, and
no RTL was changed by this reading.

.. list-table::
   :header-rows: 1
   :widths: 18 48 34

   * - Document
     - Compared with the RTL
     - Not compared
   * - ``include/spw_csr.h``
     - Every address, field position, width and mask of the 12 CSRs that
       dispatch decodes (``spw_csr_file.sv``, ``spw_isa_pkg.sv``,
       ``err_record_t``), the ``spwerraddr`` mask and the clearing rule of
       the error record. No change was needed.
     - Reset values, which the header does not state
   * - interface.rst
     - Every top-level port, every boundary struct of ``spw_if_pkg`` field by
       field, the cause codes, the latency table, the sizes of ``spw_pkg``,
       the lane queue credits, the raw ports, trap control, the AXI use and
       the ordering rules
     - The dispatch-side rules (report within three cycles, flush timing,
       CSR access rules) and the reduction order
   * - dispatch.rst
     - Ports, the 32-entry report queue and its pointers, the report and its
       three-cycle bound, trap, discard and flush, the ``vsetvl*`` rules, the
       CSR table and timing, legality rules, effective lengths, reshuffles,
       copies and scratch slots
     - The decode rules line by line
   * - sequencer.rst
     - Ports, the window of 32, the seven streams and their heads, the
       queries and clear ports, the spans, records and credits, the read
       stream order, the formal harness sizes and the test list
     - Every row of the micro-op expansion tables and the chaining-path text
   * - lane.rst
     - Ports, the register file's words and rows, collector depth, result
       buffers, issue and divider counters, the assertion names and the test
       phases
     - The cycle-by-cycle timing table and the body and mask rules
   * - int_unit.rst, fp_add.rst, fma.rst, fcvt.rst, fdiv.rst
     - Ports, latencies and pipeline depths against the stage registers and
       the package constants, slot widths, the multiplier rows, the divider
       state machines, the FMA frame and adder widths, the FP divider's 9, 13
       and 20 cycles, and the vector sets of each make target
     - The algorithm, rounding and datapath text of each stage
   * - lsu.rst
     - Every size of ``spw_lsu_pkg`` and the module parameters, the load and
       store pipelines, the order holds, the trap and AXI error behaviour,
       trap control, every named assertion and the ``test-lsu`` list
     - The report latency, the model state counts and the timing table, which
       are measurements
   * - permute.rst
     - Module list, read queues, buffer sizes, the reduction tree's chunk
       counts, the reset interval and the reference packages
     - The behaviour of each instruction and the measured cycle counts
   * - verification.rst, coverage.rst, software_flow.rst
     - Every file, test, seed list, make target, cover point and assertion
       they name, the formal harness lines and the watchdog formula
     - Most of the history, soak and timing text
   * - reference_model.rst
     - The files and make targets it names
     - Its description of the model
   * - design_review.rst
     - Every test, run, mutant and assertion named in the last column
     - The review cases themselves, which predate the RTL
   * - physical.rst
     - The figures of the release tree (synthesis, stitched timing, layouts
       and netlist runs), taken from the reports of the runs it names
     - Older runs of earlier trees, which it keeps as history
