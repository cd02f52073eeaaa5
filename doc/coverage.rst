Sparwood-VPU coverage
=====================

The coverage run builds the top-level testbench (``tb_top``) around the
whole block with Verilator's line and user coverage, runs the top-level test
list on it and merges the data of every test. It reports three figures: the
line and branch coverage of the RTL under ``rtl/``, per unit and in total,
and the cover points of the test plan in the verification document. The
target for lines and branches is 90%.

Every figure is read from the merged coverage database
(``build/coverage/merged.dat``), never from the testbench, because
``get_coverage()`` returns 0 in Verilator.

Running it
----------

Run ``make coverage``. It takes its data from the top-level tests of
``make test-top``, which run on one build of ``tb_top`` with coverage, so
after ``make test-top`` the target only checks, merges and reports. ``JOBS``
sets the build jobs and the number of tests that run at a time (all cores by
default), ``TEST_TIMEOUT`` the wall-clock limit per test in seconds (3600 by
default), and ``SPIKE`` names the Spike binary. The target is not part of
``make test``.

The run takes these steps:

#. ``make tb-top`` builds ``tb_top`` in ``build/tb/obj`` from
   ``rtl/spw_vpu.f``, ``dv/ref/ref.f`` and ``dv/tb/tb.f``, plus
   ``dv/coverage/spw_cover.sv`` with the cover points and
   ``dv/coverage/coverage.vlt``, with ``--coverage-line``,
   ``--coverage-user`` and the C++ main ``dv/coverage/coverage_main.cpp``.
   ``make test-top`` and the replay tests of ``make test-sw`` run on the same
   build.
#. ``make test-top`` traces the Spike programs and runs every line of
   ``dv/tests/cases/top_tests.txt`` with its seed, ``JOBS`` at a time. Each
   test writes its own data file into ``build/tb/data``. When every test has
   run, the script records in ``build/tb/inputs.txt`` the SHA-256 of each input
   file (RTL, testbench, reference model, cover points, Spike programs and the
   test list), the Verilator version, the optimization level and the test
   limit.
#. ``make coverage`` compares that record with the files as they are. If they
   match, it takes the data of that run. If they differ, or the run did not
   finish, it runs ``dv/tb/run_top.sh`` itself first, so the target also works
   alone. Edits of ``exclusions.txt`` or ``report.py`` are not inputs, so after
   such an edit the target only reports again.
#. It checks that every test of the list has a result and a data file that
   is not empty.
#. It merges the data files with ``verilator_coverage`` and annotates the RTL
   sources.
#. ``dv/coverage/report.py`` applies the exclusions and prints the figures
   and the cover points.

.. list-table:: Outputs
   :header-rows: 1

   * - File
     - Content
   * - ``build/coverage/report.txt``
     - The printed report: units, totals, cover points and verdicts
   * - ``build/coverage/files.txt``
     - Line and branch figures per RTL file
   * - ``build/coverage/annotated/``
     - RTL sources below 100%, with the count of every point (``%000000`` marks a point never hit)
   * - ``build/coverage/merged.dat``
     - Merged coverage database
   * - ``build/tb/data/``, ``build/tb/logs/``, ``build/tb/results.txt``
     - The data file and log of each test, and one result line per test

The testbench uses its own C++ main (``dv/coverage/coverage_main.cpp``),
which lets ``$fatal`` and failed assertions end a test like ``$finish``, so a
failing test still writes its data. ``make test-top`` counts such a test as
failed, because it exits with status 1. Tests in
``dv/tests/cases/known_failures.txt`` run and count, and so does every other
failing test, with a line that names it. ``make test-top`` remains the check
of the test results.

When the target fails
~~~~~~~~~~~~~~~~~~~~~

The target fails when the line or the branch total of the design is under
90%, and when a cover point of the test plan is missed that is not listed in
``dv/coverage/known_misses.txt``. The report then prints the figure or the
point with ``MISSED``, for example
``coverage: branch coverage 89.9% against 90%: MISSED``, and ends with
``coverage: FAILED`` and the reasons. A missed cover point is also printed
with its empty bins.

