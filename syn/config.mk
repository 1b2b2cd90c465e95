# Small build synthesis on ASAP7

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

# Share the machine
export NUM_CORES ?= 2
