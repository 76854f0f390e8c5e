# ============================================================================
# coverage.mk : line, branch and cover-bin coverage in Verilator
# ============================================================================

COVERAGE_BUILDS   := large small
COVERAGE_OUT      := $(OUT)/coverage
COVERAGE_TIMEOUT  ?= 600
COVERAGE_ARGS     ?=
COVERAGE_REPORT   := dv/coverage/coverage_report.py

.PHONY: coverage coverage-runs coverage-unit coverage-top

# Each part keeps its exit status, so that both builds are reported even when
# a run failed, and the figures and statuses together decide.
coverage: coverage-runs
	@status=0; \
	for build in $(COVERAGE_BUILDS); do \
	  $(PYTHON) $(COVERAGE_REPORT) --build $$build $(COVERAGE_ARGS) \
	    --top $(COVERAGE_OUT)/top/cov --unit $(COVERAGE_OUT)/unit/cov \
	    --out $(COVERAGE_OUT)/$$build \
	    --list-missed $(COVERAGE_OUT)/$$build/missed.txt || status=1; \
	done; \
	for part in unit top; do \
	  if [ "$$(cat $(COVERAGE_OUT)/$$part.status 2>/dev/null)" != 0 ]; then \
	    echo "coverage: $$(tail -n 1 $(COVERAGE_OUT)/$$part.log) in the $$part runs"; \
	    status=1; \
	  fi; \
	done; \
	if [ $$status = 0 ]; then echo "coverage: pass"; else echo "coverage: FAIL"; fi; \
	exit $$status

# The unit builds run beside the top-level builds, whose largest source file
# compiles alone near the end.
coverage-runs:
	@$(MAKE) --no-print-directory -j2 coverage-unit coverage-top

coverage-unit:
	@mkdir -p $(COVERAGE_OUT)
	($(PYTHON) scripts/run_unit_tests.py --sim verilator --coverage \
	  --only dv/coverage/units.list --out $(COVERAGE_OUT)/unit --jobs $(JOBS) \
	  --seeds $(UNIT_SEEDS) \
	  --timeout $(COVERAGE_TIMEOUT); \
	  echo $$? > $(COVERAGE_OUT)/unit.status) 2>&1 | tee $(COVERAGE_OUT)/unit.log

coverage-top:
	@mkdir -p $(COVERAGE_OUT)
	($(PYTHON) dv/scripts/run_tests.py --sim verilator --coverage \
	  --build large,small --tests all \
	  --jobs $(JOBS) --timeout $(COVERAGE_TIMEOUT) --out $(COVERAGE_OUT)/top; \
	  echo $$? > $(COVERAGE_OUT)/top.status) 2>&1 | tee $(COVERAGE_OUT)/top.log
