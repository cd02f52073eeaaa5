Physical design
===============

Sparwood-VPU is synthesized and laid out with the OpenROAD flow scripts on
the ASAP7 PDK at 400 MHz. One flow configuration (``syn/config.mk``) and one
constraint file (``syn/constraint.sdc``) serve every block, so a unit run and
a full-design run see the same clock, the same port budgets and the same
libraries. Synthesis maps to the slow (SS) corner, and every timing figure
is given at both the slow corner (WC) and the fast corner (BC).

Running the flow
----------------

You need the OpenROAD flow scripts and must point ``FLOW_HOME`` at their
``flow`` folder. Every run goes into ``$(BUILD)/flow/<block>``, and nothing
from it is committed.

To synthesize and time the design, run::

   make synth JOBS=4

This takes the central units and the lane one after the other
(``spw_dispatch``, ``spw_sequencer``, ``spw_lsu``, ``spw_lane``,
``spw_permute_unit`` and ``spw_trap_ctrl``), because the whole of ``spw_vpu``
does not fit in one run of about 40 minutes on a shared machine. Set
``SYNTH_DESIGNS`` to choose the blocks, for example the full design on a
larger machine::

   make synth SYNTH_DESIGNS=spw_vpu JOBS=4

Each block goes through synthesis and floorplan. ``syn/timing.tcl`` then
times the floorplan database at both corners and writes
``spw_timing_2_floorplan.rpt`` into the block's report folder.
``syn/report.sh`` prints the cell count and area from Yosys, the worst setup
slack at each corner, and the five worst paths with their start, end and
logic depth. The target fails if any of these reports is missing.

To synthesize the full design bottom-up and time it as one netlist, run::

   make -j2 synth-full JOBS=2

The target runs these steps:

1. Each unit is synthesized in its own flow run (``synth-unit-spw_dispatch``,
   ``-spw_sequencer``, ``-spw_lsu``, ``-spw_trap_ctrl``,
   ``-spw_permute_unit`` and ``-spw_lane``) and timed alone at stage
   ``1_synth`` like ``make synth`` does.
2. ``spw_vpu`` is synthesized by the flow with these six units as black
   boxes (``synth-top``, work folder ``$(BUILD)/flow/spw_vpu_full``).
3. ``syn/stitch.tcl`` links the top netlist and the six unit netlists into
   one design in OpenROAD, reads ``syn/constraint.sdc`` and runs
   ``syn/timing.tcl`` on it at WC and BC. The report is
   ``spw_timing_stitched.rpt`` in the top's report folder, with up to 200
   endpoints per corner.
4. ``syn/full_report.sh`` prints the cell table and the stitched slack.

Steps 3 and 4 alone are ``make synth-stitch``, which you can run again once
the netlists exist. A unit that is up to date is not synthesized again, but
it is timed again.

``-j2`` runs two unit syntheses at once, which is the most a shared machine
with 24 GiB can hold. The units keep their large submodules as modules of
their own (``SYNTH_KEEP_MODULES`` in ``syn/config.mk``), so the cell table can
list them and ABC maps each one alone. Without this, ABC spent over an hour
on the flat sequencer.

slang cannot black-box a module with type parameters, which ``spw_lsu``
has, so ``syn/blackbox.tcl`` empties the six units after elaboration in the
top run and renames them to the module names of their own runs. The four
lanes differ only in ``LaneId``, which sets two constant bits of the element
index in the lane and in its integer unit. One lane is synthesized with
``LaneId`` 0 and stands for all four in the stitched netlist, so the element
index logic of lanes 1 to 3 is timed with the constants of lane 0.

To place and route, run::

   make pnr JOBS=2

``make pnr`` lays out the blocks that a machine with 24 GiB can route, one
after the other and smallest first: ``spw_trap_ctrl``, the lane's
``spw_fp_add_unit``, ``spw_fcvt_unit``, ``spw_fdiv_unit`` and
``spw_lane_vrf``, ``spw_reduce_unit``, ``spw_fma_unit``, ``spw_dispatch``
and ``spw_int_unit``. It stops at the first block that fails. Set
``PNR_DESIGNS`` to choose the blocks, for example one unit::

   make pnr PNR_DESIGNS=spw_fp_add_unit JOBS=2

Each block runs through detailed route and the final report. The timing
script then reads the extracted parasitics of ``6_final`` and prints setup
and hold slack at both corners, and ``syn/report.sh`` adds the router's
violation count. The target fails on negative slack or on any router
violation.

The lane (about 370,000 cells), ``spw_lsu``, ``spw_sequencer`` and
``spw_permute_unit`` are beyond what such a machine routes, because about
60,000 ASAP7 cells already take 18 GiB in the router. Their figures are the
post-synthesis ones under Results. Run one layout at a time, and note that
``JOBS`` sets ``NUM_CORES`` of the flow.

The flow does not notice a change of ``syn/config.mk``. To lay out a block
again with new settings, delete the stage files from ``2_`` on in its
``results``, ``logs`` and ``reports`` folders first.

Constraints
-----------

.. list-table::
   :header-rows: 1

   * - Item
     - Value
   * - Clock ``clk`` on ``clk_i``
     - 2500 ps period
   * - Clock uncertainty
     - 50 ps
   * - Input and output delay, maximum
     - 750 ps (30% of the period)
   * - Input and output delay, minimum
     - 20 ps
   * - ``rst_ni`` at the top level
     - false path

The 750 ps budget stands for the neighbouring unit's logic and the wire
between the two. It is generous for the lane, whose ports are all registered,
and an estimate for central-unit outputs that are not registered, such as
``insn_o`` of ``spw_dispatch``. Every input and output carries both a maximum
and a minimum delay, so hold is checked at the ports as well.

``rst_ni`` is a false path only when ``spw_vpu`` is the top, because there it
feeds nothing but the reset synchronizer. In a unit run the port stands for
the synchronized reset, so its recovery and removal checks are timed like
data once the reset net has been buffered.

Flow settings
-------------

The settings below differ from the flow's defaults.

.. list-table::
   :header-rows: 1

   * - Setting
     - Value
     - Reason
   * - ``SYNTH_HDL_FRONTEND``
     - ``slang``
     - The RTL uses SystemVerilog packages and structs.
   * - ``SYNTH_ARGS``
     - ``-noabc -noshare``
     - Yosys's SAT resource sharing does not finish on the wide operand
       multiplexers (a run of ``spw_sequencer`` stayed in the ``share`` pass
       for over an hour), so it is skipped.
   * - ``CORNER``, ``CORNERS``
     - ``WC``, ``WC BC``
     - Synthesis maps to the slow corner, and timing covers both.
   * - ``ADDER_MAP_FILE``
     - empty
     - Yosys keeps its own adder architecture.
   * - ``HOLD_SLACK_MARGIN``
     - 10 ps
     - Hold repair at CTS and after global route aims 10 ps above zero, so
       that the extracted parasitics after detailed route still leave
       positive hold slack.
   * - ``PRE_CTS_TCL``, ``PRE_GLOBAL_ROUTE_TCL``
     - ``syn/hold_repair.tcl``
     - Raises the share of buffers that hold repair may add from the
       flow's 20% of the instances to ``SPW_MAX_BUFFER_PERCENT`` (50% by
       default). Every input carries a 20 ps minimum delay from the ideal
       clock, while the capturing flop sees the propagated clock tree, so
       each input-fed flop needs hold buffers.
   * - ``CORE_UTILIZATION``, ``PLACE_DENSITY``
     - 45%, 0.55, lower per block
     - A block laid out with other values keeps them in its own section of
       ``syn/config.mk``, listed under Place and route.

Before placement the reset nets are not buffered and hold has not been
repaired, so the floorplan timing of ``make synth`` covers setup to data pins
and outputs only. It uses the Liberty pin loads without wire parasitics,
because cells have no position yet. Expect the placed figures to be lower.

Results
-------

