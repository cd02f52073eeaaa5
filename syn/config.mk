# OpenROAD flow configuration, one file for every block
export PLATFORM = asap7
export DESIGN_NAME ?= spw_vpu
export DESIGN_NICKNAME ?= $(DESIGN_NAME)
# A layout block is an instance below DESIGN_NAME (SPW_BLOCK_PATH), with the instances in SPW_CUT
# laid out on their own and cut out of it (syn/block.tcl)
export SPW_BLOCK_PATH ?=
export SPW_CUT ?=
block_run = $(strip $(SPW_BLOCK_PATH)$(SPW_CUT))
export VERILOG_FILES ?= $(shell cd $(SPW_ROOT) && awk -f dv/scripts/flatten_f.awk rtl/spw_vpu.f | sed 's|^|$(SPW_ROOT)/|')
export SDC_FILE = $(SPW_ROOT)/syn/constraint.sdc

# Run the flow's own steps one at a time. Its rule for 1_2_yosys.v and 1_2_yosys.sdc names two
# targets, so under the jobserver of make -j2 it ran each unit's synthesis twice.
.NOTPARALLEL:

# Front end and synthesis
export SYNTH_HDL_FRONTEND = slang
# Skip SAT resource sharing, which does not finish on the wide operand muxes
export SYNTH_ARGS = -noabc -noshare
export VERILOG_DEFINES = -D SYNTHESIS
export ADDER_MAP_FILE :=
export SYNTH_HIERARCHICAL ?= 0

# Corners
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# Floorplan and placement
export CORE_UTILIZATION ?= 45
export CORE_ASPECT_RATIO = 1
export CORE_MARGIN = 2
export PLACE_DENSITY ?= 0.55
export MACRO_PLACE_HALO = 2 2
export GDS_ALLOW_EMPTY = fake.*

# Hold repair at CTS and after global route
export HOLD_SLACK_MARGIN ?= 10
export SPW_MAX_BUFFER_PERCENT ?= 50
export PRE_CTS_TCL = $(SPW_ROOT)/syn/hold_repair.tcl
export PRE_GLOBAL_ROUTE_TCL = $(SPW_ROOT)/syn/hold_repair.tcl

# Layout settings of each block, from its last attempt
# Repair hold in the trap controller with the PDK's hold buffers (HB1xp67 to HB4xp67). Nearly every
# flop loads an input port or drives an output port, and with BUFx2 alone hold repair at CTS needed
# more buffers than the block has instances.
ifeq ($(DESIGN_NAME),spw_trap_ctrl)
export CORE_UTILIZATION = 20
export PLACE_DENSITY = 0.40
export SPW_MAX_BUFFER_PERCENT = 100
export SPW_HOLD_BUFFERS = HB*
endif
# Pad every cell of the FP adder by one site on each side for pin access. Its detailed route stalled
# with most violations in M2 (end-of-line keepout, end-of-line, shorts) and no global route overflow.
ifeq ($(DESIGN_NAME),spw_fp_add_unit)
export CORE_UTILIZATION = 30
export PLACE_DENSITY = 0.45
export CELL_PAD_IN_SITES_GLOBAL_PLACEMENT = 1
export CELL_PAD_IN_SITES_DETAIL_PLACEMENT = 1
endif
ifeq ($(DESIGN_NAME),$(filter $(DESIGN_NAME),spw_fcvt_unit spw_fdiv_unit spw_lane_vrf spw_fma_unit))
export CORE_UTILIZATION = 30
export PLACE_DENSITY = 0.45
endif
# Repair setup 100 ps above zero, because detailed route took about 100 ps from the estimate. The
# reduction unit's adder path from its data port ended 7.8 ps short after detailed route with 0 ps,
# and the sequencer and translation blocks have port paths of 20 to 30 cells.
ifneq ($(filter $(DESIGN_NICKNAME),spw_fma_unit spw_fp_add_unit spw_reduce_unit spw_scoreboard \
	spw_seq_mem_stream spw_lsu_xlate),)
export SETUP_SLACK_MARGIN = 100
endif

# Keep the units of a lane, the sequencer and the permute unit as modules of their own in a run of
# the whole unit, so the cell table can list them and ABC maps each one alone. The names are the ones slang gives each instance.
lane_units = spw_lane_vrf spw_fma_unit spw_fp_add_unit spw_fdiv_unit spw_fcvt_unit \
	spw_int_unit spw_lane_writeback
lane_collectors = g_fu_collector[0] g_fu_collector[1] g_fu_collector[2] \
	g_raw_collector[0] g_raw_collector[1]
ifeq ($(DESIGN_NAME)$(block_run),spw_lane)
export SYNTH_KEEP_MODULES = \
	$(foreach unit,$(lane_units),$(unit)$$spw_lane.u_$(patsubst spw_%_unit,%,$(patsubst spw_lane_%,%,$(unit)))) \
	$(foreach group,$(lane_collectors),spw_operand_collector$$spw_lane.$(group).u_collector)
