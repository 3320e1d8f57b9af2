# =============================================================================
# harq.mk : HARQ process unit test
# =============================================================================

HARQ_DIR    = dv/unit/harq
HARQ_OUT    = $(BUILD)/unit/harq
HARQ_SEEDS ?= 1 2
HARQ_RTL    = rtl/erw_pkg.sv rtl/erw_rst_sync.sv rtl/erw_sram_sp_model.sv rtl/erw_ram_sp.sv \
              rtl/erw_harq_comb.sv rtl/erw_harq_region.sv rtl/erw_harq_skid.sv rtl/erw_harq.sv
HARQ_VFLAGS = --binary --timing --assert --timescale 1ns/1ps --x-initial unique \
              --x-assign unique -Wno-fatal -Wno-lint -Wno-style

.PHONY: test-harq test-harq-verilator test-harq-sim lint-harq

test-harq: lint-harq test-harq-verilator test-harq-sim

# The unit is not built in the minimum build, so it is linted on its own.
# Standing alone, its reset port feeds both the flops and the assertions'
# disable, which the top avoids through the reset synchronizer.
lint-harq:
	$(VERILATOR) --lint-only -Wall -Wno-SYNCASYNCNET -Irtl $(HARQ_RTL) --top-module erw_harq
	$(SLANG) -q -Irtl $(HARQ_RTL) --top erw_harq

test-harq-verilator:
	@mkdir -p $(HARQ_OUT)
	$(VERILATOR) $(HARQ_VFLAGS) -f $(HARQ_DIR)/harq.f --top-module tb -Mdir $(HARQ_OUT)/verilator \
	  -o tb > $(HARQ_OUT)/verilator.log 2>&1 || { cat $(HARQ_OUT)/verilator.log; exit 1; }
	@for s in $(HARQ_SEEDS); do \
	  echo "harq verilator seed $$s"; \
	  $(HARQ_OUT)/verilator/tb +verilator+rand+reset+2 +verilator+seed+$$s \
	    > $(HARQ_OUT)/verilator.$$s.log 2>&1; rc=$$?; \
	  grep -E "^[0-9]+ passed|cycles" $(HARQ_OUT)/verilator.$$s.log || tail -n 5 $(HARQ_OUT)/verilator.$$s.log; \
	  [ $$rc = 0 ] || exit 1; \
	done

test-harq-sim:
	@mkdir -p $(HARQ_OUT)
	@for s in $(HARQ_SEEDS); do \
	  echo "harq simulator seed $$s"; \
	  $(SIM) $(SIM_FLAGS) -f $(HARQ_DIR)/harq.f $(call SIM_TOP,tb) $(call SIM_SEED,$$s) \
	    $(call SIM_RANDOM,$$s,erw_harq) > $(HARQ_OUT)/sim.$$s.log 2>&1; rc=$$?; \
	  grep -E "^[0-9]+ passed|cycles" $(HARQ_OUT)/sim.$$s.log || tail -n 5 $(HARQ_OUT)/sim.$$s.log; \
	  [ $$rc = 0 ] || exit 1; \
	done