Slack is in picoseconds against the 2500 ps clock. The full-design figures
of the release tree come first, then those of earlier trees. The unit figures after them are earlier runs of ``make synth``,
each on the unit's RTL of its time, and the units' own sections give their
worst paths.

Full design of the release tree
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The figures of this section were produced by ``make -j2 synth-full JOBS=2``
on the RTL of commit 1e478f9, every unit and the stitched design from the
same run. The units took about 70 minutes with two at a time, the lane alone
about 45 minutes. The stitched timing that ``make synth-full`` starts at the
end was stopped by the out-of-memory killer at 10.5 GB, while a layout run
held another 8.7 GB. ``make synth-stitch`` then ran alone in about 8 minutes,
on the same unit netlists. A later fix of the LSU's load send stage added a
count of unsent read slots, so ``make synth-unit-spw_lsu`` synthesized the
LSU again on the release RTL (commit 4c2c5cd), and ``make synth-stitch``
timed the stitched design again with that netlist and the other units'
netlists of 1e478f9, whose synthesized RTL the release does not change. The
LSU rows and the stitched figures below are from those two runs. The
figures are taken after synthesis, without wire parasitics, and cover setup
to data pins and outputs only.

.. list-table::
   :header-rows: 1

   * - Block or module
     - Cells
     - Area (um\ :sup:`2`)
     - WC setup slack alone
     - BC setup slack alone
   * - ``spw_dispatch``
     - 44,256
     - 5,536
     - +71.9
     - +696.2
   * - ``spw_sequencer``
     - 176,112
     - 20,589
     - +154.1
     - +727.4
   * - |ind| ``u_scoreboard`` (``spw_scoreboard``)
     - 47,944
     - 5,343
     -
     -
   * - |ind| three vector streams (``spw_seq_vec_stream``)
     - 63,147
     - 7,031
     -
     -
   * - |ind| ``u_mem`` (``spw_seq_mem_stream``)
     - 14,046
     - 1,510
     -
     -
   * - |ind| ``u_xlane`` (``spw_seq_xlane_stream``)
     - 16,966
     - 1,504
     -
     -
   * - |ind| remainder
     - 34,009
     - 5,201
     -
     -
   * - ``spw_lane`` (each of four)
     - 370,666
     - 45,482
     - +699.3
     - +1620.4
   * - |ind| ``u_vrf`` (``spw_lane_vrf``)
     - 34,413
     - 4,932
     -
     -
   * - |ind| five operand collectors
     - 104,534
     - 12,806
     -
     -
   * - |ind| ``u_fma`` (``spw_fma_unit``)
     - 43,446
     - 5,264
     -
     -
   * - |ind| ``u_fp_add`` (``spw_fp_add_unit``)
     - 20,877
     - 2,319
     -
     -
   * - |ind| ``u_fdiv`` (``spw_fdiv_unit``)
     - 29,942
     - 3,448
     -
     -
   * - |ind| ``u_fcvt`` (``spw_fcvt_unit``)
     - 26,492
     - 3,036
     -
     -
   * - |ind| ``u_int`` (``spw_int_unit``)
     - 63,226
     - 7,242
     -
     -
   * - |ind| ``u_writeback`` (``spw_lane_writeback``)
     - 4,052
     - 415
     -
     -
   * - |ind| remainder
     - 43,684
     - 6,021
     -
     -
   * - ``spw_lsu``
     - 284,774
     - 36,189
     - +269.2
     - +795.0
   * - |ind| ``u_xlate`` (``spw_lsu_xlate``)
     - 37,441
     - 4,158
     -
     -
   * - |ind| ``u_load`` (``spw_lsu_load``)
     - 115,458
     - 14,584
     -
     -
   * - |ind| ``u_store`` (``spw_lsu_store``)
     - 70,345
     - 8,661
     -
     -
   * - |ind| ``u_lane_rd`` (``spw_lsu_lane_rd``)
     - 14,534
     - 1,922
     -
     -
   * - |ind| remainder
     - 46,996
     - 6,864
     -
     -
   * - ``spw_trap_ctrl``
     - 676
     - 112
     - +926.6
     - +938.8
   * - ``spw_permute_unit``
     - 123,686
     - 14,800
     - +552.4
     - +1397.9
   * - |ind| ``u_reduce`` (``spw_reduce_unit``)
     - 36,049
     - 4,236
     -
     -
   * - ``spw_vpu`` (four lanes, every unit and 14 cells of its own)
     - 2,112,182
     - 259,158
     - +30.2 stitched
     - +891.2 stitched

No endpoint of the stitched design has negative setup slack at either
corner. At WC, 47 of the 200 paths that the report lists have less than the
250 ps that the design aims for before placement, because the lane, LSU,
sequencer and permute unit are not routed here and their wires are never
timed. They fall into three groups:

.. list-table::
   :header-rows: 1

   * - Path
     - Endpoints
     - WC slack
     - Logic depth
   * - Dispatch report queue pointer (``u_report_queue.free_ptr_q``) to
       output ``issue_ready_o``, behind the 750 ps output budget
     - 1
     - +30.2
     - 40
   * - Dispatch execute stage (``exe_q``) through decode into the sequencer's
       input entry (``u_sequencer/in_entry_q``)
     - 13
     - +39.1 to +241.9
     - 45 to 50
   * - Chaining path, from a vector stream's report pointer (``write_ptr_q``)
       into the sequencer's issue flags (``read_issue_fin_q``, ``issue_fin_q``)
     - 33
     - +154.1 to +231.7
     - 45 to 48

These paths were not pipelined, because a register on the issue path or the
chaining path costs a cycle of issue or of chaining. They are listed under
Known issues in the README. With the LSU netlist of 1e478f9, the LSU's
translation record (``u_xlate/rec_o``) into the load and store records
stood at +180.3 to +232.8 ps in the same list. With the release netlist the
LSU's worst stitched path is +269.2 ps, from ``u_store/rec_send_q`` into
``u_store/bursts_q``. The fix touched only the load send stage, and why the
record path gained that slack was not examined.

Full design of 960c540
~~~~~~~~~~~~~~~~~~~~~~

The figures of this section were produced by ``make -j2 synth-full JOBS=2``
on the RTL of commit 960c540, every unit from the same commit. They are
taken after synthesis, without wire parasitics, and cover setup to data pins
and outputs only. The sequencer and the LSU changed after that commit, and
their new figures are given under Sequencer and LSU after 960c540.

The table lists the ASAP7 cells and area of every unit after synthesis. Each
unit keeps its large submodules as modules of their own, and the indented
rows give them. The remainder row of a unit is what lies outside those
modules. The full design contains four lanes, and ``spw_vpu`` adds five
cells of its own (the reset synchronizer and a tie cell).

