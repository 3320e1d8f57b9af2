# =============================================================================
# csr.mk : unit tests of the registers and code table
# =============================================================================

ifeq ($(origin SIM),undefined)
include tools/tools.mk
endif

BUILD     ?= build
SEED      ?= 1
CSR_DIR   := dv/unit/csr
CSR_FLIST := $(CSR_DIR)/csr.f
CSR_BUILD  = $(BUILD)/unit/csr

CSR_DEFINES_default :=
CSR_DEFINES_min     := +define+ERW_MIN_BUILD

# The saturation check presets a counter with force, which Verilator reports
# as a second driver of that register. Each run takes well under a CPU
# second, so the C++ compiles at -O0, where the build dominates.
CSR_VL_FLAGS = --binary --timing --assert --timescale 1ns/1ps --x-initial unique \
               -Wno-MULTIDRIVEN -MAKEFLAGS "OPT_FAST=-O0 OPT_SLOW=-O0 OPT_GLOBAL=-O0"
CSR_VL_RUN   = +verilator+rand+reset+2 +verilator+seed+$(SEED) +verilator+error+limit+100

# A run passes when it exits 0, reports no error and closes on no failure
CSR_PASS = grep -q '^[0-9]* passed, 0 failed' $(1) && ! grep -q 'Error' $(1)

.PHONY: test-csr
test-csr: $(foreach b,default min,test-csr-vl-$(b) test-csr-sim-$(b))

test-csr-vl-%:
	@mkdir -p $(CSR_BUILD)/vl_$*
	$(VERILATOR) $(CSR_VL_FLAGS) $(CSR_DEFINES_$*) -Mdir $(CSR_BUILD)/vl_$* \
	  -f $(CSR_FLIST) --top-module tb -o tb_csr > $(CSR_BUILD)/vl_$*.build.log 2>&1 \
	  || { cat $(CSR_BUILD)/vl_$*.build.log; exit 1; }
	$(CSR_BUILD)/vl_$*/tb_csr $(CSR_VL_RUN) > $(CSR_BUILD)/vl_$*.log 2>&1; \
	  rc=$$?; cat $(CSR_BUILD)/vl_$*.log; \
	  test $$rc -eq 0 && $(call CSR_PASS,$(CSR_BUILD)/vl_$*.log)

test-csr-sim-%:
	@mkdir -p $(CSR_BUILD)
	$(SIM) $(SIM_FLAGS) $(CSR_DEFINES_$*) -f $(CSR_FLIST) $(call SIM_TOP,tb) $(call SIM_SEED,$(SEED)) \
	  $(call SIM_RANDOM,$(SEED),erw_codetab) > $(CSR_BUILD)/sim_$*.log 2>&1; \
	  rc=$$?; cat $(CSR_BUILD)/sim_$*.log; \
	  test $$rc -eq 0 && $(call CSR_PASS,$(CSR_BUILD)/sim_$*.log)
