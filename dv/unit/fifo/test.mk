TESTS += fifo
test-fifo:
	@mkdir -p $(BUILD)
	$(VERILATOR) $(VERILATOR_SIM_FLAGS) -Irtl --top-module tb_fifo --Mdir $(BUILD)/fifo -o sim rtl/ila_fifo.sv dv/unit/fifo/tb_fifo.sv
	$(BUILD)/fifo/sim +verilator+seed+3 +verilator+rand+reset+2