.. list-table::
   :header-rows: 1

   * - Block or module
     - Cells
     - Area (um\ :sup:`2`)
   * - ``spw_dispatch``
     - 44,221
     - 5,551
   * - ``spw_sequencer``
     - 247,452
     - 29,978
   * - |ind| ``u_scoreboard`` (``spw_scoreboard``)
     - 93,637
     - 11,933
   * - |ind| three vector streams (``spw_seq_vec_stream``)
     - 79,108
     - 8,845
   * - |ind| ``u_mem`` (``spw_seq_mem_stream``)
     - 15,302
     - 1,613
   * - |ind| ``u_xlane`` (``spw_seq_xlane_stream``)
     - 21,439
     - 2,021
   * - |ind| remainder (window, input stage, mask turn, LSU read counts)
     - 37,966
     - 5,567
   * - ``spw_lane`` (each of four)
     - 370,625
     - 45,479
   * - |ind| ``u_vrf`` (``spw_lane_vrf``)
     - 34,413
     - 4,932
   * - |ind| operand collector of the FMA port
     - 25,583
     - 3,134
   * - |ind| operand collector of the FP port
     - 32,291
     - 3,940
   * - |ind| operand collector of the integer port
     - 31,768
     - 3,919
   * - |ind| two read collectors of the LSU and cross-lane ports
     - 15,288
     - 1,838
   * - |ind| ``u_fma`` (``spw_fma_unit``)
     - 43,446
     - 5,264
   * - |ind| ``u_fp_add`` (``spw_fp_add_unit``)
     - 20,877
     - 2,319
   * - |ind| ``u_fdiv`` (``spw_fdiv_unit``)
     - 29,942
     - 3,448
   * - |ind| ``u_fcvt`` (``spw_fcvt_unit``)
     - 26,887
     - 3,082
   * - |ind| ``u_int`` (``spw_int_unit``)
     - 62,684
     - 7,177
   * - |ind| ``u_writeback`` (``spw_lane_writeback``)
     - 4,052
     - 415
   * - |ind| remainder (arbiters, ports, queues, report)
     - 43,394
     - 6,012
   * - ``spw_lsu``
     - 282,439
     - 36,130
   * - |ind| ``u_xlate`` (``spw_lsu_xlate``)
     - 36,555
     - 4,072
   * - |ind| ``u_load`` (``spw_lsu_load``)
     - 115,250
     - 14,534
   * - |ind| ``u_store`` (``spw_lsu_store``)
     - 69,798
     - 8,624
   * - |ind| ``u_lane_rd`` (``spw_lsu_lane_rd``)
     - 14,275
     - 1,899
   * - |ind| remainder (instruction queue, masks, index buffer)
     - 46,561
     - 7,001
   * - ``spw_trap_ctrl``
     - 676
     - 112
   * - ``spw_permute_unit``
     - 123,686
     - 14,800
   * - |ind| ``u_reduce`` (``spw_reduce_unit``)
     - 36,049
     - 4,236
   * - |ind| remainder (data queues, engine, move network)
     - 87,637
     - 10,564
   * - ``spw_vpu`` (four lanes and every unit)
     - 2,180,988
     - 268,490

.. |ind| unicode:: U+2003

Each unit run of ``make synth-full`` also times the unit alone, with the
750 ps port budgets of the SDC. These figures come from the same runs.

.. list-table::
   :header-rows: 1

   * - Unit
     - WC setup slack
     - BC setup slack
     - Worst WC path
   * - ``spw_dispatch``
     - +67.5
     - +695.7
     - ``exe_q[48]`` to output ``stores_in_dispatch_o[0]``, 32 cells
   * - ``spw_sequencer``
     - -464.8
     - +664.1
     - input ``lane_report_i[12]`` to ``reads_out_q[24]``, 45 cells
   * - ``spw_lane``
     - +678.5
     - +1611.8
     - ``u_int/u_div.partial_q[2]`` to ``u_int/u_div.result_o[63]``, 30 cells
   * - ``spw_lsu``
     - +31.7
     - +840.1
     - ``u_xlate/walk_qidx_o[3]`` to ``u_index_buf.used_q[6]``, 53 cells
   * - ``spw_trap_ctrl``
     - +926.6
     - +938.8
     - input ``drain_req_i`` to output ``drain_ack_o``, 1 cell
   * - ``spw_permute_unit``
     - +552.4
     - +1397.9
     - ``g_data[3].u_data_fifo.read_ptr_q[1]`` to
       ``u_reduce/u_fp_add.u_add_f64.u_close.shift_limit_q[9]``, 41 cells

The sequencer misses setup at WC on its own. Its worst paths all start at
the lane report input (``lane_report_i``) and run through the scoreboard
clear and query and the memory stream's issue decision into the issue flags
(``issue_fin_q``) and the outstanding LSU read counts (``reads_out_q``), 42
to 47 cells deep. This is the chaining path, on which a lane report clears
the scoreboard and the same cycle's query lets a dependent micro-op issue.
Paths launched from registers inside the sequencer have more margin, for
example +601.8 ps from ``reads_out_q[90]`` to ``reads_out_q[24]``. In the
full design the report comes from a register in each lane, and only the
stitched timing replaces the 750 ps input budget with that launch.

The LSU's worst paths run from the walker's queue index
(``u_xlate/walk_qidx_o``) through the slot search of the index buffer into
its slot flags (``u_index_buf.used_q``), 51 to 54 cells deep. Only these 16
endpoints have less than +200 ps. The walker's 64-bit address add is not
critical (+914 ps into ``u_walk.seg_addr_q``). The dispatch path runs from the
execute stage register through decode to the unregistered count of stores
in dispatch, where the 750 ps output budget applies.

Stitched timing
^^^^^^^^^^^^^^^

``make synth-stitch`` links the top and the unit netlists into one design
and times it at both corners with the project's SDC, so the paths between
the units are timed from their real launch registers instead of the 750 ps
port budgets. The stitched run that ``make synth-full`` started on 960c540
was stopped by the out-of-memory killer of the shared machine at 4.2 GB, so
960c540 has no stitched figure. ``make synth-stitch`` was then run with the
netlist of an earlier span scoreboard sequencer in place of that of 960c540
(2,099,054 cells). That sequencer was synthesized before a load's index reads
were held behind an older store's, which commit c09f4e0 adds, and no commit
on main holds exactly that design. The run needed about 10 GB and 8 minutes.
No endpoint has negative setup slack at either corner.

.. list-table::
   :header-rows: 1

   * - Corner
     - Worst setup slack
     - Worst path
     - Logic depth
   * - WC
     - +9.0
     - ``u_sequencer/g_vec[2].u_stream/write_ptr_q[1]`` to
       ``u_sequencer/issue_fin_q[1]``
     - 49
   * - BC
     - +909.5
     - ``u_dispatch/u_report_queue.free_ptr_q[0]`` to output ``issue_ready_o``
     - 35

The ten worst paths at WC all lie inside the central units:

.. list-table::
   :header-rows: 1

   * - Path
     - WC slack
     - Logic depth
   * - Chaining path, from a vector stream's report pointer (``write_ptr_q``)
       into the sequencer's issue flags (``issue_fin_q``)
     - +9.0 to +56.3
     - 48 to 49
   * - Walker queue index of the LSU (``u_xlate/walk_qidx_o``) through the
       index buffer's slot search into ``u_index_buf.used_q``
     - +31.7 to +60.3
     - 52 to 54
   * - Dispatch report queue pointer to output ``issue_ready_o``
     - +55.1
     - 35

Note that these paths have no wire parasitics yet, so they have too little
margin for placement. The chaining path is the one the sequencer misses on
its own above, now launched from the lane's report register. The LSU path
is the one that 58b66ec shortens (see below), and ``issue_ready_o`` carries
the 750 ps output budget of the SDC.

Sequencer and LSU after 960c540
^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^

The sequencer with the span scoreboard (commit c09f4e0) and the LSU whose
index buffer serves the walker from its head slot (commit 58b66ec) were
synthesized again with ``make synth-unit-spw_sequencer`` and
``make synth-unit-spw_lsu`` on commit 8d3d863. Both were timed alone like
the units above. The other units have the same RTL as in 960c540.

.. list-table::
   :header-rows: 1

   * - Block or module
     - Cells
     - Area (um\ :sup:`2`)
   * - ``spw_sequencer``
     - 165,300
     - 19,600
   * - |ind| ``u_scoreboard`` (``spw_scoreboard``)
     - 37,028
     - 4,323
   * - |ind| three vector streams (``spw_seq_vec_stream``)
     - 62,900
     - 7,022
   * - |ind| ``u_mem`` (``spw_seq_mem_stream``)
     - 14,072
     - 1,512
   * - |ind| ``u_xlane`` (``spw_seq_xlane_stream``)
     - 17,041
     - 1,519
   * - |ind| remainder (window, input stage, mask turn, LSU read counts)
     - 34,259
     - 5,223
   * - ``spw_lsu``
     - 284,170
     - 36,143
   * - |ind| ``u_xlate`` (``spw_lsu_xlate``)
     - 36,365
     - 4,073
   * - |ind| ``u_load`` (``spw_lsu_load``)
     - 115,919
     - 14,597
   * - |ind| ``u_store`` (``spw_lsu_store``)
     - 70,190
     - 8,670
   * - |ind| ``u_lane_rd`` (``spw_lsu_lane_rd``)
     - 14,452
     - 1,917
   * - |ind| remainder (instruction queue, masks, index buffer)
     - 47,244
     - 6,885

