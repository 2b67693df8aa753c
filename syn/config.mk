# Aylsham-LSD synthesis configuration for the OpenROAD flow, ASAP7

ALY_SYN_DIR := $(patsubst %/,%,$(dir $(abspath $(lastword $(MAKEFILE_LIST)))))
ALY_ROOT := $(patsubst %/,%,$(dir $(ALY_SYN_DIR)))
ALY_BUILD ?= large
ALY_TOP ?= aly_top
# expand nested file lists (-f lines) into one list of sources
ALY_SOURCES := $(addprefix $(ALY_ROOT)/,$(shell cd $(ALY_ROOT) && awk '/^-f /{while ((getline line < $$2) > 0) print line; next} {print}' rtl/$(ALY_BUILD).f))

export PLATFORM = asap7
export DESIGN_NAME = $(ALY_TOP)
export DESIGN_NICKNAME = $(ALY_BUILD)_$(ALY_TOP)

export SYNTH_HDL_FRONTEND = slang
export VERILOG_FILES = $(ALY_SOURCES)
export VERILOG_DEFINES = -DALY_ASAP7
export SDC_FILE = $(ALY_SYN_DIR)/constraint.sdc
export SYNTH_ARGS = -noabc

# Parameters of the build, given to whichever top is synthesized. A unit top
# takes the ones it declares, and slang ignores the rest.
ALY_PARAMS_large = NUM_LAYERS 4 NUM_ANTENNAS 8 NUM_ENGINES 2 KBEST_MAX 16 PRB_LIMIT 273 DFTS_EN 1
ALY_PARAMS_small = NUM_LAYERS 2 NUM_ANTENNAS 4 NUM_ENGINES 1 KBEST_MAX 8 PRB_LIMIT 106 DFTS_EN 0
ifneq ($(ALY_TOP),aly_top_small)
export VERILOG_TOP_PARAMS = $(ALY_PARAMS_$(ALY_BUILD))
endif
export ADDER_MAP_FILE :=

# Infer memories only where asked, so unpacked flop arrays inside the units
# (list and level registers read at constant indices) are synthesized as
# registers. Every RAM goes through the wrappers, which place arrays over
# 4,096 bits in macros.
export SYNTH_SLANG_ARGS = --no-implicit-memories

# Keep large modules as hierarchy, so area and timing can be read per
# submodule and the mapper works on one module at a time. Smaller modules
# are flattened into their parent.
export SYNTH_HIERARCHICAL = 1
export SYNTH_MINIMUM_KEEP_SIZE = 10000

# Synthesize only the glue of a top, flat, with its units as black boxes.
# The netlist then holds the stream forks and merges, the reset
# synchronizer and the wake and enable logic between the units. The kept
# hierarchy is off because it needs a size for every black box.
ifneq ($(ALY_BLACKBOXES),)
export SYNTH_BLACKBOXES = $(ALY_BLACKBOXES)
export SYNTH_HIERARCHICAL = 0
export DESIGN_NICKNAME = $(ALY_BUILD)_$(ALY_TOP)_glue
endif

# register-file and SRAM macros used by the RAM wrappers
ALY_MACROS = fakeregfile_32x46 fakeregfile_64x64 fakeregfile_128x64 fakeram7_256x32
export ADDITIONAL_LEFS = $(foreach macro,$(ALY_MACROS),$(FLOW_HOME)/platforms/asap7/lef/$(macro).lef)
export ADDITIONAL_LIBS = $(foreach macro,$(ALY_MACROS),$(FLOW_HOME)/platforms/asap7/lib/NLDM/$(macro).lib)

export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

export GDS_ALLOW_EMPTY = fake.*

# floorplan and placement
export CORE_UTILIZATION ?= 40
export PLACE_DENSITY ?= 0.55
export MACRO_PLACE_HALO = 2 2

# Place pins one track apart instead of two. A small unit such as aly_pm has
# more pins (2,481) than the default spacing fits on the die edge at 40%
# utilization.
export PLACE_PINS_ARGS = -min_distance 1 -min_distance_in_tracks

# Refer the port delays to the unit's own clock tree once it is built
# (syn/clock_reference.tcl), so that every repair after CTS sees them.
export PRE_CTS_TCL = $(ALY_SYN_DIR)/clock_reference.tcl

# timing repair after placement, CTS and global route
export TNS_END_PERCENT = 100
# Repair hold to 10 ps rather than 0, because the repair after CTS and
# global route works on estimated wires, and the extracted wires after
# detailed route can take a few picoseconds back.
export HOLD_SLACK_MARGIN = 10
export SETUP_SLACK_MARGIN = 0
