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
from it is committed. ``JOBS`` sets ``NUM_CORES`` of the flow.

Synthesis
~~~~~~~~~

To synthesize and time the full design, run::

   make synth

The design is synthesized bottom-up, because the whole of ``spw_vpu`` in one
Yosys run needs more memory and time than a machine with 24 GiB has. The
target runs these steps:

1. Each unit is synthesized in its own flow run (``synth-unit-spw_dispatch``,
   ``-spw_sequencer``, ``-spw_lsu``, ``-spw_trap_ctrl``,
   ``-spw_permute_unit`` and ``-spw_lane``) and timed alone at stage
   ``1_synth`` with the port budgets of the SDC.
2. ``spw_vpu`` is synthesized by the flow with these six units as black
   boxes (``synth-top``, work folder ``$(BUILD)/flow/spw_vpu_full``).
3. ``syn/stitch.tcl`` links the top netlist and the six unit netlists into
   one design in OpenROAD, reads ``syn/constraint.sdc``, buffers the reset
   net (Reset timing) and runs ``syn/timing.tcl`` on it at WC and BC. The
   report is ``spw_timing_stitched.rpt`` in the top's report folder, with up
   to 200 endpoints per corner and check.
4. ``syn/full_report.sh`` prints the cell table, the stitched slack and the
   recovery and removal checks.

The target fails if a report is missing, if the stitched design has negative
setup slack at either corner, or if a recovery or removal check is missing
or incomplete. Steps 3 and 4 alone are ``make synth-stitch``, which you can
run again once the netlists exist. A unit that is up to date is not
synthesized again, but it is timed again. ``make -j2 synth`` runs two units
at a time. The lane needs about 7 GB in Yosys and the stitched timing about
12 GB, so do not run more than two at a time on a machine with 24 GiB.

The units keep their large submodules as modules of their own
(``SYNTH_KEEP_MODULES`` in ``syn/config.mk``), so the cell table can list
them and ABC maps each one alone. Without this, ABC spent over an hour on
the flat sequencer. Note that the flow refuses a memory array above 4,096
bits, so each bank of the lane's register file is an array of its own (one
array of four banks would hold 6,144 bits).

slang cannot black-box a module with type parameters, which ``spw_lsu``
has, so ``syn/blackbox.tcl`` empties the six units after elaboration in the
top run and renames them to the module names of their own runs. The four
lanes differ only in ``LaneId``, which sets two constant bits of the element
index in the lane and in its integer unit. One lane is synthesized with
``LaneId`` 0 and stands for all four in the stitched netlist, so the element
index logic of lanes 1 to 3 is timed with the constants of lane 0.

Place and route
~~~~~~~~~~~~~~~

To lay out the design, run::

   make pnr

The design is laid out unit by unit. The lane, which is the replicated
unit, is laid out once for all four, as is each of the three vector streams
of the sequencer. A unit of more than about 40,000 cells is split into
layout blocks, because about 60,000 ASAP7 cells already take 18 GB in the
router. ``syn/blocks.mk`` lists the blocks. Every block is one of these:

* a module laid out whole with its default parameters, such as
  ``spw_fma_unit``,
* an instance inside a unit, which is elaborated with the unit's parameters
  and laid out alone, such as ``spw_scoreboard`` (``u_scoreboard`` of
  ``spw_sequencer``), or
* the logic of a unit or submodule outside its blocks, such as
  ``spw_lane_glue``. Its blocks are cut out at their ports, so each port of a
  cut instance becomes a port of the glue block and carries the same port
  budgets as the block's own ports. The clock and reset of a cut instance are
  the glue block's own ``clk_i`` and ``rst_ni``.

Together the blocks hold every cell of ``spw_vpu``. Outside its units the
top holds only the reset synchronizer, which is the block
``spw_reset_sync``, and the wires between the units. ``syn/block.tcl`` picks
the instance and cuts the blocks out after elaboration
(``SYNTH_CANONICALIZE_TCL``). The flow runs under the unit's module name, and
``DESIGN_NICKNAME`` names the block's folders.

``make pnr`` lays out the blocks one after the other. It goes on past a
block that fails and fails at the end, with the list of failed blocks. A
block that has finished is not laid out again, so a second ``make pnr``
picks up where the first one stopped. Set ``PNR_DESIGNS`` to choose the
blocks, for example one unit::

   make pnr PNR_DESIGNS=spw_fp_add_unit JOBS=4

Each block runs through detailed route and the final report. The timing
script then reads the extracted parasitics of ``6_final`` and prints the
worst and the total negative setup and hold slack at both corners, the range
of the clock insertion delay over the registers at each corner and the
number of signal nets without a routed wire, and ``syn/report.sh`` adds the
router's violation count. A block fails on negative slack at either corner,
on any router violation, on any unrouted net and on any missing report.

Run one large block at a time on a machine with 24 GiB. The flow does not
notice a change of ``syn/config.mk``. To lay out a block again with new
settings, delete the stage files from ``2_`` on in its ``results``,
``logs`` and ``reports`` folders first.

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
   * - Reference of the port delays
     - The clock pin of the block's first register by name
   * - Skew between units, on port paths only
     - 30 ps
   * - ``rst_ni`` at the top level
     - false path

The 750 ps budget stands for the neighbouring unit's logic and the wire
between the two. It is generous for the lane, whose ports are all registered,
and an estimate for central-unit outputs that are not registered, such as
``insn_o`` of ``spw_dispatch``. Every input and output carries both a maximum
and a minimum delay, so hold is checked at the ports as well.

