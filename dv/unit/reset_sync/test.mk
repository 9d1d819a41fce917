TESTS += reset_sync
test-reset_sync:
	@mkdir -p $(BUILD)
	$(VERILATOR) $(VERILATOR_SIM_FLAGS) --timescale 1ns/1ps -Irtl --top-module tb_reset_sync --Mdir $(BUILD)/reset_sync -o sim rtl/ila_reset_sync.sv dv/unit/reset_sync/tb_reset_sync.sv
	$(BUILD)/reset_sync/sim +verilator+seed+1 +verilator+rand+reset+2