The target also fails when a tool is missing or fails, when an input file is
missing (the known-misses list included), when a line of a data file, of the
exclusions or of the known-misses list cannot be parsed, when an exclusion
matches no coverage point, when the known-misses list names a cover point
that does not exist, and when a test crashes, times out or leaves no data
file. ``report.py`` exits with 1 when it cannot make the report and with 2
when a target is missed, and ``run_coverage.sh`` fails on both.

A unit under 90% does not fail the target, because the target is set on the
design's totals. The report prints each such figure, for example
``coverage: unit common line coverage 89.7% under 90% (the target applies to
the totals)``, and
the units under 90% are listed under Results.

Known misses
~~~~~~~~~~~~

``dv/coverage/known_misses.txt`` lists the cover points that the tests are
known to miss, one ``covergroup.coverpoint | reason`` entry a line, with a
reason of at least three words. A listed point that is missed is printed as
a known miss with its reason and does not fail the target. A listed point
that is hit is printed so that you can remove its entry. The list has no
entries, because every cover point was hit in the last full run.

What is measured
----------------

Verilator places a line point on each block of statements and a branch point
on each arm of an ``if``, a ``case`` item and a ``?:``. The report merges the
instances of a module, so a point counts as hit when any instance hit it (a
line that one lane took is covered).

.. list-table::
   :header-rows: 1

   * - Figure
     - Counted over
     - Hit when
   * - Line
     - Source lines of ``rtl/`` that some line or branch point stands for
     - One of those points was hit
   * - Branch
     - Branch points (``if``, ``else``, ``case`` items and ``?:`` arms) of ``rtl/``
     - The point was hit
   * - Cover point
     - The bins of one coverpoint or cross in ``spw_cover``
     - Every bin was hit

The testbench, the reference model, the bus-functional models, the bind
modules of ``dv/sva`` and ``spw_cover`` itself carry no line coverage
(``dv/coverage/coverage.vlt``), so they neither slow the runs down nor enter
the figures.

Units are taken from the file names:

.. list-table::
   :header-rows: 1

   * - Unit
     - Files
   * - ``dispatch``, ``sequencer``, ``lsu``, ``common``, ``top``
     - ``rtl/dispatch``, ``rtl/sequencer``, ``rtl/lsu`` (without ``spw_trap_ctrl``), ``rtl/common``, ``rtl/top``
   * - ``trap_ctrl``
     - ``rtl/lsu/spw_trap_ctrl.sv``
   * - ``int_unit``, ``lane``
     - ``rtl/lane/spw_int_*`` and the rest of ``rtl/lane``
   * - ``fp_add``, ``fma``, ``fdiv``, ``fcvt``
     - ``rtl/fpu/spw_fp_add_*``, ``spw_fma_*``, ``spw_fdiv_*``, ``spw_fcvt_*``
   * - ``reduce``, ``permute``
     - ``rtl/permute/spw_reduce_*`` and the rest of ``rtl/permute``

A file that the design does not instantiate has no coverage points and
appears in no figure.

Cover points
------------

``spw_cover`` is bound into ``spw_vpu`` and sees only its ports. It pairs
every report with its instruction in program order, drops the instructions
that a trap discards until the flush, and counts the outstanding AXI and
translation requests. For the state that an instruction runs on (``vtype``,
``vl``, ``vstart``, ``frm`` and the source registers) it reads the reference
model in ``tb_top`` at the report handshake, which is before the model steps
that instruction.

Each test of the test plan has one covergroup of the same name, and each of
its coverpoints is one cover point of the plan. The ``layout_*`` tests share
the covergroup ``layout``.

