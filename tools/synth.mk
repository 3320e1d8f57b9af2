# =============================================================================
# synth.mk : synthesis of the top or one unit at the slow corner
# =============================================================================

ASAP7_NLDM ?= $(FLOW_HOME)/platforms/asap7/lib/NLDM
SLOW_LIBS   = $(ASAP7_NLDM)/asap7sc7p5t_AO_RVT_SS_nldm_211120.lib.gz \
              $(ASAP7_NLDM)/asap7sc7p5t_INVBUF_RVT_SS_nldm_220122.lib.gz \
              $(ASAP7_NLDM)/asap7sc7p5t_OA_RVT_SS_nldm_211120.lib.gz \
              $(ASAP7_NLDM)/asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib \
              $(ASAP7_NLDM)/asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120.lib.gz

# Macros the RAM wrappers can pick; their Liberty files are read after the
# cell libraries, which set the time unit
RAM_MACROS  = fakeram7_128x64 fakeram7_256x32 fakeram7_64x256 fakeram7_256x256 \
              fakeram7_2048x39 fakeram_256x128 \
              fakeregfile_128x64 fakeregfile_64x64 fakeregfile_32x46
MACRO_LIBS  = $(foreach macro,$(RAM_MACROS),$(ASAP7_NLDM)/$(macro).lib)

SYNTH_SCRIPT  = tools/synth.tcl
SYNTH_SDC     = syn/erw.sdc
SYNTH_SDC_DIR = syn
SYNTH_THREADS ?= $(JOBS)

# The constraints read the name of the top from DESIGN_NAME, as in the flow.
# $(1) top module, $(2) output folder, $(3) sources and file lists,
# $(4) modules that keep their borders (none or 0 flattens the top)
define synth_run
	@mkdir -p $(2)
	DESIGN_NAME=$(1) $(SYNTH) $(SYNTH_SCRIPT) $(1) $(2) $(SYNTH_SDC) $(SYNTH_THREADS) "$(filter-out 0,$(4))" \
	  "$(SLOW_LIBS)" "$(MACRO_LIBS)" "$(3)" > $(2)/$(1).log 2>&1 \
	  || { tail -20 $(2)/$(1).log; exit 1; }
	@grep -E "FLOW-04[0-6]|ERROR" $(2)/$(1).log | tee $(2)/$(1).summary
	$(call synth_check_sdc,$(2)/$(1).log)
endef

# An SDC line that gatesyn cannot run is only a warning (SDC-002), and a port
# without delays only a note (SDC-006). Either leaves paths untimed, so both
# fail the run.
define synth_check_sdc
	@! grep -E "SDC-00[26]" $(1) || { echo "FAIL constraints not applied: $(1)"; exit 1; }
endef

# Tool-neutral figures of a run for the report script: the totals and slack
# of the layout estimate (FLOW-040) and the ideal-clock slacks
define synth_figures
	@sed -nE \
	  -e 's/.*FLOW-040\] ([0-9]+) cells, ([0-9]+) of them registers, area ([0-9.]+); the clock of ([0-9]+) ps is met with ([0-9]+) ps.*/cells \1\nregisters \2\narea \3\nperiod \4\nestimate_slack \5/p' \
	  -e 's/.*FLOW-040\] ([0-9]+) cells, ([0-9]+) of them registers, area ([0-9.]+); the clock of ([0-9]+) ps is missed by ([0-9]+) ps.*/cells \1\nregisters \2\narea \3\nperiod \4\nestimate_slack -\5/p' \
	  $(2)/$(1).log > $(2)/$(1).figures
	@sed -nE -e 's/^worst slack (.*)/ideal_worst_slack \1/p' \
	  -e 's/^total negative slack (.*)/ideal_total_negative_slack \1/p' \
	  $(2)/$(1).results.rpt >> $(2)/$(1).figures
endef

# Fails unless the clock is met by the layout estimate
define synth_check_met
	@grep -q "FLOW-040.*is met" $(2)/$(1).summary
endef

# Fails a unit with a path from an input port to an output port that no
# register cuts, and lists each such pair of ports with its count of bits
define synth_check_through
	@test -f $(2)/$(1).through.rpt || { echo "FAIL $(1): no port path report"; exit 1; }
	@! test -s $(2)/$(1).through.rpt || { echo "FAIL $(1): input to output with no register:"; \
	  sed "s/^/  /" $(2)/$(1).through.rpt; exit 1; }
endef
