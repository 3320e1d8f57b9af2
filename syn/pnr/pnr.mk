# =============================================================================
# pnr.mk : layout of each unit and its signoff checks
# =============================================================================

PNR_DIR    = syn/pnr
PNR_BUILD  = $(BUILD)/pnr
PNR_SDC    = $(PNR_DIR)/constraints.sdc
PNR_CONFIG = $(PNR_DIR)/config.mk

# Smallest first, so that a flow fault shows early. The APP memory and the
# C2V store are laid out as their tiles and shells, one layout for every
# instance of a tile, and their wrappers are not laid out.
PNR_UNITS = erw_csr erw_out erw_codetab erw_jobq erw_qmem_hdsel erw_qmem_rdsel \
            erw_c2v_lane erw_llrin erw_sched erw_harq erw_enc erw_cnu erw_qmem_bank \
            erw_cnu32

# =============================================================================
# Floorplan settings per unit
# =============================================================================

PNR_UTILIZATION ?= 45
PNR_DENSITY     ?= 0.60
PNR_HOLD_MARGIN ?= 10

# Skew limit of the clock tree (ps). Without a limit the tree is shaped by the
# data paths. It clocked the macros of erw_codetab and erw_enc about 150 and
# 200 ps ahead of their registers, which every register-to-macro path lost.
PNR_CLOCK_SKEW  ?= 50

# Units with macros get room for the halos and the channels between them. The
# HARQ store (256 small macros, about 21,000 um2 of cells) missed setup by
# 289 ps and 320 ps at 30%, and by 438 ps at 50%, where global routing was
# congested, so it stays at 30%.
PNR_UTILIZATION_erw_harq     = 30
PNR_UTILIZATION_erw_enc      = 35
PNR_UTILIZATION_erw_codetab  = 35
PNR_UTILIZATION_erw_cnu32    = 35
PNR_UTILIZATION_erw_c2v_lane = 35

# The first layout of the C2V lane tile placed a macro 3 um from the die edge,
# and the port wires squeezed between them ended in 361 router violations. Its
# macros are kept 10 um inside the 159 um die.
PNR_MACRO_FENCE_erw_c2v_lane = 12 12 147 147

# With the common hold margin of 10 ps the lane tile ended 3.1 ps short of
# hold at BC, on the read-address pin of a register file whose library hold
# time is 50 ps. Its hold repair aims at 30 ps instead.
PNR_HOLD_MARGIN_erw_c2v_lane = 30

# The pipelined HARQ store ended 6.4 ps short of hold at BC with the common
# margin, on a write input into its skid register and on a region's write
# register into a macro data pin (library hold time 50 ps). Its hold repair
# aims at 30 ps.
PNR_HOLD_MARGIN_erw_harq = 30

# The intake has 10,507 port bits, and its die at 45% has 7,008 pin places at
# every second track
PNR_PINS_erw_llrin = -min_distance 1 -min_distance_in_tracks

# The APP memory select shells hold about 500 um2 of cells each against 6,609
# (hdsel) and 4,619 (rdsel) port bits, so their dies are sized for the pins.
# With pins on every track, at about 21 places per um of die edge, these
# utilizations give about 1.3 times the places needed.
PNR_UTILIZATION_erw_qmem_hdsel = 5
PNR_UTILIZATION_erw_qmem_rdsel = 10
PNR_PINS_erw_qmem_hdsel        = -min_distance 1 -min_distance_in_tracks
PNR_PINS_erw_qmem_rdsel        = -min_distance 1 -min_distance_in_tracks

pnr_settings = PNR_DIR=$(abspath $(PNR_DIR)) \
               PNR_UTILIZATION=$(or $(PNR_UTILIZATION_$(1)),$(PNR_UTILIZATION)) \
               PNR_DENSITY=$(or $(PNR_DENSITY_$(1)),$(PNR_DENSITY)) \
               PNR_HOLD_MARGIN=$(or $(PNR_HOLD_MARGIN_$(1)),$(PNR_HOLD_MARGIN)) \
               PNR_PINS="$(PNR_PINS_$(1))" \
               PNR_MACRO_FENCE="$(PNR_MACRO_FENCE_$(1))"

pnr_sources = rtl/erw_pkg.sv rtl/erw_rst_sync.sv $(SYNTH_EXTRA_$(1)) $(wildcard rtl/$(1)*.sv)

# =============================================================================
# Targets
# =============================================================================

.PHONY: pnr pnr-table

# A unit that fails goes on to the next, and the table fails it
pnr:
	@for unit in $(PNR_UNITS); do \
	  $(MAKE) --no-print-directory pnr-$$unit || true; \
	done
	$(MAKE) --no-print-directory pnr-table

pnr-table:
	$(PYTHON) $(PNR_DIR)/pnr_report.py $(addprefix $(PNR_BUILD)/,$(PNR_UNITS))

pnr-%:
	@mkdir -p $(PNR_BUILD)
	$(MAKE) --no-print-directory pnr-synth-$*
	$(MAKE) --no-print-directory pnr-layout-$*
	$(MAKE) --no-print-directory pnr-equiv-$*
	$(PYTHON) $(PNR_DIR)/pnr_report.py $(PNR_BUILD)/$*

pnr-synth-%:
	$(call pnr_synth,$*,$(PNR_BUILD)/$*/synth,$(call pnr_sources,$*),$(PNR_SDC),$(PNR_DEFINES_$*))

pnr-layout-%:
	$(call pnr_flow,$*,$(PNR_BUILD)/$*/flow,$(PNR_BUILD)/$*/synth/$*.v,$(PNR_CONFIG),$(call pnr_settings,$*))

pnr-equiv-%:
	$(call pnr_equiv,$*,$(PNR_BUILD)/$*/equiv,$(PNR_BUILD)/$*/flow/results/asap7/$*/base/6_final.v,$(call pnr_sources,$*),$(PNR_BUILD)/$*/synth/stages,$(PNR_DEFINES_$*))