The port delays are given with ``-reference_pin`` on a clock pin of one of
the block's own registers, so they count from the clock's arrival at that
pin rather than from the ideal clock edge. Once the tree is built, a port
path of a unit laid out alone therefore sees the unit's own insertion delay
at each corner, as a path between two units on one balanced tree would. A
virtual clock with ``set_clock_latency`` cannot do this, because the flow
reads one SDC for both corners and the insertion delay differs between them
(``spw_trap_ctrl`` has about 110 ps at WC and 55 ps at BC). Before CTS the
clock is ideal and the reference adds nothing.

The SDC picks the register itself, taking the first register clock pin
by name that ``clk`` reaches, so no RTL name is built into it. The flow
evaluates the SDC once on the synthesized netlist and writes the chosen pin
by name into the SDC of every later stage, and flops are never renamed after
synthesis. A netlist without registers keeps the ideal clock as reference.
The SDC prints the chosen pin (``constraint: ports of ... timed from``).

Port paths also carry the skew between units, which the architecture sets
to the largest skew between units in the routed blocks' clock tree reports
and at least 30 ps. The clock tree reports of the earlier layouts are not
kept, so the figure is the 30 ps floor. SDC has no clock uncertainty that
applies to port paths alone, so the skew is added to the maximum port
delays (780 ps in the written SDC) and taken from the minimum ones
(-10 ps), which gives the same slack as an added uncertainty.

``rst_ni`` is a false path only when ``spw_vpu`` is the top, because there it
feeds nothing but the reset synchronizer. In a unit run the port stands for
the synchronized reset, so its recovery and removal checks are timed like
data once the reset net has been buffered.

Reset timing
------------

``rst_ni`` is released through one synchronizer (``u_reset_sync`` in
``spw_vpu``), and its output flop drives the asynchronous set or reset pin
(``RESETN`` or ``SETN``) of every flop with a reset in the design. Every unit
leaves reset on the same clock edge only if each of these pins meets its
recovery check, so that no flop sees the release a cycle late, and its
removal check, so that none sees it a cycle early. After synthesis the
synchronizer drives all of them through one inverter, about 9,300 loads on
one net, whose delay says nothing about a layout. ``make synth-stitch``
therefore builds a buffer tree into the stitched netlist before it times
it.

``syn/stitch.tcl`` finds the net with the most set and reset pins, leaving
out tie cells, and splits its loads over ``BUFx4`` cells at a fanout of 16,
one level at a time, so that every pin sees the same number of buffers. The
loads are taken in name order, so a leaf buffer serves one module. The
design's 9,288 pins take three levels (581, 37 and 3 buffers) below the
synchronizer's inverter. Cell delays and slews come from the Liberty files
of each corner with the netlist's pin loads.

The stitched design has no placement, so the tree nets carry no wire. The
late arrival, which recovery checks, gets a wire allowance on the net from
the inverter to the first level of buffers, 920 ps at WC and 540 ps at BC.
The early arrival, which removal checks, gets none, because wire only
delays it. The allowance is 800 um of signal wire with a ``BUFx4`` every
100 um, which covers the path from the synchronizer at the centre of the
block to a corner, half a side across and half a side along:

.. list-table::
   :header-rows: 1

   * - Item
     - WC
     - BC
   * - Core side, from 278,112 um\ :sup:`2` of cells at 45% utilization
     - 786 um
     - 786 um
   * - Wire of 100 um at the platform's signal RC (0.0323 kOhm and
       0.173 fF per um), Elmore delay into a ``BUFx4``
     - 29.7 ps
     - 29.7 ps
   * - ``BUFx4`` driving 100 um (17.8 fF), from a like stage
     - 84.3 ps
     - 37.4 ps
   * - Eight segments of 100 um
     - 912 ps
     - 537 ps
   * - Allowance, rounded up
     - 920 ps
     - 540 ps

The clocks are ideal in the stitched run, so the skew between the
synchronizer's clock pin and a flop's is left to the 50 ps clock
uncertainty. Recovery and removal are reported in the path group
``asynchronous``.

The unit runs at stages ``1_synth`` and ``2_floorplan`` leave set and reset
pins out, because there the reset is an input port with the port budget and
no buffers. The stitched netlist contains every unit's netlist, each lane
included, so the stitched run covers all of them. The unit layouts time
reset from their own ``rst_ni`` port with the port budget once the flow has
buffered the net.

The stitched report gives the number of flops with a set or reset and, for
each check and corner, the number of pins timed and the worst paths.
``syn/full_report.sh`` counts the same flops in the netlists, each unit once
per instance, and fails if the counts differ, if a check is missing, or if
a flop is not timed and its set or reset does not come from an input port.
In ``spw_vpu`` those are the synchronizer's own two flops, because
``rst_ni`` is a false path.

Removal has the least margin. A layout of the whole design must keep the
early arrival at every flop at least as late as this tree does, or repair
removal as hold, as the trap controller's layout did (Place and route). A
flop fed straight from the synchronizer's inverter would see the release
at about 46 ps at BC, below its removal time plus the clock uncertainty
(about 65 ps).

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
       default, 100% at most). The minimum port delay less the skew between
       units (-10 ps) is well below the 50 ps clock uncertainty, so nearly
       every flop that loads an input or drives an output needs a hold
       buffer, and in ``spw_trap_ctrl`` that is nearly every flop.
   * - ``SPW_HOLD_BUFFERS``
     - ``HB*`` in ``spw_trap_ctrl`` and the crypto cores, empty elsewhere
     - Lets hold repair use the PDK's hold buffers (``HB1xp67`` to
       ``HB4xp67``), which the platform's dont-use list drops together with
       every other ``xp`` cell. With ``BUFx2`` alone, the trap controller's
       hold repair at CTS reached the buffer cap before the 10 ps margin.
   * - ``CORE_UTILIZATION``, ``PLACE_DENSITY``
     - 45%, 0.55, lower per block
     - A block laid out with other values keeps them in its own section of
       ``syn/config.mk``, listed under Place and route.