.. list-table::
   :header-rows: 1

   * - Covergroup
     - Cover points
     - Taken from
   * - ``smoke``
     - unit-stride load and store completed, scalar result returned
     - reports
   * - ``reset_first_cycle``
     - issue valid in reset, issue valid in the first cycle after release
     - ``issue_valid_i`` against ``rst_ni``
   * - ``reset_mid_traffic``
     - reset with an AXI read, an AXI write or a translation outstanding, reset with a report pending
     - counts of handshakes at the falling edge of ``rst_ni``
   * - ``csr_forward``
     - all six CSR instruction forms, a write to a read-only CSR reported illegal, ``vcsr``, ``fcsr`` and ``frm`` accessed
     - reports of CSR instructions
   * - ``vsetvl_forms``
     - ``vsetvli``, ``vsetivli`` and ``vsetvl``, the register, VLMAX and keep-``vl`` forms, a vector instruction under ``vill`` reported illegal
     - reports and the model's ``vtype``
   * - ``illegal_encodings``
     - the rule an illegal instruction breaks: ``vill``, group alignment, widening and narrowing overlap, masked write over v0, FP at SEW 8, reserved rounding mode, nonzero ``vstart``, other
     - illegal reports, classified from the instruction and the model state in that order
   * - ``scalar_moves``
     - ``vmv.x.s``, ``vfmv.f.s``, ``vmv.s.x``, ``vfmv.s.f`` and ``vmv<nr>r.v`` completed at ``vl`` = 0
     - reports and the model's ``vl``
   * - ``random_int``
     - every integer operation the block executes, the ``vv``, ``vx`` and ``vi`` forms, masked and unmasked, every legal SEW and LMUL pair
     - completed integer instructions
   * - ``random_fp``
     - zero, subnormal, infinity, quiet and signaling NaN operands at FP16, FP32 and FP64 and their cross, the five rounding modes, a reserved rounding mode, an improperly boxed scalar
     - active source elements in the model's registers and ``frs1``
   * - ``random_mem``
     - fault at element 0 and past it, misaligned element, error read beat, masked memory access completed
     - reports and the R channel
   * - ``random_mixed``
     - nine producer and consumer pairs in different streams, where the consumer is issued while the producer is unreported, trap reports with younger instructions in flight
     - issue order and reports
   * - ``mem_traps``
     - load and store resumed from a nonzero ``vstart``, store fault past element 0
     - reports and the model's ``vstart``
   * - ``axi_errors``
     - error read beat, error write response, an error while ``err_irq_o`` is high
     - R and B channels
   * - ``drain``
     - ``drain_ack_o`` low while requested with AXI transactions outstanding, ``store_count_o`` above zero during a drain request
     - drain ports and AXI handshakes
   * - ``widening_overlap``
     - legal overlap in the highest-numbered register completed and illegal overlap at the lowest reported illegal, integer and FP
     - reports
   * - ``fwmacc_subnormal``
     - ``vfwmacc``, ``vfwnmsac`` and ``vfwmul`` with an FP16 subnormal source, in the five rounding modes
     - completed instructions and the model's registers
   * - ``layout``
     - widening source inside its destination, narrowing onto its own source, mask destination over a source, wide and narrow source overlapping, v0 as mask and data
     - completed instructions
   * - ``vmvnr_vstart``
     - whole-register move completed from a nonzero ``vstart``
     - reports and the model's ``vstart``
   * - ``vfredosum_nan``
     - ``vfredosum`` with a NaN source element and ``vl`` not a multiple of four
     - completed instructions and the model's registers
   * - ``segment_resume``
     - unit-stride ``nf`` = 8 segment load completed from a nonzero ``vstart``
     - reports and the model's ``vstart``
   * - ``vrgather_past_vlmax``
     - ``vrgather`` in each form with an index at or past VLMAX
     - completed instructions, ``rs1`` and the model's registers
   * - ``fault_only_first``
     - a completed fault-only-first load after which the next reported instruction sees a smaller ``vl``
     - reports and the model's ``vl``

   * - ``random_fdiv``
     - ``vfdiv``, ``vfrdiv``, ``vfsqrt``, ``vfrec7``, ``vfrsqrt7`` and single-width, widening and narrowing conversions completed, the five rounding modes, masked and unmasked, a widening conversion at SEW 8
     - completed instructions and the model's ``frm``
   * - ``random_intmul``
     - eight single-width classes of multiply, divide and fixed point crossed with every SEW, widening multiply, widening multiply-add and narrowing clip crossed with SEW 8 to 32, the four ``vxrm`` modes, masked and unmasked, ``vxsat`` set by a fixed-point instruction
     - completed instructions and the model's ``vxrm`` and ``vxsat``
   * - ``int_div_edges``
     - divide by zero, most negative value divided by -1
     - completed divides and the model's registers
   * - ``random_permute``
     - twelve classes of slide, gather, compress, mask and reduction operations, every LMUL and SEW, masked and unmasked, a slide offset or gather index past VLMAX, a reduction or ``vcompress`` at nonzero ``vstart`` reported illegal
     - reports, ``rs1`` and the model state
   * - ``random_mem_ext``
     - strided, indexed (unordered and ordered), segment in each addressing mode and fault-only-first accesses completed, a fault inside a segment access, a misaligned element, a trimmed ``vl``
     - reports and the model's ``vl``
   * - ``subnormal_formats``
     - divide, square root or estimate of a subnormal at FP16, FP32 and FP64, ``vfwcvt.f.f.v`` of an FP16 subnormal
     - completed instructions and the model's registers
   * - ``elem_shapes``
     - strided, unordered indexed and ordered indexed loads and stores crossed with the instruction's EEW, index EEW crossed with data SEW, ``nf`` 2 to 8 crossed with unit-stride, strided and indexed segments, ``vloxei``, ``vsoxei``, ``vloxseg`` and ``vsoxseg``, a negative and a zero stride on a load and on a store
     - completed element-wise accesses, ``rs2`` and the model's ``vtype`` and ``vl``
   * - ``elem_faults``
     - a page or access fault in a field past 0 of a unit-stride, strided and indexed segment, a misaligned element of a strided and an indexed load and store, a unit-stride, strided and indexed segment load and a segment store completed from a nonzero ``vstart``, a fault-only-first segment load whose trim the next report sees, an error read beat and an error write response on an active element, a masked-off element on a faulting page of a load and a store
     - trap reports (``cause``, ``tval``, ``vstart``), the model's registers, ``vstart`` and ``vl``, and the model's translation and memory callbacks

   * - ``random_robust``
     - an illegal instruction that is a reserved encoding, an illegal EEW and LMUL combination or an illegal overlap, a vector instruction under ``vill``, an instruction completed at ``vl`` = 0 and with ``vstart`` at or past ``vl``, a completed FP instruction with a signaling NaN source element, a signaling NaN ``.vf`` scalar or an improperly boxed one, with a subnormal source at FP16, FP32 and FP64 and as the narrow input of a widening form at FP16 and FP32, a misaligned load and store, a page or access fault at element 0 and past it, a fault-only-first trim, SLVERR and DECERR read beats and write responses, and the error record read back valid
     - reports and the model state, the reference decoder, the R and B channels

