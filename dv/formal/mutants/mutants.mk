# =============================================================================
# mutants.mk : equivalence proofs of surviving mutants
# =============================================================================

# Included after tools/tools.mk, which names the tools
BUILD              ?= build
MUTANT_PROOF_ROWS  ?= 27 32 40 43 46
MUTANT_PROOF_LIMIT ?= 300
MUTANT_PROOF_OUT   := $(abspath $(BUILD))/mutant_proofs

.PHONY: mutant-proofs

# Rows run side by side, and the target fails if any proof or cover task is
# not a pass within the limit
mutant-proofs:
	@dv/suite.sh $(BUILD)/suite/mutant_proofs $(JOBS) $(addprefix mutant-proof-,$(MUTANT_PROOF_ROWS))

mutant-proof-%:
	@mkdir -p $(MUTANT_PROOF_OUT)
	$(PYTHON) dv/formal/mutants/prove.py --row $* --out $(MUTANT_PROOF_OUT) \
	  --sby $(SBY) --yosys $(YOSYS) --limit $(MUTANT_PROOF_LIMIT)
