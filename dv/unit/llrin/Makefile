# =============================================================================
# Makefile : intake and output unit tests and stream proofs
# =============================================================================

ROOT   ?= $(abspath ../../..)
include $(ROOT)/tools/tools.mk

BUILD  ?= $(ROOT)/build/llrin
SEED   ?= 1
FRAMES ?= 300
PYTHON ?= python3
FRAMES32 ?= 40
VECTORS32 = $(BUILD)/gf32_vectors_$(SEED).txt
FRAMES_X ?= 40
PLUSARGS = +seed=$(SEED) +frames=$(FRAMES) +vectors32=$(VECTORS32)
PLUSARGS_X = +seed=$(SEED) +frames=$(FRAMES_X) +vectors32=$(VECTORS32)
# +define+ERW_MIN_BUILD for the minimum build
DEFINES ?=

VL_FLAGS = --binary --timing --assert --timescale 1ns/1ps --x-initial unique --x-assign unique \
           -Wno-fatal -Wno-lint -Wno-style -j 0

.PHONY: all verilator sim verilator-qmem sim-qmem formal

all: verilator sim formal

# GF(32) frames and their expected APP symbols from the rate recovery model
$(VECTORS32): $(ROOT)/dv/unit/llrin/gen_gf32.py $(wildcard $(ROOT)/dv/model/*.py)
	mkdir -p $(BUILD)
	$(PYTHON) $(ROOT)/dv/unit/llrin/gen_gf32.py --out $@ --frames $(FRAMES32) --seed $(SEED)

verilator: $(VECTORS32)
	mkdir -p $(BUILD)
	cd $(ROOT) && $(VERILATOR) $(VL_FLAGS) $(DEFINES) -f dv/unit/llrin/llrin.f --top-module tb \
	  -Mdir $(BUILD)/vobj >$(BUILD)/verilator_build.log
	cd $(ROOT) && $(BUILD)/vobj/Vtb +verilator+rand+reset+2 $(PLUSARGS)

# The second run starts from unknown register values instead of random ones,
# so control state that takes a value from a register without reset shows
# as X in the known-value assertions
sim: $(VECTORS32)
	mkdir -p $(BUILD)
	cd $(ROOT) && $(SIM) $(SIM_FLAGS) $(DEFINES) -f dv/unit/llrin/llrin.f $(call SIM_TOP,tb) $(call SIM_SEED,$(SEED)) \
	  $(call SIM_RANDOM,$(SEED),erw_llrin) $(PLUSARGS)
	cd $(ROOT) && $(SIM) $(SIM_FLAGS) $(DEFINES) -f dv/unit/llrin/llrin.f $(call SIM_TOP,tb) $(call SIM_SEED,$(SEED)) \
	  $(PLUSARGS_X)

# The same cases with the real APP memory beside the model, which checks every
# read. Its Verilator build takes about ten minutes.
verilator-qmem: $(VECTORS32)
	mkdir -p $(BUILD)
	cd $(ROOT) && $(VERILATOR) $(VL_FLAGS) $(DEFINES) -f dv/unit/llrin/llrin_qmem.f --top-module tb \
	  -Mdir $(BUILD)/vobj_qmem -MAKEFLAGS "OPT_FAST=-O1 OPT_SLOW=-O0" \
	  >$(BUILD)/verilator_qmem_build.log
	cd $(ROOT) && $(BUILD)/vobj_qmem/Vtb +verilator+rand+reset+2 $(PLUSARGS)

sim-qmem: $(VECTORS32)
	cd $(ROOT) && $(SIM) $(SIM_FLAGS) $(DEFINES) -f dv/unit/llrin/llrin_qmem.f $(call SIM_TOP,tb) $(call SIM_SEED,$(SEED)) \
	  $(call SIM_RANDOM,$(SEED),erw_llrin) $(PLUSARGS)

formal:
	mkdir -p $(BUILD)/formal
	cd $(ROOT)/dv/formal/streams && for task in out llrin llrin_min; do \
	  $(SBY) -f streams.sby -d $(BUILD)/formal/$$task $$task || exit 1; done
