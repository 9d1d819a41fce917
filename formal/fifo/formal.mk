FIFO_TASKS := d1 d2 d3 d4 d16

FORMAL_JOBS += fifo
.PHONY: formal-fifo $(addprefix formal-fifo-,$(FIFO_TASKS))

formal-fifo: $(addprefix formal-fifo-,$(FIFO_TASKS))

formal-ci: $(addprefix formal-fifo-,$(FIFO_TASKS))

$(addprefix formal-fifo-,$(FIFO_TASKS)): formal-fifo-%:
	@mkdir -p $(BUILD)/formal
	@if sby -f -d $(BUILD)/formal/fifo_$* formal/fifo/fifo.sby $* \
	  > $(BUILD)/formal/fifo_$*.log 2>&1; then \
	  echo "PASS fifo $* ($$(sed -n 's/.*Elapsed clock time.*(\([0-9]*\)).*/\1/p' \
	  $(BUILD)/formal/fifo_$*.log) s)"; \
	else echo "FAIL fifo $* (log: $(BUILD)/formal/fifo_$*.log)"; \
	  tail -n 5 $(BUILD)/formal/fifo_$*.log; exit 1; fi
