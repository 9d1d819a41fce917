RULE_EXPANDER_SRC := rtl/ila_pkg.sv rtl/ila_rule_expander_pkg.sv rtl/ila_rule_expander_gen.sv \
	rtl/ila_rule_expander_buffer.sv rtl/ila_rule_expander_emit.sv rtl/ila_rule_expander.sv \
	dv/unit/range_encoder/tb_range_ref_pkg.sv dv/unit/rule_expander/tb_rule_expander.sv
RULE_EXPANDER_MODEL := dv/unit/rule_expander/expander_vectors.py

# random and directed at 16 bits, cross product, statuses, refusals, resets, back to back
TESTS += rule_expander
test-rule_expander:
	mkdir -p $(BUILD)/rule_expander
	$(PYTHON) $(RULE_EXPANDER_MODEL) --width 16 --kind random --seed 1 \
		--out $(BUILD)/rule_expander/vectors.txt
	$(VERILATOR) $(VERILATOR_SIM_FLAGS) -Irtl --top-module tb_rule_expander -GRangeW=16 \
		--Mdir $(BUILD)/rule_expander -o sim $(RULE_EXPANDER_SRC)
	$(BUILD)/rule_expander/sim +verilator+seed+1 +verilator+rand+reset+2 \
		+vectors=$(BUILD)/rule_expander/vectors.txt +min_count_overlaps=8000 \
		+min_header_overlaps=400 +min_refuse_overlaps=100 +min_held_headers=50 +test=rule_expander

# every range at 8 bits in all seven modes
TESTS += rule_expander_w8
test-rule_expander_w8:
	mkdir -p $(BUILD)/rule_expander_w8
	$(PYTHON) $(RULE_EXPANDER_MODEL) --width 8 --kind exhaustive \
		--out $(BUILD)/rule_expander_w8/vectors.txt
	$(VERILATOR) $(VERILATOR_SIM_FLAGS) -Irtl --top-module tb_rule_expander -GRangeW=8 \
		--Mdir $(BUILD)/rule_expander_w8 -o sim $(RULE_EXPANDER_SRC)
	$(BUILD)/rule_expander_w8/sim +verilator+seed+2 +verilator+rand+reset+2 \
		+vectors=$(BUILD)/rule_expander_w8/vectors.txt +test=rule_expander_w8

# every range at 4 bits, which holds the DIRPE [2, 9] case of the specification
TESTS += rule_expander_w4
test-rule_expander_w4:
	mkdir -p $(BUILD)/rule_expander_w4
	$(PYTHON) $(RULE_EXPANDER_MODEL) --width 4 --kind exhaustive \
		--out $(BUILD)/rule_expander_w4/vectors.txt
	$(VERILATOR) $(VERILATOR_SIM_FLAGS) -Irtl --top-module tb_rule_expander -GRangeW=4 \
		--Mdir $(BUILD)/rule_expander_w4 -o sim $(RULE_EXPANDER_SRC)
	$(BUILD)/rule_expander_w4/sim +verilator+seed+3 +verilator+rand+reset+2 \
		+vectors=$(BUILD)/rule_expander_w4/vectors.txt +min_header_overlaps=300 \
		+test=rule_expander_w4