.. list-table::
   :header-rows: 1

   * - Unit
     - WC setup slack
     - BC setup slack
     - Worst WC path
   * - ``spw_sequencer`` (c09f4e0)
     - -324.5
     - +745.5
     - input ``lane_report_i[13]`` to ``issue_fin_q[3]``, 42 cells
   * - ``spw_lsu`` (58b66ec)
     - +270.2
     - +833.2
     - ``u_xlate/rec_o[73]`` to ``u_load/alloc_rblk_q[6]``, 46 cells

The span scoreboard takes about 56,500 cells out of the scoreboard and
16,000 out of the three vector streams, so the sequencer shrinks from
247,452 to 165,300 cells. The count of reads in flight (``reads_out_q``) is now updated
one cycle after the issue and has left the worst paths. The chaining path
still misses behind the 750 ps input budget. It runs from
``lane_report_i`` into the issue flags of the vector streams
(``issue_fin_q``) and the mask owner (``mask_owner_q``), 40 to 42 cells
deep. From a register inside the sequencer the worst path found into
``issue_fin_q[1]`` started at ``read_issue_fin_q[3]`` with +840.5 ps in the
first run of the span scoreboard, which gave 165,518 cells, -327.6 ps and
+742.8 ps.

The LSU of 58b66ec has 284,170 cells against 282,439 on 960c540. Its
worst path runs from ``u_xlate/rec_o[73]`` to ``u_load/alloc_rblk_q[6]``
(46 cells) with +270.2 ps at WC, so the index buffer's slot flags now have
at least that much. Stitched with this LSU and the earlier span scoreboard
sequencer of the stitched run above (``make synth-stitch``), the worst setup
slack is +9.0 ps at WC, from ``u_sequencer/g_vec[2].u_stream/write_ptr_q[1]`` to ``u_sequencer/issue_fin_q[1]`` (49 cells), and
+909.5 ps at BC. No endpoint has negative setup slack at either corner.

Sequencer chaining path
^^^^^^^^^^^^^^^^^^^^^^^

The scoreboard now prepares each query's hits from the registered spans, and
the late clear valids only pick between the held hit and the hit that stays
after the clear, as described in the sequencer document, section Chaining and
timing. The vector streams also load ``uop_o`` and the free ring slot without
the issue, and the issue flags and mask owner are decoded ahead of it. The
sequencer was synthesized again with ``make synth-unit-spw_sequencer JOBS=2``
(stage 1_synth, no wire parasitics, 750 ps input and output budgets) and
compared with a run on the commit before the change.

.. list-table::
   :header-rows: 1

   * - ``spw_sequencer``
     - Before
     - After
   * - Cells
     - 165,300
     - 176,803
   * - ``u_scoreboard`` cells
     - 37,028
     - 47,944
   * - Area (um\ :sup:`2`)
     - 19,600
     - 20,654
   * - WC setup slack, worst path
     - -324.5
     - +189.5
   * - WC setup slack from ``lane_report_i``
     - -324.5 (42 cells)
     - +324.7 (35 cells)
   * - BC setup slack
     - +745.5
     - +727.8

The path from ``lane_report_i`` to ``issue_fin_q`` and ``mask_owner_q`` was
the worst path of the unit and now has +324.7 ps. Its scoreboard share has
shrunk from about 20 cells to 8. The worst path is now internal, from a
vector stream's report pointer (``write_ptr_q``) through the selection of its
write record, the compare of the new low bound and the memory stream's issue
into ``read_issue_fin_q``, 46 cells deep. The mask owner's iid no longer
depends on the issue, and the valid bit of the mask owner has +563.4 ps. The
added cells are the selection of each clear port's hit bits and high bound
from the 32 entries, and the compares of the new low bounds. The sequencer
has not yet been stitched into the full design with this netlist.

Unit synthesis and timing
~~~~~~~~~~~~~~~~~~~~~~~~~

Before ``make synth-full`` existed, each unit was synthesized and timed on
its own from the same configuration and SDC, through the steps of
``make synth`` one at a time (the flow's synth and floorplan targets, then
``syn/timing.tcl`` and ``syn/report.sh``). The table below keeps those
figures. ``spw_dispatch`` and ``spw_trap_ctrl`` were measured before their
latest changes at the time.

.. list-table::
   :header-rows: 1

   * - Block (measured with)
     - Cells
     - Area (um\ :sup:`2`)
     - WC setup slack
     - BC setup slack
   * - ``spw_lane`` (``make synth``, timed after synthesis)
     - 326,698
     - 40,797
     - +387
     - +1456
   * - ``spw_fp_add_unit`` (``make synth``)
     - 20,676
     - 2,313
     - +338
     - +1052
   * - ``spw_dispatch`` (``make synth``)
     - 42,105
     - 5,285
     - +300
     - +824
   * - ``spw_trap_ctrl`` (``make synth``)
     - 659
     - 110
     - +1459
     - +1587
   * - ``spw_fcvt_unit`` (``make synth``)
     - 26,730
     - 3,052
     - +917
     - +1333
   * - ``spw_fdiv_unit`` (``make synth``)
     - 29,276
     - 3,369
     - +903
     - +1539
   * - ``spw_int_unit`` (``make synth``)
     - 62,965
     - 7,236
     - +113
     - +933
   * - ``spw_permute_unit`` with ``spw_reduce_unit`` (``make synth``)
     - 117,231
     - 14,157
     - +620
     - +1403
   * - ``spw_reduce_unit`` alone (``make synth``)
     - 36,419
     - 4,292
     - +335
     - +858
   * - ``spw_lsu`` (``make synth``, timed after synthesis)
     - 241,814
     - see LSU size
     - +143
     - +572
   * - ``spw_sequencer``
     - not finished here, see Full design
     -
     -
     -

The lane was timed on its synthesized netlist (stage ``1_synth``) because the
floorplan's timing repair on 327,000 cells did not fit in the session. The
other blocks were timed after floorplan (stage ``2_floorplan``). Neither has
wire parasitics, so expect less slack after placement.

The worst setup paths at the slow corner are listed below.

.. list-table::
   :header-rows: 1

   * - Block
     - Start
     - End
     - Logic depth
     - Slack
   * - ``spw_lane``
     - ``u_fdiv.rm_q[1]``
     - ``u_fdiv.u_slot_f64.result_o[10]``
     - 40
     - +387
   * - ``spw_fp_add_unit``
     - input ``a_i[18]``
     - ``g_add_f32[1].u_add.u_far.shift_q[1]``
     - 29
     - +338
   * - ``spw_dispatch``
     - ``exe_q[50]``
     - output ``insn_o[118]``
     - 28
     - +300
   * - ``spw_trap_ctrl``
     - input ``lsu_report_i[17]``
     - ``report_o[89]``
     - 5
     - +1459

In the lane the FP64 rounding of the divider sets the limit, from its
registered rounding mode to the result register, closely followed by the
fixed-point datapath of the integer unit (+407 ps). In ``spw_fp_add_unit``
alone the first stage is worst, because the 750 ps input budget sits in front
of the exponent compare and the shift decision of the f32 far path. Inside
the lane those inputs come from operand collector registers. The dispatch path
runs from the execute stage register through decode to the unregistered
``insn_o`` output, where the 750 ps output budget applies.

``spw_lsu`` used to fail on its one combinational path from the load write
grant to ``ldw_ready_o`` by 517 ps at the slow corner. That ready is now
registered, and the current LSU figures and paths are given under LSU size
below. Every block listed had positive setup slack before placement.

