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

# CI gates on these while features of the release are still being built;
# formal and coverage run before each landing (signoff)
ci: lint elab test mutants

signoff: formal coverage

# =============================================================================
# Lint
# =============================================================================

lint: $(addprefix lint-,$(BUILDS))

lint-%:
	$(VERILATOR) $(VERILATOR_LINT) -f $(FLIST_$*)
	$(SLANG) -q -f $(FLIST_$*) --top erw_top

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
include dv/formal/mutants/mutants.mk
include dv/tb/tb.mk
include dv/fer/fer.mk

.PHONY: test-llrin formal-streams

test-llrin:
	$(MAKE) -C dv/unit/llrin verilator sim BUILD=$(abspath $(BUILD))/unit/llrin SEED=$(SEED)

formal-streams:
	$(MAKE) -C dv/unit/llrin formal BUILD=$(abspath $(BUILD))/unit/llrin

UNIT_TESTS = cnu-smoke test-cnu test-cnu32 test-qmem test-csr test-jobq test-harq unit-sched \
             test-c2v32 test-llrin sim-cnu-fill test-enc

# =============================================================================
# Top-level tests: hand-written cases and cases made by the model
# =============================================================================

STIM_DIR   = $(BUILD)/stim
TOP_STIMS  = $$(echo dv/tests/cases/stim/*.stim $(STIM_DIR)/$(1)/*.stim)
TOP_TESTS  = $(foreach b,$(BUILDS),test-top-$(b) test-top-sim-$(b))

.PRECIOUS: $(STIM_DIR)/%/.done

$(STIM_DIR)/%/.done: dv/tests/gen_tests.py dv/tests/gen_harq.py $(wildcard dv/model/*.py dv/fer/*.py) | venv
	@mkdir -p $(STIM_DIR)/$*
	$(VPY) dv/tests/gen_tests.py --out $(STIM_DIR)/$* --build $* --jobs $(JOBS)
	$(VPY) dv/tests/gen_conflict.py --out $(STIM_DIR)/$* --build $*
	touch $@

test-top-%: $(STIM_DIR)/%/.done
	$(MAKE) --no-print-directory tb-list TB=$* TB_STIMS="$(call TOP_STIMS,$*)"

test-top-sim-%: $(STIM_DIR)/%/.done
	$(MAKE) --no-print-directory tb-list-sim TB=$* TB_STIMS="$(call TOP_STIMS,$*)"

# =============================================================================
# Top-level measurements, printed as MEASURE lines
# =============================================================================

MEASURE_CASES = latency latency_harq throughput gf32_timing urgent_wait urgent_wait_gf32 \
                urgent_wait_gf32_max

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
# own cases side by side, so the lists take half as many each to bound memory
SUITE_TB_JOBS = $(shell echo $$(( ($(JOBS) + 1) / 2 )))

test: venv
	@TB_JOBS=$(SUITE_TB_JOBS) dv/suite.sh $(BUILD)/suite/test $(JOBS) $(UNIT_TESTS) $(TOP_TESTS)

FORMAL_TARGETS = formal-jobq formal-harq formal-interlock formal-streams formal-cnu-fill \
                 mutant-proofs

formal:
	@dv/suite.sh $(BUILD)/suite/formal $(JOBS) $(FORMAL_TARGETS)

# =============================================================================
# Mutants: deliberate test bugs, each applied to a copy of the tree
# =============================================================================

.PHONY: lint-build mutants mutants-draw

lint-build:
	$(VERILATOR) --lint-only -Wno-fatal -Wno-lint -Wno-style -f $(FLIST_default) --top-module erw_top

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

mutants: venv $(STIM_DIR)/default/.done
	$(PYTHON) dv/mutants/mutants.py run --jobs $(JOBS)

mutants-draw:
	$(PYTHON) dv/mutants/mutants.py draw --count 30

# =============================================================================
# Line and branch coverage of the RTL from the top-level tests
# =============================================================================

COVERAGE_GOAL ?= 90

.PHONY: coverage-run

coverage:
	@dv/suite.sh $(BUILD)/suite/coverage 1 coverage-run

coverage-run: $(STIM_DIR)/default/.done
	-$(MAKE) --no-print-directory tb-list TB=cov TB_STIMS="$(call TOP_STIMS,default)"
	$(MAKE) --no-print-directory tb-coverage TB=cov
	$(PYTHON) dv/cov_report.py $(BUILD)/tb/cov/coverage.info $(COVERAGE_GOAL)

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
# Synthesis at the slow corner: the default build, or one unit (UNIT=erw_cnu)
# =============================================================================

SYNTH_DIR               = $(BUILD)/synth
UNIT                   ?= erw_cnu
SYNTH_EXTRA_erw_qmem    = rtl/erw_app_array.sv
SYNTH_EXTRA_erw_c2v     = rtl/erw_rf_1r1w.sv
SYNTH_EXTRA_erw_codetab = rtl/erw_ram_sp.sv
SYNTH_EXTRA_erw_cnu32   = rtl/erw_rf_1r1w.sv
SYNTH_EXTRA_erw_enc     = rtl/erw_ram_sp.sv
SYNTH_EXTRA_erw_harq    = rtl/erw_ram_sp.sv

.PHONY: synth synth-report synth-unit

synth:
	$(call synth_run,erw_top,$(SYNTH_DIR)/default,$(FLIST_default),1)
	$(MAKE) --no-print-directory synth-report

synth-report:
	$(call synth_figures,erw_top,$(SYNTH_DIR)/default)
	$(PYTHON) syn/synth_report.py $(SYNTH_DIR)/default erw_top

synth-unit:
	$(call synth_run,$(UNIT),$(SYNTH_DIR)/$(UNIT),rtl/erw_pkg.sv $(SYNTH_EXTRA_$(UNIT)) $(wildcard rtl/$(UNIT)*.sv))
	$(call synth_check_met,$(UNIT),$(SYNTH_DIR)/$(UNIT))

# =============================================================================
# Layout of each unit and the netlist checks
# =============================================================================

include syn/pnr/pnr.mk
include dv/netlist/netlist.mk
