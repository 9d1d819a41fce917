TESTS += regs_pair
test-regs_pair:
	@mkdir -p $(BUILD)
	$(VERILATOR) $(VERILATOR_SIM_FLAGS) --timescale 1ns/1ps -Irtl --top-module tb_regs_pair --Mdir $(BUILD)/regs_pair -o sim rtl/ila_pkg.sv rtl/ila_fifo.sv rtl/ila_cmd_if.sv rtl/ila_reg_block.sv dv/unit/regs_pair/tb_regs_pair.sv
	$(BUILD)/regs_pair/sim +verilator+seed+1 +verilator+rand+reset+2
