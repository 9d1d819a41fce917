TESTS += key_builder

test-key_builder:
	@mkdir -p $(BUILD)
	$(VERILATOR) $(VERILATOR_SIM_FLAGS) -Irtl --top-module tb_key_builder --Mdir $(BUILD)/key_builder -o sim rtl/ila_pkg.sv rtl/ila_range_encoder.sv rtl/ila_key_builder.sv dv/unit/range_encoder/tb_range_ref_pkg.sv dv/unit/key_builder/tb_key_builder.sv
	$(BUILD)/key_builder/sim +verilator+seed+1 +verilator+rand+reset+2
