# =============================================================================
# jobq.mk : job queue unit test and proofs
# =============================================================================

JOBQ_DIR    = dv/unit/jobq
JOBQ_OUT    = $(BUILD)/unit/jobq
JOBQ_SEEDS ?= 1 2 3
JOBQ_VFLAGS = --binary --timing --assert --timescale 1ns/1ps --x-initial unique \
              --x-assign unique -Wno-fatal -Wno-lint -Wno-style

.PHONY: test-jobq test-jobq-verilator test-jobq-sim formal-jobq

test-jobq: test-jobq-verilator test-jobq-sim

# Both builds share the job queue, the minimum build only changes the package
test-jobq-verilator:
	@mkdir -p $(JOBQ_OUT)
	@for b in default min; do \
	  def=$$( [ $$b = min ] && echo -DERW_MIN_BUILD ); \
	  $(VERILATOR) $(JOBQ_VFLAGS) $$def -f $(JOBQ_DIR)/jobq.f --top-module tb \
	    -Mdir $(JOBQ_OUT)/verilator_$$b -o tb > $(JOBQ_OUT)/verilator_$$b.log 2>&1 \
	    || { cat $(JOBQ_OUT)/verilator_$$b.log; exit 1; }; \
	  for s in $(JOBQ_SEEDS); do \
	    echo "jobq verilator $$b seed $$s"; \
	    $(JOBQ_OUT)/verilator_$$b/tb +verilator+rand+reset+2 +verilator+seed+$$s \
	      > $(JOBQ_OUT)/verilator_$$b.$$s.log 2>&1; rc=$$?; \
	    grep -E "^[0-9]+ passed" $(JOBQ_OUT)/verilator_$$b.$$s.log || tail -n 5 $(JOBQ_OUT)/verilator_$$b.$$s.log; \
	    [ $$rc = 0 ] || exit 1; \
	  done; \
	done

test-jobq-sim:
	@mkdir -p $(JOBQ_OUT)
	@for b in default min; do \
	  def=$$( [ $$b = min ] && echo +define+ERW_MIN_BUILD ); \
	  for s in $(JOBQ_SEEDS); do \
	    echo "jobq simulator $$b seed $$s"; \
	    $(SIM) $(SIM_FLAGS) $$def -f $(JOBQ_DIR)/jobq.f $(call SIM_TOP,tb) $(call SIM_SEED,$$s) \
	      $(call SIM_RANDOM,$$s,erw_jobq) > $(JOBQ_OUT)/sim_$$b.$$s.log 2>&1; rc=$$?; \
	    grep -E "^[0-9]+ passed" $(JOBQ_OUT)/sim_$$b.$$s.log || tail -n 5 $(JOBQ_OUT)/sim_$$b.$$s.log; \
	    [ $$rc = 0 ] || exit 1; \
	  done; \
	done

# The proof file names its sources relative to its own folder. Each task has
# the time limit of the proof file, and a task passes only when its status
# file says PASS, so a time-out or an undecided proof fails the target.
JOBQ_PROOFS = account urgent cover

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
