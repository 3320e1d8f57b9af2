# =============================================================================
# jobq.mk : job queue unit test and proofs
# =============================================================================

JOBQ_DIR    = dv/unit/jobq
JOBQ_OUT    = $(BUILD)/unit/jobq
JOBQ_SEEDS ?= 1 2 3
# The counter presets use force, which Verilator reports as a second driver
# of the preset register
JOBQ_VFLAGS = --binary --timing --assert --timescale 1ns/1ps --x-initial unique \
              --x-assign unique -Wno-fatal -Wno-lint -Wno-style -Wno-MULTIDRIVEN

.PHONY: test-jobq test-jobq-verilator test-jobq-sim test-jobq-ready-edge formal-jobq \
        formal-jobq-combine jobq-planted

test-jobq: test-jobq-verilator test-jobq-sim

# Both builds share the job queue, the minimum build only changes the package.
# Every build and seed runs, and the names of the failed cases are listed,
# before a failure fails the target.
test-jobq-verilator:
	@mkdir -p $(JOBQ_OUT)
	@fail=0; \
	for b in default min; do \
	  def=$$( [ $$b = min ] && echo -DERW_MIN_BUILD ); \
	  $(VERILATOR) $(JOBQ_VFLAGS) $$def -f $(JOBQ_DIR)/jobq.f --top-module tb \
	    -Mdir $(JOBQ_OUT)/verilator_$$b -o tb > $(JOBQ_OUT)/verilator_$$b.log 2>&1 \
	    || { cat $(JOBQ_OUT)/verilator_$$b.log; exit 1; }; \
	  for s in $(JOBQ_SEEDS); do \
	    echo "jobq verilator $$b seed $$s"; \
	    $(JOBQ_OUT)/verilator_$$b/tb +verilator+rand+reset+2 +verilator+seed+$$s \
	      > $(JOBQ_OUT)/verilator_$$b.$$s.log 2>&1; rc=$$?; \
	    grep -E "^[0-9]+ passed" $(JOBQ_OUT)/verilator_$$b.$$s.log || tail -n 5 $(JOBQ_OUT)/verilator_$$b.$$s.log; \
	    grep -E ": FAIL \([0-9]+\)$$" $(JOBQ_OUT)/verilator_$$b.$$s.log; \
	    [ $$rc = 0 ] || fail=1; \
	  done; \
	done; \
	exit $$fail

test-jobq-sim:
	@mkdir -p $(JOBQ_OUT)
	@fail=0; \
	for b in default min; do \
	  def=$$( [ $$b = min ] && echo +define+ERW_MIN_BUILD ); \
	  for s in $(JOBQ_SEEDS); do \
	    echo "jobq simulator $$b seed $$s"; \
	    $(SIM) $(SIM_FLAGS) $$def -f $(JOBQ_DIR)/jobq.f $(call SIM_TOP,tb) $(call SIM_SEED,$$s) \
	      $(call SIM_RANDOM,$$s,erw_jobq) > $(JOBQ_OUT)/sim_$$b.$$s.log 2>&1; rc=$$?; \
	    grep -E "^[0-9]+ passed" $(JOBQ_OUT)/sim_$$b.$$s.log || tail -n 5 $(JOBQ_OUT)/sim_$$b.$$s.log; \
	    grep -E ": FAIL \([0-9]+\)$$" $(JOBQ_OUT)/sim_$$b.$$s.log; \
	    [ $$rc = 0 ] || fail=1; \
	  done; \
	done; \
	exit $$fail

# The case of a known RTL fault runs on its own, in the default build, which
# is the only one with HARQ
test-jobq-ready-edge:
	@mkdir -p $(JOBQ_OUT)
	@$(VERILATOR) $(JOBQ_VFLAGS) -f $(JOBQ_DIR)/jobq.f --top-module tb \
	  -Mdir $(JOBQ_OUT)/verilator_edge -o tb > $(JOBQ_OUT)/verilator_edge.log 2>&1 \
	  || { cat $(JOBQ_OUT)/verilator_edge.log; exit 1; }
	@echo "jobq ready edge verilator"; \
	$(JOBQ_OUT)/verilator_edge/tb +verilator+rand+reset+2 +verilator+seed+1 +ready_edge \
	  > $(JOBQ_OUT)/verilator_edge.1.log 2>&1; rc1=$$?; \
	grep -E "^[0-9]+ passed" $(JOBQ_OUT)/verilator_edge.1.log || tail -n 5 $(JOBQ_OUT)/verilator_edge.1.log; \
	echo "jobq ready edge simulator"; \
	$(SIM) $(SIM_FLAGS) -f $(JOBQ_DIR)/jobq.f $(call SIM_TOP,tb) $(call SIM_SEED,1) \
	  $(call SIM_RANDOM,1,erw_jobq) +ready_edge > $(JOBQ_OUT)/sim_edge.1.log 2>&1; rc2=$$?; \
	grep -E "^[0-9]+ passed" $(JOBQ_OUT)/sim_edge.1.log || tail -n 5 $(JOBQ_OUT)/sim_edge.1.log; \
	[ $$rc1 = 0 ] && [ $$rc2 = 0 ]

