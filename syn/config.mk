# Small build on ASAP7

export DESIGN_NAME = bbp_top
export DESIGN_NICKNAME = bbp_small
export PLATFORM = asap7

export BBP_ROOT ?= $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/..)
export VERILOG_FILES = $(addprefix $(BBP_ROOT)/,$(shell sed -e '/^[-+#]/d' \
  -e 's|^rtl/lib/bbp_ram_|syn/lib/bbp_ram_|' $(BBP_ROOT)/rtl/bbp_files.f))
export VERILOG_TOP_PARAMS = NUM_BANDS 2 NUM_SLICES 4 FFT_PATHS 1
export SDC_FILE = $(BBP_ROOT)/syn/constraints.sdc

export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS = -noabc

# Elaborate flat and map ROM tables
export SYNTH_CANONICALIZE_TCL = $(BBP_ROOT)/syn/canonicalize.tcl
export ADDER_MAP_FILE :=

export CORNER = WC
export CORNERS = WC BC
export ADDITIONAL_LEFS = $(sort $(wildcard $(PLATFORM_DIR)/lef/fake*.lef))
export ADDITIONAL_LIBS = $(sort $(wildcard $(PLATFORM_DIR)/lib/NLDM/fake*.lib))
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export MACRO_PLACE_HALO = 2 2

# Place macros by script
# The automatic macro placer spent over 20 minutes partitioning the flat netlist without placing a
# macro.
export MACRO_PLACEMENT_TCL = $(BBP_ROOT)/syn/macro_place.tcl

# Place pins before global placement
# The flow then runs one global placement instead of two.
export POST_MACRO_PLACE_TCL = $(BBP_ROOT)/syn/pin_place.tcl
export GDS_ALLOW_EMPTY = fake.*

export CORE_UTILIZATION = 40
export PLACE_DENSITY = 0.60

# Skip the timing and routability loops
# The run stops at global placement and is timed afterwards from estimated parasitics.
export GPL_TIMING_DRIVEN = 0
export GPL_ROUTABILITY_DRIVEN = 0

# Share the machine
export NUM_CORES ?= 2
