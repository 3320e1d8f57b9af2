# =============================================================================
# interlock.mk : scheduler interlock proof targets
# =============================================================================

# Included after tools/tools.mk, which names the tools
BUILD          ?= build
INTERLOCK_DIR  := dv/formal/interlock
INTERLOCK_OUT  := $(abspath $(BUILD))/formal_interlock

.PHONY: formal-interlock formal-interlock-cover

# Unbounded proofs by k-induction, GF(4) and GF(32)
formal-interlock:
	cd $(INTERLOCK_DIR) && $(SBY) -f interlock.sby -d $(INTERLOCK_OUT)/kind kind
	cd $(INTERLOCK_DIR) && $(SBY) -f interlock.sby -d $(INTERLOCK_OUT)/kind32 kind32

# Reachability of stalls, squashed writes and completions
formal-interlock-cover:
	cd $(INTERLOCK_DIR) && $(SBY) -f interlock.sby -d $(INTERLOCK_OUT)/cover cover
	cd $(INTERLOCK_DIR) && $(SBY) -f interlock.sby -d $(INTERLOCK_OUT)/cover32 cover32