The lane figure includes the sixteen hidden scratch registers and the
divide, conversion, multiply, integer divide and fixed-point units. Its run
(``make synth SYNTH_DESIGNS=spw_lane JOBS=2``) took 43 minutes and 7 GB in
Yosys on the shared machine, and the lane was then timed with
``syn/timing.tcl`` at stage ``1_synth``. The floorplan did not finish in the
session. A first attempt stopped at the flow's 4,096-bit memory check,
because the register file was one array of four banks (6,144 bits), so each
bank is now an array of its own.

Place and route
~~~~~~~~~~~~~~~

The blocks below were laid out with ``make pnr PNR_DESIGNS=<block>``, one
or two at a time. Each block gets two attempts. A block that does not route
in two is listed as a miss with its best figure and the reason. The settings
that differ from the defaults of ``syn/config.mk`` are kept in the block's
own section of that file. The routed figures come from ``syn/timing.tcl`` at
stage ``6_final`` on the extracted parasitics, and the router's violation
count from ``syn/report.sh``.

.. list-table::
   :header-rows: 1

   * - Block
     - Cells after synthesis
     - Settings
     - Result
   * - ``spw_fcvt_unit``
     - 26,730
     - ``CORE_UTILIZATION`` 30, ``PLACE_DENSITY`` 0.45
     - Routed at the first attempt (commit 0913420, ``JOBS=2``), with 0
       router violations. Setup slack +338.7 ps at WC and +1058.9 ps at BC,
       hold slack +68.0 ps at WC and +6.9 ps at BC. CTS inserted 3,312 hold
       buffers. Detailed route took 63 minutes and 9.3 GB and converged in
       six iterations.
   * - ``spw_fdiv_unit``
     - 29,276
     - ``CORE_UTILIZATION`` 30, ``PLACE_DENSITY`` 0.45
     - Routed at the first attempt (commit 629e080, ``JOBS=4``), with 0
       router violations. Setup slack +411.7 ps at WC and +1234.2 ps at BC,
       hold slack +69.1 ps at WC and +7.5 ps at BC. CTS inserted 3,467 hold
       buffers. Detailed route took 32 minutes and 10.4 GB and converged in
       five iterations.
   * - ``spw_lane_vrf``
     - 35,308
     - ``CORE_UTILIZATION`` 30, ``PLACE_DENSITY`` 0.45
     - Routed at the first attempt (commit 629e080, ``JOBS=4``), with 0
       router violations. Setup slack +546.1 ps at WC and +1135.1 ps at BC,
       hold slack +66.0 ps at WC and +7.4 ps at BC. CTS inserted 14,746 hold
       buffers, because most of its flops load input ports directly.
       Detailed route took 31 minutes and 14.7 GB and converged in four
       iterations.
   * - ``spw_trap_ctrl``
     - 676
     - ``CORE_UTILIZATION`` 20, ``PLACE_DENSITY`` 0.40,
       ``SPW_MAX_BUFFER_PERCENT`` 100
     - Miss after two attempts. Both stopped in hold repair at CTS when the
       buffer limit was reached, at the flow's 20% after 265 hold buffers
       with -124.9 ps of hold slack left, and at 100% after 1,369 buffers
       with -51.5 ps left.
   * - ``spw_fp_add_unit``
     - 20,676
     - ``CORE_UTILIZATION`` 30, ``PLACE_DENSITY`` 0.45
     - Miss after two attempts, both stopped in detailed route for time on a
       loaded machine. The better one got through global route with 2,258
       hold buffers inserted at CTS. ``syn/timing.tcl`` at stage
       ``5_1_grt`` (placement parasitics) gives +84.5 ps setup and +70.2 ps
       hold slack at WC, and +976.2 ps setup and +8.7 ps hold slack at BC.
       Its detailed route was stopped in the second iteration, after about
       75 minutes, with 6,546 violations after the first.
   * - ``spw_reduce_unit``
     - 36,329
     - ``CORE_UTILIZATION`` 30, ``PLACE_DENSITY`` 0.45
     - Miss after two attempts. The first (commit 5ed5152, ``JOBS=2``) was
       stopped unfinished in the first iteration of detailed route, at
       6,766 violations and 10 GB. The second (same commit and RTL as the
       release, ``JOBS=6``) continued from the first one's global route and
       was killed by the out-of-memory killer at 15.3 GB after 57 minutes,
       in the ninth iteration of detailed route with 28 violations left,
       when a CI run started beside it. ``syn/timing.tcl`` at ``5_1_grt``
       (placement parasitics) gives +12.4 ps setup and +69.1 ps hold slack
       at WC, and +538.0 ps setup and -42.1 ps hold slack at BC. The worst
       setup paths run from the clock to the output ``wr_o``, behind the
       750 ps output budget.
   * - ``spw_fma_unit``
     - 43,071
     - ``CORE_UTILIZATION`` 30, ``PLACE_DENSITY`` 0.45,
       ``SETUP_SLACK_MARGIN`` 100
     - Routed at the second attempt (commit c9394f5, the release RTL,
       ``JOBS=3``), with 0 router violations. Setup slack +73.5 ps at WC and
       +965.3 ps at BC, hold slack +69.0 ps at WC and +8.1 ps at BC. CTS
       inserted 244 hold buffers and global route 6. Detailed route took 55
       minutes and 14.3 GB and converged in six iterations. The first attempt,
       without the setup margin, routed with 0 violations in 45 minutes but
       had -17.1 ps of setup slack at WC, from input ``c_i[59]`` to
       ``u_slot_f64.s2_top_exponent[1]`` (51 cells, behind the 750 ps input
       budget), where global route had estimated +82.0 ps. The second attempt
       repairs setup 100 ps above zero at CTS and after global route, which
       raised the estimate after global route to +92.6 ps.
   * - ``spw_dispatch``
     - 44,256
     - ``CORE_UTILIZATION`` 30, ``PLACE_DENSITY`` 0.45
     - Miss after one attempt (commit c9394f5, the release RTL, ``JOBS=2``),
       stopped after global route for time. Repair at CTS left 175 endpoints
       with setup violations, all at the output ``insn_o`` behind the 750 ps
       output budget, and inserted 8,263 hold buffers. ``syn/timing.tcl`` at
       ``5_1_grt`` gives -245.9 ps setup and +71.8 ps hold slack at WC, and
       +488.2 ps setup and +9.8 ps hold slack at BC. Detailed route was not
       run, because it cannot recover a setup miss of that size, and no
       second attempt was made. In the stitched design the same path, from
       ``exe_q`` into the sequencer's input entry, has +39.1 ps after
       synthesis.
   * - ``spw_int_unit``
     - 62,749
     - none
     - Not laid out. Its detailed route would need about 18 GB (see Running
       the flow), and the machine was never free of other work for that
       long.

Nearly every flop of the trap controller loads an input port through one or
two cells, and the flow found 286 endpoints with hold violations. On the
worst one, from ``lsu_idle_i`` to ``drain_ack_q`` at WC, the data arrives at
65 ps (the 20 ps minimum input delay, an input buffer and an AND3), while
the clock reaches the flop at 124 ps through two buffers of the tree. The 50
ps clock uncertainty and the flop's 23 ps hold time put the required time at
197 ps, which gives -132 ps before repair. Together these flops need more
hold buffers than the block has instances, which is the most that the flow's
repair can add. In the full design these inputs leave flops of the
neighbouring units on the same clock tree, whose latency covers most of that
gap. Hold of the unit alone would close with a minimum input delay that
includes the launching clock's latency, or with less clock uncertainty for
hold than for setup. Both are changes of ``syn/constraint.sdc`` and were not
made.

The lane, the LSU, the sequencer and the permute unit are not laid out,
because they are beyond what a machine with 24 GiB routes (about 60,000
ASAP7 cells already take 18 GiB). Their figures after synthesis, from ``make
synth-full`` on the release RTL (Full design of the release tree), stand
instead. They carry no wire parasitics and cover setup
only.

