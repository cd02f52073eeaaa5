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

Run ``make coverage``. ``JOBS`` sets both the Verilator build jobs and the
number of tests that run at a time (all cores by default), and
``TEST_TIMEOUT`` the limit per test in seconds (600 by default). ``SPIKE``
names the Spike binary, as for ``make test-top``. The target is not part of
``make test``.

The run takes these steps:

#. It builds ``tb_top`` in ``build/coverage/obj`` from the same sources as
   ``make test-top`` (``rtl/spw_vpu.f``, ``dv/ref/ref.f`` and
   ``dv/tb/tb.f``), plus ``dv/coverage/spw_cover.sv`` with the cover points
   and ``dv/coverage/coverage.vlt``, with ``--coverage-line`` and
   ``--coverage-user``.
#. It builds and traces the Spike programs as ``make test-top`` does.
#. It runs every line of ``dv/tests/cases/top_tests.txt`` with the same test
   name and seed, ``JOBS`` at a time, each writing its own data file.
#. It merges the data files with ``verilator_coverage`` and annotates the RTL
   sources.
#. ``dv/coverage/report.py`` applies the exclusions and prints the figures
   and the cover points.

.. list-table:: Outputs in ``build/coverage``
   :header-rows: 1

   * - File
     - Content
   * - ``report.txt``
     - The printed report: units, totals, cover points and verdicts
   * - ``files.txt``
     - Line and branch figures per RTL file
   * - ``annotated/``
     - RTL sources below 100%, with the count of every point (``%000000`` marks a point never hit)
   * - ``merged.dat``, ``data/``
     - Merged coverage database and the data of each test
   * - ``results.txt``, ``logs/``
     - One result line per test and the test logs

The testbench uses its own C++ main (``dv/coverage/coverage_main.cpp``),
which lets ``$fatal`` and failed assertions end a test like ``$finish``, so a
failing test still writes its data. Tests in
``dv/tests/cases/known_failures.txt`` run and count, and so does every other
failing test, with a line that names it. ``make test-top`` remains the check
of the test results.

When the target fails
~~~~~~~~~~~~~~~~~~~~~

The target fails when a tool is missing or fails, when an input file is
missing, when a line of a data file or of the exclusions cannot be parsed,
when an exclusion matches no coverage point, and when a test crashes, times
out or leaves no data file.

A figure under 90% does not fail the target. The report then prints the
figure with ``MISSED``, for example
``coverage: branch coverage 89.9% against 90%: MISSED``, and the figure
belongs in the known issues of the README. A cover point that was not hit is
printed as missed, with its empty bins, and does not fail the target either.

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

The last six covergroups follow tests that the verifier's branch adds to the
test plan. They stay missed until those tests are on the branch you run.
The regression cases of the random failures, the Spike replays and the
design-review tests have no cover points of their own, since the test
itself is the check.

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

The design on main
~~~~~~~~~~~~~~~~~~

``make coverage`` with ``JOBS=2`` on the design of main (the branch of this
document, before the unit branches were merged) ran the 53 tests of its list
with Spike, and every test passed.

.. list-table::
   :header-rows: 1

   * - Unit
     - Lines
     - Branches
   * - dispatch
     - 926 of 1134 (81.7%)
     - 414 of 544 (76.1%)
   * - sequencer
     - 555 of 556 (99.8%)
     - 192 of 193 (99.5%)
   * - lane
     - 321 of 321 (100%)
     - 98 of 98 (100%)
   * - int_unit
     - 223 of 223 (100%)
     - 86 of 86 (100%)
   * - fp_add
     - 279 of 279 (100%)
     - 147 of 148 (99.3%)
   * - fma
     - 267 of 267 (100%)
     - 101 of 101 (100%)
   * - permute
     - 120 of 120 (100%)
     - 51 of 53 (96.2%)
   * - lsu
     - 789 of 790 (99.9%)
     - 280 of 282 (99.3%)
   * - trap_ctrl
     - 39 of 39 (100%)
     - 18 of 18 (100%)
   * - common
     - 35 of 39 (89.7%)
     - 22 of 23 (95.7%)
   * - total
     - 3554 of 3768 (94.3%)
     - 1409 of 1546 (91.1%)

