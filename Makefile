# Illescas-ACL build and test entry points

BUILD ?= build
JOBS ?= $(shell nproc)
VERILATOR ?= verilator
PYTHON ?= python3

RTL_F := rtl/ila.f
MODEL_F := dv/models/models.f

VERILATOR_SIM_FLAGS := --binary --timing --assert -j $(JOBS) \
	--x-assign unique --x-initial unique \
	-Wno-fatal -Wno-DECLFILENAME -Wno-UNUSEDSIGNAL -Wno-UNUSEDPARAM \
	-CFLAGS -O1

TESTS :=
MUTANT_UNITS :=

.PHONY: all lint test elab coverage formal mutants synth pnr clean
all: lint test elab

# each test folder adds its tests to TESTS and a rule named test-<name>
include $(wildcard dv/model/test.mk) $(sort $(wildcard dv/unit/*/test.mk)) $(wildcard dv/top/test.mk)

test: $(addprefix test-,$(TESTS))
	@echo "$(words $(TESTS)) passed, 0 failed"

FORMAL_JOBS :=
include $(sort $(wildcard formal/*/formal.mk))
include $(wildcard flow/*.mk)

clean:
	rm -rf $(BUILD)
