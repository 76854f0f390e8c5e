# ============================================================================
# Makefile : lint, elaboration, tests and mutants of the slice
# ============================================================================

TOP            := bhn_top
OUT            ?= build
PYTHON         ?= python3
VERILATOR      ?= verilator
SLANG          ?= slang
VERIBLE_FORMAT ?= verible-verilog-format
JOBS           ?= $(shell nproc)
UNIT_SEEDS     ?= 3
UNIT_TIMEOUT   ?= 300
MUTANT_TIMEOUT ?= 1500

LINT_BUILDS    := large small proof proof_fmt1
ELAB_BUILDS    := large small proof
MACRO_FILES    := $(sort $(wildcard rtl/macros/*.v))
CHECKER_FILES  := $(sort $(wildcard rtl/checkers/*.sv))
WAIVERS        := rtl/lint/verilator.vlt
MUTANT_TABLE   := dv/mutants/mutants.tsv

# Units whose mutants run in CI, added as each unit's own tests pass
CI_MUTANT_UNITS := front,tracker,pipe,data,tx,dma

include tools/tools.mk
include tools/synth.mk
include dv/formal/formal.mk
include dv/coverage/coverage.mk
include tools/pnr.mk
include tools/equiv.mk
include tools/gatesim.mk

.DEFAULT_GOAL := help
.PHONY: help lint elab test sweep model mutants mutants-ci versions clean

help:
	@echo "make lint        Verilator and slang on the large, small and proof builds, formatting"
	@echo "make elab        synthesis lint of the large and small builds"
	@echo "make test        unit testbenches and top-level tests, with coverage counts"
	@echo "make sweep       random tests on seeds 1 to 10 (large, small) and 1 to 30 (proof)"
	@echo "make formal      SymbiYosys proofs of dv/formal, in parallel"
	@echo "make coverage    line, branch and cover-bin figures from the counts of make test"
	@echo "make model       protocol models (outside CI)"
	@echo "make mutants     every row of $(MUTANT_TABLE)"
	@echo "make mutants-ci  rows of the units in CI_MUTANT_UNITS"
	@echo "make pnr         layout of the large and small builds (BUILD=large or small for one)"
	@echo "make equiv       equivalence of the routed netlists with the RTL (BUILD= for one)"
	@echo "make gatesim     top-level tests on the small build's netlist"
	@echo "make versions    tool versions"
	@echo "make clean       remove $(OUT)/"

# ============================================================================
# Lint
# ============================================================================
# The proof build is linted with both sharer formats. Verilator takes the last
# of two -G values and slang the first, so the override sits on the side each
# one reads.
LINT_LIST_large       := -f rtl/build_large.f
LINT_LIST_small       := -f rtl/build_small.f
LINT_LIST_proof       := -f rtl/build_proof.f
VLT_LIST_proof_fmt1   := -f rtl/build_proof.f -GSHARER_FMT=1
SLANG_LIST_proof_fmt1 := -GSHARER_FMT=1 -f rtl/build_proof.f

VLT_LIST   = $(or $(VLT_LIST_$(1)),$(LINT_LIST_$(1)))
SLANG_LIST = $(or $(SLANG_LIST_$(1)),$(LINT_LIST_$(1)))

VERILATOR_LINT := $(VERILATOR) --lint-only -Wall --top-module $(TOP)
SLANG_LINT     := $(SLANG) --top $(TOP) -Wextra -Werror --error-limit 0 -q

lint: $(addprefix lint-verilator-,$(LINT_BUILDS)) \
      $(addprefix lint-slang-,$(LINT_BUILDS)) lint-format
	@echo "lint: pass ($(LINT_BUILDS), formatting)"

lint-verilator-%:
	$(VERILATOR_LINT) $(WAIVERS) $(call VLT_LIST,$*) $(MACRO_FILES) $(CHECKER_FILES)

lint-slang-%:
	$(SLANG_LINT) $(call SLANG_LIST,$*) $(MACRO_FILES) $(CHECKER_FILES)

# Every RTL, macro model and checker file must be left unchanged by the
# formatter with its default style.
FORMAT_FILES := $(sort $(wildcard rtl/*.v)) $(MACRO_FILES) $(CHECKER_FILES)

lint-format:
	@$(VERIBLE_FORMAT) --version > /dev/null
	@failed=0; \
	for file in $(FORMAT_FILES); do \
	  $(VERIBLE_FORMAT) --verify $$file > /dev/null 2>&1 || \
	    { echo "lint-format: $$file differs from the formatter's output"; failed=1; }; \
	done; \
	test $$failed = 0 && echo "lint-format: $(words $(FORMAT_FILES)) files formatted"

# ============================================================================
# Synthesis lint
# ============================================================================
elab: $(addprefix elab-,$(ELAB_BUILDS))
	@echo "elab: pass ($(ELAB_BUILDS))"

elab-%:
	@mkdir -p $(OUT)/elab
	$(PYTHON) $(call SYNTH_LINT_CHECK,$(OUT)/elab/$*) --name "elab $*" -- \
	  $(call SYNTH_LINT_CMD,$*,$(OUT)/elab/$*)

# ============================================================================
# Tests
# ============================================================================
# Every test runs once. The large and small builds' suites and the unit
# testbenches that join their coverage run in Verilator and leave the counts
# that make coverage reads. The proof build's suite and the other unit
# testbenches run in the simulator. Each part writes one "N passed, N failed"
# line, or a failure if it printed none, and the total decides. With make -j
# the parts run side by side, so the long serial steps of one part (Verilator
# on the large build, the largest unit testbench's compile) overlap the others.
COVERAGE_UNITS := dv/coverage/units.list
TEST_PARTS     := unit_cov top_cov unit top_proof
TEST_OUT       := $(OUT)/test

test: $(addprefix test-,$(TEST_PARTS))
	@cat $(foreach part,$(TEST_PARTS),$(TEST_OUT)/$(part).summary) | awk \
	  '{ passed += $$1; failed += $$3 } \
	   END { printf "%d passed, %d failed\n", passed, failed; \
	         exit (failed != 0 || NR != $(words $(TEST_PARTS))) }'

# $(call run_part,part,command)
define run_part
@mkdir -p $(TEST_OUT)
($(2); echo $$? > $(TEST_OUT)/$(1).status) 2>&1 | tee $(TEST_OUT)/$(1).log
@$(call summarize,$(TEST_OUT)/$(1))
endef

test-unit_cov:
	$(call run_part,unit_cov,$(PYTHON) scripts/run_unit_tests.py --sim verilator --coverage \
	  --only $(COVERAGE_UNITS) --out $(TEST_OUT)/unit_cov --jobs $(JOBS) \
	  --seeds $(UNIT_SEEDS) --timeout $(UNIT_TIMEOUT))

test-top_cov:
	$(call run_part,top_cov,$(PYTHON) dv/scripts/run_tests.py --sim verilator --coverage \
	  --build $(COVERAGE_BUILD_LIST) --tests all --jobs $(JOBS) \
	  --timeout $(COVERAGE_TIMEOUT) --out $(TEST_OUT)/top_cov)

test-unit:
	$(call run_part,unit,$(PYTHON) scripts/run_unit_tests.py --sim $(SIM) \
	  --except $(COVERAGE_UNITS) --out $(TEST_OUT)/unit --jobs $(JOBS) \
	  --seeds $(UNIT_SEEDS) --timeout $(UNIT_TIMEOUT))

test-top_proof:
	$(call run_part,top_proof,$(PYTHON) dv/scripts/run_tests.py --sim $(SIM) \
	  --build proof --tests all --jobs $(JOBS) --out $(TEST_OUT)/top_proof)

# Seed sweep, outside CI. Every random test (seeds=all) runs on seeds 1 to N,
# the large and small builds in Verilator on one testbench build each without
# coverage counting, and the proof build in the simulator. SWEEP_TESTS narrows
# the tests, and SWEEP_SEEDS takes N or build=N pairs. Each part keeps its own
# log and status, and the summary counts the run lines of both logs by build.
SWEEP_SEEDS   ?= large=10,small=10,proof=30
SWEEP_TESTS   ?= all
SWEEP_TIMEOUT ?= 600
SWEEP_ROUND   ?= 10
SWEEP_OUT     := $(OUT)/sweep
SWEEP_PARTS   := verilator proof
SWEEP_RUN     := $(PYTHON) dv/scripts/run_tests.py --random-only --tests $(SWEEP_TESTS) \
                 --jobs $(JOBS) --timeout $(SWEEP_TIMEOUT)

.NOTPARALLEL: sweep

sweep: $(addprefix sweep-,$(SWEEP_PARTS))
	@$(call sweep_summary) | tee $(SWEEP_OUT)/summary.txt; \
	exit $$(tail -n 1 $(SWEEP_OUT)/summary.txt | grep -c FAIL)

sweep-verilator:
	$(call sweep_start,verilator)
	@if $(call sweep_has_tests,large small); then \
	  ($(SWEEP_RUN) --sim verilator --build large,small --seeds $(SWEEP_SEEDS) \
	     --out $(SWEEP_OUT)/verilator; \
	   echo $$? >> $(SWEEP_OUT)/verilator.status) 2>&1 | tee $(SWEEP_OUT)/verilator.log; \
	else \
	  $(call sweep_none,verilator,large and small builds); \
	fi
	@date +%s > $(SWEEP_OUT)/verilator.end

# The simulator compiles the testbench for each run, so the proof build's
# seeds run in rounds of SWEEP_ROUND (1 to 10 of every test, then 11 to 20 and
# so on). A sweep stopped early has then covered every test on fewer seeds.
# The first round takes --seeds, which adds a test's extra_seeds.
sweep-proof:
	$(call sweep_start,proof)
	@if $(call sweep_has_tests,proof); then \
	  seeds=$$(echo $(SWEEP_SEEDS) | tr , '\n' | awk -F= '$$1 == "proof" || NF == 1 { print $$NF }'); \
	  case "$$seeds" in ''|*[!0-9]*) \
	    echo "SWEEP_SEEDS=$(SWEEP_SEEDS) gives no seed count for the proof build" | \
	      tee $(SWEEP_OUT)/proof.log; \
	    echo 1 >> $(SWEEP_OUT)/proof.status; seeds=0;; \
	  esac; \
	  first=1; \
	  while [ $$first -le $$seeds ]; do \
	    last=$$((first + $(SWEEP_ROUND) - 1)); \
	    [ $$last -le $$seeds ] || last=$$seeds; \
	    if [ $$first = 1 ]; then select="--seeds $$last"; \
	    else select="--seed-list $$(seq -s , $$first $$last)"; fi; \
	    ($(SWEEP_RUN) --sim $(SIM) --build proof $$select --out $(SWEEP_OUT)/proof; \
	     echo $$? >> $(SWEEP_OUT)/proof.status) 2>&1 | tee -a $(SWEEP_OUT)/proof.log; \
	    first=$$((last + 1)); \
	  done; \
	else \
	  $(call sweep_none,proof,proof build); \
	fi
	@date +%s > $(SWEEP_OUT)/proof.end

# $(call sweep_start,part)
define sweep_start
@rm -rf $(SWEEP_OUT)/$(1) $(SWEEP_OUT)/$(1).*
@mkdir -p $(SWEEP_OUT)
@date +%s > $(SWEEP_OUT)/$(1).start
endef

# $(call sweep_none,part,builds): a part with no test to run counts none
define sweep_none
echo "no random test of $(SWEEP_TESTS) runs on the $(2)" | tee $(SWEEP_OUT)/$(1).log; \
echo "0 passed, 0 failed" >> $(SWEEP_OUT)/$(1).log; \
echo 0 > $(SWEEP_OUT)/$(1).status
endef

# $(call sweep_has_tests,builds): true when a listed random test of
# SWEEP_TESTS runs on one of the builds. A part without one is not run, and a
# sweep with no run at all fails.
define sweep_has_tests
awk -v tests=$(SWEEP_TESTS) -v builds="$(1)" \
  'BEGIN { split(tests, wanted, ","); for (i in wanted) want[wanted[i]] = 1; \
           split(builds, part, " "); for (i in part) ours[part[i]] = 1 } \
   { sub(/#.*/, "") } \
   NF >= 3 { random = 0; \
             for (i = 3; i <= NF; i++) if ($$i == "seeds=all") random = 1; \
             if (!random || (tests != "all" && !($$1 in want))) next; \
             count = split($$2, listed, ","); \
             for (i = 1; i <= count; i++) if (listed[i] in ours) found = 1 } \
   END { exit !found }' dv/tests/tests.list
