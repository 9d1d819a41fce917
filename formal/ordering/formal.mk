FORMAL_JOBS += ordering

formal-ordering:
	mkdir -p $(BUILD)/formal
	sby -f -d $(BUILD)/formal/ordering_order formal/ordering/ordering.sby order
	sby -f -d $(BUILD)/formal/ordering_atomic formal/ordering/ordering.sby atomic
	sby -f -d $(BUILD)/formal/ordering_spacing formal/ordering/ordering.sby spacing
	sby -f -d $(BUILD)/formal/ordering_cover formal/ordering/ordering.sby cover
