# =============================================================================
# cnu_smoke.mk : check-node and C2V store smoke tests
# =============================================================================

# Needs SIM, SIM_FLAGS and VERILATOR from tools/tools.mk, BUILD and SEED from
# the top Makefile.

CNU_SMOKE_DIR   = dv/unit/cnu_smoke
CNU_SMOKE_BUILD = $(BUILD)/cnu_smoke
CNU_SMOKE_TESTS = cnu_smoke c2v_smoke

# Both smoke tests run in about a second, so their C++ compiles at -O0. On a
# shared machine this took the target from 5.3 to 2.6 CPU minutes, while each
# Verilator run grew from under one CPU second to about six.
CNU_SMOKE_VERILATOR_FLAGS = --binary --timing --assert --x-initial unique -Wno-fatal \
                            -MAKEFLAGS "OPT_FAST=-O0 OPT_SLOW=-O0 OPT_GLOBAL=-O0"

.PHONY: cnu-smoke cnu-smoke-sim cnu-smoke-verilator

cnu-smoke: cnu-smoke-sim cnu-smoke-verilator

cnu-smoke-sim: $(addprefix cnu-smoke-sim-,$(CNU_SMOKE_TESTS))

cnu-smoke-verilator: $(addprefix cnu-smoke-verilator-,$(CNU_SMOKE_TESTS))

cnu-smoke-sim-%:
	$(SIM) $(SIM_FLAGS) -f $(CNU_SMOKE_DIR)/$*.f $(call SIM_TOP,tb_$*) $(call SIM_SEED,$(SEED))

cnu-smoke-verilator-%:
	@mkdir -p $(CNU_SMOKE_BUILD)
	$(VERILATOR) $(CNU_SMOKE_VERILATOR_FLAGS) -f $(CNU_SMOKE_DIR)/$*.f --top-module tb_$* \
	  -Mdir $(CNU_SMOKE_BUILD)/$* -o tb_$* > $(CNU_SMOKE_BUILD)/$*.log 2>&1 \
	  || { tail -40 $(CNU_SMOKE_BUILD)/$*.log; exit 1; }
	$(CNU_SMOKE_BUILD)/$*/tb_$* +verilator+rand+reset+2 +verilator+seed+$(SEED)
