PNR_DIR := $(abspath $(BUILD)/pnr)
PNR_THREADS ?= 4

# The TCAM macro has no layout view, so the block is laid out unit by unit. The
# range encoder has no clock and is laid out inside the key builder. The rule expander
# (about 62,000 cells) is laid out as its three submodules.
PNR_UNITS ?= ila_key_builder ila_search_arbiter ila_match_resolver ila_action_fetch \
	ila_result_queue ila_cmd_if ila_reg_block ila_rule_expander_gen ila_rule_expander_buffer \
	ila_rule_expander_emit ila_update_engine_map ila_update_engine_write_stage \
	ila_update_engine_plan_stage ila_update_engine_order ila_update_engine_space ila_update_engine_links \
	ila_commit_convert ila_write_slots

# quarter-depth banks of ILA_LAYOUT_TABLE, for units past about 40,000 cells
PNR_REDUCED_UNITS := ila_match_resolver ila_update_engine_map

# four-word key of ILA_LAYOUT_NARROW_KEY, for units that store whole entries, which
# quarter-depth banks would hardly shrink
PNR_NARROW_KEY_UNITS := ila_write_slots ila_update_engine_write_stage

pnr_defines = $(strip $(if $(filter $(1),$(PNR_REDUCED_UNITS)),-D ILA_LAYOUT_TABLE) \
	$(if $(filter $(1),$(PNR_NARROW_KEY_UNITS)),-D ILA_LAYOUT_NARROW_KEY))

.PHONY: pnr $(addprefix pnr-,$(PNR_UNITS))
pnr: $(addprefix pnr-,$(PNR_UNITS))

$(addprefix pnr-,$(PNR_UNITS)): pnr-%:
	@test -n "$(FLOW_HOME)" || { echo "pnr: FLOW_HOME is not set"; exit 1; }
	TMPDIR=/tmp $(ORFS_MAKE) WORK_HOME=$(PNR_DIR)/$* DESIGN_NAME=$* NUM_CORES=$(PNR_THREADS) \
		VERILOG_DEFINES="$(call pnr_defines,$*)" finish
	$(ORFS_MAKE) WORK_HOME=$(PNR_DIR)/$* DESIGN_NAME=$* NUM_CORES=$(PNR_THREADS) \
		VERILOG_DEFINES="$(call pnr_defines,$*)" run \
		RUN_SCRIPT=$(CURDIR)/syn/pnr_corners.tcl RUN_LOG_NAME_STEM=6_corners > /dev/null
	$(PYTHON) syn/pnr_check.py $(PNR_DIR)/$* $*
