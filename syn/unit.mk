# One unit on ASAP7

export UNIT ?= meas
export BBP_ROOT ?= $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/..)
export BBP_UNIT_DIR ?= $(BBP_ROOT)/build/layout/$(UNIT)

# Map unit names to modules
unit_modules = slice:bbp_slice fe:bbp_frontend ring:bbp_ring_bank
export DESIGN_NAME = $(or $(patsubst $(UNIT):%,%,$(filter $(UNIT):%,$(unit_modules))),bbp_$(UNIT))
export DESIGN_NICKNAME = $(UNIT)
export PLATFORM = asap7

# Take the presynthesized netlist
# The flow's own Yosys step would elaborate the unit as its own top, without its build's
# parameters and with its interface ports unbound.
export SYNTH_NETLIST_FILES = $(BBP_UNIT_DIR)/synth/netlist.v
export SDC_FILE = $(BBP_ROOT)/syn/unit.sdc

export CORNER = WC
export CORNERS = WC BC
export ADDITIONAL_LEFS = $(sort $(wildcard $(PLATFORM_DIR)/lef/fake*.lef))
export ADDITIONAL_LIBS = $(sort $(wildcard $(PLATFORM_DIR)/lib/NLDM/fake*.lib))
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export ADDER_MAP_FILE :=
export GDS_ALLOW_EMPTY = fake.*

# Take the core from run_layout.sh
include $(BBP_UNIT_DIR)/floorplan.mk
export PLACE_DENSITY ?= 0.60

# Keep a slack margin
# The router's detours and the final parasitics cost a few picoseconds after the last repair. Hold
# repair aims 40 ps high, because the ring bank's write data into its RAM macros ended 15.1 ps short
# at the fast corner after routing with a 10 ps margin.
export SETUP_SLACK_MARGIN ?= 10
export HOLD_SLACK_MARGIN ?= 40

# Cap hold buffers by the outputs
export PRE_CTS_TCL = $(BBP_ROOT)/syn/hold_buffers.tcl
export PRE_GLOBAL_ROUTE_TCL = $(BBP_ROOT)/syn/hold_buffers.tcl

# Share the machine
export NUM_CORES ?= 2
