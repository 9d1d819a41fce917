COVERAGE ?= 0
COVERAGE_BUILD = $(BUILD)/coverage
COVERAGE_MIN ?= 90
COVERAGE_EXCLUSIONS := flow/coverage_exclusions.tsv
COVERAGE_SOURCES := dv/cover/ila_cover_file.cpp $(sort $(wildcard dv/cover/*.sv))

# tests that run no RTL and so leave no coverage data
COVERAGE_NO_RTL := model

# a coverage build instruments every test and names its data file after the test
ifeq ($(COVERAGE),1)
VERILATOR_SIM_FLAGS += --coverage-line --coverage-user -Idv/cover $(COVERAGE_SOURCES)
export ILA_COVERAGE_DIR = $(abspath $(BUILD))/data
export ILA_COVERAGE_TEST = $(MAKECMDGOALS)
endif

.PHONY: coverage coverage-report

# one instrumented run of every test, then the report, so CI runs no test twice
coverage:
	@rm -rf $(COVERAGE_BUILD)/data
	@mkdir -p $(COVERAGE_BUILD)/data
	@status=0; \
	$(MAKE) --no-print-directory test COVERAGE=1 BUILD=$(COVERAGE_BUILD) || status=1; \
	$(MAKE) --no-print-directory coverage-report || status=1; \
	exit $$status

coverage-report:
	$(PYTHON) flow/coverage.py --build $(COVERAGE_BUILD) --min $(COVERAGE_MIN) \
		--exclusions $(COVERAGE_EXCLUSIONS) --no-rtl "$(COVERAGE_NO_RTL)"
