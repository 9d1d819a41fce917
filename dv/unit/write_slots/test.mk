TESTS += write_slots

test-write_slots:
	@mkdir -p $(BUILD)
	$(VERILATOR) $(VERILATOR_SIM_FLAGS) -Irtl --top-module tb_write_slots --Mdir $(BUILD)/write_slots -o sim rtl/ila_pkg.sv rtl/ila_write_slots.sv dv/unit/write_slots/tb_write_slots.sv
	$(BUILD)/write_slots/sim +verilator+seed+1 +verilator+rand+reset+2
