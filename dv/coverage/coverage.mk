COVERAGE_DIR := build/coverage
COVERAGE_RUN ?= 1

.PHONY: coverage

# The suite is run once with every model built for line and user coverage, and the
# report runs even when a test fails, so that the figures are seen. COVERAGE_RUN=0
# reports on the data left by an earlier run with ALQ_COVERAGE=1.
coverage:
	@status=0; \
	if [[ "$(COVERAGE_RUN)" == 1 ]]; then \
	  rm -rf $(COVERAGE_DIR); \
	  mkdir -p $(COVERAGE_DIR); \
	  find build -name 'coverage_bank_*.yml' -not -path 'build/mutants/*' -delete; \
	  ALQ_COVERAGE=1 $(PYTHON) -m pytest $(PYTEST_ARGS) -o cache_dir=build/.pytest_cache dv/tests || status=1; \
	fi; \
	$(PYTHON) dv/coverage/report.py | tee $(COVERAGE_DIR)/summary.txt || status=1; \
	exit $$status
