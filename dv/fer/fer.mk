# =============================================================================
# fer.mk : frame error rate study, run outside CI
# =============================================================================

FER_DIR               = $(BUILD)/fer
FER_WORKERS          ?= 6
FER_SEED             ?= 1
FER_ERRORS           ?= 100
FER_SNR_gf4          ?= 6.25 6.4 6.55
FER_SNR_gf32         ?= 11.1 11.25 11.4
FER_FRAMES_gf4       ?= 8000
FER_FRAMES_gf32      ?= 6000
FER_CHUNK_gf4        ?= 250
FER_CHUNK_gf32       ?= 125
FER_RULE_SNR_gf4     ?= 6.46 6.0
FER_RULE_SNR_gf32    ?= 11.14 10.5
FER_RULE_FRAMES_gf4  ?= 4000 500
FER_RULE_FRAMES_gf32 ?= 4000 500

.PHONY: fer fer-check fer-gf4 fer-gf32 fer-rules fer-rules-gf4 fer-rules-gf32

fer-check: venv
	$(VPY) dv/fer/check.py

fer: fer-check
	$(MAKE) --no-print-directory fer-gf4 fer-gf32 fer-rules-gf4 fer-rules-gf32

fer-rules: fer-check
	$(MAKE) --no-print-directory fer-rules-gf4 fer-rules-gf32

fer-gf4 fer-gf32: fer-%: venv
	@mkdir -p $(FER_DIR)
	$(VPY) dv/fer/run.py --code $* --snr $(FER_SNR_$*) --frames $(FER_FRAMES_$*) \
	  --chunk $(FER_CHUNK_$*) --errors $(FER_ERRORS) --workers $(FER_WORKERS) \
	  --seed $(FER_SEED) --out $(FER_DIR)/$*.json

fer-rules-gf4 fer-rules-gf32: fer-rules-%: venv
	@mkdir -p $(FER_DIR)
	$(VPY) dv/fer/run.py --code $* --rules --snr $(FER_RULE_SNR_$*) \
	  --frames $(FER_RULE_FRAMES_$*) --chunk $(FER_CHUNK_$*) --workers $(FER_WORKERS) \
	  --seed $(FER_SEED) --out $(FER_DIR)/rules-$*.json