endef

# Counts by part and by build from the PASS, FAIL and KNOWN lines, checked
# against each part's own count line and exit status. A part whose line is
# missing, disagrees with its runs or exits non-zero with no failed run adds
# one failure. The last line says PASS or FAIL.
define sweep_summary
for part in $(SWEEP_PARTS); do \
  status=$$(awk '$$1 != 0 { bad = $$1 } END { print (NR == 0 ? "missing" : bad == "" ? 0 : bad) }' \
           $(SWEEP_OUT)/$$part.status 2>/dev/null || echo missing); \
  seconds=unfinished; \
  if [ -s $(SWEEP_OUT)/$$part.start ] && [ -s $(SWEEP_OUT)/$$part.end ]; then \
    seconds="$$(( $$(cat $(SWEEP_OUT)/$$part.end) - $$(cat $(SWEEP_OUT)/$$part.start) )) s"; \
  fi; \
  echo "$$part $(SWEEP_OUT)/$$part.log $$status $$seconds"; \
done | awk \
  'function add(build, state, count) { builds[build] = 1; runs[build, state] += count; \
                                       parts[part, state] += count } \
   { part = $$1; logfile = $$2; status = $$3; order[++partcount] = part; \
     seconds[part] = $$4 ($$5 == "" ? "" : " " $$5); \
     said = 0; saidpassed = 0; saidfailed = 0; \
     while ((getline line < logfile) > 0) { \
       fieldcount = split(line, field, " "); \
       if (field[1] ~ /^(PASS|FAIL|KNOWN)$$/ && field[4] == "seed") { \
         add(field[3], field[1], 1); \
         if (field[1] != "PASS") listed[++listcount] = sprintf("%-5s %s %s seed %s", \
           field[1], field[2], field[3], field[5]); \
       } else if (field[1] == "FAIL" && field[2] == "build") { \
         sub(/:$$/, "", field[3]); add(field[3], "FAIL", field[4]); \
         listed[++listcount] = sprintf("FAIL  build %s: %s runs not run, no testbench", \
           field[3], field[4]); \
       } else if (line ~ /^[0-9]+ passed, [0-9]+ failed$$/) { \
         said++; saidpassed += field[1]; saidfailed += field[3]; \
       } \
     } \
     close(logfile); \
     problem = ""; \
     if (said == 0) problem = "no N passed, N failed line"; \
     else if (saidpassed != parts[part, "PASS"] + 0 || saidfailed != parts[part, "FAIL"] + 0) \
       problem = sprintf("its count lines (%d passed, %d failed) disagree with its run lines", \
                         saidpassed, saidfailed); \
     else if (status != "0" && saidfailed == 0) problem = "exit status " status " with no failed run"; \
     if (problem != "") { parts[part, "FAIL"]++; unparsed++; \
       listed[++listcount] = sprintf("FAIL  part %s: %s, counted as one failure", part, problem) } } \
   END { for (i = 1; i <= partcount; i++) { part = order[i]; \
           printf "sweep %-9s %5d passed, %3d failed, %3d known issues, %s\n", part, \
             parts[part, "PASS"], parts[part, "FAIL"], parts[part, "KNOWN"], seconds[part] } \
         split("large small proof", names, " "); \
         for (i = 1; i <= 3; i++) if (names[i] in builds) \
           printf "build %-9s %5d passed, %3d failed, %3d known issues\n", names[i], \
             runs[names[i], "PASS"], runs[names[i], "FAIL"], runs[names[i], "KNOWN"]; \
         for (i = 1; i <= listcount; i++) print listed[i] | "sort -k2,2 -k3,3 -k5,5n"; \
         close("sort -k2,2 -k3,3 -k5,5n"); \
         for (build in builds) { passed += runs[build, "PASS"]; failed += runs[build, "FAIL"]; \
                                 known += runs[build, "KNOWN"] } \
         failed += unparsed; \
         total = passed + failed + known; \
         verdict = (failed == 0 && total > 0) ? "PASS" : "FAIL"; \
         printf "sweep total: %d runs, %d passed, %d failed, %d known issues: %s\n", \
           total, passed, failed, known, verdict }'
