# =============================================================================
# Makefile : lint, elaboration, tests, formal, coverage and mutants
# =============================================================================

include tools/tools.mk
include tools/synth.mk
include tools/pnr.mk

BUILD   ?= build
PYTHON  ?= python3
VENV    ?= $(BUILD)/venv
VPY      = $(VENV)/bin/python
SEED    ?= 1
JOBS    ?= $(shell nproc)

BUILDS        = default min
FLIST_default = rtl/erw_top.f
FLIST_min     = rtl/erw_top_min.f

VERILATOR_LINT = --lint-only -Wall --top-module erw_top

.PHONY: all ci signoff lint elab test formal coverage mutants venv clean

all: lint elab test

# =============================================================================
# Lint
# =============================================================================

lint: $(addprefix lint-,$(BUILDS))

lint-%:
	$(VERILATOR) $(VERILATOR_LINT) -f $(FLIST_$*)
	$(SLANG) -q -f $(FLIST_$*) --top erw_top

# The header and the formatting of rtl/ and dv/ serve both builds and are
# checked with the default lint, which CI runs
lint-default: header-check format-check

.PHONY: header-check

header-check:
	$(PYTHON) dv/check_header.py

# =============================================================================
# Elaboration check
# =============================================================================

elab: $(addprefix elab-,$(BUILDS))

elab-%:
	@mkdir -p $(BUILD)/elab
	$(ELAB) $(ELAB_FLAGS) $(call ELAB_TOP,erw_top) -f $(FLIST_$*) > $(BUILD)/elab/$*.log 2>&1 \
	  || { cat $(BUILD)/elab/$*.log; exit 1; }
	@echo "elab $*: no latch, loop, undriven or multiply driven net"

# =============================================================================
# Python environment for the reference model
# =============================================================================

venv: $(VENV)/.done

$(VENV)/.done: dv/requirements.txt
	$(PYTHON) -m venv $(VENV)
	$(VENV)/bin/pip install -q -r dv/requirements.txt
	touch $@

clean:
	rm -rf $(BUILD)

# =============================================================================
# Unit tests
# =============================================================================

include dv/unit/cnu_smoke/cnu_smoke.mk
include dv/unit/cnu/cnu.mk
include dv/unit/cnu32/cnu32.mk
include dv/unit/qmem/qmem.mk
include dv/unit/csr/csr.mk
include dv/unit/jobq/jobq.mk
include dv/unit/harq/harq.mk
include dv/unit/sched/sched.mk
include dv/unit/enc/enc.mk
include dv/unit/c2v32/c2v32.mk
include dv/formal/interlock/interlock.mk
include dv/formal/cnu_fill/fill.mk
include dv/formal/formal.mk
include dv/formal/mutants/mutants.mk
include dv/tb/tb.mk
include dv/fer/fer.mk

.PHONY: test-llrin

test-llrin:
	$(MAKE) -C dv/unit/llrin verilator sim BUILD=$(abspath $(BUILD))/unit/llrin SEED=$(SEED)

UNIT_TESTS = cnu-smoke test-cnu test-cnu32 test-qmem test-csr test-jobq test-jobq-ready-edge \
             test-harq unit-sched \
             test-c2v32 test-llrin sim-cnu-fill test-enc

# =============================================================================
# Top-level tests: hand-written cases and cases made by the model
# =============================================================================

