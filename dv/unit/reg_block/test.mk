TESTS += reg_block
test-reg_block:
	@mkdir -p $(BUILD)
	gcc -std=c99 -Wall -Wextra -Werror -fsyntax-only -x c sw/ila_regs.h
	gcc -std=c11 -Wall -Wextra -Werror -fsyntax-only -Isw dv/unit/reg_block/regs_header_check.c
	$(VERILATOR) $(VERILATOR_SIM_FLAGS) --timescale 1ns/1ps -Irtl --top-module tb_reg_block --Mdir $(BUILD)/reg_block -o sim rtl/ila_pkg.sv rtl/ila_reg_block.sv dv/unit/reg_block/tb_reg_block.sv
	$(BUILD)/reg_block/sim +verilator+seed+1 +verilator+rand+reset+2
