# =============================================================================
# pnr.mk : unit synthesis, layout flow and equivalence commands
# =============================================================================

# Layout runs the stock OpenROAD flow of $(FLOW_HOME) with laypnr in place of
# openroad
comma      := ,
PNR_EXE    ?= $(shell command -v $(PNR))
PNR_CORES  ?= 3

# Clock tree options of laypnr. -max_skew bounds the skew that the tree may
# build on purpose, which it otherwise spends on the slow macro read paths.
PNR_CTS_ARGS = -sink_clustering_enable -repair_clock_nets -max_skew $(PNR_CLOCK_SKEW)

# Cells that the flow's ASAP7 platform keeps out of repair
PNR_DONT_USE = *x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*

# =============================================================================
# Unit synthesis
# =============================================================================

# Registers keep their polarity and the inner stages are written, so that
# eqcheck can pair the routed registers with the RTL.
# $(1) unit, $(2) output folder, $(3) sources, $(4) constraints, $(5) defines
define pnr_synth
	@rm -rf $(2) && mkdir -p $(2)
	DESIGN_NAME=$(1) $(SYNTH) --top $(1) -I rtl -D ERW_RAM_MACROS $(foreach name,$(5),-D $(name)) \
	  --same-polarity --threads 2 \
	  $(foreach lib,$(SLOW_LIBS) $(MACRO_LIBS),--lib $(lib)) \
	  $(foreach cell,$(PNR_DONT_USE),--dont-use '$(cell)') \
	  --sdc $(4) --sdc-dir $(SYNTH_SDC_DIR) --stages $(2)/stages -o $(2)/$(1).v $(3) \
	  > $(2)/$(1).log 2>&1 || { tail -20 $(2)/$(1).log; exit 1; }
	@grep -E "FLOW-040\]" $(2)/$(1).log | tail -1
	$(call synth_check_sdc,$(2)/$(1).log)
endef

# =============================================================================
# Layout
# =============================================================================

# $(1) unit, $(2) work folder, $(3) netlist, $(4) layout config,
# $(5) further flow variables
define pnr_flow
	@rm -rf $(2) && mkdir -p $(2)
	@date +%s > $(2)/start
	$(MAKE) --no-print-directory -f $(FLOW_HOME)/Makefile \
	  DESIGN_CONFIG=$(abspath $(4)) WORK_HOME=$(abspath $(2)) \
	  OPENROAD_EXE=$(PNR_EXE) NUM_CORES=$(PNR_CORES) CTS_ARGS="$(PNR_CTS_ARGS)" \
	  PNR_UNIT=$(1) PNR_NETLIST=$(abspath $(3)) $(5) \
	  finish > $(2)/flow.log 2>&1 || { tail -30 $(2)/flow.log; exit 1; }
	@echo "run_time_s $$(( $$(date +%s) - $$(cat $(2)/start) ))" > $(2)/run_time
endef

# =============================================================================
# Equivalence
# =============================================================================

# eqcheck refuses linked paths and inputs in its own folder, so it runs in
# the real folder with the netlists one folder below. Its control rule finds
# no partner for a register that drives clears while the registers are free,
# which stops every unit with a reset release register at exit 2
# (control-hazard). The rule is therefore off, and controls: plain requires
# instead that clears come from one input or synchronizer through buffers.
# $(1) unit, $(2) check folder, $(3) routed netlist, $(4) sources,
# $(5) stages folder of the unit synthesis, $(6) defines
define pnr_equiv
	@rm -rf $(2) && mkdir -p $(2)/in
	cp $(3) $(2)/in/net.v
	cp -r $(5) $(2)/in/stages
	$(SYNTH) ref --top $(1) -I rtl -D ERW_RAM_MACROS $(foreach name,$(6),-D $(name)) \
	  $(foreach lib,$(SLOW_LIBS) $(MACRO_LIBS),--lib $(lib)) \
	  --findings $(2)/in/findings.txt -o $(2)/in/ref.v $(4) > $(2)/ref.log 2>&1 \
	  || { tail -20 $(2)/ref.log; exit 1; }
	@{ echo "input_paths:"; \
	   echo "  - ['in/ref.v', 'in/ref.v.boxes']"; \
	   echo "  - ['in/net.v', 'in/ref.v.boxes']"; \
	   echo "verilog_design1_top: '$(1)'"; \
	   echo "verilog_design2_top: '$(1)'"; \
	   echo "liberty_files: [$(subst $(eval) ,$(comma) ,$(foreach lib,$(SLOW_LIBS) $(MACRO_LIBS),'$(lib)'))]"; \
	   echo "mode: replace"; \
	   echo "golden_x: free"; \
	   echo "coarse_cells: true"; \
	   echo "control_rule: off"; \
	   echo "controls: plain"; \
	   echo "clock: ['clk_i']"; \
	   echo "hints: ['in/stages']"; \
	   echo "budget_wall_s: 1500"; \
	   echo "threads: 2"; \
	   echo "report_json: report.json"; \
	   echo "log_file: eqcheck.log"; } > $(2)/job.yaml
	cd "$$(realpath $(2))" && $(EQUIV) --config job.yaml > run.log 2>&1; \
	  status=$$?; echo "equivalence_exit $$status" > result; tail -5 run.log; exit $$status
endef



# =============================================================================
# Gate-level simulation
# =============================================================================

# The ASAP7 cell models run without their timing checks and delays, from
# unknown values (no two-state start).
NETLIST_CELLS = $(wildcard $(FLOW_HOME)/platforms/asap7/verilog/stdcell/*RVT*.v) \
                $(FLOW_HOME)/platforms/asap7/verilog/stdcell/empty.v

# $(1) files and options, $(2) test case or empty, $(3) top (tb when empty)
netlist_sim = $(SIM) $(SIM_FLAGS) -nospecify $(NETLIST_CELLS) $(1) \
              $(call SIM_TOP,$(or $(3),tb)) $(call SIM_SEED,$(SEED)) $(if $(2),+stim=$(2))