STIM_DIR   = $(BUILD)/stim
TOP_STIMS  = $$(echo dv/tests/cases/stim/*.stim $(STIM_DIR)/$(1)/*.stim)
TOP_TESTS  = $(foreach b,$(BUILDS),test-top-$(b) test-top-sim-ci-$(b))

# Verilator runs every case on the coverage build, so one run gives both the
# test result and the coverage data
TOP_COV_default = cov
TOP_COV_min     = cov_min

# make test runs every sixth case of each list on the simulator as well,
# starting with the first, and signoff the whole list. CI leaves the
# simulator's top-level runs to signoff, because on 2 cores they would take
# it near its time limit.
TOP_SIM_CI_STEP ?= 6
TOP_SIM_CI      = $(shell echo dv/tests/cases/stim/*.stim $(STIM_DIR)/$(1)/*.stim | \
                    tr " " "\n" | awk 'NR % $(TOP_SIM_CI_STEP) == 1')

.PRECIOUS: $(STIM_DIR)/%/.done

$(STIM_DIR)/%/.done: dv/tests/gen_tests.py dv/tests/gen_conflict.py dv/tests/gen_harq.py dv/tests/gen_soak.py dv/tests/gen_soak2.py dv/tests/gen_soak3.py dv/tests/gen_rings.py dv/tests/gen_directed.py dv/tests/gen_harq_store.py dv/tests/gen_border.py dv/tests/gen_latency.py dv/tests/gen_order.py \
                       $(wildcard dv/model/*.py dv/fer/*.py) | venv
	@mkdir -p $(STIM_DIR)/$*
	$(VPY) dv/tests/gen_tests.py --out $(STIM_DIR)/$* --build $* --jobs $(JOBS)
	$(VPY) dv/tests/gen_conflict.py --out $(STIM_DIR)/$* --build $*
	touch $@

.PHONY: stim

stim: $(foreach b,$(BUILDS),stim-$(b))

stim-%: $(STIM_DIR)/%/.done
	@true

test-top-%: $(STIM_DIR)/%/.done
	$(MAKE) --no-print-directory tb-list TB=$(TOP_COV_$*) TB_STIMS="$(call TOP_STIMS,$*)"

test-top-sim-ci-%: $(STIM_DIR)/%/.done
	$(MAKE) --no-print-directory tb-list-sim TB=$* TB_STIMS="$(call TOP_SIM_CI,$*)"

test-top-sim-%: $(STIM_DIR)/%/.done
	$(MAKE) --no-print-directory tb-list-sim TB=$* TB_STIMS="$(call TOP_STIMS,$*)"

# =============================================================================
# Top-level measurements, printed as MEASURE lines
# =============================================================================

MEASURE_CASES = latency latency_harq latency_e400 latency_punctured latency_shortened \
                latency_repeats latency_short_e1 latency_short_e16 latency_short_e32 \
                latency_short_e33_k0 latency_short_e48 latency_short_e64 \
                latency_short_e64_fail throughput throughput_e400 throughput_punctured \
                throughput_shortened throughput_repeats gf32_timing urgent_wait \
                urgent_wait_gf32 urgent_wait_gf32_max

.PHONY: measure-top

measure-top: $(STIM_DIR)/default/.done
	$(MAKE) --no-print-directory tb-list TB=default \
	  TB_STIMS="$(foreach c,$(MEASURE_CASES),$(STIM_DIR)/default/$(c).stim)"
	@for name in $(MEASURE_CASES); do \
	  grep "^MEASURE" $(BUILD)/tb/default/logs/$$name.log \
	    || { echo "FAIL $$name: no MEASURE line"; exit 1; }; \
	done

# =============================================================================
# Suites
# =============================================================================

# The suite runs up to JOBS targets at once and each top-level list runs its
# own cases side by side, so the lists take half as many each to bound memory.
# CI runs its lists with JOBS cases at a time, because a Verilator case takes
# about 55 MB, and the default list is the last target of the run to end.
SUITE_TB_JOBS = $(shell echo $$(( ($(JOBS) + 1) / 2 )))

# Longest first, so the short targets fill the gaps at the end. The two
# top-level lists come first, because each waits for its Verilator build,
# whose front end runs on one core. The coverage report reads the data of
# the top-level lists and runs after them.
CI_TARGETS      = $(foreach b,$(BUILDS),test-top-$(b)) mutants formal $(UNIT_TESTS) \
                  lint-default lint-min elab-default elab-min
SIGNOFF_TARGETS = mutants $(foreach b,$(BUILDS),test-top-sim-$(b)) \
                  $(filter-out mutants,$(CI_TARGETS)) \
                  mutant-proofs

test: venv stim
	@TB_JOBS=$(SUITE_TB_JOBS) dv/suite.sh $(BUILD)/suite/test $(JOBS) $(UNIT_TESTS) $(TOP_TESTS)

# Tools of the machine image, which no package provides
CI_TOOLS = $(PYTHON) $(VERILATOR) $(VERILATOR_COVERAGE) $(SLANG) $(SBY) $(YOSYS) yosys-abc \
           bitwuzla yices-smt2 $(VERIBLE_FORMAT) $(firstword $(SIM)) $(firstword $(ELAB))

.PHONY: tools-check

tools-check:
	@missing=""; for tool in $(CI_TOOLS); do \
	  command -v $$tool > /dev/null || missing="$$missing $$tool"; \
	done; \
	[ -z "$$missing" ] || { echo "FAIL tools missing from the machine:$$missing"; exit 1; }

# The test cases are written first, because several targets read them
ci: tools-check venv
	@TB_JOBS=$(JOBS) MUTANT_JOBS=$(SUITE_TB_JOBS) dv/suite.sh $(BUILD)/suite/ci $(JOBS) \
	  $(foreach b,$(BUILDS),stim-$(b)) -- $(CI_TARGETS) -- coverage-report

signoff: tools-check venv
	@TB_JOBS=$(SUITE_TB_JOBS) MUTANT_JOBS=$(SUITE_TB_JOBS) dv/suite.sh $(BUILD)/suite/signoff $(JOBS) \
	  $(foreach b,$(BUILDS),stim-$(b)) -- $(SIGNOFF_TARGETS) -- coverage-report

# =============================================================================
# Mutants: deliberate test bugs, each applied to a copy of the tree
# =============================================================================

.PHONY: lint-build mutants mutants-draw

# Whether a mutated tree still builds. The compiler front end elaborates the
# whole top in seconds of processor time, where a lint of it takes minutes,
# and only errors count here.
lint-build:
	$(SLANG) -q -f $(FLIST_default) --top erw_top

mutant-cnu: test-cnu-sim
mutant-cnu32: test-cnu32-sim
mutant-qmem: test-qmem-sim-default
mutant-csr: test-csr-sim-default
mutant-jobq: test-jobq-sim
mutant-harq: test-harq-sim
mutant-enc: test-enc-sim
mutant-sched: unit-sched-sim
mutant-llrin:
	$(MAKE) -C dv/unit/llrin sim BUILD=$(abspath $(BUILD))/unit/llrin SEED=$(SEED)
mutant-top: test-top-sim-default

MUTANT_JOBS ?= $(JOBS)

# Every row names a unit test, so the top-level cases are made only for a
# row that names mutant-top, by that target itself
mutants: venv
	$(PYTHON) dv/mutants/mutants.py run --jobs $(MUTANT_JOBS)

mutants-draw:
	$(PYTHON) dv/mutants/mutants.py draw --count 30

# =============================================================================
# Line and branch coverage of the RTL and the cover points of the test plan
# =============================================================================

COVERAGE_GOAL ?= 90
COVERAGE_INFO  = $(BUILD)/tb/coverage.info
COVERAGE_DATA  = $(foreach b,$(BUILDS),$(BUILD)/tb/$(TOP_COV_$(b))/cov)

.PHONY: coverage-report

# Runs both coverage lists and reports. CI runs the lists as its top-level
# tests and then only the report.
coverage:
	@TB_JOBS=$(SUITE_TB_JOBS) dv/suite.sh $(BUILD)/suite/coverage 2 \
	  $(foreach b,$(BUILDS),test-top-$(b)) -- coverage-report

coverage-report:
	@rm -f $(COVERAGE_INFO)
	@for dir in $(COVERAGE_DATA); do \
	  ls $$dir/*.dat > /dev/null 2>&1 || { echo "FAIL no coverage data in $$dir"; exit 1; }; \
	done
	$(VERILATOR_COVERAGE) --write-info $(COVERAGE_INFO) $(foreach d,$(COVERAGE_DATA),$(d)/*.dat)
	$(PYTHON) dv/cov_report.py --info $(COVERAGE_INFO) --goal $(COVERAGE_GOAL) \
	  --exclusions dv/coverage_exclusions.txt --known dv/known_failures.txt \
	  $(foreach b,$(BUILDS),--logs $(BUILD)/tb/$(TOP_COV_$(b))/logs)

# =============================================================================
# Formatting of the SystemVerilog sources
# =============================================================================

FORMAT_FLAGS = --flagfile=.verible-format
FORMAT_FILES = $(sort $(shell find rtl dv -name '*.sv' -o -name '*.svh'))

.PHONY: format format-check

format:
	$(VERIBLE_FORMAT) $(FORMAT_FLAGS) --inplace $(FORMAT_FILES)

# The formatter takes several files only with --inplace, which --verify keeps
# from writing
format-check:
	$(VERIBLE_FORMAT) $(FORMAT_FLAGS) --verify --inplace $(FORMAT_FILES)

# =============================================================================
# Synthesis at the slow corner: both builds, or one unit (UNIT=erw_cnu)
# =============================================================================

SYNTH_DIR                = $(BUILD)/synth
SYNTH_BUILD             ?= default
UNIT                    ?= erw_cnu
SYNTH_EXTRA_erw_qmem     = rtl/erw_app_array.sv
SYNTH_EXTRA_erw_qmem_bank = rtl/erw_app_array.sv
SYNTH_EXTRA_erw_c2v      = rtl/erw_rf_1r1w.sv
SYNTH_EXTRA_erw_c2v_lane = rtl/erw_rf_1r1w.sv
SYNTH_EXTRA_erw_codetab  = rtl/erw_ram_sp.sv
SYNTH_EXTRA_erw_cnu32    = rtl/erw_rf_1r1w.sv
SYNTH_EXTRA_erw_enc      = rtl/erw_ram_sp.sv
SYNTH_EXTRA_erw_harq     = rtl/erw_ram_sp.sv

# Every unit and tile of the top under the port budgets of syn/erw_ports.sdc.
# The APP memory and the C2V store are run as their tiles and shells.
BORDER_UNITS = erw_csr erw_codetab erw_jobq erw_llrin erw_harq erw_cnu erw_cnu32 \
               erw_c2v_lane erw_sched erw_enc erw_out erw_qmem_bank erw_qmem_rdsel \
               erw_qmem_hdsel

# Units that are laid out alone in each build. The whole-build run keeps
# their borders and flattens every module below them into its unit.
LAYOUT_UNITS_default = $(BORDER_UNITS)
LAYOUT_UNITS_min     = $(filter-out erw_harq erw_cnu32 erw_enc,$(BORDER_UNITS))

.PHONY: synth synth-build synth-report synth-unit synth-border synth-border-table

# One build at a time, because the default build alone takes about 11 GB
synth:
	$(MAKE) --no-print-directory synth-build SYNTH_BUILD=default
	$(MAKE) --no-print-directory synth-build SYNTH_BUILD=min

synth-build:
	$(call synth_run,erw_top,$(SYNTH_DIR)/$(SYNTH_BUILD),$(FLIST_$(SYNTH_BUILD)),$(LAYOUT_UNITS_$(SYNTH_BUILD)))
	$(MAKE) --no-print-directory synth-report SYNTH_BUILD=$(SYNTH_BUILD)

synth-report:
	$(call synth_figures,erw_top,$(SYNTH_DIR)/$(SYNTH_BUILD))
	$(PYTHON) tools/synth_report.py $(SYNTH_DIR)/$(SYNTH_BUILD) erw_top \
	  > $(SYNTH_DIR)/$(SYNTH_BUILD)/erw_top.report
	@cat $(SYNTH_DIR)/$(SYNTH_BUILD)/erw_top.report

synth-unit:
	$(call synth_run,$(UNIT),$(SYNTH_DIR)/$(UNIT),rtl/erw_pkg.sv rtl/erw_rst_sync.sv $(SYNTH_EXTRA_$(UNIT)) $(wildcard rtl/$(UNIT)*.sv))
	$(call synth_figures,$(UNIT),$(SYNTH_DIR)/$(UNIT))
	$(call synth_check_through,$(UNIT),$(SYNTH_DIR)/$(UNIT))
	$(call synth_check_met,$(UNIT),$(SYNTH_DIR)/$(UNIT))

# A unit that misses goes on to the next, and the summary fails the run
synth-border:
	@failed=""; for unit in $(BORDER_UNITS); do \
	  $(MAKE) --no-print-directory synth-unit UNIT=$$unit SYNTH_DIR=$(SYNTH_DIR)/border \
	    || failed="$$failed $$unit"; \
	done; \
	$(MAKE) --no-print-directory synth-border-table; \
	[ -z "$$failed" ] || { echo "FAIL border:$$failed"; exit 1; }

# Cells and worst slack by the layout estimate of each border run, and the
# pairs of ports joined with no register between them
synth-border-table:
	@printf "%-15s %10s %10s %10s\n" unit cells "slack ps" "in to out"
	@for unit in $(BORDER_UNITS); do \
	  figures=$(SYNTH_DIR)/border/$$unit/$$unit.figures; \
	  through=$(SYNTH_DIR)/border/$$unit/$$unit.through.rpt; \
	  if grep -q "^estimate_slack" $$figures 2> /dev/null && [ -f $$through ]; then \
	    awk -v unit=$$unit -v pairs=$$(wc -l < $$through) \
	      '$$1 == "cells" { cells = $$2 } $$1 == "estimate_slack" { slack = $$2 } \
	      END { printf "%-15s %10s %10s %10s\n", unit, cells, slack, pairs }' $$figures; \
	  else \
	    printf "%-15s no result\n" $$unit; \
	  fi; \
	done

# =============================================================================
# Layout of each unit and the netlist checks
# =============================================================================

include syn/pnr/pnr.mk
include dv/netlist/netlist.mk
