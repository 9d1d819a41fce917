TESTS += tcam_bank
test-tcam_bank:
	@mkdir -p $(BUILD)
	$(VERILATOR) $(VERILATOR_SIM_FLAGS) -Irtl --top-module tb_tcam_bank --Mdir $(BUILD)/tcam_bank -o sim rtl/ila_pkg.sv rtl/ila_tcam_bank.sv dv/models/ila_tcam_macro.sv dv/unit/tcam_bank/tb_tcam_bank.sv
	$(BUILD)/tcam_bank/sim +verilator+seed+1 +verilator+rand+reset+2
