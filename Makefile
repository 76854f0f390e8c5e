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
UNIT_SEEDS     ?= 1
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
.PHONY: help lint elab test sweep sweep-top sweep-unit model mutants mutants-ci versions clean

help:
	@echo "make lint        Verilator and slang on the large, small and proof builds, formatting"
	@echo "make elab        synthesis lint of the large, small and proof builds"
	@echo "make test        unit testbenches and top-level tests, with coverage counts"
	@echo "make sweep       random tests on seeds 1 to 10 (large, small) and 1 to 30 (proof),"
	@echo "                 unit testbenches on seeds 1 to 10"
	@echo "make formal      SymbiYosys proofs of dv/formal, in parallel"
	@echo "make coverage    line, branch and cover-bin figures from the counts of make test"
	@echo "make model       protocol models (outside CI)"
	@echo "make mutants     every row of $(MUTANT_TABLE)"
	@echo "make mutants-ci  rows of the units in CI_MUTANT_UNITS"
	@echo "make synth       synthesis and timing of the large and small builds (BUILD= for one)"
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
# The large and small builds' suites and the unit testbenches that join their
# coverage run in Verilator and leave the counts that make coverage reads. The
# rest runs in the simulator. With make -j the parts run side by side, so the
# long serial steps of one part (Verilator on the large build) overlap the others.
COVERAGE_UNITS := dv/coverage/units.list
TEST_PARTS     := unit_cov top_cov unit top_proof
TEST_OUT       := $(OUT)/test

test: $(addprefix test-,$(TEST_PARTS))
	@cat $(foreach part,$(TEST_PARTS),$(TEST_OUT)/$(part).summary) | awk \
	  '{ passed += $$1; failed += $$3 } \
	   END { printf "%d passed, %d failed\n", passed, failed; \
	         exit (failed != 0 || NR != $(words $(TEST_PARTS))) }'

# $(call run_part,part,command): the part's last count line goes to its
# .summary, with one failure added when the line is missing or the exit
# status says a failure that the line does not count
define run_part
@mkdir -p $(TEST_OUT)
($(2); echo $$? > $(TEST_OUT)/$(1).status) 2>&1 | tee $(TEST_OUT)/$(1).log
@awk -v status="$$(cat $(TEST_OUT)/$(1).status)" \
  '/^[0-9]+ passed, [0-9]+ failed$$/ { passed = $$1; failed = $$3; found = 1 } \
   END { if (!found || (status != 0 && failed == 0)) { \
           failed++; print "$(1): no count line, or exit status " status " with none failed: one failure added" } \
         printf "%d passed, %d failed\n", passed, failed > "$(TEST_OUT)/$(1).summary" }' \
  $(TEST_OUT)/$(1).log
endef

UNIT_RUN = $(PYTHON) scripts/run_unit_tests.py --jobs $(JOBS) --seeds $(UNIT_SEEDS) \
           --timeout $(UNIT_TIMEOUT)
TOP_RUN  = $(PYTHON) dv/scripts/run_tests.py --tests all --seeds 1 --jobs $(JOBS)

test-unit_cov:
	$(call run_part,unit_cov,$(UNIT_RUN) --sim verilator --coverage \
	  --only $(COVERAGE_UNITS) --out $(TEST_OUT)/unit_cov)

test-top_cov:
	$(call run_part,top_cov,$(TOP_RUN) --sim verilator --coverage \
	  --build $(COVERAGE_BUILD_LIST) --timeout $(COVERAGE_TIMEOUT) --out $(TEST_OUT)/top_cov)

test-unit:
	$(call run_part,unit,$(UNIT_RUN) --sim $(SIM) --except $(COVERAGE_UNITS) \
	  --out $(TEST_OUT)/unit)

test-top_proof:
	$(call run_part,top_proof,$(TOP_RUN) --sim $(SIM) --build proof --out $(TEST_OUT)/top_proof)

# Seed sweep, outside CI. SWEEP_SEEDS takes N for every build or build=N
# pairs for the builds to run (proof=2 runs the proof build alone).
SWEEP_SEEDS      ?= large=10,small=10,proof=30
SWEEP_TESTS      ?= all
SWEEP_TIMEOUT    ?= 600
SWEEP_ROUND      ?= 10
SWEEP_UNIT_SEEDS ?= 10

sweep: sweep-top sweep-unit

sweep-top:
	$(PYTHON) dv/scripts/run_tests.py --sweep --sim $(SIM) --tests $(SWEEP_TESTS) \
	  --seeds $(SWEEP_SEEDS) --round $(SWEEP_ROUND) --jobs $(JOBS) \
	  --timeout $(SWEEP_TIMEOUT) --out $(OUT)/sweep

sweep-unit: UNIT_SEEDS = $(SWEEP_UNIT_SEEDS)
sweep-unit:
	$(UNIT_RUN) --sim verilator --only $(COVERAGE_UNITS) --out $(OUT)/sweep/unit_cov
	$(UNIT_RUN) --sim $(SIM) --except $(COVERAGE_UNITS) --out $(OUT)/sweep/unit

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
MUTANT_RUN = $(PYTHON) scripts/run_mutants.py --table $(MUTANT_TABLE) --jobs $(JOBS) \
             --sim $(SIM) --timeout $(MUTANT_TIMEOUT)

mutants:
	$(MUTANT_RUN) --out $(OUT)/mutants

mutants-ci:
	$(MUTANT_RUN) --out $(OUT)/mutants_ci --units $(CI_MUTANT_UNITS)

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
