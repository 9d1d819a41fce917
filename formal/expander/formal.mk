FORMAL_JOBS += expander
formal-expander:
	mkdir -p $(BUILD)/formal
	sby -f --sequential --prefix $(BUILD)/formal/expander formal/expander/expander.sby
