# ============================================================================
# coverage.mk : coverage figures from the counts of make test
# ============================================================================
COVERAGE_BUILD_LIST := large,small
COVERAGE_OUT        := $(OUT)/coverage
COVERAGE_TIMEOUT    ?= 600
COVERAGE_ARGS       ?=

.PHONY: coverage

# make test runs the counting suites, and this target only reads their counts
coverage:
	@$(PYTHON) dv/coverage/coverage_report.py --builds $(COVERAGE_BUILD_LIST) \
	  --test-out $(TEST_OUT) --out $(COVERAGE_OUT) $(COVERAGE_ARGS)
