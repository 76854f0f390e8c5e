# ============================================================================
# coverage.mk : coverage figures from the counts of make test
# ============================================================================

COVERAGE_BUILDS   := large small
COVERAGE_OUT      := $(OUT)/coverage
COVERAGE_TIMEOUT  ?= 600
COVERAGE_ARGS     ?=
COVERAGE_REPORT   := dv/coverage/coverage_report.py
COVERAGE_PARTS    := unit_cov top_cov

comma             := ,
empty             :=
space             := $(empty) $(empty)
COVERAGE_BUILD_LIST := $(subst $(space),$(comma),$(COVERAGE_BUILDS))

.PHONY: coverage

# make test runs the counting suites, and this target only reads their
# counts. Without them it fails rather than run the suites a second time.
# Both builds are reported even when a part failed, and the figures and the
# parts' statuses together decide.
coverage:
	@status=0; missing=0; \
	for part in $(COVERAGE_PARTS); do \
	  if [ ! -d $(TEST_OUT)/$$part/cov ]; then \
	    echo "coverage: no counts in $(TEST_OUT)/$$part/cov, run make test first"; \
	    status=1; missing=1; \
	  elif [ "$$(cat $(TEST_OUT)/$$part.status 2>/dev/null)" != 0 ]; then \
	    echo "coverage: $$(tail -n 1 $(TEST_OUT)/$$part.log) in the $$part part of make test"; \
	    status=1; \
	  fi; \
	done; \
	if [ $$missing = 0 ]; then \
	  for build in $(COVERAGE_BUILDS); do \
	    $(PYTHON) $(COVERAGE_REPORT) --build $$build $(COVERAGE_ARGS) \
	      --top $(TEST_OUT)/top_cov/cov --unit $(TEST_OUT)/unit_cov/cov \
	      --out $(COVERAGE_OUT)/$$build \
	      --list-missed $(COVERAGE_OUT)/$$build/missed.txt || status=1; \
	  done; \
	fi; \
	if [ $$status = 0 ]; then echo "coverage: pass"; else echo "coverage: FAIL"; fi; \
	exit $$status
