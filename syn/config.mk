# OpenROAD flow configuration, one file for every block
export PLATFORM = asap7
export DESIGN_NAME ?= spw_vpu
export DESIGN_NICKNAME ?= $(DESIGN_NAME)
export VERILOG_FILES ?= $(shell cd $(SPW_ROOT) && awk -f dv/scripts/flatten_f.awk rtl/spw_vpu.f | sed 's|^|$(SPW_ROOT)/|')
export SDC_FILE = $(SPW_ROOT)/syn/constraint.sdc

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