.. list-table::
   :header-rows: 1

   * - Block
     - Cells
     - WC setup slack
     - BC setup slack
   * - ``spw_lane``
     - 370,666
     - +699.3
     - +1620.4
   * - ``spw_lsu``
     - 284,774
     - +269.2
     - +795.0
   * - ``spw_sequencer``
     - 176,112
     - +154.1
     - +727.4
   * - ``spw_permute_unit``
     - 123,686
     - +552.4
     - +1397.9

An earlier run of ``spw_fp_add_unit`` at 45% utilization and density 0.55
got through global route with 1,374 hold buffers and was stopped after about
two hours of detailed route, with the violation count still falling from
7,157 to about 1,300. After CTS, ``syn/timing.tcl`` on ``4_cts`` gave that
run +134 ps setup and +53 ps hold slack at WC, and +971 ps setup and -0.2 ps
hold slack at BC. The run above starts from 30% and 0.45 instead, and its
worst setup path after global route is the same first-stage path from input
``a_i[17]`` to ``g_add_f32[1].u_add.u_far.shift_q[1]`` (38 cells), behind the
750 ps input budget.

Timing misses
~~~~~~~~~~~~~

The stitched design of the release has no negative setup slack at either
corner after synthesis. Four blocks close setup and hold at both corners
after detailed route: ``spw_fcvt_unit``, ``spw_fdiv_unit``,
``spw_lane_vrf`` and ``spw_fma_unit``. The other layout attempts miss as
follows (Place and route above):

* ``spw_dispatch``: -245.9 ps of WC setup slack after global route, at the
  output ``insn_o``.
* ``spw_reduce_unit``: -42.1 ps of BC hold slack after global route, and
  not routed.
* ``spw_trap_ctrl``: hold repair at CTS stopped at the buffer limit with
  -51.5 ps left.
* ``spw_fp_add_unit``: not routed, with +84.5 ps setup and +8.7 ps hold
  after global route.

Most of these misses sit at a unit's ports. A unit laid out alone is timed
against 750 ps input and output budgets and a 20 ps minimum input delay,
all from the ideal clock, while its own flops see a propagated clock tree
of 100 to 150 ps latency. In the full design the neighbouring flops on the
same tree carry the same latency. The constraint was not changed.

On earlier trees the sequencer alone missed setup at WC on the chaining
path, by 465 ps on 960c540 and by 328 ps with the span scoreboard, behind
the 750 ps input budget (Full design of 960c540).

Conversion and estimate unit
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``spw_fcvt_unit`` was synthesized and timed on its own with
``make synth SYNTH_DESIGNS=spw_fcvt_unit``, before the lane instantiated it.
The figures are from the floorplan, so they cover setup only and carry no
wire parasitics.

.. list-table::
   :header-rows: 1

   * - Block (measured with)
     - Cells
     - Area (um\ :sup:`2`)
     - WC setup slack
     - BC setup slack
   * - ``spw_fcvt_unit`` (``make synth``)
     - 26,730
     - 3,052
     - +917
     - +1333

The worst path runs from input ``a_i[10]`` through the first stage of the
64-bit slot to ``s1_significand[62]`` (16 cells), and it includes the 750 ps
input budget. The third stage, with its 64-bit rounding adder, is not among
the five worst paths. The unit has not been placed or routed.

Divide and square root unit
~~~~~~~~~~~~~~~~~~~~~~~~~~~

``spw_fdiv_unit`` was synthesized and timed alone after floorplan with
``make synth SYNTH_DESIGNS=spw_fdiv_unit JOBS=2``.

.. list-table::
   :header-rows: 1

   * - Cells
     - Area (um\ :sup:`2`)
     - WC setup slack
     - BC setup slack
   * - 29,276
     - 3,369
     - +903
     - +1539

The worst path is the recurrence of the f64 slot, from the sum half of the
residual register (``u_slot_f64.sum_q[56]``) through both radix-4 steps back
into the residual register, 31 cells deep. Placement, routing and hold were
not run for this unit.

The synthesized netlist of this run was also simulated with the unit
testbench in Verilator and passed 2,700 micro-ops (the vectors of
``make test-fdiv FDIV_COUNT=300``). The two flip-flop cells of the netlist
were replaced by behavioral models for this run, because Verilator skips the
timing checks that drive the delayed inputs of the library's cell models.
The run has no make target, and the reset-from-X run in Icarus was not done.

Integer unit
~~~~~~~~~~~~

``spw_int_unit`` with its multiplier, divider and fixed-point datapath was
synthesized and timed after floorplan with
``make synth SYNTH_DESIGNS=spw_int_unit JOBS=2``.

.. list-table::
   :header-rows: 1

   * - Cells
     - Area (um\ :sup:`2`)
     - WC setup slack
     - BC setup slack
   * - 62,965
     - 7,236
     - +112.8
     - +933.2

Every one of the five worst paths at the slow corner runs from ``op_i`` into
the first stage of the multiplier (``u_mul.s1_rows_q``), with a logic depth
of 32 to 35. That stage decodes the op, selects and extends the factors,
forms the byte products and runs two carry-save levels. Its third level was
moved into the second stage, which has far more slack, and that raised
the worst slack from +67 ps. The input paths are timed against the 750 ps
input budget of the SDC, although the lane drives ``op_i`` from a register.
The figures have no wire parasitics, and the unit has not been placed or
routed.

Permute and reduction units
~~~~~~~~~~~~~~~~~~~~~~~~~~~

The permute unit and the reduction unit were synthesized and timed on their
own with ``make synth SYNTH_DESIGNS="spw_permute_unit spw_reduce_unit"``,
through floorplan and without wire parasitics. ``spw_permute_unit`` contains
``spw_reduce_unit``, so its figure covers both. Slack is in picoseconds
against the 2500 ps clock.

.. list-table::
   :header-rows: 1

   * - Block
     - Cells
     - Area (um2)
     - WC setup slack
     - BC setup slack
   * - ``spw_permute_unit``
     - 117,231
     - 14,157
     - +620
     - +1403
   * - ``spw_reduce_unit``
     - 36,419
     - 4,292
     - +335
     - +858

The worst path of the permute unit runs from the read pointer of a lane's
data queue through the stripe network and the element select of an ordered
sum into the first stage of the FP adder (37 cells). The next one runs from
the instruction register of the engine through the element-wise control to
the ``viota.m`` and compress counter (34 cells). The reduction unit alone
has its worst path from its read data input to the same adder stage. The
source group buffer, the v0 and mask buffers and the gather and slide
selects make up most of the cells. No layout was run for these blocks.

LSU size
~~~~~~~~

The architecture gives ``spw_lsu`` a budget of 150,000 ASAP7 cells with every
access type. You can see where its cells go with a generic synthesis that
keeps the hierarchy::

   make size SIZE_TOP=spw_lsu

It runs Yosys's ``synth -noabc -noshare`` without a cell library and lists
the cells of every module instance. The ASAP7 figures come from the synthesis
step of ``make synth SYNTH_DESIGNS=spw_lsu``. Both columns below were measured
on this repository, before and after the changes listed after the tables.

.. list-table::
   :header-rows: 1

   * - ``spw_lsu``
     - Generic cells (``make size``)
     - ASAP7 cells (``make synth``)
     - Area (um\ :sup:`2`)
   * - Before
     - 191,947
     - 301,084
     - 36,313
   * - After
     - 146,097
     - 241,814
     - 30,846

.. list-table::
   :header-rows: 1

   * - Module, with its buffers and FIFOs
     - Generic cells before
     - Generic cells after
   * - ``spw_lsu`` itself (queue and masks)
     - 12,429
     - 6,508
   * - ``spw_lsu_xlate``
     - 27,514
     - 11,896
   * - ``spw_lsu_load``
     - 73,839
     - 67,787
   * - ``spw_lsu_store``
     - 70,439
     - 52,180
   * - ``spw_lsu_lane_rd``
     - 7,726
     - 7,726

These changes made the difference:

* The masks of masked accesses sit in four shared mask slots instead of one
  512-bit mask per queue entry, which removes 6,144 flops and turns three
  16-way 512-bit multiplexers into 4-way ones.
