# =============================================================================
# formal.mk : proof list and time limit
# =============================================================================

# Included after tools/tools.mk, which names the tools
BUILD         ?= build
FORMAL_LIMIT  ?= 1200
FORMAL_LIMITED = $(abspath dv/formal/limit.sh) $(FORMAL_LIMIT) $(SBY)
FORMAL_TARGETS = formal-jobq formal-harq formal-interlock formal-interlock-gf32 formal-streams \
                 formal-cnu-fill

.PHONY: formal formal-harq formal-streams

# Every proof of the list runs under the limit, because the list hands its
# targets the limited command in place of the plain one. A target must run
# at least one proof that way, or it would pass without one.
formal:
	@SBY="$(FORMAL_LIMITED)" dv/suite.sh $(BUILD)/suite/formal $(JOBS) $(FORMAL_TARGETS)
	@status=0; for target in $(FORMAL_TARGETS); do \
	  grep -q "^proof .* PASS in" $(BUILD)/suite/formal/$$target.log \
	    || { echo "FAIL $$target: no proof ran under the limit"; status=1; }; \
	done; exit $$status

# =============================================================================
# HARQ combine saturation, GF(4) rows
# =============================================================================

HARQ_PROOF_OUT = $(abspath $(BUILD))/formal_harq

formal-harq: $(addprefix formal-harq-,lane0 lane7)

formal-harq-%:
	cd dv/formal/harq && $(SBY) -f harq.sby -d $(HARQ_PROOF_OUT)/$* $*

# =============================================================================
# Stream backpressure, intake in both builds and output unit
# =============================================================================

STREAMS_OUT = $(abspath $(BUILD))/formal_streams

formal-streams: $(addprefix formal-streams-,out llrin llrin_min)

formal-streams-%:
	cd dv/formal/streams && $(SBY) -f streams.sby -d $(STREAMS_OUT)/$* $*