``random_robust`` names why an instruction is illegal with the reference
decoder (``spw_ref_dec_pkg``). A word that the decoder rejects whatever the
state is a reserved encoding. A legal encoding is an overlap when it becomes
legal once its register fields are moved apart (to v8, v16 and v24 plus their
offsets within a group of eight, so that alignment is kept), and otherwise an
EEW and LMUL combination. An instruction that is legal at ``vstart`` 0 and a
valid ``frm`` counts in neither bin. Whole-register accesses and moves, which
ignore ``vl``, count in neither the ``vl`` = 0 nor the ``vstart`` bin.

The two element-wise covergroups compute the address of every field from
the scalar operands and the model's registers, as the specification defines
it, and never from the AXI requests. A fault counts as past field 0 when
``tval`` lies in a later field of the segment that the reported ``vstart``
names. An error counts when an active element of a completed access lies in
a 32-byte block that the AXI model answers with SLVERR or DECERR, which the
model's memory callback reports. A masked-off element counts when the
model's translation of its address faults. The fault-only-first trim is
taken from the next report, as for ``fault_only_first``.

``random_robust_reset`` has no covergroup of its own and fills the bins of
``random_robust`` and ``reset_mid_traffic``. The regression cases of the
random failures, the Spike replays, the design-review tests and the stress
tests have no cover points of their own,
since the test itself is the check. ``reset_mid_write``,
``random_intmul_e64`` and ``random_permute_mf8`` have none either. They
fill bins of ``reset_mid_traffic``, ``random_intmul`` and
``random_permute``.

