ENCODER_TASKS := w16 w8 w4

FORMAL_JOBS += encoder
.PHONY: formal-encoder $(addprefix formal-encoder-,$(ENCODER_TASKS))

formal-encoder: $(addprefix formal-encoder-,$(ENCODER_TASKS))

formal-ci: $(addprefix formal-encoder-,$(ENCODER_TASKS))

$(addprefix formal-encoder-,$(ENCODER_TASKS)): formal-encoder-%:
	@mkdir -p $(BUILD)/formal
	@if sby -f -d $(BUILD)/formal/encoder_$* formal/encoder/encoder.sby $* \
	  > $(BUILD)/formal/encoder_$*.log 2>&1; then \
	  echo "PASS encoder $* ($$(sed -n 's/.*Elapsed clock time.*(\([0-9]*\)).*/\1/p' \
	  $(BUILD)/formal/encoder_$*.log) s)"; \
	else echo "FAIL encoder $* (log: $(BUILD)/formal/encoder_$*.log)"; \
	  tail -n 5 $(BUILD)/formal/encoder_$*.log; exit 1; fi