Before placement the reset nets are not buffered and hold has not been
repaired, so the unit timing of ``make synth`` at stage ``1_synth`` covers
setup to data pins and outputs only. It uses the Liberty pin loads without wire parasitics,
because cells have no position yet. Expect the placed figures to be lower.
Reset release is timed in the stitched run instead (Reset timing).

Results
-------

Slack is in picoseconds against the 2500 ps clock. The synthesis figures and
the layouts with the current constraints are of the current tree. The
layouts of release 1.0 and the unit gate-level runs below are of the release
1.0 RTL, and none of those blocks was laid out again after the dispatch,
chaining and BF16 changes.

Full design
~~~~~~~~~~~

The unit figures come from ``make synth-unit-<unit>`` for each unit of
``make synth``, and the stitched figures from ``make synth-top`` and
``make synth-stitch`` with those netlists. Every unit was synthesized from
the current tree, with the Zvbb and Zvbc datapath in each lane's integer
unit, the bank writes one cycle after the writeback grant in each lane, the
write clears that act on the scoreboard's queries in their own cycle, the
crypto unit inside the permute unit and the OP-VE decode in dispatch, and
with the port delays that carry 30 ps of skew between units (Constraints).
The figures are taken after synthesis, without wire parasitics, and cover
setup to data pins and outputs. Reset release is given under Reset release
below.

Each unit keeps its large submodules as modules of their own, and the
indented rows give them. The remainder row of a unit is what lies outside
those modules. The crypto unit is not kept apart in the permute unit's run,
so its cells are in that unit's remainder. The slack of a unit is that of the
unit timed alone with the port budgets of the SDC.

.. list-table::
   :header-rows: 1

   * - Block or module
     - Cells
     - Area (um\ :sup:`2`)
     - WC setup slack alone
     - BC setup slack alone
   * - ``spw_dispatch``
     - 52,425
     - 6,657
     - +504.4
     - +707.8
   * - ``spw_sequencer``
     - 175,415
     - 20,609
     - +233.2
     - +668.5
   * - |ind| ``u_scoreboard`` (``spw_scoreboard``)
     - 46,650
     - 5,291
     -
     -
   * - |ind| three vector streams (``spw_seq_vec_stream``)
     - 63,516
     - 7,083
     -
     -
   * - |ind| ``u_mem`` (``spw_seq_mem_stream``)
     - 14,100
     - 1,512
     -
     -
   * - |ind| ``u_xlane`` (``spw_seq_xlane_stream``)
     - 16,912
     - 1,504
     -
     -
   * - |ind| remainder
     - 34,237
     - 5,219
     -
     -
   * - ``spw_lane`` (each of four)
     - 380,840
     - 46,843
     - +699.3
     - +1604.0
   * - |ind| ``u_vrf`` (``spw_lane_vrf``)
     - 34,413
     - 4,932
     -
     -
   * - |ind| five operand collectors
     - 103,952
     - 12,803
     -
     -
   * - |ind| ``u_fma`` (``spw_fma_unit``)
     - 43,592
     - 5,331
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
     - 27,572
     - 3,142
     -
     -
   * - |ind| ``u_int`` (``spw_int_unit``), with Zvbb and Zvbc
     - 70,943
     - 8,186
     -
     -
   * - |ind| ``u_writeback`` (``spw_lane_writeback``)
     - 5,148
     - 613
     -
     -
   * - |ind| remainder
     - 44,401
     - 6,069
     -
     -
   * - ``spw_lsu``
     - 284,774
     - 36,189
     - +250.3
     - +735.0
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
     - 681
     - 112
     - +866.6
     - +878.8
   * - ``spw_permute_unit``
     - 214,101
     - 28,481
     - +571.2
     - +1342.0
   * - |ind| ``u_reduce`` (``spw_reduce_unit``)
     - 36,273
     - 4,275
     -
     -
   * - |ind| remainder, with ``spw_crypto_unit``
     - 177,828
     - 24,206
     -
     -
   * - ``spw_vpu`` (four lanes, every unit and 14 cells of its own)
     - 2,250,770
     - 279,420
     - +269.2 stitched
     - +878.8 stitched

.. |ind| unicode:: U+2003

The stitched design has +269.2 ps of WC setup slack and +878.8 ps at BC,
with no negative slack at either corner. Every setup path is in the one path
group ``clk``. No endpoint has less than the 250 ps of WC slack that the design
aims for before placement, so no endpoint is listed under it. Of the 200
worst WC endpoints of the report (+269.2 to +330.3 ps), 199 start at
``u_lsu/u_store/rec_send_q``, and they end in the store unit's ``bursts_q``
(from +269.2 ps, 44 cells deep), ``aw_o`` (from +298.6 ps),
``u_elem.open_q``, ``wslot_ppn_q``, ``beat_q`` and ``w_o`` (from +327.2 ps).
The other is a micro-op query register of a lane stream in the sequencer,
reached from dispatch's report queue (+324.3 ps).
The worst BC path is ``drain_req_i`` to ``drain_ack_o`` through the trap
controller.

Alone, the LSU's worst endpoint is ``ldw_i`` into ``u_load/w1_empty_q`` at
+250.3 ps, 0.3 ps above the aim, because the port budget stands for the
sequencer's logic. In the stitched design that endpoint is not among the 200
worst, which reach +330.3 ps. The sequencer alone is worst from
``lane_report_i`` through a write clear of the same cycle into the memory
stream's issue flags (``read_issue_fin_q``, +233.2 ps), below the aim
because the input's port budget stands for the lane's report register. In
the stitched design the sequencer's worst endpoint is a micro-op query
register of a lane stream at +324.3 ps, and no path from a lane report is
among the 200 worst. Dispatch alone is worst from ``issue_valid_i`` to
``stores_in_dispatch_o`` (+504.4 ps), a path between two port budgets.

