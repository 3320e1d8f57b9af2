# =============================================================================
# tb.mk : top-level testbench builds and test case runs
# =============================================================================

ifndef SIM
-include tools/tools.mk
endif

BUILD         ?= build
SEED          ?= 1
JOBS          ?= $(shell nproc)
FLIST_default ?= rtl/erw_top.f
FLIST_min     ?= rtl/erw_top_min.f

# =============================================================================
# Settings
# =============================================================================

TB_FILES    = dv/tb/tb.f
TB_SOURCES  = $(shell cat $(TB_FILES)) $(wildcard rtl/*.sv rtl/*.svh rtl/*.f)
TB_DIR      = $(BUILD)/tb
TB_STIM_DIR = dv/tests/cases/stim
TB_STIMS   ?= $(sort $(wildcard $(TB_STIM_DIR)/*.stim))

# Build to run: default, min, cov or cov_min
TB          ?= default
TB_FLIST     = $(FLIST_$(patsubst cov_%,%,$(patsubst cov,cov_default,$(TB))))
TB_COV_default =
TB_COV_min     =
TB_COV_cov     = --coverage-line --coverage-user
TB_COV_cov_min = --coverage-line --coverage-user

# The code run once at start compiles at -O0, because one of its files takes
# over thirteen CPU minutes at -O1 in the default build and 18 s at -O0. The
# files are compiled one by one, because Verilator otherwise joins them into
# one unit per build job (about 30 MB of C++ each for the default build with
# three jobs), which leaves every job one long compile.
TB_CXX_OPT      ?= -O2
TB_CXX_OPT_SLOW ?= -O0

# Partial redundancy elimination and code hoisting stay off, because the
# check-node update of the eight CNUs took about 50 CPU seconds per file
# with them and 4 s without
TB_CXX_FLAGS    ?= -fno-tree-pre -fno-code-hoisting

TB_VERILATOR_FLAGS = --binary --timing --assert --x-initial unique \
                     -Wno-fatal -Wno-lint -Wno-style -Wno-TIMESCALEMOD \
                     --top-module tb -j $(JOBS) --output-groups 0 -o Vtb \
                     -CFLAGS "$(TB_CXX_FLAGS)" \
                     -MAKEFLAGS "OPT_FAST=$(TB_CXX_OPT) OPT_SLOW=$(TB_CXX_OPT_SLOW) OPT_GLOBAL=$(TB_CXX_OPT)"
TB_PLUSARGS ?=

# One test case per call: $(1) .stim file, $(2) test name, $(3) log file
TB_RUN_VERILATOR = $(TB_DIR)/$(TB)/Vtb +stim=$(1) +verilator+seed+$(SEED) \
                   +verilator+rand+reset+2 \
                   +verilator+coverage+file+$(TB_DIR)/$(TB)/cov/$(2).dat \
                   $(TB_PLUSARGS) > $(3) 2>&1
TB_RUN_SIM       = $(SIM) $(SIM_FLAGS) $(call SIM_RANDOM,$(SEED),erw_top) \
                   -f $(TB_FLIST) -f $(TB_FILES) $(call SIM_TOP,tb) $(call SIM_SEED,$(SEED)) \
                   +stim=$(1) $(TB_PLUSARGS) > $(3) 2>&1

.PHONY: tb-build tb-run tb-run-sim tb-list tb-list-sim

# =============================================================================
# Verilator builds
# =============================================================================

tb-build: $(TB_DIR)/$(TB)/Vtb

# A model built through the pattern rule is kept, not removed as an
# intermediate file
.PRECIOUS: $(TB_DIR)/%/Vtb

tb-build-%: $(TB_DIR)/%/Vtb
	@true

$(TB_DIR)/%/Vtb: $(TB_SOURCES)
	@mkdir -p $(TB_DIR)/$*/cov
	$(VERILATOR) $(TB_VERILATOR_FLAGS) $(TB_COV_$*) \
	  -f $(FLIST_$(patsubst cov_%,%,$(patsubst cov,cov_default,$*))) -f $(TB_FILES) \
	  -Mdir $(TB_DIR)/$* > $(TB_DIR)/$*/build.log 2>&1 \
	  || { tail -40 $(TB_DIR)/$*/build.log; exit 1; }

# =============================================================================
# One test case (STIM=path)
# =============================================================================

TB_NAME = $(basename $(notdir $(STIM)))

tb-run: $(TB_DIR)/$(TB)/Vtb
	@mkdir -p $(TB_DIR)/$(TB)/logs $(TB_DIR)/$(TB)/cov
	@$(call TB_RUN_VERILATOR,$(STIM),$(TB_NAME),$(TB_DIR)/$(TB)/logs/$(TB_NAME).log); \
	  status=$$?; cat $(TB_DIR)/$(TB)/logs/$(TB_NAME).log; exit $$status

tb-run-sim:
	@mkdir -p $(TB_DIR)/sim_$(TB)/logs
	@$(call TB_RUN_SIM,$(STIM),$(TB_NAME),$(TB_DIR)/sim_$(TB)/logs/$(TB_NAME).log); \
	  status=$$?; cat $(TB_DIR)/sim_$(TB)/logs/$(TB_NAME).log; exit $$status

# =============================================================================
# A list of test cases (TB_STIMS), one line each
# =============================================================================

# Cases run side by side, up to $(TB_JOBS) at a time, each into its own log and
# exit file. A test passes when it exits 0 and its log holds its PASS line. A
# test written for the other build prints SKIP and is counted apart. A case
# that runs past TB_TIMEOUT seconds is stopped and fails. A name that appears
# twice in a list gets its second log as NAME-2.
TB_TIMEOUT ?= 3600
TB_JOBS    ?= $(JOBS)

TB_LOG_NAMES = for stim in $(TB_STIMS); do echo $$stim; done | \
	awk '{ name = $$0; sub(".*/", "", name); sub("[.]stim$$", "", name); \
	  seen[name]++; print $$0, name, (seen[name] > 1 ? name "-" seen[name] : name) }'

define TB_LIST
	@mkdir -p $(1)/logs $(1)/cov; rm -f $(1)/logs/* $(1)/cov/*.dat; \
	$(TB_LOG_NAMES) | xargs -r -P $(TB_JOBS) -L 1 sh -c ' \
	  stim=$$1; name=$$3; log=$(1)/logs/$$name.log; \
	  timeout -k 10 $(TB_TIMEOUT) $(2); \
	  echo $$? > $(1)/logs/$$name.exit' _; \
	pass=0; fail=0; skip=0; known=0; \
	for entry in $$($(TB_LOG_NAMES) | cut -d" " -f2,3 | tr " " :); do \
	  name=$${entry%%:*}; log=$(1)/logs/$${entry#*:}.log; \
	  status=$$(cat $${log%.log}.exit 2>/dev/null || echo missing); \
	  if [ "$$status" = 0 ] && grep -q "^PASS $$name$$" $$log; then \
	    pass=$$((pass + 1)); echo "PASS $$name"; \
	  elif [ "$$status" = 0 ] && grep -q "^SKIP $$name:" $$log; then \
	    skip=$$((skip + 1)); grep -m1 "^SKIP " $$log; \
	  elif grep -q "^top:$$name[[:space:]]" dv/known_failures.txt; then \
	    known=$$((known + 1)); \
	    echo "KNOWN-FAIL $$name: $$(grep "^top:$$name[[:space:]]" dv/known_failures.txt | cut -f2-)"; \
	  else \
	    fail=$$((fail + 1)); \
	    line=$$(grep -m1 "^FAIL " $$log); \
	    [ -n "$$line" ] || line=$$(grep -m1 -i "error" $$log | sed "s/^/FAIL $$name: /"); \
	    [ "$$status" != 124 ] || line="FAIL $$name: stopped after $(TB_TIMEOUT) s"; \
	    [ -n "$$line" ] || line="FAIL $$name: exit status $$status without a PASS line"; \
	    echo "$$line"; \
	  fi; \
	done; \
	$(TB_LOG_NAMES) | while read stim name log; do cat $(1)/logs/$$log.log; done 2>/dev/null | \
	  awk '$$1 == "COVER" { if (!($$2 in hit)) { hit[$$2] = 0; order[++n] = $$2 } if ($$3 > 0) hit[$$2]++ } \
	    END { for (i = 1; i <= n; i++) { name = order[i]; \
	      if (hit[name]) printf "COVER %s hit in %d cases\n", name, hit[name]; \
	      else printf "COVER %s not hit\n", name } }'; \
	echo "$$known known failures"; \
	echo "$$pass passed, $$fail failed, $$skip skipped"; [ $$fail -eq 0 ]
endef

tb-list: $(TB_DIR)/$(TB)/Vtb
	$(call TB_LIST,$(TB_DIR)/$(TB),$(call TB_RUN_VERILATOR,$$stim,$$name,$$log))

tb-list-sim:
	$(call TB_LIST,$(TB_DIR)/sim_$(TB),$(call TB_RUN_SIM,$$stim,$$name,$$log))

# =============================================================================
# Coverage of the last tb-list run of a coverage build
# =============================================================================

VERILATOR_COVERAGE ?= verilator_coverage

.PHONY: tb-coverage

tb-coverage:
	$(VERILATOR_COVERAGE) --write-info $(TB_DIR)/$(TB)/coverage.info \
	  $(wildcard $(TB_DIR)/$(TB)/cov/*.dat)
	$(VERILATOR_COVERAGE) --annotate $(TB_DIR)/$(TB)/annotated \
	  $(wildcard $(TB_DIR)/$(TB)/cov/*.dat) | tail -3