Exclusions
----------

``dv/coverage/exclusions.txt`` holds one rule a line, as
``files | anchor | reason``. The anchor names the points that the rule
removes from both figures:

* ``ifndef SYNTHESIS`` removes every line inside such a region;
* ``function NAME`` removes a function from its header to ``endfunction``;
* ``returns`` removes the branch points whose own lines hold a ``return``;
* ``text LITERAL`` removes every point on a line that contains the literal.

A rule that matches no coverage point fails the report, so a rule cannot
outlive the code it was written for.

.. list-table::
   :header-rows: 1

   * - Rule
     - Reason
   * - ``ifndef SYNTHESIS`` in every RTL file
     - Assertion-only code and its helper logic, which synthesis leaves out
   * - ``returns`` in every RTL file
     - Verilator places the counter of a branch after its statements, so an arm that ends in ``return`` never counts even when it is taken
   * - The functions of ``spw_fma_csa_tree`` and ``spw_fma_booth``
     - Constant functions, called only to compute local parameters at elaboration

Note that an arm that ends in ``return`` is therefore neither hit nor missed
in the figures, and that the ``returns`` rule also removes the other arm of
an ``if`` written on one line with its ``return``.

Results
-------

Note that Verilator counts blocks, not statements. A point stands for every
line of its block, and continuous assignments carry no point at all, so the
line figure reads higher than a statement-level tool would give. The branch
figure is the stricter of the two.

Figures of the release tree
~~~~~~~~~~~~~~~~~~~~~~~~~~~

The figures below come from the clean-clone ``.ci/run`` of the release
tree (``make test`` with eight jobs, then ``make coverage``, which took the
data of the 114 top-level tests of that run). Every test passed and left its
data, and all 98 cover points of the test plan were hit.

.. list-table::
   :header-rows: 1

   * - Unit
     - Lines
     - Branches
   * - dispatch
     - 1173 of 1179 (99.5%)
     - 530 of 567 (93.5%)
   * - sequencer
     - 666 of 667 (99.9%)
     - 187 of 188 (99.5%)
   * - lane
     - 348 of 356 (97.8%)
     - 108 of 110 (98.2%)
   * - int_unit
     - 728 of 728 (100%)
     - 240 of 240 (100%)
   * - fp_add
     - 279 of 279 (100%)
     - 148 of 148 (100%)
   * - fma
     - 267 of 267 (100%)
     - 101 of 101 (100%)
   * - fdiv
     - 334 of 334 (100%)
     - 165 of 165 (100%)
   * - fcvt
     - 263 of 265 (99.2%)
     - 104 of 108 (96.3%)
   * - permute
     - 505 of 506 (99.8%)
     - 204 of 208 (98.1%)
   * - reduce
     - 248 of 248 (100%)
     - 104 of 106 (98.1%)
   * - lsu
     - 1464 of 1464 (100%)
     - 559 of 559 (100%)
   * - trap_ctrl
     - 39 of 39 (100%)
     - 18 of 18 (100%)
   * - common
     - 35 of 39 (89.7%)
     - 22 of 23 (95.7%)
   * - total
     - 6349 of 6371 (99.7%)
     - 2490 of 2541 (98.0%)

Both totals meet 90%. The exclusions removed 334 points. One unit figure
is under 90%, the line coverage of ``common`` (35 of 39, 89.7%). The report
prints it, and it does not fail the target. In the data of the twelve
measurement tests alone (below), the unhit lines of ``common`` are the
``clear_i`` arm of ``spw_fifo.sv``.

