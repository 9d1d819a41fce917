ORDERING_TASKS := order atomic spacing cover

# CI checks atomicity to the shorter bound, the full bound runs in make formal
ORDERING_CI_TASKS := order atomic_short spacing cover

FORMAL_JOBS += ordering
.PHONY: formal-ordering formal-ci $(addprefix formal-ordering-,$(ORDERING_TASKS) atomic_short)

formal-ordering: $(addprefix formal-ordering-,$(ORDERING_TASKS))

formal-ci: $(addprefix formal-ordering-,$(ORDERING_CI_TASKS))

$(addprefix formal-ordering-,$(ORDERING_TASKS) atomic_short): formal-ordering-%:
	@mkdir -p $(BUILD)/formal
	@if sby -f -d $(BUILD)/formal/ordering_$* formal/ordering/ordering.sby $* \
	  > $(BUILD)/formal/ordering_$*.log 2>&1; then \
	  echo "PASS ordering $* ($$(sed -n 's/.*Elapsed clock time.*(\([0-9]*\)).*/\1/p' \
	  $(BUILD)/formal/ordering_$*.log) s)"; \
	else echo "FAIL ordering $* (log: $(BUILD)/formal/ordering_$*.log)"; \
	  tail -n 5 $(BUILD)/formal/ordering_$*.log; exit 1; fi
