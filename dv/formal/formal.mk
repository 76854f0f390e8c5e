# ============================================================================
# formal.mk : SymbiYosys proofs under dv/formal
# ============================================================================
# Every folder dv/formal/<name>/ that holds <name>.sby is one proof. Each proof
# writes one result line, and the summary fails unless every line says PASS.

FORMAL_DIR     := dv/formal
FORMAL_OUT     := $(OUT)/formal
FORMAL_JOBS    ?= $(JOBS)
FORMAL_TIMEOUT ?= 1800
FORMAL_FOUND   := $(sort $(foreach folder,$(wildcard $(FORMAL_DIR)/*/), \
                    $(if $(wildcard $(folder)$(notdir $(patsubst %/,%,$(folder))).sby), \
                      $(notdir $(patsubst %/,%,$(folder))))))

# The time-out is wall-clock time. Beside the other CI steps the longest
# proof (conflict_arb, about 160 s alone) ran past 600 s, so the limit leaves
# room for a loaded machine.

# Proofs left out of the run, each with its reason.
FORMAL_LEFT_OUT :=
FORMAL_PROOFS  := $(filter-out $(FORMAL_LEFT_OUT),$(FORMAL_FOUND))

.PHONY: formal formal-all

# The proofs run in a sub-make, so they are parallel without a -j on the
# command line.
formal:
	@rm -rf $(FORMAL_OUT)
	@mkdir -p $(FORMAL_OUT)
	@$(MAKE) --no-print-directory -j$(FORMAL_JOBS) formal-all
	@echo "proof                    status reach                                  wall"
	@cat $(foreach proof,$(FORMAL_PROOFS),$(FORMAL_OUT)/$(proof).result) 2>/dev/null; \
	passed=$$(cat $(FORMAL_OUT)/*.result 2>/dev/null | awk '$$2 == "PASS"' | wc -l); \
	echo "formal: $$passed of $(words $(FORMAL_PROOFS)) proofs passed, left out: $(FORMAL_LEFT_OUT)"; \
	test -n "$(FORMAL_PROOFS)" && test "$$passed" -eq $(words $(FORMAL_PROOFS))

formal-all: $(addprefix formal-,$(FORMAL_PROOFS))

# A failed proof still ends its job with status 0, so the others finish and
# the summary counts it.
formal-%:
	@$(PYTHON) $(FORMAL_DIR)/run_proof.py --sby $(FORMAL_DIR)/$*/$*.sby \
	  --out $(FORMAL_OUT)/$* --timeout $(FORMAL_TIMEOUT) \
	  --result $(FORMAL_OUT)/$*.result > /dev/null || true
