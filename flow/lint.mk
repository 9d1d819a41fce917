LINT_DIR := $(BUILD)/lint
LINT_TOP := ila_top
SLANG ?= slang

# shipped builds, the synthesis view with its RAM macro models
LINT_BUILDS := product formal synthesis
LINT_ARGS_product := -f $(RTL_F) -f $(MODEL_F)
LINT_ARGS_formal := +define+ILA_SMALL_TABLE -f $(RTL_F) -f $(MODEL_F)
LINT_ARGS_synthesis := +define+SYNTHESIS -f $(RTL_F) -f $(MODEL_F) dv/models/fakeram7_2048x39.sv
LINT_VLT_synthesis := flow/lint_waivers_synthesis.vlt

# slang waivers, one flag each with its reason
# A unique case keeps its default arm so that every output is assigned for encodings outside the enum.
SLANG_WAIVERS := -Wno-case-redundant-default
# Width casts stay in parameterized code because they are not no-ops at other parameter values (the formal table).
SLANG_WAIVERS += -Wno-useless-cast

.PHONY: lint $(addprefix lint-verilator-,$(LINT_BUILDS)) $(addprefix lint-slang-,$(LINT_BUILDS))
lint: $(addprefix lint-verilator-,$(LINT_BUILDS)) $(addprefix lint-slang-,$(LINT_BUILDS))

$(addprefix lint-verilator-,$(LINT_BUILDS)): lint-verilator-%:
	@mkdir -p $(LINT_DIR)
	@$(VERILATOR) --lint-only -Wall --top-module $(LINT_TOP) flow/lint_waivers.vlt $(LINT_VLT_$*) $(LINT_ARGS_$*) \
		> $(LINT_DIR)/verilator-$*.log 2>&1 || { cat $(LINT_DIR)/verilator-$*.log; exit 1; }
	@if grep -q '%Warning\|%Error' $(LINT_DIR)/verilator-$*.log; then cat $(LINT_DIR)/verilator-$*.log; exit 1; fi
	@echo "lint verilator $*: clean"

$(addprefix lint-slang-,$(LINT_BUILDS)): lint-slang-%:
	@mkdir -p $(LINT_DIR)
	@$(SLANG) --top $(LINT_TOP) -Wextra -Werror --error-limit 0 $(SLANG_WAIVERS) \
		$(subst +define+,-D,$(LINT_ARGS_$*)) > $(LINT_DIR)/slang-$*.log 2>&1 \
		|| { cat $(LINT_DIR)/slang-$*.log; exit 1; }
	@grep -q '^Build succeeded: 0 errors, 0 warnings' $(LINT_DIR)/slang-$*.log \
		|| { cat $(LINT_DIR)/slang-$*.log; exit 1; }
	@echo "lint slang $*: clean"