endif
ifeq ($(DESIGN_NAME)$(block_run),spw_sequencer)
export SYNTH_KEEP_MODULES = spw_scoreboard$$spw_sequencer.u_scoreboard \
	spw_seq_xlane_stream$$spw_sequencer.u_xlane spw_seq_mem_stream$$spw_sequencer.u_mem \
	$(foreach stream,0 1 2,spw_seq_vec_stream$$spw_sequencer.g_vec[$(stream)].u_stream)
endif
ifeq ($(DESIGN_NAME)$(block_run),spw_lsu)
export SYNTH_KEEP_MODULES = $(foreach part,xlate load store lane_rd,spw_lsu_$(part)$$spw_lsu.u_$(part))
endif
ifeq ($(DESIGN_NAME)$(block_run),spw_permute_unit)
export SYNTH_KEEP_MODULES = spw_reduce_unit$$spw_permute_unit.u_reduce
endif

# Empty the units of the top when they are synthesized in runs of their own
ifneq ($(SPW_BLACKBOX_UNITS),)
export SPW_BLACKBOX_UNITS
export SYNTH_CANONICALIZE_TCL = $(SPW_ROOT)/syn/blackbox.tcl
endif
ifneq ($(block_run),)
export SYNTH_CANONICALIZE_TCL = $(SPW_ROOT)/syn/block.tcl
endif

# Crypto cores, each synthesized alone from its own file list
crypto_cores = spw_crypto_aes spw_crypto_sha2 spw_crypto_sm3 spw_crypto_sm4 spw_crypto_ghash
ifneq ($(filter $(DESIGN_NAME),$(crypto_cores)),)
export VERILOG_FILES = $(shell cd $(SPW_ROOT) && awk -f dv/scripts/flatten_f.awk rtl/pkg/pkg.f rtl/crypto/crypto.f \
	| sed 's|^|$(SPW_ROOT)/|')
endif
# Lay out the crypto cores and the lane's writeback arbiter with the settings that routed the FP
# adder. Every operand bit of a core loads a flop straight from an input port, and the writeback's
# bank write ports come straight from flops, so hold repair uses the PDK's hold buffers, as in the
# trap controller.
ifneq ($(filter $(DESIGN_NAME),$(crypto_cores) spw_lane_writeback),)
export CORE_UTILIZATION = 30
export PLACE_DENSITY = 0.45
export CELL_PAD_IN_SITES_GLOBAL_PLACEMENT = 1
export CELL_PAD_IN_SITES_DETAIL_PLACEMENT = 1
export SPW_MAX_BUFFER_PERCENT = 100
export SPW_HOLD_BUFFERS = HB*
endif
# Repair hold 20 ps above zero, because detailed route took more than 9 ps of BC hold slack from
# the global route estimate on one register path of the AES core, which ended at -0.4 ps with 10 ps
ifeq ($(DESIGN_NAME),$(filter $(DESIGN_NAME),spw_crypto_aes spw_crypto_sm4 spw_crypto_sha2))
export HOLD_SLACK_MARGIN = 20
endif
ifeq ($(DESIGN_NAME),spw_crypto_unit)
export VERILOG_FILES = $(shell cd $(SPW_ROOT) && awk -f dv/scripts/flatten_f.awk rtl/pkg/pkg.f rtl/common/common.f \
	rtl/crypto/crypto_unit.f | sed 's|^|$(SPW_ROOT)/|')
endif

# Settings of the layout blocks cut out of a unit, which are named by DESIGN_NICKNAME
# Spread the lane's own logic so that its 7,792 port bits fit on the die edge at the pin placer's
# spacing of two tracks, which needs about 750 um of edge
ifeq ($(DESIGN_NICKNAME),spw_lane_glue)
export CORE_UTILIZATION = 15
endif
# Spread the blocks whose port bits need more edge than the default die gives. The translation
# block's 6,782 port bits need 651 um, where 45% utilization gives 397 um.
ifeq ($(DESIGN_NICKNAME),spw_lsu_xlate)
export CORE_UTILIZATION = 15
endif
ifneq ($(filter $(DESIGN_NICKNAME),spw_lsu_lane_rd spw_crypto_unit_glue),)
export CORE_UTILIZATION = 12
endif
ifeq ($(DESIGN_NICKNAME),spw_lsu_load_glue)
export CORE_UTILIZATION = 10
endif
ifeq ($(DESIGN_NICKNAME),spw_permute_unit_glue)
export CORE_UTILIZATION = 35
endif
# Give the reset synchronizer a fixed die, because its five cells leave no room for the power straps
ifeq ($(DESIGN_NICKNAME),spw_reset_sync)
export CORE_UTILIZATION =
export DIE_AREA = 0 0 16.2 16.2
export CORE_AREA = 2.16 2.16 14.04 14.04
endif
