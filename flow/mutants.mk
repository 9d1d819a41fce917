MUTANT_DIR := $(BUILD)/mutants
MUTANT_JOBS ?= 4
# The update engine's test takes about 8 minutes alone and past 10 on a loaded or 2-core machine.
# A mutant that hangs the design is caught by the testbench's cycle watchdog, so the wall-clock
# limit only guards against a stuck run.
MUTANT_TIMEOUT ?= 1800

# units whose own test passes, so their share of the mutants runs in CI
MUTANT_UNITS += range_encoder key_builder search_arbiter match_resolver action_result \
	rule_expander update_engine cmd_if reg_block

.PHONY: mutants mutants-draw mutants-prune
mutants:
	$(PYTHON) flow/mutants.py run --units "$(MUTANT_UNITS)" --build $(MUTANT_DIR) \
		--jobs $(MUTANT_JOBS) --timeout $(MUTANT_TIMEOUT)

mutants-draw:
	$(PYTHON) flow/mutants.py draw --build $(MUTANT_DIR)

mutants-prune:
	$(PYTHON) flow/mutants.py prune --build $(MUTANT_DIR)