* Each element group picks its mask bits with a multiplexer over the groups
  instead of shifting the whole mask, and the byte range is clipped to the
  group before the per-byte compares.
* The walker finds the first active element of a faulting page 32 bits at a
  time, instead of with two 512-bit shifters and a 512-bit priority encoder.
* The load buffer and the store data buffer are split into even and odd
  halves, because their two read ports always read neighbouring entries. Each
  half needs one read port, which saves about 7,700 generic cells per buffer.
* Each entry counts its read slots and buffered store groups, instead of
  searching the 32 slots and 32 groups for its index.

The published load counts of the new grant path add logic to
``spw_lsu_load``, which is why that module shrank least.

The new grant path also closes the LSU's timing. The version above was
synthesized and timed on its synthesized netlist with::

   make flow-finish FLOW_DESIGN=spw_lsu FLOW_STEPS=synth FLOW_STAGE=1_synth

It has +143 ps of setup slack at WC and +572 ps at BC, without wire
parasitics. The worst path runs from the instruction queue through the
register read handshake to ``rd_ready_o`` (34 cells), and the grant paths now
end in the write stage registers with +153 ps or more. An earlier run of this
branch through floorplan was stopped in timing repair, at -647 ps on the
published count, which is now registered in two stages.

The LSU is still above its budget before any strided, indexed or segment
logic is added. The two 32-entry buffers take 16,455 generic cells each, of
which 8,192 are flops, and the rest of the load and store pipelines is mostly
per-slot and per-entry bookkeeping. Reaching the budget needs the two buffers
in the PDK's register-file macros behind a RAM wrapper, which the
architecture does not plan yet.

Element-wise accesses came after the figures above. With them, ``make size
SIZE_TOP=spw_lsu`` gives 173,970 generic cells for the whole LSU. The store
side (``spw_lsu_store`` with its buffer, queues, ID tracker and
``spw_lsu_store_elem``) went from 52,180 to 46,399 generic cells while it
gained the element path, which itself takes about 5,000 cells in
``spw_lsu_store_elem``. The store side was measured alone with ``make size
SIZE_TOP=spw_lsu_store`` after each step.

.. list-table::
   :header-rows: 1

   * - Step
     - Store side, generic cells
   * - Element writes added
     - 59,006
   * - Overlap checks on the low 8 page number bits, one flag instead of a count of allocated groups
     - 56,915
   * - Per-entry counts updated through one adder each, one redundant compare per entry removed
     - 55,467
   * - Store data buffer halved to 16 groups (measured within ``spw_lsu``)
     - 46,351
   * - Element beat sent with its ``AW`` when ``W`` is idle
     - 46,399

The overlap checks may now match two different pages that agree in their low
eight page number bits. Such a match only delays a request until the older
access is answered, so it never breaks the ordering rules. The halved buffer
left the copy rate of ``test-lsu`` at 91.6% of 32 bytes per cycle.

Sequencer size
~~~~~~~~~~~~~~

The architecture gives ``spw_sequencer`` a budget of 120,000 ASAP7 cells with
reduction folds and segment expansion. You can see where its cells go with::

   make size SIZE_TOP=spw_sequencer

The generic counts below were measured on this repository before and after
the span scoreboard. Each row holds the module with its heads, pickers, FIFOs
and report counters.

.. list-table::
   :header-rows: 1

   * - Module
     - Generic cells before
     - Generic cells after
   * - ``spw_sequencer`` itself (window, input stage, mask turn)
     - 26,465
     - 20,107
   * - ``spw_scoreboard``
     - 164,357
     - 39,173
   * - ``spw_seq_vec_stream``, three instances
     - 50,748
     - 38,679
   * - ``spw_seq_mem_stream`` with both read streams
     - 10,522
     - 9,404
   * - ``spw_seq_xlane_stream``
     - 15,538
     - 8,512
   * - Total
     - 267,630
     - 115,875

The old scoreboard kept two 100-bit word masks per entry. Every cycle it
cleared them from four report sources and formed 12 unions of 32 entries of
100 words, one per query and kind. The new one keeps a write span, two read
spans and a v0 bit per entry, 46 flops instead of 200. A report only moves
the low bound of one span, and a query compares the few words of its
micro-op with the spans of the 32 entries. Most of the new scoreboard is
these 7-bit comparisons, about 1,500 of them, each built as a chain of one
XOR and one multiplexer per bit. The alloc masks of the input stage, the
remaining-read masks of the lane streams and the word masks of the
cross-lane head are gone with the old scoreboard, which explains the smaller
streams.

An earlier version of the sequencer, before the heads and the union
scoreboard, was synthesized for ASAP7 with the scoreboard, the memory
stream, the cross-lane stream and the three lane streams kept as modules,
because the flat run did not finish in ABC. It was timed on the synthesized
netlist, without wire parasitics.

.. list-table::
   :header-rows: 1

   * - ``spw_sequencer``, earlier version
     - ASAP7 cells
   * - ``spw_scoreboard``
     - 131,611
   * - ``spw_seq_vec_stream``, three instances
     - 141,154
   * - ``spw_seq_mem_stream``
     - 21,254
   * - ``spw_seq_xlane_stream``
     - 18,047
   * - Rest of ``spw_sequencer``
     - 37,670
   * - Total (40,784 um\ :sup:`2`)
     - 349,736

Its worst setup slack was -249 ps at WC and +754 ps at BC. Every one of the
ten worst WC paths was the chaining path of the memory read stream. It
started at a lane report (``lane_report_i``), retired an FPU micro-op,
cleared the scoreboard, let a load or store register read issue, and ended
in that entry's count of reads in flight (``reads_out_q``), with a logic
depth of 45.

In the span version that path is shorter in two places. The clear is a
7-bit multiplexer per span instead of a 100-bit mask per entry, and the
query is a comparison with the bound instead of a union over 32 entries
followed by a 100-to-1 selection. The count of reads in flight is updated
one cycle after the issue, so the path ends at the issue flops of the
streams and the window.

The span version was synthesized for ASAP7 with ``make
synth-unit-spw_sequencer`` (stage 1_synth, no wire parasitics, 750 ps input
and output budgets) and timed on the synthesized netlist, on commit 8d3d863.

.. list-table::
   :header-rows: 1

   * - ``spw_sequencer``, span scoreboard
     - ASAP7 cells
   * - ``spw_scoreboard``
     - 37,028
   * - ``spw_seq_vec_stream``, three instances
     - 62,900
   * - ``spw_seq_mem_stream``
     - 14,072
   * - ``spw_seq_xlane_stream``
     - 17,041
   * - Rest of ``spw_sequencer``
     - 34,259
   * - Total (19,600 um\ :sup:`2`)
     - 165,300

The sequencer is still 45,300 cells above its budget of 120,000. The
scoreboard is no longer the largest part. The three lane streams are, and
they map at about 1.6 ASAP7 cells per generic cell, twice the ratio of the
earlier version. Its worst setup slack is -324.5 ps at WC (-464.8 ps before)
and +745.5 ps at BC. The worst WC paths start at ``lane_report_i`` and end
in ``issue_fin_q`` and ``mask_owner_q``, with a logic depth of 42, so the
issue decision is now at the end of the path instead of the count. From a
register inside the sequencer the same endpoints have +840 ps or more. In
the full design ``lane_report_i`` leaves a flop in the lane, so the 750 ps
input budget is pessimistic for this path, and the stitched timing of the
full design decides whether it closes. ``make synth-stitch`` with the
netlist of the first span version gave +9.0 ps at WC on that path (Stitched
timing above), which is positive but leaves no margin for placement. The
chaining path has since been shortened, and the unit now meets timing alone
with +189.5 ps at WC at 176,803 cells (section Sequencer chaining path
above).

Gate-level simulation
---------------------

