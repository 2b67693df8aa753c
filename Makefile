# Aylsham-LSD build targets

SHELL := /bin/bash
BUILD ?= build
export TMPDIR ?= /tmp

VERILATOR ?= verilator
SLANG ?= slang
YOSYS ?= yosys

BUILDS := large small
TOP_large := aly_top
TOP_small := aly_top_small
LINT_WAIVERS := $(wildcard rtl/lint/*.vlt)

.PHONY: all lint lint-format elab test coverage formal synth outputs pnr power mutants clean $(addprefix lint-,$(BUILDS)) $(addprefix elab-,$(BUILDS)) $(addprefix outputs-,$(BUILDS))

all: lint elab test

# lint each shipped build with Verilator and slang
lint: lint-format $(addprefix lint-,$(BUILDS))

# check every listed source against the Verible default format
FORMAT_FILES = $(sort $(shell grep -hv '^-f' rtl/large.f rtl/small.f rtl/checkers.f))

lint-format:
	@echo "lint: verible-verilog-format --verify, $(words $(FORMAT_FILES)) files"
	@command -v verible-verilog-format > /dev/null || { echo "lint: verible-verilog-format not found"; exit 1; }
	@failed=""; \
	for file in $(FORMAT_FILES); do \
	  message=$$(verible-verilog-format --verify $$file 2>&1 > /dev/null); status=$$?; \
	  if [ $$status -ne 0 ] || printf '%s\n' "$$message" | grep -q "failed to converge"; then \
	    printf '%s\n' "$$message" | head -5; \
	    failed="$$failed $$file"; \
	  fi; \
	done; \
	if [ -n "$$failed" ]; then \
	  echo "lint: not in Verible format:$$failed"; \
	  exit 1; \
	fi

$(addprefix lint-,$(BUILDS)): lint-%:
	@echo "lint: verilator -Wall, $* build"
	$(VERILATOR) --lint-only -Wall -DALY_ASSERT $(LINT_WAIVERS) -f rtl/$*.f -f rtl/checkers.f --top-module $(TOP_$*)
	@echo "lint: slang, $* build"
	$(SLANG) -q -DALY_ASSERT -f rtl/$*.f -f rtl/checkers.f --top $(TOP_$*)

# elaborate each build in Yosys and check for latches, loops and drivers
elab: $(addprefix elab-,$(BUILDS))

$(addprefix elab-,$(BUILDS)): elab-%:
	@echo "elab: yosys read_slang, $* build"
	@mkdir -p $(BUILD)/elab
	scripts/elab.sh rtl/$*.f $(TOP_$*) $(BUILD)/elab/$*.log

# self-checking tests
test:
	scripts/run_tests.sh $(BUILD)/test

# line, branch and cover point coverage of make test, which runs first if
# it left no coverage
coverage:
	scripts/coverage.sh $(BUILD)/test $(BUILD)/coverage

# SymbiYosys proofs of the dv/formal folders, or of those named in PROOFS
formal:
	scripts/formal.py $(BUILD)/formal $(PROOFS)

# full-size synthesis and slow-corner timing of every unit and of the
# boundaries between units, and the output check, outside CI
synth:
	scripts/synth.sh large $(BUILD)/syn/large
	scripts/synth.sh small $(BUILD)/syn/small

# check that every output of the top comes from a flop, in the unit
# netlists of make synth or of the synthesis folder named in NETLISTS
outputs: $(addprefix outputs-,$(BUILDS))

$(addprefix outputs-,$(BUILDS)): outputs-%:
	scripts/output_flops.py $* $(BUILD)/outputs/$* $(or $(NETLISTS),$(BUILD)/syn/$*)

# place and route and netlist reset check of every unit, both builds, outside CI
pnr:
	scripts/pnr.sh large $(BUILD)/pnr/large; large=$$?; \
	scripts/pnr.sh small $(BUILD)/pnr/small; small=$$?; \
	exit $$((large | small))

# OpenSTA power of the small build's unit netlists at one-third load, outside
# CI. NETLISTS names a synthesis folder of the small build; without it the
# units missing from $(BUILD)/syn/small are synthesized first.
POWER_UNITS := aly_rd aly_cfg aly_pm aly_llr aly_lin aly_wr aly_qr aly_mmse aly_kb_dispatch aly_kb aly_kb_collect

power:
	@if [ -z "$(NETLISTS)" ]; then \
	  missing=""; \
	  for unit in $(POWER_UNITS); do \
	    [ -s $(BUILD)/syn/small/results/asap7/small_$$unit/base/1_2_yosys.v ] || missing="$$missing $$unit"; \
	  done; \
	  [ -z "$$missing" ] || scripts/synth.sh small $(BUILD)/syn/small $$missing || true; \
	fi
	scripts/power.sh $(or $(NETLISTS),$(BUILD)/syn/small) $(BUILD)/power $(POWER_UNITS)

mutants:
	scripts/mutants.sh $(BUILD)/mutants

clean:
	rm -rf $(BUILD)
