TESTS += ordering

ORDERING_SOURCES := rtl/ila_pkg.sv rtl/ila_delay.sv rtl/ila_fifo.sv rtl/ila_sram_sp.sv \
	rtl/ila_range_encoder.sv rtl/ila_key_builder.sv rtl/ila_search_arbiter.sv \
	rtl/ila_write_slots.sv rtl/ila_commit_convert.sv \
	formal/ordering/ila_tcam_macro.sv rtl/ila_tcam_bank.sv rtl/ila_match_resolver.sv \
	rtl/ila_action_fetch.sv rtl/ila_result_queue.sv formal/ordering/ordering_formal.sv \
	dv/unit/ordering/tb_ordering.sv

test-ordering:
	@mkdir -p $(BUILD)
	$(VERILATOR) $(VERILATOR_SIM_FLAGS) +define+ILA_SMALL_TABLE -Irtl --top-module tb_ordering --Mdir $(BUILD)/ordering -o sim $(ORDERING_SOURCES)
	$(BUILD)/ordering/sim +verilator+seed+1 +verilator+rand+reset+2
