# OpenROAD flow configuration for one unit of the large build on ASAP7

export UNIT ?= meas
export BBP_ROOT ?= $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/..)
export BBP_UNIT_DIR ?= $(BBP_ROOT)/build/layout/$(UNIT)

# Name the unit's module as syn/run_unit_timing.sh does
unit_modules = slice:bbp_slice fe:bbp_frontend ring:bbp_ring_bank
export DESIGN_NAME = $(or $(patsubst $(UNIT):%,%,$(filter $(UNIT):%,$(unit_modules))),bbp_$(UNIT))
export DESIGN_NICKNAME = $(UNIT)
export PLATFORM = asap7

# Take the netlist that syn/synth.tcl cuts from the elaborated large top
# The flow's own Yosys step would elaborate the unit as its own top, without the large build's
# parameters and with its interface ports unbound, so the unit is synthesized beforehand.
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

# Take the core and the macro halo that syn/run_layout.sh chose for the unit's cells, macros
# and pins
include $(BBP_UNIT_DIR)/floorplan.mk
export PLACE_DENSITY ?= 0.60

# Keep a small margin on both checks, because the router's detours and the extracted
# parasitics of the final step cost a few picoseconds after the last repair
export SETUP_SLACK_MARGIN ?= 10
export HOLD_SLACK_MARGIN ?= 10

# Share the machine
export NUM_CORES ?= 2
