# =============================================================================
# qmem.mk : unit tests of the APP memory
# =============================================================================

ifeq ($(origin SIM),undefined)
include tools/tools.mk
endif

BUILD      ?= build
SEED       ?= 1
QMEM_JOBS  ?= $(or $(JOBS),4)
QMEM_DIR   := dv/unit/qmem
QMEM_FLIST := $(QMEM_DIR)/tb_qmem.f
QMEM_BUILD  = $(BUILD)/unit/qmem

QMEM_DEFINES_default :=
QMEM_DEFINES_min     := +define+ERW_MIN_BUILD

# The testbench loops stay rolled. The default build holds 2 x 256 Kbit of
# APP cells, and its C++ build took about a minute with two jobs on a
# shared machine (the run itself about 11 CPU seconds).
QMEM_VL_FLAGS = --binary --timing --assert --x-initial unique -Wno-fatal --unroll-count 1 \
                -j $(QMEM_JOBS)
QMEM_VL_RUN   = +verilator+rand+reset+2 +verilator+seed+$(SEED)

# A run passes when it exits 0, reports no error and closes on no failure
QMEM_PASS = grep -q '^[0-9]* passed, 0 failed' $(1) && ! grep -q 'Error' $(1)

.PHONY: test-qmem
test-qmem: $(foreach b,default min,test-qmem-vl-$(b) test-qmem-sim-$(b))

test-qmem-vl-%:
	@mkdir -p $(QMEM_BUILD)/vl_$*
	$(VERILATOR) $(QMEM_VL_FLAGS) $(QMEM_DEFINES_$*) -Mdir $(QMEM_BUILD)/vl_$* \
	  -F $(QMEM_FLIST) --top-module tb -o tb_qmem > $(QMEM_BUILD)/vl_$*.build.log 2>&1 \
	  || { tail -40 $(QMEM_BUILD)/vl_$*.build.log; exit 1; }
	$(QMEM_BUILD)/vl_$*/tb_qmem $(QMEM_VL_RUN) > $(QMEM_BUILD)/vl_$*.log 2>&1; \
	  rc=$$?; cat $(QMEM_BUILD)/vl_$*.log; \
	  test $$rc -eq 0 && $(call QMEM_PASS,$(QMEM_BUILD)/vl_$*.log)

test-qmem-sim-%:
	@mkdir -p $(QMEM_BUILD)
	$(SIM) $(SIM_FLAGS) $(QMEM_DEFINES_$*) -F $(QMEM_FLIST) $(call SIM_TOP,tb) $(call SIM_SEED,$(SEED)) \
	  $(call SIM_RANDOM,$(SEED),erw_qmem) > $(QMEM_BUILD)/sim_$*.log 2>&1; \
	  rc=$$?; cat $(QMEM_BUILD)/sim_$*.log; \
	  test $$rc -eq 0 && $(call QMEM_PASS,$(QMEM_BUILD)/sim_$*.log)