Reset release
~~~~~~~~~~~~~

``make synth-stitch`` on the netlists above times recovery and removal on
9,288 set and reset pins at each corner. The netlists hold 9,290 flops with
an asynchronous set or reset (each lane counted once per instance), and the
two that are not timed are the synchronizer's own, which ``rst_ni`` resets.
No pin has negative slack, so in this model every unit leaves reset on the
same clock edge.

.. list-table::
   :header-rows: 1

   * - Check
     - Corner
     - Worst slack
     - Worst endpoint
   * - Recovery
     - WC
     - +1260.6
     - ``u_sequencer/last_alloc_q[0]``, ``SETN``
   * - Removal
     - WC
     - +157.8
     - ``g_lane[0].u_lane/g_fu_collector[0].u_collector/done_q[0]``,
       ``RESETN``
   * - Recovery
     - BC
     - +1780.6
     - ``u_sequencer/last_alloc_q[0]``, ``SETN``
   * - Removal
     - BC
     - +54.5
     - ``g_lane[1].u_lane/u_int/u_div.state_q[0]``, ``SETN``

The two tightest paths add up as follows, in picoseconds from the
synchronizer's clock pin.

.. list-table::
   :header-rows: 1

   * - Stage
     - Recovery at WC
     - Removal at BC
   * - Synchronizer flop, clock to ``QN``
     - 89.8
     - 39.0
   * - Inverter
     - 17.9
     - 6.9
   * - Wire allowance
     - 920.0
     - none
   * - Three ``BUFx4`` levels
     - 163.9
     - 73.4
   * - Arrival
     - 1191.7
     - 119.3
   * - Required, with the clock uncertainty and the library check
     - 2452.3
     - 64.8

The three buffer levels alone take 73.4 ps at BC and 163.9 ps at WC, which
is within the range of the routed blocks' clock trees (49.9 to 131.3 ps at
BC and 101.3 to 212.6 ps at WC, Place and route). The late arrival is
several times larger because the wire allowance spans the whole block.

Place and route
~~~~~~~~~~~~~~~

The blocks below were laid out with ``make pnr PNR_DESIGNS=<block>``. Each
block gets two attempts, and a block that does not route in two is listed as
a miss with its best figure and the reason. The settings that differ from the
defaults of ``syn/config.mk`` are kept in the block's own section of that
file. The routed figures come from ``syn/timing.tcl`` at stage ``6_final`` on
the extracted parasitics, and the router's violation count from
``syn/report.sh``. The figures of a run that stopped earlier are those of
``syn/timing.tcl`` at the last stage it finished, with placement parasitics.
Slack is given as the worst slack and the total negative slack (TNS) of the
corner, in picoseconds, and the clock insertion delay as the range over the
block's registers.

Layouts with the current constraints
^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^

These runs time the ports from a register clock pin of the block with 30 ps
of skew between units (Constraints above). They are of the current RTL.

.. list-table::
   :header-rows: 1

   * - Block and attempt
     - Settings
     - Stage reached
     - Result
   * - ``spw_trap_ctrl``, 1
     - ``CORE_UTILIZATION`` 20, ``PLACE_DENSITY`` 0.40,
       ``SPW_MAX_BUFFER_PERCENT`` 100
     - CTS
     - Failed, hold repair stopped at the buffer cap
   * - ``spw_trap_ctrl``, 2
     - As attempt 1, with ``SPW_HOLD_BUFFERS`` ``HB*``
     - ``6_final``
     - Routed, 0 router violations, no negative slack
   * - ``spw_lane_writeback``, 1
     - As ``spw_crypto_sm3``
     - ``6_final``
     - Routed, 0 router violations, no negative slack
   * - ``spw_fp_add_unit``, 1
     - ``CORE_UTILIZATION`` 30, ``PLACE_DENSITY`` 0.45
     - Detailed route, second iteration
     - Stopped, 6,769 violations after the first iteration
   * - ``spw_fp_add_unit``, 2
     - As attempt 1, with ``CELL_PAD_IN_SITES_GLOBAL_PLACEMENT`` 1,
       ``CELL_PAD_IN_SITES_DETAIL_PLACEMENT`` 1 and ``SETUP_SLACK_MARGIN``
       100
     - ``6_final``
     - Routed, 0 router violations, no negative slack
   * - ``spw_crypto_sm3``, 1
     - ``CORE_UTILIZATION`` 30, ``PLACE_DENSITY`` 0.45, cells padded by
       one site, ``SPW_MAX_BUFFER_PERCENT`` 100, ``SPW_HOLD_BUFFERS``
       ``HB*``
     - ``6_final``
     - Routed, 0 router violations, no negative slack
   * - ``spw_crypto_ghash``, 1
     - As ``spw_crypto_sm3``
     - ``6_final``
     - Routed, 0 router violations, no negative slack
   * - ``spw_crypto_aes``, 1
     - As ``spw_crypto_sm3``
     - Detailed route, second iteration
     - Stopped by the out-of-memory killer, 597 violations after the first
       iteration
   * - ``spw_crypto_aes``, 2
     - As attempt 1, detailed route again from its global route
     - ``6_final``
     - Routed, 0 router violations, -0.4 ps of BC hold slack
   * - ``spw_crypto_sm4``, 1
     - As ``spw_crypto_sm3``, with ``HOLD_SLACK_MARGIN`` 20
     - Detailed route, second iteration
     - Not finished, stopped for time with 4,239 violations after the first
       iteration

