# =============================================================================
# fer.mk : frame error rate study, run outside CI
# =============================================================================

FER_DIR      = $(BUILD)/fer
FER_WORKERS ?= 6
FER_FRAMES  ?= 10000
FER_SEED    ?= 1
FER_SNR_gf4  ?= 6.25 6.5 6.75
FER_SNR_gf32 ?= 10.8 11.0 11.2

.PHONY: fer fer-check

fer-check: venv
	$(VPY) dv/fer/check.py

fer: fer-check
	@mkdir -p $(FER_DIR)
	$(VPY) dv/fer/run.py --code gf4 --snr $(FER_SNR_gf4) --frames $(FER_FRAMES) \
	  --workers $(FER_WORKERS) --seed $(FER_SEED) --out $(FER_DIR)/gf4.json
	$(VPY) dv/fer/run.py --code gf32 --snr $(FER_SNR_gf32) --frames $(FER_FRAMES) \
	  --workers $(FER_WORKERS) --seed $(FER_SEED) --out $(FER_DIR)/gf32.json
