TESTS += search_arbiter

test-search_arbiter:
	@mkdir -p $(BUILD)
	$(VERILATOR) $(VERILATOR_SIM_FLAGS) -Irtl --top-module tb_search_arbiter --Mdir $(BUILD)/search_arbiter -o sim rtl/ila_pkg.sv rtl/ila_search_arbiter.sv dv/unit/search_arbiter/tb_search_arbiter.sv
	$(BUILD)/search_arbiter/sim +verilator+seed+1 +verilator+rand+reset+2
