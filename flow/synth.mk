SYNTH_DESIGN ?= ila_top
SYNTH_DIR := $(abspath $(BUILD)/synth)
SYNTH_RESULTS := $(SYNTH_DIR)/results/asap7/$(SYNTH_DESIGN)/base
SYNTH_REPORTS := $(SYNTH_DIR)/reports/asap7/$(SYNTH_DESIGN)/base
SYNTH_THREADS ?= 2
export ILA_PORT_BUDGETS ?= $(CURDIR)/syn/port_budgets.tcl
# Units above about 1,000 NAND2 equivalents stay modules and ABC maps each on its own, because
# ABC is too slow on the flattened top.
SYNTH_HIERARCHICAL ?= 1
ORFS_MAKE = $(MAKE) --no-print-directory -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(CURDIR)/syn/config.mk \
	RTL_FILE_LIST=$(abspath $(RTL_F))

# units with their instance names in the top, for the per-unit timing report and the paths
# between units, given only when the whole top is timed
SYNTH_UNITS := u_search_arbiter u_key_builder u_match_resolver u_action_fetch u_result_queue \
	u_cmd_if u_rule_expander u_update_engine u_reg_block u_write_delay u_commit_convert u_write_slots \
	u_action_delay g_bank u_reset_sync

# ABC can hang when TMPDIR is a long path, so it is set to /tmp. Warnings 1212 (timing groups on
# output pins) and 1111 (arcs of the fast library that the slow one lacks) come from the
# platform's libraries, and 1140 from reading the macro libraries once per corner. They are
# dropped from the printed log but kept in timing.log.
.PHONY: synth
synth:
	@test -n "$(FLOW_HOME)" || { echo "synth: FLOW_HOME is not set"; exit 1; }
	TMPDIR=/tmp $(ORFS_MAKE) WORK_HOME=$(SYNTH_DIR) DESIGN_NAME=$(SYNTH_DESIGN) NUM_CORES=$(SYNTH_THREADS) \
		SYNTH_HIERARCHICAL=$(SYNTH_HIERARCHICAL) $(SYNTH_RESULTS)/1_2_yosys.v
	@SYNTH_NETLIST=$(SYNTH_RESULTS)/1_2_yosys.v SYNTH_TOP=$(SYNTH_DESIGN) \
	SYNTH_UNITS="$(if $(filter ila_top,$(SYNTH_DESIGN)),$(SYNTH_UNITS))" \
	SYNTH_WC_LIBS="$$($(ORFS_MAKE) DESIGN_NAME=$(SYNTH_DESIGN) print-WC_LIB_FILES | sed -n 's/^WC_LIB_FILES: //p')" \
	SYNTH_BC_LIBS="$$($(ORFS_MAKE) DESIGN_NAME=$(SYNTH_DESIGN) print-BC_LIB_FILES | sed -n 's/^BC_LIB_FILES: //p')" \
		sta -no_splash -exit syn/sta.tcl > $(SYNTH_DIR)/timing.log 2>&1; status=$$?; \
	sed -n '/design hierarchy/,$$p' $(SYNTH_REPORTS)/synth_stat.txt | grep -E 'cells$$|Chip area|sequential' \
		|| grep -E '^ +[0-9]+ +[0-9.]+ cells$$|Chip area|sequential' $(SYNTH_REPORTS)/synth_stat.txt; \
	grep -v -E '^Warning (1111|1140|1212):' $(SYNTH_DIR)/timing.log; exit $$status