Every file of the LSU is hit in full. The hardest arm to reach is the
``page_skip`` arm of ``spw_lsu_store.sv`` that sets ``beats_done_q``. A masked
unit-stride store takes it when a faulting page that holds none of its active
elements becomes a skip record. ``store_page_skip`` was written for it but
does not reach it, because its stores are unmasked and trap at the faulting
page instead of skipping it. ``store_page_skip_held`` reaches it with masked
stores queued behind an older store whose W beats are held, which is also
the case in which a skip record must wait for the access's earlier bursts
(doc/lsu.rst, Store pipeline).

.. list-table:: LSU files
   :header-rows: 1

   * - File
     - Lines
     - Branches
   * - ``spw_lsu_walk.sv``
     - 125 of 125 (100%)
     - 57 of 57 (100%)
   * - ``spw_lsu_elem_hold.sv``
     - 21 of 21 (100%)
     - 12 of 12 (100%)
   * - ``spw_lsu_index_buf.sv``
     - 41 of 41 (100%)
     - 22 of 22 (100%)
   * - ``spw_lsu_assembly.sv``
     - 61 of 61 (100%)
     - 20 of 20 (100%)
   * - ``spw_lsu_store_elem.sv``
     - 49 of 49 (100%)
     - 6 of 6 (100%)
   * - ``spw_lsu_load.sv``
     - 385 of 385 (100%)
     - 136 of 136 (100%)
   * - ``spw_lsu_store.sv``
     - 284 of 284 (100%)
     - 117 of 117 (100%)
   * - ``spw_lsu_xlate.sv``
     - 284 of 284 (100%)
     - 112 of 112 (100%)
   * - ``spw_lsu.sv``, ``spw_lsu_lane_rd.sv``, ``spw_lsu_credit.sv``, ``spw_lsu_rdbuf.sv``, ``spw_axi_id_tracker.sv``
     - 214 of 214 (100%)
     - 77 of 77 (100%)

All 98 cover points were hit, the 17 element-wise ones among them.
Without ``elem_shapes`` and ``elem_faults`` the other tests leave eight bins
of the element-wise covergroups empty. Three more points need tests of their
own:

.. list-table::
   :header-rows: 1

   * - Cover point
     - Missed bins
     - Added test
   * - ``reset_mid_traffic.reset_with_axi_write_outstanding``
     - A reset with an AXI write outstanding, which the reset point of ``reset_mid_traffic`` does not reach
     - ``reset_mid_write``, seeds 305 and 306
   * - ``random_permute.lmul``
     - LMUL 1/8
     - ``random_permute_mf8``, seed 223
   * - ``random_intmul.single_width_at_sew``
     - Averaging add and subtract and scaling shifts at SEW 64
     - ``random_intmul_e64``, seed 213

Checking the verdicts
~~~~~~~~~~~~~~~~~~~~~

The failing side of the target was run on the data of the twelve
measurement tests (``perf_*``, ``dr12_lmul8_banks`` and
``dr13_unreported``), merged with ``verilator_coverage`` and reported with
``dv/coverage/report.py`` and the committed exclusions and known misses.
The report printed both totals and the unit figures under 90% and the
missed cover points, and ended with ``coverage: FAILED`` and exit status 2. The last step of
``run_coverage.sh``, run on the same report, failed with ``a target was
missed``, and with ``the report could not be made`` when the known-misses
list named a cover point that does not exist.

The passing side and every other verdict were run on small crafted data
files: totals over 90% with every point hit pass with a unit at 50% printed,
a branch total of 85% fails, a missed point fails unless it is listed and
then passes with its reason printed, a listed point that is hit is printed,
and an unparsed data line, an unparsed known-misses line, a missing data file
and a missing known-misses list each end the report with exit status 1.
These checks ran the report script directly, not ``make coverage``.

Run time
~~~~~~~~

The coverage build of ``tb_top`` and ``make coverage`` are timed with the
other steps of ``.ci/run``, and the README gives those step times. The
longest top-level tests start first, so that none of them runs alone at the
end.

What was not run
----------------

Only the top-level tests feed the figures. The unit testbenches are not built
with coverage, so a path that only a unit test reaches counts as missed.
Expression and toggle coverage (``--coverage-expr``, ``--coverage-toggle``)
are not measured.
