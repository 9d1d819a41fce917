TESTS += match_resolver
MATCH_RESOLVER_SOURCES := rtl/ila_pkg.sv rtl/ila_delay.sv rtl/ila_commit_convert.sv \
	rtl/ila_match_resolver.sv dv/unit/match_resolver/tb_match_resolver.sv

test-match_resolver:
	@mkdir -p $(BUILD)
	$(VERILATOR) $(VERILATOR_SIM_FLAGS) -Irtl --top-module tb_match_resolver --Mdir $(BUILD)/match_resolver -o sim $(MATCH_RESOLVER_SOURCES)
	$(BUILD)/match_resolver/sim +verilator+seed+1 +verilator+rand+reset+2
	$(VERILATOR) $(VERILATOR_SIM_FLAGS) +define+ILA_SMALL_TABLE -Irtl --top-module tb_match_resolver --Mdir $(BUILD)/match_resolver_small -o sim $(MATCH_RESOLVER_SOURCES)
	$(BUILD)/match_resolver_small/sim +verilator+seed+2 +verilator+rand+reset+2
