# Bobr-BBP build and test entry points

BUILD       ?= build
BUILDS      ?= one small large
JOBS        ?= $(shell nproc)
SEED        ?= 1
VERILATOR   ?= verilator
SLANG       ?= slang
YOSYS       ?= yosys

VERILATOR_LINT_FLAGS = --lint-only -Wall --top-module bbp_top
VERILATOR_SIM_FLAGS  = --binary --timing --assert -Wall -Wno-fatal \
                       --x-assign unique --x-initial unique -O2 \
                       -CFLAGS -O2

UNIT_LISTS  = $(sort $(wildcard dv/units/*/tb_*.f))
UNIT_TESTS  = $(basename $(notdir $(UNIT_LISTS)))
LONG_LISTS  = $(sort $(wildcard dv/units/*/long_*.f))

.PHONY: all lint elab test test-model test-units test-top test-top-long test-long cn0-track mutants coverage formal synth pnr gate clean

all: lint elab test

# Lint every shipped build with Verilator and slang
lint:
	@set -e; for b in $(BUILDS); do \
	  echo "lint: verilator $$b"; \
	  $(VERILATOR) $(VERILATOR_LINT_FLAGS) rtl/bbp_lint.vlt -f rtl/bbp_$$b.f -f rtl/bbp_sva.f; \
	  echo "lint: slang $$b"; \
	  $(SLANG) --top bbp_top -f rtl/bbp_$$b.f -f rtl/bbp_sva.f --quiet; \
	done
	@echo "lint: register header"
	@mkdir -p $(BUILD)/lint
	@cc -std=c99 -Wall -Wextra -Werror -pedantic -c include/check_regs.c -o $(BUILD)/lint/check_regs.o
	@echo "lint: clean"

# Elaborate every build in Yosys and check for latches, loops and bad drivers
elab:
	@mkdir -p $(BUILD)/elab
	@set -e; for b in $(BUILDS); do \
	  echo "elab: yosys $$b"; \
	  TMPDIR=/tmp $(YOSYS) -q -l $(BUILD)/elab/$$b.log -p "read_slang -f rtl/bbp_$$b.f --top bbp_top; \
	    hierarchy -check -top bbp_top; proc; memory -nomap; opt_clean; \
	    check -assert; \
	    select -assert-none t:\$$dlatch t:\$$adlatch t:\$$dlatchsr t:\$$sr" \
	    || { echo "elab: $$b FAILED (see $(BUILD)/elab/$$b.log)"; exit 1; }; \
	done; echo "elab: clean"

test: test-model test-units test-top

# Build and run the reference model's own checks
test-model:
	@mkdir -p $(BUILD)/model
	@echo "model: building self-test"
	@cc -std=c11 -O2 -Wall -Idv/model -o $(BUILD)/model/selftest dv/model/*.c -lm
	@$(BUILD)/model/selftest

# Build and run every unit testbench
test-units:
	@bash dv/scripts/run_units.sh $(BUILD)/units $(SEED) $(UNIT_LISTS)

# Run the top-level cases of every build, the three harnesses side by side
test-top:
	@mkdir -p $(BUILD)/top; status=0; \
	for b in one small large; do \
	  ( bash dv/run_top.sh $(BUILD)/top rtl/bbp_$$b.f > $(BUILD)/top/$$b.log 2>&1; \
	    echo $$? > $(BUILD)/top/$$b.exit ) & \
	done; wait; \
	for b in one small large; do \
	  cat $(BUILD)/top/$$b.log; \
	  [ "$$(cat $(BUILD)/top/$$b.exit)" = 0 ] || status=1; \
	done; exit $$status

test-long: test-top-long
	@UNIT_TIMEOUT=10800 bash dv/scripts/run_units.sh $(BUILD)/long $(SEED) $(LONG_LISTS)

# Run the top-level cases marked "suite long", which take too long for CI
test-top-long:
	@mkdir -p $(BUILD)/top-long; status=0; \
	for b in one small large; do \
	  SUITE=long bash dv/run_top.sh $(BUILD)/top-long rtl/bbp_$$b.f || status=1; \
	done; exit $$status

# Measure the C/N0 readings of the hand-off channel on the model alone
cn0-track:
	@BUILD=$(abspath $(BUILD)) bash dv/model/tools/run_cn0_track.sh

mutants:
	@bash dv/scripts/run_mutants.sh $(BUILD)/mutants

coverage:
	@bash dv/scripts/run_coverage.sh $(BUILD)/coverage

formal:
	@bash dv/scripts/run_formal.sh $(abspath $(BUILD))/formal

synth:
	@bash syn/run_synth.sh $(BUILD)/synth

pnr:
	@bash syn/run_pnr.sh $(BUILD)/pnr

# Run the netlist from make pnr from unknown state and through one top-level case
gate:
	@bash dv/gate/run_gate.sh $(BUILD)

clean:
	rm -rf $(BUILD)
