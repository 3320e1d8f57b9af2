# =============================================================================
# cnu.mk : check-node unit test against model vectors
# =============================================================================

CNU_DIR   = dv/unit/cnu
CNU_BUILD = $(BUILD)/unit/cnu
CNU_VEC   = $(CNU_BUILD)/vectors
CNU_COUNT ?= 2000

.PHONY: test-cnu test-cnu-verilator test-cnu-sim

test-cnu: test-cnu-verilator test-cnu-sim

$(CNU_VEC)/cnu_count.hex: $(CNU_DIR)/gen_vectors.py dv/model/checknode.py $(VENV)/.done
	$(VPY) $(CNU_DIR)/gen_vectors.py --out $(CNU_VEC) --count $(CNU_COUNT)

test-cnu-verilator: $(CNU_VEC)/cnu_count.hex
	$(VERILATOR) --binary --timing --assert --x-initial unique --top-module tb_cnu \
	  -Mdir $(CNU_BUILD)/obj -o tb_cnu -f $(CNU_DIR)/tb_cnu.f
	$(CNU_BUILD)/obj/tb_cnu +vectors=$(CNU_VEC) +verilator+rand+reset+2 \
	  +verilator+seed+$(SEED)

test-cnu-sim: $(CNU_VEC)/cnu_count.hex
	$(SIM) $(SIM_FLAGS) $(call SIM_RANDOM,$(SEED),erw_cnu) -f $(CNU_DIR)/tb_cnu.f \
	  $(call SIM_TOP,tb_cnu) $(call SIM_SEED,$(SEED)) +vectors=$(CNU_VEC)