.. list-table:: Figures of the current layouts
   :header-rows: 1

   * - Block and attempt
     - Stage
     - Cells after synthesis, at the stage
     - Area (um\ :sup:`2`), utilization
     - WC setup, TNS
     - BC hold, TNS
     - Router violations
     - Insertion delay at WC
     - Insertion delay at BC
   * - ``spw_trap_ctrl``, 2
     - ``6_final``
     - 681, 2,057
     - 224, 40%
     - +492.1, 0
     - +7.2, 0
     - 0
     - 101.3 to 118.7 ps
     - 49.9 to 58.6 ps
   * - ``spw_lane_writeback``, 1
     - ``6_final``
     - 4,930, 7,264
     - 780, 41%
     - +47.7, 0
     - +5.7, 0
     - 0
     - 113.7 to 133.7 ps
     - 62.2 to 75.4 ps
   * - ``spw_fp_add_unit``, 1
     - ``5_1_grt``
     - 20,676, 21,490
     - 2,351, 31%
     - +93.5, 0
     - +10.0, 0
     - 6,769 after the first iteration
     - 185.6 to 235.8 ps
     - 121.5 to 166.2 ps
   * - ``spw_fp_add_unit``, 2
     - ``6_final``
     - 20,676, 21,500
     - 2,354, 31%
     - +119.5, 0
     - +6.7, 0
     - 0
     - 141.9 to 174.4 ps
     - 84.5 to 105.9 ps
   * - ``spw_crypto_sm3``, 1
     - ``6_final``
     - 9,417, 15,157
     - 2,456, 39%
     - +999.9, 0
     - +3.7, 0
     - 0
     - 162.3 to 195.5 ps
     - 91.5 to 117.2 ps
   * - ``spw_crypto_ghash``, 1
     - ``6_final``
     - 17,885, 20,140
     - 2,567, 32%
     - +1065.5, 0
     - +6.3, 0
     - 0
     - 137.8 to 177.3 ps
     - 80.6 to 111.9 ps
   * - ``spw_crypto_aes``, 2
     - ``6_final``
     - 18,918, 21,935
     - 2,964, 33%
     - +760.9, 0
     - -0.4, -0.4
     - 0
     - 179.3 to 212.6 ps
     - 108.0 to 131.3 ps
   * - ``spw_crypto_sm4``, 1
     - ``5_1_grt``
     - 18,919
     -
     - +492.6, 0
     - +20.1, 0
     - 4,239 after the first iteration
     -
     -

The insertion delays at ``5_1_grt`` come from placement parasitics. In the
second attempt of ``spw_fp_add_unit`` they are 40 to 60 ps higher than those
of the extracted parasitics at ``6_final``. The other two checks of the
routed trap controller are +85.2 ps of WC hold slack and +713.4 ps of BC
setup slack. Its worst setup path is the combinational path from
``drain_req_i`` to ``drain_ack_o``, which carries both port budgets.

``spw_lane_writeback`` was laid out with its bank write ports behind flops,
which write the banks one cycle after the grant. Its worst WC setup path is
the combinational path from ``entry_i`` to ``done_o`` (+47.7 ps, 11 cells),
which carries both port budgets, and the worst path into the bank write
flops has +248.6 ps. Its other two checks are +75.7 ps of WC hold slack and
+504.7 ps of BC setup slack.

.. list-table:: Runs of the current layouts
   :header-rows: 1

   * - Block and attempt
     - ``JOBS``
     - Hold buffers
     - Run time
     - Peak memory
   * - ``spw_trap_ctrl``, 1
     - 3
     - 1,376 ``BUFx2`` at CTS
     - 1 minute 15 s from floorplan to the failure
     - 0.4 GB
   * - ``spw_trap_ctrl``, 2
     - 3
     - 681 at CTS, mostly ``HB4xp67``
     - 4 minutes 48 s from CTS, on the placement of attempt 1
     - 1.6 GB
   * - ``spw_lane_writeback``, 1
     - 2
     - 1,290 at CTS, 3 at global route, all ``HB4xp67``
     - 14 minutes 21 s from synthesis, of which 10 minutes in detailed
       route (four iterations)
     - 2.7 GB
   * - ``spw_fp_add_unit``, 1
     - 3
     - 602 at CTS, 12 at global route
     - 43 minutes 31 s, of which 20 minutes in the first iteration of
       detailed route
     - 6.7 GB
   * - ``spw_fp_add_unit``, 2
     - 3
     - 543 at CTS, 5 at global route
     - 60 minutes 28 s from placement, of which 43 minutes in detailed route (five iterations)
     - 7.6 GB
   * - ``spw_crypto_sm3``, 1
     - 4
     - 3,475 at CTS, 44 at global route, nearly all ``HB4xp67``
     - 21 minutes from synthesis, of which 16 minutes in detailed route
       (six iterations)
     - 6.4 GB
   * - ``spw_crypto_ghash``, 1
     - 4
     - 1,092 at CTS, 78 at global route
     - 23 minutes from synthesis, of which 12 minutes in detailed route
       (six iterations)
     - 7.7 GB
   * - ``spw_crypto_aes``, 1
     - 4
     - 1,778 at CTS, 20 at global route
     - 33 minutes from synthesis to the kill, of which 23 minutes in
       detailed route
     - 8.4 GB
   * - ``spw_crypto_aes``, 2
     - 4
     - None added
     - 33 minutes in detailed route (five iterations)
     - 8.5 GB
   * - ``spw_crypto_sm4``, 1
     - 4
     - 2,600 at CTS, 3 at global route
     - 40 minutes from synthesis to the stop, of which 8 minutes in
       detailed route
     - 7.9 GB

