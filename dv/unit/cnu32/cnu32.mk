# =============================================================================
# cnu32.mk : GF(32) check-node unit test against model vectors
# =============================================================================

CNU32_DIR   = dv/unit/cnu32
CNU32_BUILD = $(BUILD)/unit/cnu32
CNU32_VEC   = $(CNU32_BUILD)/vectors
CNU32_COUNT ?= 600

.PHONY: test-cnu32 test-cnu32-verilator test-cnu32-sim

test-cnu32: test-cnu32-verilator test-cnu32-sim

$(CNU32_VEC)/cnu32_count.hex: $(CNU32_DIR)/gen_vectors.py dv/model/checknode.py $(VENV)/.done
	$(VPY) $(CNU32_DIR)/gen_vectors.py --out $(CNU32_VEC) --count $(CNU32_COUNT)

test-cnu32-verilator: $(CNU32_VEC)/cnu32_count.hex
	$(VERILATOR) --binary --timing --assert --x-initial unique --top-module tb_cnu32 \
	  -Mdir $(CNU32_BUILD)/obj -o tb_cnu32 -f $(CNU32_DIR)/tb_cnu32.f
	$(CNU32_BUILD)/obj/tb_cnu32 +vectors=$(CNU32_VEC) +verilator+rand+reset+2 \
	  +verilator+seed+$(SEED)

test-cnu32-sim: $(CNU32_VEC)/cnu32_count.hex
	$(SIM) $(SIM_FLAGS) $(call SIM_RANDOM,$(SEED),erw_cnu32) -f $(CNU32_DIR)/tb_cnu32.f \
	  $(call SIM_TOP,tb_cnu32) $(call SIM_SEED,$(SEED)) +vectors=$(CNU32_VEC)
