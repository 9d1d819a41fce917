ELAB_DIR := $(BUILD)/elab
YOSYS ?= yosys

# macro models read as black boxes
ELAB_BLACKBOXES := ila_tcam_macro fakeram7_2048x39

.PHONY: elab
elab:
	@mkdir -p $(ELAB_DIR)
	ELAB_DIR=$(ELAB_DIR) ELAB_TOP=ila_top ELAB_BLACKBOXES="$(ELAB_BLACKBOXES)" \
	ELAB_FILES="-f $(RTL_F) -f $(MODEL_F) dv/models/fakeram7_2048x39.sv" \
		$(YOSYS) -q -l $(ELAB_DIR)/yosys.log -c flow/elab.tcl > /dev/null \
		|| { grep -iE "error|warning|undriven|assert" $(ELAB_DIR)/yosys.log | head -50; exit 1; }
	@echo "elab: no latch, loop, undriven or multiply driven net"
