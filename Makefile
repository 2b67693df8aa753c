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

.PHONY: all lint elab test synth mutants clean $(addprefix lint-,$(BUILDS)) $(addprefix elab-,$(BUILDS))
.PHONY: lint-white elab-white lint-idft elab-idft

all: lint elab test

# lint each shipped build with Verilator and slang
lint: $(addprefix lint-,$(BUILDS)) lint-white lint-idft

$(addprefix lint-,$(BUILDS)): lint-%:
	@echo "lint: verilator -Wall, $* build"
	$(VERILATOR) --lint-only -Wall -DALY_ASSERT $(LINT_WAIVERS) -f rtl/$*.f -f rtl/checkers.f --top-module $(TOP_$*)
	@echo "lint: slang, $* build"
	$(SLANG) -q -DALY_ASSERT -f rtl/$*.f -f rtl/checkers.f --top $(TOP_$*)

# aly_white is not yet instantiated in a build, so it is checked as its own
# top from its own file list
WHITE_CHECKERS := rtl/checkers/aly_white_checker.sv rtl/checkers/aly_white_bind.sv

lint-white:
	@echo "lint: verilator -Wall, aly_white"
	$(VERILATOR) --lint-only -Wall -DALY_ASSERT $(LINT_WAIVERS) -f rtl/white.f $(WHITE_CHECKERS) --top-module aly_white
	@echo "lint: slang, aly_white"
	$(SLANG) -q -DALY_ASSERT -f rtl/white.f $(WHITE_CHECKERS) --top aly_white

# aly_idft is not yet in aly_top either, so it is checked the same way
IDFT_CHECKERS := rtl/checkers/aly_idft_checker.sv rtl/checkers/aly_idft_bind.sv

lint-idft:
	@echo "lint: verilator -Wall, aly_idft"
	$(VERILATOR) --lint-only -Wall -DALY_ASSERT $(LINT_WAIVERS) -f rtl/idft.f $(IDFT_CHECKERS) --top-module aly_idft
	@echo "lint: slang, aly_idft"
	$(SLANG) -q -DALY_ASSERT -f rtl/idft.f $(IDFT_CHECKERS) --top aly_idft

# elaborate each build in Yosys and check for latches, loops and drivers
elab: $(addprefix elab-,$(BUILDS)) elab-white elab-idft

$(addprefix elab-,$(BUILDS)): elab-%:
	@echo "elab: yosys read_slang, $* build"
	@mkdir -p $(BUILD)/elab
	scripts/elab.sh rtl/$*.f $(TOP_$*) $(BUILD)/elab/$*.log

elab-white:
	@echo "elab: yosys read_slang, aly_white"
	@mkdir -p $(BUILD)/elab
	scripts/elab.sh rtl/white.f aly_white $(BUILD)/elab/white.log

elab-idft:
	@echo "elab: yosys read_slang, aly_idft"
	@mkdir -p $(BUILD)/elab
	scripts/elab.sh rtl/idft.f aly_idft $(BUILD)/elab/idft.log

# self-checking tests
test:
	scripts/run_tests.sh $(BUILD)/test

# full-size synthesis and slow-corner timing of every unit, outside CI
synth:
	scripts/synth.sh large $(BUILD)/syn/large
	scripts/synth.sh small $(BUILD)/syn/small

mutants:
	scripts/mutants.sh $(BUILD)/mutants

clean:
	rm -rf $(BUILD)
