# =============================================================================
# netlist.mk : top-level cases on the synthesized netlist
# =============================================================================

# The netlist starts from unknown values, so the testbench's reset and
# known-value assertions check that every control output leaves reset known.

NETLIST_BUILD ?= default
NETLIST_DIR    = $(BUILD)/netlist/$(NETLIST_BUILD)
NETLIST_FILE  ?= $(SYNTH_DIR)/$(NETLIST_BUILD)/erw_top.v
NETLIST_FILES  = dv/netlist/netlist.f

NETLIST_DEFINE_default =
NETLIST_DEFINE_min     = +define+ERW_MIN_BUILD

NETLIST_CASES_default = $(STIM_DIR)/default/latency.stim dv/tests/cases/stim/gf32_decode.stim
NETLIST_CASES_min     = $(STIM_DIR)/min/latency.stim

.PHONY: netlist-test netlist-synth-min

netlist-test: $(STIM_DIR)/$(NETLIST_BUILD)/.done
	@test -f $(NETLIST_FILE) || { echo "FAIL no netlist $(NETLIST_FILE)"; exit 1; }
	@mkdir -p $(NETLIST_DIR)
	@fail=0; for stim in $(NETLIST_CASES_$(NETLIST_BUILD)); do \
	  name=$$(basename $$stim .stim); log=$(NETLIST_DIR)/$$name.log; \
	  start=$$(date +%s); \
	  $(call netlist_sim,$(NETLIST_DEFINE_$(NETLIST_BUILD)) -f $(NETLIST_FILES) $(NETLIST_FILE) -f $(TB_FILES),$$stim) \
	    > $$log 2>&1; status=$$?; \
	  echo "$$name: exit $$status after $$(( $$(date +%s) - start )) s"; \
	  if [ $$status -eq 0 ] && grep -q "^PASS $$name$$" $$log; then echo "PASS $$name"; \
	  else fail=1; grep -m3 -E "^FAIL|rror" $$log; fi; \
	done; exit $$fail

# The minimum build's netlist, for a gate-level run far smaller than the
# default top
netlist-synth-min:
	$(call synth_run,erw_top,$(SYNTH_DIR)/min,$(FLIST_min),0)