endef

# $(call summarize,part): the last count line of the part's log, with one
# failure added where the line is missing or the exit status disagrees
define summarize
count=$$(grep -E '^[0-9]+ passed, [0-9]+ failed$$' $(1).log | tail -n 1); \
status=$$(cat $(1).status 2>/dev/null || echo missing); \
if [ -z "$$count" ]; then \
  echo "$(1).log: no 'N passed, N failed' line, counted as one failure"; \
  count="0 passed, 1 failed"; \
elif [ "$$status" != 0 ] && [ "$${count#* passed, }" = "0 failed" ]; then \
  echo "$(1): exit status $$status with no failed test, counted as one failure"; \
  count="$${count%% passed,*} passed, 1 failed"; \
fi; \
echo "$$count" > $(1).summary
endef

# ============================================================================
# Protocol models
# ============================================================================
ifneq ($(wildcard model/model.mk),)
include model/model.mk
else
model:
	@echo "model: model/model.mk is missing" >&2; exit 1
endif

# ============================================================================
# Mutants
# ============================================================================
mutants:
	$(PYTHON) scripts/run_mutants.py --table $(MUTANT_TABLE) \
	  --out $(OUT)/mutants --jobs $(JOBS) --sim $(SIM) --timeout $(MUTANT_TIMEOUT)

mutants-ci:
ifeq ($(strip $(CI_MUTANT_UNITS)),)
	@echo "mutants-ci: no unit has joined CI yet, no mutant run"
else
	$(PYTHON) scripts/run_mutants.py --table $(MUTANT_TABLE) \
	  --out $(OUT)/mutants_ci --jobs $(JOBS) --sim $(SIM) --timeout $(MUTANT_TIMEOUT) \
	  --units $(CI_MUTANT_UNITS)
endif

# ============================================================================
# Housekeeping
# ============================================================================
versions:
	@$(VERILATOR) --version
	@$(SLANG) --version
	@$(VERIBLE_FORMAT) --version | head -n 1
	@$(TOOL_VERSIONS)
	@$(PYTHON) --version

clean:
	rm -rf $(OUT)