Both figures meet 90%. The dispatch unit is lowest, because its decode
entries of the classes that main still reports illegal are never taken. The
conversion and divide units are not instantiated in the lanes on main, so
they have no points. All test plan cover points of the runnable tests were
hit except two of ``reset_mid_traffic`` (a reset with an AXI write or a
translation outstanding). The cover points of ``fault_only_first``,
``segment_resume``, ``vfredosum_nan`` and ``vrgather_past_vlmax`` were
missed, since those classes are reported illegal.

The merged design
~~~~~~~~~~~~~~~~~

To measure the design as it will be integrated, the branches lane, central,
perm, lsu and verify were merged on top of this branch in a scratch copy,
with only documents and the known-failure list in conflict, and
``make coverage`` was run there with ``JOBS=2`` and Spike. Its list has 81
tests. The 12 tests of strided, indexed, segment and fault-only-first
accesses failed, all of them listed as known failures, and every other test
passed.

.. list-table::
   :header-rows: 1

   * - Unit
     - Lines
     - Branches
   * - dispatch
     - 1158 of 1169 (99.1%)
     - 521 of 563 (92.5%)
   * - sequencer
     - 574 of 575 (99.8%)
     - 203 of 204 (99.5%)
   * - lane
     - 348 of 356 (97.8%)
     - 108 of 110 (98.2%)
   * - int_unit
     - 734 of 734 (100%)
     - 239 of 239 (100%)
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
     - 103 of 106 (97.2%)
   * - lsu
     - 932 of 933 (99.9%)
     - 324 of 326 (99.4%)
   * - trap_ctrl
     - 39 of 39 (100%)
     - 18 of 18 (100%)
   * - common
     - 35 of 39 (89.7%)
     - 22 of 23 (95.7%)
   * - total
     - 5716 of 5744 (99.5%)
     - 2260 of 2319 (97.5%)

The exclusions removed 331 points. Of the 71 cover points, 63 were hit.
These were missed:

* ``random_mem_ext`` (both), ``segment_resume`` and ``fault_only_first``,
  because strided, indexed, segment and fault-only-first accesses are still
  reported illegal;
* ``reset_mid_traffic``: a reset with an AXI write or a translation
  outstanding, which the test's reset point does not reach;
* ``random_permute``: LMUL 1/8;
* ``random_intmul``: averaging and scaling instructions at SEW 64.

That run used an earlier form of the ``random_intmul`` cross, which also
held three widening and narrowing pairs at SEW 64 that no instruction can
hit. Both ``random_intmul`` seeds were rerun on the present form and hit
every widening and narrowing pair.

Run time
~~~~~~~~

On this machine, shared with other builds at a load average of 15 to 29
on eight cores, ``make coverage`` with ``JOBS=2`` took 229 s on the design of
main (119 s to build, 53 tests whose own run times add up to 217 s) and
792 s on the merged design (323 s to build, 81 tests adding up to 923 s).
The longest tests are ``random_int`` seed 12 (76 s) and seed 11 (51 s). An
earlier merged run under a heavier load took 1649 s. The build is one
compile and gains little from more jobs, while the test phase divides by the
number of jobs. With eight jobs the merged design should therefore take
about eight minutes (323 s plus 923 s over eight), which fits next to the
other CI targets, so the full list runs and no subset is needed.

What was not run
----------------

Only the top-level tests feed the figures. The unit testbenches are not built
with coverage, so a path that only a unit test reaches counts as missed.
Expression and toggle coverage (``--coverage-expr``, ``--coverage-toggle``)
are not measured.
