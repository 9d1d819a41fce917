EXPANSION_SOURCES := rtl/ila_pkg.sv rtl/ila_rule_expander_pkg.sv rtl/ila_range_encoder.sv \
	rtl/ila_rule_expander_gen.sv rtl/ila_rule_expander_buffer.sv rtl/ila_rule_expander_emit.sv \
	rtl/ila_rule_expander.sv formal/expander/expander_formal.sv dv/unit/expansion/tb_expansion.sv

# the expansion proof's harness and its concurrent assertions, one instance per mode at 8 bits
TESTS += expansion
test-expansion:
	mkdir -p $(BUILD)/expansion
	$(VERILATOR) $(VERILATOR_SIM_FLAGS) +define+ILA_SMALL_TABLE -Irtl --top-module tb_expansion \
		--Mdir $(BUILD)/expansion -o sim $(EXPANSION_SOURCES)
	$(BUILD)/expansion/sim +verilator+seed+1 +verilator+rand+reset+2
