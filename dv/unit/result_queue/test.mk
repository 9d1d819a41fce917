TESTS += result_queue
test-result_queue:
	@mkdir -p $(BUILD)
	$(VERILATOR) $(VERILATOR_SIM_FLAGS) -Irtl --top-module tb_result_queue --Mdir $(BUILD)/result_queue -o sim rtl/ila_pkg.sv rtl/ila_fifo.sv rtl/ila_result_queue.sv dv/unit/result_queue/tb_result_queue.sv
	$(BUILD)/result_queue/sim +verilator+seed+1 +verilator+rand+reset+2
