# Bobr-BBP build and tests

BUILD       ?= build
BUILDS      ?= one small large
JOBS        ?= $(shell nproc)
SEED        ?= 1
VERILATOR   ?= verilator
SLANG       ?= slang
YOSYS       ?= yosys

# Share one job pool
# Keep going past a failure so that every report is printed.
MAKEFLAGS   += -j$(JOBS) -k --no-print-directory

VERILATOR_LINT_FLAGS = --lint-only -Wall --top-module bbp_top

UNIT_LISTS  = $(sort $(wildcard dv/units/*/tb_*.f))
UNIT_TESTS  = $(basename $(notdir $(UNIT_LISTS)))
LONG_LISTS  = $(sort $(wildcard dv/units/*/long_*.f))
UNIT_RESULTS = $(UNIT_TESTS:%=$(BUILD)/units/%/result)

# Top-level builds and cases
# The large build comes first because it takes longest.
TOP_BUILDS   = large small one
TOP_CASES    = $(foreach b,$(TOP_BUILDS),$(addprefix $(b)/,$(shell bash dv/run_top.sh --list - rtl/bbp_$(b).f)))
TOP_BINARIES = $(TOP_BUILDS:%=$(BUILD)/top/top_%/obj/bbp_tb)
TOP_RESULTS  = $(foreach c,$(TOP_CASES),$(BUILD)/top/top_$(dir $(c))logs/$(notdir $(c)).exit)
LINE_COVERAGE = one

MUTANT_TESTS = $(shell bash dv/scripts/run_mutants.sh --list)
MUTANT_VERDICTS = $(foreach m,$(MUTANT_TESTS),$(BUILD)/mutants/$(firstword $(subst :, ,$(m)))/verdict)

# Cache C++ objects
# A mutant then recompiles only what its line changed.
ifneq ($(shell command -v ccache),)
export OBJCACHE = ccache
export CCACHE_DIR ?= $(abspath $(BUILD))/ccache
endif

.PHONY: all lint elab test test-model test-units test-top test-top-long test-units-long test-long cn0-track mutants coverage formal synth pnr gate clean FORCE

all: lint elab test

.NOTPARALLEL: all

# Lint every build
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

# Elaborate every build
# Latches, loops and bad drivers fail the step.
elab: $(BUILDS:%=$(BUILD)/elab/%.log)
	@echo "elab: clean"

$(BUILD)/elab/%.log: FORCE
	@mkdir -p $(BUILD)/elab
	@echo "elab: yosys $*"
	@TMPDIR=/tmp $(YOSYS) -q -l $@ -p "read_slang -f rtl/bbp_$*.f --top bbp_top; \
	  hierarchy -check -top bbp_top; proc; memory -nomap; opt_clean; \
	  check -assert; \
	  select -assert-none t:\$$dlatch t:\$$adlatch t:\$$dlatchsr t:\$$sr" \
	  || { echo "elab: $* FAILED (see $@)"; exit 1; }

# Start the large build first
test: test-top test-units test-model

# Build and run the model self-test
test-model:
	@mkdir -p $(BUILD)/model
	@echo "model: building self-test"
	@cc -std=c11 -O2 -Wall -Idv/model -o $(BUILD)/model/selftest dv/model/*.c -lm
	@$(BUILD)/model/selftest

# Run the unit testbenches
test-units: $(UNIT_RESULTS)
	@bash dv/scripts/run_units.sh --report $(BUILD)/units $(SEED) $(UNIT_LISTS)

$(BUILD)/units/%/result: FORCE
	@UNIT_COVERAGE=1 bash dv/scripts/run_units.sh --one $(BUILD)/units $(SEED) $(filter %/$*.f,$(UNIT_LISTS))

# Run the top-level cases
test-top: $(TOP_BINARIES) $(TOP_RESULTS)
	@status=0; for b in $(TOP_BUILDS); do \
	  bash dv/run_top.sh --report $(BUILD)/top rtl/bbp_$$b.f || status=1; \
	done; exit $$status

$(BUILD)/top/top_%/obj/bbp_tb: FORCE
	@LINE_COVERAGE="$(LINE_COVERAGE)" bash dv/run_top.sh --build $(BUILD)/top rtl/bbp_$*.f || true

define top_case_rule
$(BUILD)/top/top_$(1)/logs/%.exit: $(BUILD)/top/top_$(1)/obj/bbp_tb FORCE
	@bash dv/run_top.sh --case $(BUILD)/top rtl/bbp_$(1).f $$*
endef
$(foreach b,$(TOP_BUILDS),$(eval $(call top_case_rule,$(b))))

test-long: test-top-long test-units-long

# Run the long unit testbenches
test-units-long:
	@JOBS=$(JOBS) UNIT_TIMEOUT=10800 bash dv/scripts/run_units.sh $(BUILD)/long $(SEED) $(LONG_LISTS)

# Run the long top-level cases
# The three builds run side by side so that the longest case of each starts at once.
test-top-long: $(TOP_BUILDS:%=$(BUILD)/top-long/%.status)
	@status=0; for b in $(TOP_BUILDS); do \
	  echo "test-top-long: $$b $$(cat $(BUILD)/top-long/$$b.status)"; \
	  [ "$$(cat $(BUILD)/top-long/$$b.status)" = 0 ] || status=1; \
	done; exit $$status

$(BUILD)/top-long/%.status: FORCE
	@mkdir -p $(BUILD)/top-long
	@JOBS=$(JOBS) SUITE=long bash dv/run_top.sh $(BUILD)/top-long rtl/bbp_$*.f; echo $$? > $@

# Measure the model's C/N0 readings
cn0-track:
	@BUILD=$(abspath $(BUILD)) bash dv/model/tools/run_cn0_track.sh

# Run every mutant
mutants: $(MUTANT_VERDICTS)
	@bash dv/scripts/run_mutants.sh --report $(BUILD)/mutants

# Build each mutant after its testbench
# The mutant then reuses the testbench's cached objects.
$(BUILD)/mutants/%/verdict: FORCE
	@UNIT_COVERAGE=1 bash dv/scripts/run_mutants.sh --one $(BUILD)/mutants $*

define mutant_rule
$(BUILD)/mutants/$(1)/verdict: | $(BUILD)/units/$(2)/result
endef
$(foreach m,$(MUTANT_TESTS),$(eval $(call mutant_rule,$(word 1,$(subst :, ,$(m))),$(word 2,$(subst :, ,$(m))))))

# Merge the coverage data
coverage: $(UNIT_RESULTS) $(TOP_RESULTS)
	@bash dv/scripts/run_coverage.sh $(BUILD) $(UNIT_TESTS) $(TOP_CASES)

# Run the formal proofs
formal:
	@bash dv/scripts/run_formal.sh $(abspath $(BUILD))/formal

# Synthesize the large build
synth:
	@bash syn/run_synth.sh $(BUILD)/synth

# Lay out every unit of the small build
pnr:
	@bash syn/run_pnr.sh $(BUILD)/pnr

# Lay out one unit
# LAYOUT_BUILD=large takes the unit with the large build's parameters.
UNIT         ?= meas
LAYOUT_BUILD ?= small

.PHONY: layout

layout:
	@bash syn/run_layout.sh $(UNIT) $(BUILD)/layout/$(UNIT) $(LAYOUT_BUILD)

# Run the netlist at gate level
# The small build is synthesized whole unless NETLIST names another netlist.
gate:
	@NETLIST=$(NETLIST) bash dv/gate/run_gate.sh $(BUILD)

clean:
	rm -rf $(BUILD)
