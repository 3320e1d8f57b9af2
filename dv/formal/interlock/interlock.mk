# =============================================================================
# interlock.mk : scheduler interlock proof targets
# =============================================================================

# Included after tools/tools.mk, which names the tools
BUILD          ?= build
INTERLOCK_DIR  := dv/formal/interlock
INTERLOCK_OUT  := $(abspath $(BUILD))/formal_interlock

.PHONY: formal-interlock formal-interlock-gf32 formal-interlock-cover

# Unbounded proof by k-induction. Each proof task stops at 15 minutes, and a
# time-out or an undecided step fails the target.
formal-interlock:
	cd $(INTERLOCK_DIR) && $(SBY) -f interlock.sby -d $(INTERLOCK_OUT)/kind kind

# The same proof for GF(32) jobs, kept out of the formal suite because its
# run time ranges from a few minutes to well over a quarter of an hour
formal-interlock-gf32:
	cd $(INTERLOCK_DIR) && $(SBY) -f interlock.sby -d $(INTERLOCK_OUT)/kind32 kind32

# Reachability of stalls, squashed writes and completions
formal-interlock-cover:
	cd $(INTERLOCK_DIR) && $(SBY) -f interlock.sby -d $(INTERLOCK_OUT)/cover cover
	cd $(INTERLOCK_DIR) && $(SBY) -f interlock.sby -d $(INTERLOCK_OUT)/cover32 cover32
