CI_JOBS ?= 4

# every stage runs, test last so that its count closes the log
.PHONY: ci
ci:
	@status=0; \
	$(MAKE) --no-print-directory -j $(CI_JOBS) lint || { echo "ci: lint failed"; status=1; }; \
	$(MAKE) --no-print-directory elab || { echo "ci: elab failed"; status=1; }; \
	$(MAKE) --no-print-directory mutants || { echo "ci: mutants failed"; status=1; }; \
	$(MAKE) --no-print-directory test || status=1; \
	exit $$status
