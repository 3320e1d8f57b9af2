# =============================================================================
# mutants.mk : equivalence proofs of surviving mutants
# =============================================================================

# Included after tools/tools.mk, which names the tools
BUILD             ?= build
MUTANT_PROOF_ROWS ?= 27 32 40 43 46
MUTANT_PROOF_OUT  := $(abspath $(BUILD))/mutant_proofs

.PHONY: mutant-proofs

# Every row is run, and the target fails if any proof is not a pass
mutant-proofs:
	@mkdir -p $(MUTANT_PROOF_OUT)
	@status=0; for row in $(MUTANT_PROOF_ROWS); do \
	  $(PYTHON) dv/formal/mutants/prove.py --row $$row --out $(MUTANT_PROOF_OUT) \
	    --sby $(SBY) --yosys $(YOSYS) || status=1; \
	done; exit $$status