In the first attempt of ``spw_trap_ctrl``, 490 endpoints failed hold after
CTS, with -59.7 ps worst and -12,315.7 ps total at the placement estimate.
Nearly all of them are flops that load an input port through one or two
cells, the outputs, which leave flops, and the removal checks of
``rst_ni``. Each needs up to 60 ps at BC, because the -10 ps minimum port
delay is set against the 50 ps clock uncertainty and the flop's hold time.
Repair with ``BUFx2`` closed every path (+1.4 ps) with 1,376 buffers, but
stopped at the cap of 100% of the instances before it reached the 10 ps
margin, and the flow stopped with an error. ``repair_timing`` accepts no cap
above 100%. The second attempt let repair use the PDK's hold buffers
``HB1xp67`` to ``HB4xp67``, and 681 of them closed hold with +12.1 ps at
the estimate. Detailed route converged in four iterations.

The first attempt of ``spw_fp_add_unit`` had no congestion in global route.
No layer overflowed, and the busiest layers were M2 at 31.3% and M3 at
28.3% of their capacity. Detailed route left 6,769 violations after its
first iteration, and 5,358 of them were on M2: end-of-line keepout (3,183),
rechecks (1,026), end-of-line spacing (585), shorts (429) and metal
spacing (135). M2 is where
the router reaches the cells' M1 pins, which points at pin access between
neighbouring cells rather than a lack of tracks. The
earlier attempts of this block reported 6,546 violations after the first
iteration and did not finish, so the run was stopped in the second
iteration, and the second attempt pads every cell by one site on each side
in global and detailed placement. It also repairs setup 100 ps above zero,
as ``spw_fma_unit`` does, because global route estimated only +93.5 ps of
WC setup slack on the path from ``a_i[18]`` to
``g_add_f32[1].u_add.u_far.shift_q[1]`` (28 cells), and detailed route took
about 100 ps from that estimate in the FMA.

The second attempt of ``spw_fp_add_unit`` routed with 0 violations and no
negative slack. Its first iteration of detailed route still left 6,093
violations, 3,165 of them end-of-line keepout on M2, but the count then fell
to 954, 558, 4 and 0. Attempt 1 was stopped before its second iteration
ended, and the machine was less loaded during attempt 2 (12 minutes for
the first iteration against 20), so these runs do not show how much of the
difference the padding made. The worst WC setup path is the one from
``a_i[17]`` to ``g_add_f32[1].u_add.u_far.shift_q[1]`` at +119.5 ps, 15 ps
below the +134.5 ps that global route estimated. The other two checks are
+65.5 ps of WC hold slack and +918.6 ps of BC setup slack.

The five crypto cores are laid out alone, each from its own file list
(``spw_crypto_aes``, ``spw_crypto_ghash``, ``spw_crypto_sha2``,
``spw_crypto_sm3`` and ``spw_crypto_sm4``). Their first attempt already uses
the placement of the second attempt of ``spw_fp_add_unit`` and the hold
buffers of the trap controller, because every operand bit of ``req_i``
loads a flop with no logic in between, so nearly every input needs hold
repair. The cap on hold buffers is raised to 100% of the instances for the
same reason.

``spw_crypto_sm3`` routed at its first attempt. Hold repair at CTS found
2,597 failing endpoints. Global route had no overflow, with M2 at 29.2% and
M3 at 25.6% of their capacity, and detailed route went from 1,812
violations after the first iteration to 0 after the sixth. The worst WC
setup path runs from the round number (``req_i[768]``, bit 0 of ``uimm``)
to ``second_constant_q[13]``, 8 cells deep. The other two checks are
+51.0 ps of WC hold slack and +1368.1 ps of BC setup slack.

``spw_crypto_ghash`` also routed at its first attempt. Hold repair at CTS
found 338 failing endpoints, global route had no overflow (M2 at 34.7%, M3
at 28.0%), and detailed route went from 1,056 violations after the first
iteration to 0 after the sixth. The worst WC setup path runs from the
opcode (``req_i[775]``) to ``multiplier_q[122]``, 9 cells deep. The other
two checks are +74.9 ps of WC hold slack and +1386.0 ps of BC setup slack.

``spw_crypto_aes`` misses after two attempts by -0.4 ps of BC hold slack
on one endpoint. Its first attempt was stopped by the out-of-memory killer
in the second iteration of detailed route, with 597 violations left after
the first, when other jobs on the machine held about 14 GB. Global route
had no overflow (M2 at 33.8%, M3 at 24.5%). Because the cause lay outside
the block, the second attempt ran detailed route again on the global route
result of the first with the same settings, when 10 GB were free. It
converged from 4,477 violations after the first iteration to 0 after the
fifth. The failing hold path ends at ``state_q[387]`` and starts at a
register, 5 cells deep. At global route no BC hold path of the block had
less than +8.7 ps, so detailed route took more than 9 ps from that path,
while hold repair had aimed 10 ps above zero. The worst WC setup path,
+760.9 ps, runs 26 cells deep into the S-box output ``substituted_q[129]``.
The other two checks are +48.2 ps of WC hold slack and +1263.7 ps of BC
setup slack. ``syn/config.mk`` therefore repairs hold 20 ps above zero in
the cores laid out after it. A third run of the AES core with that margin
was not made.

``spw_crypto_sm4`` was laid out once, with hold repaired 20 ps above zero,
and was stopped for time in the second iteration of detailed route. Its
figures are those of the flow's global route report
(``5_global_route.rpt``), because ``syn/timing.tcl`` was not run on it, so
the table gives no area or insertion delay. Hold repair at CTS found 2,053 failing endpoints, and global route had no
overflow (M2 at 31.8%, M3 at 25.6%). The worst WC setup path runs from the
opcode (``req_i[777]``) to ``state_q[254]``, and the worst BC hold path is
a register path into ``state_q[759]``. Its synthesis took 22 minutes
instead of about one, because the machine ran about 24 jobs on 8 cores at
that time.

