TESTS += range_encoder

test-range_encoder:
	@mkdir -p $(BUILD)
	$(VERILATOR) $(VERILATOR_SIM_FLAGS) -Irtl --top-module tb_range_encoder --Mdir $(BUILD)/range_encoder -o sim rtl/ila_pkg.sv rtl/ila_range_encoder.sv dv/unit/range_encoder/tb_range_ref_pkg.sv dv/unit/range_encoder/tb_range_encoder.sv
	$(BUILD)/range_encoder/sim +verilator+seed+1 +verilator+rand+reset+2

# deliberate test bugs, each must fire its own check, run outside CI
.PHONY: faults-range_encoder
faults-range_encoder:
	@mkdir -p $(BUILD)/faults/range_encoder
	$(PYTHON) dv/unit/range_encoder/run_faults.py --build $(BUILD)/faults/range_encoder \
		--verilator "$(VERILATOR) $(VERILATOR_SIM_FLAGS) $(FAULT_BUILD_WAIVERS)"