# Every row of the table of deliberate test bugs is planted in its own copy of
# the tree, and the copy runs the default build. The run goes on past the
# first failure so that every assertion it trips is listed, and a row passes
# only when the assertion it names fails on the first failing edge. A build
# error, a wall-clock time-out or a run without that failure fails the row.
JOBQ_PLANTED     = $(JOBQ_DIR)/planted.tsv
JOBQ_PLANT_OUT   = $(abspath $(JOBQ_OUT))/planted
JOBQ_PLANT_LIMIT = 900

jobq-planted:
	@rows=$$($(PYTHON) $(JOBQ_DIR)/plant.py $(JOBQ_PLANTED) --count) || exit 1; \
	[ "$$rows" -gt 0 ] || { echo "jobq-planted: empty table"; exit 1; }; \
	for r in $$(seq 0 $$((rows - 1))); do \
	  dir=$(JOBQ_PLANT_OUT)/$$r; \
	  rm -rf $$dir; mkdir -p $$dir/tree; \
	  tar --exclude=./$(BUILD) --exclude=./.git -cf - . | tar -xf - -C $$dir/tree || exit 1; \
	  $(PYTHON) $(JOBQ_DIR)/plant.py $(JOBQ_PLANTED) --row $$r --tree $$dir/tree > $$dir/plant.log \
	    || { cat $$dir/plant.log; exit 1; }; \
	  head -n 1 $$dir/plant.log; \
	  want=$$(sed -n 's/^expected //p' $$dir/plant.log); \
	  ( cd $$dir/tree && $(VERILATOR) $(JOBQ_VFLAGS) -f $(JOBQ_DIR)/jobq.f --top-module tb \
	    -Mdir $$dir/obj -o tb ) > $$dir/build.log 2>&1 \
	    || { echo "jobq-planted row $$r: FAIL, build error"; tail -n 5 $$dir/build.log; exit 1; }; \
	  timeout $(JOBQ_PLANT_LIMIT) $$dir/obj/tb +verilator+rand+reset+2 +verilator+seed+1 \
	    +verilator+error+limit+1000 > $$dir/run.log 2>&1; rc=$$?; \
	  [ $$rc != 124 ] || { echo "jobq-planted row $$r: FAIL, wall-clock time-out"; exit 1; }; \
	  first=$$(grep -m 1 -o "^\[[0-9]*\] %Error: .*Assertion failed" $$dir/run.log | cut -d ' ' -f 1); \
	  [ -n "$$first" ] || { echo "jobq-planted row $$r: FAIL, no assertion failed"; \
	    tail -n 5 $$dir/run.log; exit 1; }; \
	  grep -F "$$first" $$dir/run.log | grep -o "Assertion failed in [^ :]*" | sed 's/.*[.]/  fails at the first edge: /'; \
	  echo "  assertions failed in the run:"; \
	  grep -o "Assertion failed in [^ :]*[.][^ :]*" $$dir/run.log | sed 's/.*[.]//' | sort | uniq -c; \
	  grep -F "$$first" $$dir/run.log | grep -q "Assertion failed in [^ ]*[.]$$want:" \
	    || { echo "jobq-planted row $$r: FAIL, $$want not failed at the first edge"; exit 1; }; \
	  echo "jobq-planted row $$r: killed by $$want"; \
	done

# The proof file names its sources relative to its own folder. Each task has
# the time limit of the proof file, and a task passes only when its status
# file says PASS, so a time-out or an undecided proof fails the target.
# formal-jobq-combine runs the bounded check of the HARQ start vectors, whose
# induction does not close, and is not part of make formal.
JOBQ_PROOFS = account urgent cpl cover

formal-jobq-combine:
	@$(MAKE) --no-print-directory formal-jobq JOBQ_PROOFS=combine_bmc

formal-jobq:
	@mkdir -p $(JOBQ_OUT)
	@for t in $(JOBQ_PROOFS); do \
	  rm -rf $(abspath $(JOBQ_OUT))/$$t; \
	  start=$$(date +%s); \
	  ( cd dv/formal/jobq && $(SBY) -f jobq.sby -d $(abspath $(JOBQ_OUT))/$$t $$t \
	    > $(abspath $(JOBQ_OUT))/$$t.log 2>&1 ); \
	  status=$$(cat $(JOBQ_OUT)/$$t/status 2>/dev/null || echo ERROR); \
	  echo "formal-jobq $$t: $$status, $$(( $$(date +%s) - start )) s"; \
	  grep "^proof " $(JOBQ_OUT)/$$t.log; \
	  case "$$status" in PASS*) ;; *) tail -n 5 $(JOBQ_OUT)/$$t.log; exit 1 ;; esac; \
	done