``spw_crypto_sha2`` was not laid out, because no layout was started after
the SM4 core. For the same reason ``spw_fma_unit`` was not laid out again
with the current constraints, so it keeps ``SETUP_SLACK_MARGIN`` 100 and
its release 1.0 figures, and the sub-units of ``spw_int_unit`` (the ALU,
the multiplier with ``spw_int_clmul``, the divider and the fixed-point
unit) were not laid out.


Layouts of release 1.0
^^^^^^^^^^^^^^^^^^^^^^

The blocks below were laid out from the release 1.0 RTL, with every port
timed from the ideal clock edge, as the SDC did before it took a register
clock pin as reference. Their port paths therefore saw no clock tree
latency on the launching or capturing side outside the block, and they were
not laid out again with the current constraints. ``spw_trap_ctrl`` and
``spw_fp_add_unit`` missed twice each under those constraints, in hold
repair at CTS (-51.5 ps) and in detailed route, and are laid out again
above.

.. list-table::
   :header-rows: 1

   * - Block
     - Cells after synthesis
     - Settings
     - Result
   * - ``spw_fcvt_unit``
     - 26,730
     - ``CORE_UTILIZATION`` 30, ``PLACE_DENSITY`` 0.45
     - Routed, 0 router violations
   * - ``spw_fdiv_unit``
     - 29,276
     - ``CORE_UTILIZATION`` 30, ``PLACE_DENSITY`` 0.45
     - Routed, 0 router violations
   * - ``spw_lane_vrf``
     - 35,308
     - ``CORE_UTILIZATION`` 30, ``PLACE_DENSITY`` 0.45
     - Routed, 0 router violations
   * - ``spw_fma_unit``
     - 43,071
     - ``CORE_UTILIZATION`` 30, ``PLACE_DENSITY`` 0.45,
       ``SETUP_SLACK_MARGIN`` 100
     - Routed at the second attempt, 0 router violations
   * - ``spw_dispatch``
     - 44,256
     - ``CORE_UTILIZATION`` 30, ``PLACE_DENSITY`` 0.45
     - Miss after one attempt, stopped after global route for time
   * - ``spw_reduce_unit``
     - 36,329
     - ``CORE_UTILIZATION`` 30, ``PLACE_DENSITY`` 0.45
     - Miss after two attempts, detailed route not finished
   * - ``spw_int_unit``
     - 62,749
     - none
     - Not laid out

.. list-table:: Slack after layout
   :header-rows: 1

   * - Block
     - Stage
     - WC setup
     - WC hold
     - BC setup
     - BC hold
   * - ``spw_fcvt_unit``
     - ``6_final``
     - +338.7
     - +68.0
     - +1058.9
     - +6.9
   * - ``spw_fdiv_unit``
     - ``6_final``
     - +411.7
     - +69.1
     - +1234.2
     - +7.5
   * - ``spw_lane_vrf``
     - ``6_final``
     - +546.1
     - +66.0
     - +1135.1
     - +7.4
   * - ``spw_fma_unit``
     - ``6_final``
     - +73.5
     - +69.0
     - +965.3
     - +8.1
   * - ``spw_dispatch``
     - ``5_1_grt``
     - -245.9
     - +71.8
     - +488.2
     - +9.8
   * - ``spw_reduce_unit``
     - ``5_1_grt``
     - +12.4
     - +69.1
     - +538.0
     - -42.1

.. list-table:: Runs
   :header-rows: 1

   * - Block
     - ``JOBS``
     - Hold buffers
     - Detailed route
   * - ``spw_fcvt_unit``
     - 2
     - 3,312 at CTS
     - 63 minutes, 9.3 GB, converged in six iterations
   * - ``spw_fdiv_unit``
     - 4
     - 3,467 at CTS
     - 32 minutes, 10.4 GB, converged in five iterations
   * - ``spw_lane_vrf``
     - 4
     - 14,746 at CTS
     - 31 minutes, 14.7 GB, converged in four iterations
   * - ``spw_fma_unit``
     - 3
     - 244 at CTS, 6 at global route
     - 55 minutes, 14.3 GB, converged in six iterations
   * - ``spw_dispatch``
     - 2
     - 8,263 at CTS
     - not run
   * - ``spw_reduce_unit``
     - 6
     -
     - killed at 15.3 GB in the ninth iteration, 28 violations left

Most flops of ``spw_lane_vrf`` load input ports directly, which is why it
needs so many hold buffers.

``spw_fma_unit`` repairs setup 100 ps above zero at CTS and after global
route (``SETUP_SLACK_MARGIN``), because detailed route took about 100 ps from
the estimate after global route. Without the margin the unit routed with
0 violations but had -17.1 ps of setup slack at WC, from input ``c_i[59]``
to ``u_slot_f64.s2_top_exponent[1]`` (51 cells, behind the 750 ps input
budget), where global route had estimated +82.0 ps.

In ``spw_dispatch``, repair at CTS left 175 endpoints with setup violations,
all at the output ``insn_o`` behind the 750 ps output budget. Detailed route
was not run, because it cannot recover a setup miss of that size, and no
second attempt was made. In the stitched design the same path, from
``exe_q`` into the sequencer's input entry, has +39.1 ps after synthesis.

Neither attempt of ``spw_reduce_unit`` finished detailed route. The better
one was killed by the out-of-memory killer after 57 minutes, when a CI run
started beside it. Its worst setup paths run from the clock to the output
``wr_o``, behind the 750 ps output budget.

``spw_int_unit`` was not laid out, because its detailed route would need
about 18 GB and the machine was never free of other work for that long.

