# =============================================================================
# c2v32.mk : GF(32) C2V record store test against model vectors
# =============================================================================

C2V32_DIR   = dv/unit/c2v32
C2V32_BUILD = $(BUILD)/unit/c2v32
C2V32_VEC   = $(C2V32_BUILD)/vectors

.PHONY: test-c2v32 test-c2v32-verilator test-c2v32-sim

test-c2v32: test-c2v32-verilator test-c2v32-sim

$(C2V32_VEC)/c2v32_phases.hex: $(C2V32_DIR)/gen_records.py dv/model/checknode.py $(VENV)/.done
	$(VPY) $(C2V32_DIR)/gen_records.py --out $(C2V32_VEC) --seed $(SEED)

test-c2v32-verilator: $(C2V32_VEC)/c2v32_phases.hex
	$(VERILATOR) --binary --timing --assert --x-initial unique -Wno-fatal --top-module tb_c2v32 \
	  -Mdir $(C2V32_BUILD)/obj -o tb_c2v32 -f $(C2V32_DIR)/c2v32.f > $(C2V32_BUILD)/build.log 2>&1 \
	  || { tail -40 $(C2V32_BUILD)/build.log; exit 1; }
	$(C2V32_BUILD)/obj/tb_c2v32 +vectors=$(C2V32_VEC) +verilator+rand+reset+2 \
	  +verilator+seed+$(SEED)

test-c2v32-sim: $(C2V32_VEC)/c2v32_phases.hex
	$(SIM) $(SIM_FLAGS) $(call SIM_RANDOM,$(SEED),erw_c2v_lane) -f $(C2V32_DIR)/c2v32.f \
	  $(call SIM_TOP,tb_c2v32) $(call SIM_SEED,$(SEED)) +vectors=$(C2V32_VEC)
