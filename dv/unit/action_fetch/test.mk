TESTS += action_fetch
test-action_fetch:
	$(VERILATOR) $(VERILATOR_SIM_FLAGS) -Irtl --top-module tb_action_fetch --Mdir $(BUILD)/action_fetch -o sim rtl/ila_pkg.sv rtl/ila_delay.sv rtl/ila_sram_sp.sv rtl/ila_action_fetch.sv dv/unit/action_fetch/tb_action_fetch.sv
	$(BUILD)/action_fetch/sim +verilator+seed+1 +verilator+rand+reset+2
