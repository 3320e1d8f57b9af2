# =============================================================================
# fill.mk : check-node fill proof and its random check
# =============================================================================

# Included after tools/tools.mk, which names the tools
BUILD          ?= build
FILL_DIR       := dv/formal/cnu_fill
FILL_OUT       := $(abspath $(BUILD))/formal_cnu_fill
FILL_SIM_BUILD := $(BUILD)/sim_cnu_fill
FILL_TASKS     := dc4 dc6
FILL_SOURCES   := rtl/erw_pkg.sv $(FILL_DIR)/cnu_fill_fv.sv $(FILL_DIR)/tb_fill.sv

.PHONY: formal-cnu-fill sim-cnu-fill sim-cnu-fill-verilator sim-cnu-fill-sim

# Four and six present columns, depth-1 BMC
formal-cnu-fill: $(addprefix formal-cnu-fill-,$(FILL_TASKS))

formal-cnu-fill-%:
	cd $(FILL_DIR) && $(SBY) -f fill.sby -d $(FILL_OUT)/$* $*

sim-cnu-fill: sim-cnu-fill-verilator sim-cnu-fill-sim

sim-cnu-fill-verilator:
	@mkdir -p $(FILL_SIM_BUILD)
	$(VERILATOR) --binary --timing --assert --x-initial unique --top-module tb_fill \
	  -Mdir $(FILL_SIM_BUILD)/obj -o tb_fill $(FILL_SOURCES)
	$(FILL_SIM_BUILD)/obj/tb_fill +verilator+rand+reset+2 +verilator+seed+1

sim-cnu-fill-sim:
	$(SIM) $(SIM_FLAGS) $(FILL_SOURCES) $(call SIM_TOP,tb_fill) $(call SIM_SEED,1)
