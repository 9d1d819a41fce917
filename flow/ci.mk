CI_JOBS ?= $(shell nproc)

# every stage runs, and the coverage run, which runs every test once, comes last so that
# its test count closes the log
.PHONY: ci
ci:
	@status=0; start=$$(date +%s); \
	stage() { echo "ci: $$1 took $$(( $$(date +%s) - start )) s"; start=$$(date +%s); }; \
	$(MAKE) --no-print-directory -j $(CI_JOBS) lint || { echo "ci: lint failed"; status=1; }; stage lint; \
	$(MAKE) --no-print-directory elab || { echo "ci: elab failed"; status=1; }; stage elab; \
	$(MAKE) --no-print-directory -k -j $(CI_JOBS) formal-ci || { echo "ci: formal failed"; status=1; }; \
	stage formal; \
	$(MAKE) --no-print-directory mutants MUTANT_JOBS=$(CI_JOBS) || { echo "ci: mutants failed"; status=1; }; \
	stage mutants; \
	$(MAKE) --no-print-directory gls-rtl || { echo "ci: gls-rtl failed"; status=1; }; stage gls-rtl; \
	$(MAKE) --no-print-directory coverage TEST_JOBS=$(CI_JOBS) || status=1; stage coverage; \
	exit $$status
