# Illescas-ACL build and test entry points

BUILD ?= build
JOBS ?= $(shell nproc)
VERILATOR ?= verilator
PYTHON ?= python3

RTL_F := rtl/ila.f
MODEL_F := dv/models/models.f

# every warning fails the build, and the waivers with their reasons are in the two .vlt files
VERILATOR_SIM_FLAGS := --binary --timing --assert -j $(JOBS) \
	--x-assign unique --x-initial unique \
	flow/lint_waivers.vlt dv/sim_waivers.vlt \
	-CFLAGS -O1

TESTS :=
MUTANT_UNITS :=

.PHONY: all lint test elab coverage formal mutants synth pnr clean
all: lint test elab

# each test folder adds its tests to TESTS and a rule named test-<name>
include $(wildcard dv/model/test.mk) $(sort $(wildcard dv/unit/*/test.mk)) $(wildcard dv/top/test.mk)

# tests that fail today and are listed as known issues in the README
KNOWN_FAILING :=
TEST_JOBS ?= 4
RESULTS = $(BUILD)/results

# every test runs, each leaves a pass or fail mark, and the count closes the log
test:
	@rm -rf $(RESULTS)
	@$(MAKE) --no-print-directory -k -j $(TEST_JOBS) $(addprefix $(RESULTS)/,$(TESTS)) || true
	@pass=0; fail=0; known=""; failed=""; \
	for name in $(TESTS); do \
	  if [ "$$(cat $(RESULTS)/$$name 2>/dev/null)" = pass ]; then pass=$$((pass + 1)); \
	  elif echo " $(KNOWN_FAILING) " | grep -q " $$name "; then known="$$known $$name"; \
	  else fail=$$((fail + 1)); failed="$$failed $$name"; fi; \
	done; \
	[ -z "$$known" ] || echo "known failing (listed in the README):$$known"; \
	[ -z "$$failed" ] || echo "failed:$$failed"; \
	echo "$$pass passed, $$fail failed"; \
	[ $$fail -eq 0 ]

# A recipe line that names $(MAKE) runs even under make -n, so a dry run is caught here and
# leaves no mark rather than a pass for a test that never ran.
DRY_RUN = $(findstring n,$(firstword -$(MAKEFLAGS)))

$(RESULTS)/%:
	@mkdir -p $(RESULTS)
	@if [ -n "$(DRY_RUN)" ]; then echo "dry run, test-$* not run"; \
	elif $(MAKE) --no-print-directory test-$* > $(RESULTS)/$*.log 2>&1; then \
	  echo pass > $@; echo "PASS $*"; \
	else echo fail > $@; echo "FAIL $* (log: $(RESULTS)/$*.log)"; tail -n 15 $(RESULTS)/$*.log; fi

FORMAL_JOBS :=
include $(sort $(wildcard formal/*/formal.mk))
include $(wildcard flow/*.mk)

formal: $(addprefix formal-,$(FORMAL_JOBS))


# the top-level tests share one build, made before they start
$(addprefix $(RESULTS)/,$(filter top_%,$(TESTS))): $(TOP_SIM)

clean:
	rm -rf $(BUILD)
