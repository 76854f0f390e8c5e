# ============================================================================
# coverage.mk : coverage figures from the counts of make test
# ============================================================================
COVERAGE_BUILD_LIST := large,small
COVERAGE_TIMEOUT    ?= 600

.PHONY: coverage

coverage:
	@$(PYTHON) dv/coverage/coverage_report.py --builds $(COVERAGE_BUILD_LIST) \
	  --test-out $(TEST_OUT) --out $(OUT)/coverage
