TESTS += cmd_if
test-cmd_if:
	@mkdir -p $(BUILD)
	$(VERILATOR) $(VERILATOR_SIM_FLAGS) --timescale 1ns/1ps -Irtl --top-module tb_cmd_if --Mdir $(BUILD)/cmd_if -o sim rtl/ila_pkg.sv rtl/ila_fifo.sv rtl/ila_cmd_if.sv dv/unit/cmd_if/tb_cmd_if.sv
	$(BUILD)/cmd_if/sim +verilator+seed+1 +verilator+rand+reset+2
