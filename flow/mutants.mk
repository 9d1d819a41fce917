MUTANT_DIR := $(BUILD)/mutants
MUTANT_JOBS ?= 4
# A mutant that hangs the design is caught by the testbench's cycle watchdog, so the wall-clock
# limit of a row only guards against a stuck run.
MUTANT_TIMEOUT ?= 1800

# A mutant tree compiles one object per generated file, so that ccache reuses every object that
# a fault leaves unchanged. Every signal is kept public because a fault that makes Verilator drop
# or add a signal would otherwise change the model's header, which every object includes. The
# unit models compile at -O0, because their builds cost far more than their runs, and the
# top-level model keeps -O1 for its longer runs.
# A fault can make a comparison constant or two case items overlap, which Verilator reports.
# Those rules are off in fault builds only, so that such a row still runs against its test.
FAULT_BUILD_WAIVERS := -Wno-UNSIGNED -Wno-CMPCONST -Wno-CASEOVERLAP

ifeq ($(MUTANT_BUILD),1)
VERILATOR_SIM_FLAGS += --output-groups 0 --public-flat-rw -CFLAGS -O0 $(FAULT_BUILD_WAIVERS)
$(TOP_SIM): VERILATOR_SIM_FLAGS += -CFLAGS -O1
endif

# units whose own test passes, so their share of the mutants runs in CI
MUTANT_UNITS += range_encoder key_builder search_arbiter match_resolver action_result \
	rule_expander update_engine cmd_if reg_block

.PHONY: mutants mutants-draw mutants-prune faults-top
mutants:
	$(PYTHON) flow/mutants.py run --units "$(MUTANT_UNITS)" --build $(MUTANT_DIR) \
		--jobs $(MUTANT_JOBS) --timeout $(MUTANT_TIMEOUT)

mutants-draw:
	$(PYTHON) flow/mutants.py draw --build $(MUTANT_DIR)

mutants-prune:
	$(PYTHON) flow/mutants.py prune --build $(MUTANT_DIR)

# hand-planted faults that the top-level tests must catch, outside CI
faults-top:
	$(PYTHON) flow/mutants.py run --table dv/top/faults.tsv --waivers dv/top/faults_waivers.tsv \
		--build $(BUILD)/faults/top --jobs $(MUTANT_JOBS) --timeout $(MUTANT_TIMEOUT)
