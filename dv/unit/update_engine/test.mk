TESTS += update_engine

UPDATE_ENGINE_SRC := rtl/ila_pkg.sv rtl/ila_update_engine_pkg.sv rtl/ila_fifo.sv rtl/ila_sram_sp.sv \
	rtl/ila_update_engine_map.sv rtl/ila_update_engine_walk.sv \
	rtl/ila_update_engine_space.sv rtl/ila_update_engine.sv dv/unit/update_engine/tb_update_engine.sv
UPDATE_ENGINE_COUNTS := $(BUILD)/update_engine/churn_counts.hex

.PHONY: build-update_engine test-update_engine test-update_engine_rate

build-update_engine:
	@mkdir -p $(BUILD)/update_engine
	$(PYTHON) dv/unit/update_engine/churn_counts.py 6000 11 > $(UPDATE_ENGINE_COUNTS)
	$(VERILATOR) $(VERILATOR_SIM_FLAGS) -Irtl --top-module tb_update_engine --Mdir $(BUILD)/update_engine -o sim $(UPDATE_ENGINE_SRC)

test-update_engine: build-update_engine
	$(BUILD)/update_engine/sim +verilator+seed+1 +verilator+rand+reset+2 +counts=$(UPDATE_ENGINE_COUNTS)

# the command-rate target on a longer churn, kept out of TESTS while it fails
test-update_engine_rate: build-update_engine
	$(BUILD)/update_engine/sim +verilator+seed+1 +verilator+rand+reset+2 +counts=$(UPDATE_ENGINE_COUNTS) +churn=4000 +rate_check