The synthesis netlists of the flow (``1_2_yosys.v`` of stage ``1_synth`` in
a block's ``results`` folder) are simulated with the platform's Verilog cell
models from ``$FLOW_HOME/platforms/asap7/verilog/stdcell``, the ``*RVT*.v``
files and ``empty.v``. Both targets below run the flow's synthesis step of
each block first, which does nothing when the netlist is up to date. Neither
target is part of CI.

Netlist test
~~~~~~~~~~~~

To run the lane's unit testbenches on their netlists, run::

   make netlist-test

Each of ``netlist-test-fp_add``, ``-fma``, ``-fdiv``, ``-fcvt`` and ``-int``
builds the unit's own testbench from ``dv/unit`` unchanged, with the netlist
in place of the RTL, in Verilator with ``--x-initial unique --x-assign
unique``, and runs it with ``+verilator+rand+reset+2``, so every flop starts
from a random value. The vectors come from the same generators and seeds as
the unit tests, cut to the counts in the table. Every file of the FP units
cycles through the five rounding modes and mixes special, tiny and random
operands, so each format, each rounding mode and the special values are
reached. The integer unit's generator covers every op, element width and
``vxrm``.

Two files of ``dv/netlist`` stand in for what Verilator cannot take from the
library:

* ``spw_int_unit_netlist.sv`` gives the netlist of ``spw_int_unit``, which
  the flow synthesizes with its default ``LaneId`` of 0 and without the
  parameter, its ``LaneId`` back for the testbench, and refuses any other
  lane.
* ``asap7_flops.v`` models the two flip-flops that synthesis uses
  (``DFFHQx4`` and ``DFFASRHQNx1``) with non-blocking assignments, and the
  library's sequential file is left out. Verilator updates the library's UDP
  flops in the active region, so a testbench that samples at the rising edge
  sees some results a cycle early. With the library's own flops,
  ``netlist-test-fcvt`` failed 5,956 of 6,100 vectors, and the first
  failures each showed the result of the vector before them. Icarus keeps the library's flops. A netlist with
  any other sequential cell fails to build, because that cell has no model.

The results below are from ``make netlist-test NETLIST_JOBS=2``, which
passed all five. The FP units ran on the netlists of commit bc82d22, whose
RTL of those units the release does not change. ``netlist-test-int`` ran
again on the release RTL (commit c9394f5), after a change of the integer
divider.

.. list-table::
   :header-rows: 1

   * - Target
     - Cells
     - Vectors run
     - Result
   * - ``netlist-test-fp_add``
     - 20,676
     - The first 100 vectors of each of the 53 file runs of ``make
       test-fp_add``, the 26 directed special cases and a reset under
       traffic
     - 5,327 passed, 0 failed
   * - ``netlist-test-fma``
     - 43,071
     - The first 500 vectors of each of the 10 random sets of ``make
       test-fma`` and every one of its 10 directed sets (7,636 vectors)
     - 12,636 passed, 0 failed
   * - ``netlist-test-fdiv``
     - 29,276
     - 60 micro-ops per operation (divide, reverse divide, square root) and
       format, with seed 41 of ``make test-fdiv``, their latencies, and a
       reset with micro-ops in flight
     - 540 passed, 0 failed
   * - ``netlist-test-fcvt``
     - 26,730
     - The first 100 vectors of each of the 60 kinds of ``make test-fcvt``,
       without its exhaustive FP16 estimate files, and the first kind again
       with a reset in its traffic
     - 6,100 passed, 0 failed
   * - ``netlist-test-int``
     - 62,749
     - Four words per op, element width and ``vxrm`` with seed 5 of ``make
       test-int`` (944 vectors), run back to back and again with random
       gaps, and a reset in the middle of a divide before and after them
     - 1,892 passed, 0 failed

Each run takes under two seconds in Verilator. The build takes five to
fifteen minutes on a busy machine, most of it in the C++ compiler.

Reset from X
~~~~~~~~~~~~

To start each netlist from X in Icarus, run::

   make netlist-reset

Icarus leaves the state of every UDP flop of the cell models at X at time
zero. Each testbench in ``dv/netlist`` (``reset_<unit>.sv``) holds the inputs
idle, asserts ``rst_ni`` one cycle in, releases it three cycles later at a
falling edge, and from the next cycle on checks at every falling edge that no
valid, ready or other control output is X. It then runs the unit's first
operations and compares their results bit for bit, so an X in a result also
fails. The expected values are exact IEEE results of small numbers, and the
architectural results of the RISC-V vector specification for dispatch, the
trap controller and a reduction with ``vl`` of zero. Note that the
testbenches spell out the field widths and operation codes of the packages,
because Icarus does not read ``spw_pkg``.

The results below are from ``make netlist-reset``. Six units ran on the
netlists of commit bc82d22, whose RTL of those units the release does not
change. ``netlist-reset-dispatch`` and ``netlist-reset-int`` ran again on the
release RTL (commit c9394f5), after changes of the CSR file and the integer
divider, with the same results.
A result counts as checked when its value and its flags, or its report
fields, were compared.

.. list-table::
   :header-rows: 1

   * - Target
     - Control outputs checked for X
     - First operations
     - Result
   * - ``netlist-reset-fp_add``
     - ``valid_o``
     - Additions in f64, packed f32 and packed f16
     - Passed, 25 cycles, 11 results
   * - ``netlist-reset-fma``
     - ``valid_o``
     - f64 multiply-add and multiply, packed f32 multiply-add
     - Passed, 34 cycles, 11 results
   * - ``netlist-reset-fdiv``
     - ``valid_o``, ``ready_o``
     - f64 divide and square root, packed f32 divide
     - Passed, 72 cycles, 15 results
   * - ``netlist-reset-fcvt``
     - ``valid_o``
     - Signed 64-bit integer to f64, f64 to unsigned 64-bit integer,
       packed signed 32-bit integers to f32
     - Passed, 28 cycles, 11 results
   * - ``netlist-reset-int``
     - ``valid_o``, ``ready_o``
     - 64-bit additions, one of them wrapping, and a packed 8-bit addition
     - Passed, 25 cycles, 12 results
   * - ``netlist-reset-dispatch``
     - ``issue_ready_o``, ``report_valid_o``, ``insn_valid_o``,
       ``mem_valid_o``, ``mem_in_dispatch_o``, ``stores_in_dispatch_o``,
       ``permit_o``, ``discard_o``, ``err_clear_o``, and the tag and status
       of each report
     - ``vsetvli`` at SEW 32 and LMUL 1 with AVL 10 and 100 (``vl`` 10 and
       16), then ``csrr`` of ``vl`` and ``vtype``
     - Passed, 32 cycles, 18 results
   * - ``netlist-reset-trap_ctrl``
     - Every output, since all of them are registers with reset
     - A trap report, a fault-only-first trap past element 0 turned into a
       trim to ``vl`` 7, a bus error recorded and cleared, a drain and the
       store count
     - Passed, 16 cycles, 15 results
   * - ``netlist-reset-reduce``
     - ``rd_valid_o``, ``data_pop_o``, ``wr_valid_o``, ``done_o``, and
       ``done_fflags_o`` at ``done_o``
     - Two reductions with ``vl`` of zero, which must end without a read or
       a write
     - Passed, 20 cycles, 7 results

No control output of these eight netlists was X after reset, so no X was
found in a control path. The reduction unit's first operations are the
empty case only, because a reduction with data needs the request and data
protocol of the permute unit, which the testbench does not model. Its data
path was not run from X.

``spw_vpu`` was not run from X, because by the estimate below Icarus needs
more memory for it than a machine with 23 GB has. The LSU netlist of ``make synth-full``
of commit 1e478f9 (283,108 cells) was compiled alone with ``iverilog -g2012`` and the cell
models above. The compile took 26 s and 2.8 GB, and loading the result in
``vvp`` took 17 s and 1.0 GB. Scaled by cells, the 2,112,182 cells of the
design need about 21 GB to compile. This estimate was not tried with a
compile of the whole design. A run would also need a netlist of each
lane, because ``make synth-full`` synthesizes one lane with ``LaneId`` 0
for the stitched timing, and the other three lanes would compute with the
wrong lane number.
