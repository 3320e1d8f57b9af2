# =============================================================================
# tools.mk : team tool commands and options
# =============================================================================

# Simulator (team): compile and run in one call, exit 1 on $error or a
# failed assertion
SIM            ?= poppy sim
SIM_FLAGS      ?= --timescale 1ns/1ps
# Random initial state of the design under test; $(1) seed, $(2) module
SIM_RANDOM      = --two-state=random:$(1) --two-state-module $(2)

# Design read check: no latches, loops, undriven or multiply driven nets
ELAB           ?= gatesyn lint
ELAB_FLAGS     ?= --rules chip --no-latches

# Synthesis, layout and equivalence
SYNTH          ?= gatesyn
PNR            ?= laypnr
EQUIV          ?= eqcheck

# Open tools
VERILATOR      ?= verilator
SLANG          ?= slang
SBY            ?= sby
YOSYS          ?= yosys
VERIBLE_FORMAT ?= verible-verilog-format

TOOL_VERSIONS   = $(SYNTH) --version; $(SIM) --version 2>&1 | head -1; \
                  $(EQUIV) --version 2>&1 | head -1; $(VERILATOR) --version; \
                  $(SLANG) --version; $(SBY) --version

# Simulator and read-check options that name the top and the seed
SIM_TOP         = --top $(1)
SIM_SEED        = --seed $(1)
ELAB_TOP        = --top $(1)
