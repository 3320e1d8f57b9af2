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

# The proof file names its sources relative to its own folder
formal-jobq:
	@mkdir -p $(JOBQ_OUT)
	rm -rf $(JOBQ_OUT)/account $(JOBQ_OUT)/urgent $(JOBQ_OUT)/cover
	cd dv/formal/jobq && $(SBY) -f jobq.sby -d $(abspath $(JOBQ_OUT))/account account
	cd dv/formal/jobq && $(SBY) -f jobq.sby -d $(abspath $(JOBQ_OUT))/urgent urgent
	cd dv/formal/jobq && $(SBY) -f jobq.sby -d $(abspath $(JOBQ_OUT))/cover cover
