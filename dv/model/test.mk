TESTS += model

.PHONY: test-model
test-model:
	$(PYTHON) -m unittest discover -s dv/model
