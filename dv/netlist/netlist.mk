# =============================================================================
# netlist.mk : reset check and top-level cases on the synthesized netlist
# =============================================================================

NETLIST_BUILD ?= default
NETLIST_DIR    = $(BUILD)/netlist/$(NETLIST_BUILD)
NETLIST_FILE  ?= $(SYNTH_DIR)/$(NETLIST_BUILD)/erw_top.v
NETLIST_FILES  = dv/netlist/netlist.f

NETLIST_DEFINE_default =
NETLIST_DEFINE_min     = +define+ERW_MIN_BUILD

NETLIST_CASES_default = $(STIM_DIR)/default/latency.stim dv/tests/cases/stim/gf32_decode.stim
NETLIST_CASES_min     = $(STIM_DIR)/min/latency.stim

NETLIST_RESET_CYCLES ?= 2000

# Wall time in seconds and peak memory in KB of one run, on the last line of
# $(1).usage
NETLIST_USAGE = /usr/bin/time -f "%e %M" -o $(1).usage

# Prints the time and memory of run $(1) and passes it on exit 0 with its PASS line
define netlist_verdict
	set -- $$(tail -1 $(1).usage 2>/dev/null); seconds=$${1:-?}; peak=$${2:-0}; \
	  echo "$(2): exit $$status after $$seconds s, peak $$((peak / 1024)) MB"; \
	  if [ $$status -eq 0 ] && grep -q "^PASS $(2)$$" $(1).log; then echo "PASS $(2)"; \
	  else fail=1; echo "FAIL $(2)"; grep -m5 -E "FAIL|FATAL|ERROR|rror" $(1).log; fi
endef

.PHONY: netlist-test netlist-reset netlist-cases netlist-synth-min

netlist-test: netlist-reset netlist-cases

netlist-reset:
	@test -f $(NETLIST_FILE) || { echo "FAIL no netlist $(NETLIST_FILE)"; exit 1; }
	@mkdir -p $(NETLIST_DIR)
	@fail=0; run=$(NETLIST_DIR)/netlist_reset; \
	  $(call NETLIST_USAGE,$$run) \
	  $(call netlist_sim,$(NETLIST_DEFINE_$(NETLIST_BUILD)) -f $(NETLIST_FILES) $(NETLIST_FILE) \
	    dv/netlist/tb_reset.sv,,tb_reset) +cycles=$(NETLIST_RESET_CYCLES) > $$run.log 2>&1; \
	  status=$$?; $(call netlist_verdict,$$run,netlist_reset); exit $$fail

netlist-cases: $(STIM_DIR)/$(NETLIST_BUILD)/.done
	@test -f $(NETLIST_FILE) || { echo "FAIL no netlist $(NETLIST_FILE)"; exit 1; }
	@mkdir -p $(NETLIST_DIR)
	@fail=0; for stim in $(NETLIST_CASES_$(NETLIST_BUILD)); do \
	  name=$$(basename $$stim .stim); run=$(NETLIST_DIR)/$$name; \
	  $(call NETLIST_USAGE,$$run) \
	  $(call netlist_sim,$(NETLIST_DEFINE_$(NETLIST_BUILD)) -f $(NETLIST_FILES) $(NETLIST_FILE) \
	    -f $(TB_FILES),$$stim) > $$run.log 2>&1; \
	  status=$$?; $(call netlist_verdict,$$run,$$name); \
	done; exit $$fail

# The minimum build's netlist, for a gate-level run far smaller than the
# default top
netlist-synth-min:
	$(call synth_run,erw_top,$(SYNTH_DIR)/min,$(FLIST_min),0)
