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

.PHONY: all lint elab test synth mutants clean $(addprefix lint-,$(BUILDS)) $(addprefix elab-,$(BUILDS)) lint-idft elab-idft

all: lint elab test

# lint each shipped build with Verilator and slang
lint: $(addprefix lint-,$(BUILDS)) lint-idft

$(addprefix lint-,$(BUILDS)): lint-%:
	@echo "lint: verilator -Wall, $* build"
	$(VERILATOR) --lint-only -Wall -DALY_ASSERT $(LINT_WAIVERS) -f rtl/$*.f -f rtl/checkers.f --top-module $(TOP_$*)
	@echo "lint: slang, $* build"
	$(SLANG) -q -DALY_ASSERT -f rtl/$*.f -f rtl/checkers.f --top $(TOP_$*)

# aly_idft is not yet in aly_top, so it is also checked as its own top
lint-idft:
	@echo "lint: verilator -Wall, aly_idft"
	$(VERILATOR) --lint-only -Wall -DALY_ASSERT $(LINT_WAIVERS) -f rtl/large.f -f rtl/checkers.f --top-module aly_idft
	@echo "lint: slang, aly_idft"
	$(SLANG) -q -DALY_ASSERT -f rtl/large.f -f rtl/checkers.f --top aly_idft

# elaborate each build in Yosys and check for latches, loops and drivers
elab: $(addprefix elab-,$(BUILDS)) elab-idft

$(addprefix elab-,$(BUILDS)): elab-%:
	@echo "elab: yosys read_slang, $* build"
	@mkdir -p $(BUILD)/elab
	scripts/elab.sh rtl/$*.f $(TOP_$*) $(BUILD)/elab/$*.log

elab-idft:
	@echo "elab: yosys read_slang, aly_idft"
	@mkdir -p $(BUILD)/elab
	scripts/elab.sh rtl/large.f aly_idft $(BUILD)/elab/idft.log

# self-checking tests
test:
	scripts/run_tests.sh $(BUILD)/test

# full-size synthesis and slow-corner timing, outside CI
synth:
	scripts/synth.sh large $(BUILD)/syn

mutants:
	scripts/mutants.sh $(BUILD)/mutants

clean:
	rm -rf $(BUILD)
