# =============================================================================
# sched.mk : scheduler unit test targets
# =============================================================================

# Included after tools/tools.mk, which names the tools
BUILD           ?= build
SEED            ?= 1
SCHED_UNIT_DIR  := dv/unit/sched
SCHED_UNIT_OUT  := $(BUILD)/unit_sched
SCHED_UNIT_SRC  := rtl/erw_pkg.sv rtl/erw_rst_sync.sv rtl/erw_sched_cnu.sv rtl/erw_sched_term.sv \
                   rtl/erw_sched.sv $(SCHED_UNIT_DIR)/tb_sched.sv

.PHONY: unit-sched unit-sched-verilator unit-sched-sim

unit-sched: unit-sched-verilator unit-sched-sim

# Random initial state in both simulators. The run takes about two CPU
# seconds, so the C++ compiles at -O0, where the build dominates.
unit-sched-verilator: $(SCHED_UNIT_SRC)
	mkdir -p $(SCHED_UNIT_OUT)/verilator
	$(VERILATOR) --binary --timing --assert -Wno-fatal -Wno-WIDTH --x-initial unique \
	  -MAKEFLAGS "OPT_FAST=-O0 OPT_SLOW=-O0 OPT_GLOBAL=-O0" \
	  -f $(SCHED_UNIT_DIR)/sched.f --top-module tb -Mdir $(SCHED_UNIT_OUT)/verilator -o vtb
	$(SCHED_UNIT_OUT)/verilator/vtb +verilator+rand+reset+2 +seed=$(SEED)

unit-sched-sim: $(SCHED_UNIT_SRC)
	$(SIM) $(SIM_FLAGS) $(call SIM_RANDOM,$(SEED),erw_sched) -f $(SCHED_UNIT_DIR)/sched.f \
	  $(call SIM_TOP,tb) $(call SIM_SEED,$(SEED)) +seed=$(SEED)
