# =============================================================================
# synth.mk : synthesis of the top or one unit at the slow corner
# =============================================================================

ASAP7_NLDM ?= $(FLOW_HOME)/platforms/asap7/lib/NLDM
SLOW_LIBS   = $(ASAP7_NLDM)/asap7sc7p5t_AO_RVT_SS_nldm_211120.lib.gz \
              $(ASAP7_NLDM)/asap7sc7p5t_INVBUF_RVT_SS_nldm_220122.lib.gz \
              $(ASAP7_NLDM)/asap7sc7p5t_OA_RVT_SS_nldm_211120.lib.gz \
              $(ASAP7_NLDM)/asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib \
              $(ASAP7_NLDM)/asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120.lib.gz
SYNTH_THREADS ?= $(JOBS)

# $(1) top module, $(2) output folder, $(3) sources
define synth_run
	@mkdir -p $(2)
	$(SYNTH) --top $(1) $(addprefix --lib ,$(SLOW_LIBS)) --sdc syn/erw.sdc \
	  --threads $(SYNTH_THREADS) --same-polarity --stat $(2)/$(1).stat \
	  -o $(2)/$(1).v -I rtl $(3) > $(2)/$(1).log 2>&1 || { tail -20 $(2)/$(1).log; exit 1; }
	@grep -E "FLOW-04[0-6]|ERROR" $(2)/$(1).log | tee $(2)/$(1).summary
	@grep -q "FLOW-040.*is met" $(2)/$(1).summary
endef
