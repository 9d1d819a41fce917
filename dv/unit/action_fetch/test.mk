TESTS += action_fetch
ACTION_FETCH_SOURCES := rtl/ila_pkg.sv rtl/ila_delay.sv rtl/ila_sram_sp.sv rtl/ila_action_fetch.sv \
	dv/unit/action_fetch/tb_action_fetch.sv

# the second run uses the RAM wrapper's macro tiling with the macro model
test-action_fetch:
	@mkdir -p $(BUILD)
	$(VERILATOR) $(VERILATOR_SIM_FLAGS) -Irtl --top-module tb_action_fetch --Mdir $(BUILD)/action_fetch -o sim $(ACTION_FETCH_SOURCES)
	$(BUILD)/action_fetch/sim +verilator+seed+1 +verilator+rand+reset+2
	$(VERILATOR) $(VERILATOR_SIM_FLAGS) +define+SYNTHESIS -Irtl --top-module tb_action_fetch --Mdir $(BUILD)/action_fetch_macro -o sim $(ACTION_FETCH_SOURCES) dv/models/fakeram7_2048x39.sv
	$(BUILD)/action_fetch_macro/sim +verilator+seed+2 +verilator+rand+reset+2