The lane, the LSU, the sequencer and the permute unit are not laid out,
because they are beyond what a machine with 24 GiB routes. Their figures
after synthesis (Full design) stand instead. They carry
no wire parasitics and cover setup only.

Timing misses
~~~~~~~~~~~~~

The stitched design has no negative setup slack at either corner after
synthesis, and no set or reset pin has negative recovery or removal slack
(Reset release). Nine blocks close setup and hold at both corners after
detailed route: ``spw_trap_ctrl``, ``spw_lane_writeback``,
``spw_fp_add_unit``, ``spw_crypto_sm3`` and ``spw_crypto_ghash`` with the
current constraints, and
``spw_fcvt_unit``, ``spw_fdiv_unit``, ``spw_lane_vrf`` and ``spw_fma_unit``
with those of release 1.0. The other layouts miss as follows (Place and
route above):

* ``spw_crypto_aes``: -0.4 ps of BC hold slack on one register path after
  detailed route, with 0 router violations.
* ``spw_crypto_sm4``: detailed route not finished. Global route estimated
  +492.6 ps of WC setup slack and +20.1 ps of BC hold slack.
* ``spw_crypto_sha2``: not laid out.

* ``spw_dispatch`` (release 1.0): -245.9 ps of WC setup slack after global
  route, at the output ``insn_o``.
* ``spw_reduce_unit`` (release 1.0): -42.1 ps of BC hold slack after global
  route, and not routed.

The release 1.0 layouts timed every port from the ideal clock, while the
unit's own flops saw a propagated tree of 100 to 150 ps, so their port
paths lacked the latency that a neighbouring unit on the same tree has.
With the current constraints the trap controller, which missed twice in
hold repair that way, routes with +7.2 ps of BC hold slack, and the FP
adder routes with +119.5 ps of WC setup slack.

LSU size
~~~~~~~~

The architecture gives ``spw_lsu`` a budget of 150,000 ASAP7 cells with every
access type. ``make synth-unit-spw_lsu`` gives 284,774 cells, so the LSU
misses its budget. The table under Full design splits
them by submodule. You can see where the cells go in more detail with a
generic synthesis that keeps the hierarchy::

   make size SIZE_TOP=spw_lsu

It runs Yosys's ``synth -noabc -noshare`` without a cell library and lists
the cells of every module instance.

Most of the cells are the load buffer and the store data buffer, which are
built from flops, and the per-slot and per-entry bookkeeping of the load and
store pipelines. Reaching the budget needs the two buffers in the PDK's
register-file macros behind a RAM wrapper, which the architecture does not
plan.

The LSU saves cells in these ways:

* The masks of masked accesses sit in four shared mask slots instead of one
  512-bit mask per queue entry.
* Each element group picks its mask bits with a multiplexer over the groups
  instead of shifting the whole mask, and the byte range is clipped to the
  group before the per-byte compares.
* The walker finds the first active element of a faulting page 32 bits at a
  time, instead of with two 512-bit shifters and a 512-bit priority encoder.
* The load buffer and the store data buffer are split into even and odd
  halves, because their two read ports always read neighbouring entries, so
  each half needs one read port.
* Each entry counts its read slots and buffered store groups, instead of
  searching the 32 slots and the store groups for its index, and each count
  is updated through one adder.
* The store data buffer holds 16 element groups. The copy rate of
  ``test-lsu`` is 91.6% of 32 bytes per cycle with it.
* The overlap checks compare the low eight bits of the page number, with one
  flag per entry instead of a count of allocated groups.

The overlap checks can therefore match two different pages that agree in
their low eight page number bits. Such a match only delays a request until
the older access is answered, so it never breaks the ordering rules.

Sequencer size
~~~~~~~~~~~~~~

The architecture gives ``spw_sequencer`` a budget of 120,000 ASAP7 cells with
reduction folds and segment expansion. ``make synth-unit-spw_sequencer``
gives 175,415 cells, so the sequencer misses its budget. The three vector
streams (63,516 cells) are its largest part, ahead of the scoreboard
(46,650 cells),
as the table under Full design shows. You can see where
the cells go with::

   make size SIZE_TOP=spw_sequencer

The scoreboard keeps a write span, two read spans and a v0 bit per entry,
46 flops. A report only moves the low bound of one span, and a query
compares the few words of its micro-op with the spans of the 32 entries.
Most of the scoreboard is these 7-bit comparisons, each built as a chain of
one XOR and one multiplexer per bit. Each query also compares its words with
the low bound that each port's write clear sets, once per port, so that the
clear can act in its own cycle (sequencer document, Chaining and timing).
The scoreboard grew by 11,688 cells with it.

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
  failures each showed the result of the vector before them. Icarus keeps
  the library's flops. A netlist with any other sequential cell fails to
  build, because that cell has no model.

The results below are from ``make netlist-test NETLIST_JOBS=2``, which
passed all five.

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

The results below are from ``make netlist-reset``. A result counts as
checked when its value and its flags, or its report fields, were compared.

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

The sequencer and the LSU have reset-from-X targets of their own
(``netlist-reset-sequencer`` and ``netlist-reset-lsu``), and the central units
also run in the top-level testbench as netlists (``make netlist-top``). Both
are described, with their results, in the top-level verification document
(Gate-level simulation).

``spw_vpu`` was not run from X. The LSU netlist of ``make synth``
(284,774 cells) compiles in ``iverilog -g2012`` in 76 s and 3.0 GB, and
scaled by cells the 2.2 million cells of the design need about 23 GB to
compile. This estimate was not tried with a compile of the whole design. A
run would also need a netlist of each lane, because ``make synth``
synthesizes one lane with ``LaneId`` 0 for the stitched timing, and the other
three lanes would compute with the wrong lane number.
