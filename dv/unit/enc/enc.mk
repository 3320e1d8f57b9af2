# =============================================================================
# enc.mk : encoder unit test against model cases
# =============================================================================

ENC_DIR   = dv/unit/enc
ENC_BUILD = $(BUILD)/unit/enc
ENC_VEC   = $(ENC_BUILD)/vectors
ENC_COUNT ?= 40

.PHONY: test-enc test-enc-verilator test-enc-sim measure-enc

test-enc: test-enc-verilator test-enc-sim

$(ENC_VEC)/cases.txt: $(ENC_DIR)/gen_vectors.py dv/model/code.py $(VENV)/.done
	$(VPY) $(ENC_DIR)/gen_vectors.py --out $(ENC_VEC) --count $(ENC_COUNT) --seed $(SEED)

test-enc-verilator: $(ENC_VEC)/cases.txt
	@mkdir -p $(ENC_BUILD)
	$(VERILATOR) --binary --timing --assert --x-initial unique --top-module tb_enc \
	  -Mdir $(ENC_BUILD)/obj -o tb_enc -f $(ENC_DIR)/tb_enc.f > $(ENC_BUILD)/build.log 2>&1 \
	  || { cat $(ENC_BUILD)/build.log; exit 1; }
	$(ENC_BUILD)/obj/tb_enc +vectors=$(ENC_VEC) +verilator+rand+reset+2 \
	  +verilator+seed+$(SEED) > $(ENC_BUILD)/vl.log 2>&1; \
	  rc=$$?; cat $(ENC_BUILD)/vl.log; \
	  test $$rc -eq 0 && grep -q '^PASS tb_enc' $(ENC_BUILD)/vl.log

test-enc-sim: $(ENC_VEC)/cases.txt
	@mkdir -p $(ENC_BUILD)
	$(SIM) $(SIM_FLAGS) $(call SIM_RANDOM,$(SEED),erw_enc) -f $(ENC_DIR)/tb_enc.f \
	  $(call SIM_TOP,tb_enc) $(call SIM_SEED,$(SEED)) +vectors=$(ENC_VEC) \
	  > $(ENC_BUILD)/sim.log 2>&1; \
	  rc=$$?; cat $(ENC_BUILD)/sim.log; \
	  test $$rc -eq 0 && grep -q '^PASS tb_enc' $(ENC_BUILD)/sim.log

# Cycles per codeword of both team codes, without backpressure, with the
# scheduler quiet and behind decode row loads
measure-enc: test-enc-verilator
	@grep '^MEASURE' $(ENC_BUILD)/vl.log
