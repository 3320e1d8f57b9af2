# =============================================================================
# config.mk : layout settings of one unit on ASAP7
# =============================================================================

# =============================================================================
# Design
# =============================================================================

export PLATFORM            = asap7
export DESIGN_NAME         = $(PNR_UNIT)
export DESIGN_NICKNAME     = $(PNR_UNIT)
export SYNTH_NETLIST_FILES = $(PNR_NETLIST)
export SDC_FILE            = $(PNR_DIR)/constraints.sdc

# =============================================================================
# Memory macros
# =============================================================================

PNR_MACROS = fakeram7_128x64 fakeram7_256x32 fakeram7_64x256 fakeram7_256x256 \
             fakeram7_2048x39 fakeram_256x128 \
             fakeregfile_128x64 fakeregfile_64x64 fakeregfile_32x46

export ADDITIONAL_LEFS  = $(foreach macro,$(PNR_MACROS),$(PLATFORM_DIR)/lef/$(macro).lef)
export ADDITIONAL_LIBS  = $(foreach macro,$(PNR_MACROS),$(PLATFORM_DIR)/lib/NLDM/$(macro).lib)
export GDS_ALLOW_EMPTY  = fake.*
export MACRO_PLACE_HALO = 2 2

# =============================================================================
# Corners
# =============================================================================

export CORNER       = WC
export CORNERS      = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# =============================================================================
# Floorplan and placement
# =============================================================================

export PLACE_PINS_ARGS   = $(PNR_PINS)
export CORE_UTILIZATION  = $(PNR_UTILIZATION)
export CORE_ASPECT_RATIO = 1
export CORE_MARGIN       = 2
export PLACE_DENSITY     = $(PNR_DENSITY)

# Macro fence of one unit (lx ly ux uy in um), none when empty
ifneq ($(strip $(PNR_MACRO_FENCE)),)
export RTLMP_FENCE_LX = $(word 1,$(PNR_MACRO_FENCE))
export RTLMP_FENCE_LY = $(word 2,$(PNR_MACRO_FENCE))
export RTLMP_FENCE_UX = $(word 3,$(PNR_MACRO_FENCE))
export RTLMP_FENCE_UY = $(word 4,$(PNR_MACRO_FENCE))
endif

# =============================================================================
# Timing repair and hooks
# =============================================================================

export HOLD_SLACK_MARGIN     = $(PNR_HOLD_MARGIN)
export SETUP_SLACK_MARGIN    = 0
export PRE_CTS_TCL           = $(PNR_DIR)/cts_timing.tcl
export POST_DETAIL_ROUTE_TCL = $(PNR_DIR)/route_report.tcl
export POST_FINAL_REPORT_TCL = $(PNR_DIR)/signoff_report.tcl
