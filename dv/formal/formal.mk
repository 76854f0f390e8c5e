# ============================================================================
# formal.mk : SymbiYosys proofs under dv/formal
# ============================================================================
# Every folder dv/formal/<name>/ that holds <name>.sby is one proof.
FORMAL_DIR      := dv/formal
FORMAL_OUT      := $(OUT)/formal
FORMAL_JOBS     ?= $(JOBS)
FORMAL_TIMEOUT  ?= 1800
FORMAL_FOUND    := $(patsubst $(FORMAL_DIR)/%/,%,$(sort $(dir $(wildcard $(FORMAL_DIR)/*/*.sby))))
FORMAL_FOUND    := $(foreach proof,$(FORMAL_FOUND),$(if $(wildcard $(FORMAL_DIR)/$(proof)/$(proof).sby),$(proof)))

# Proofs left out of the run, each with its reason
FORMAL_LEFT_OUT :=
FORMAL_PROOFS   := $(filter-out $(FORMAL_LEFT_OUT),$(FORMAL_FOUND))

.PHONY: formal formal-all

# The proofs run in a sub-make, so they are parallel without a -j on the
# command line
formal:
	@rm -rf $(FORMAL_OUT)
	@mkdir -p $(FORMAL_OUT)
	@$(MAKE) --no-print-directory -j$(FORMAL_JOBS) formal-all
	@echo "proof                    status reach                                 wall"
	@cat $(foreach proof,$(FORMAL_PROOFS),$(FORMAL_OUT)/$(proof).result) 2>/dev/null; \
	passed=$$(cat $(FORMAL_OUT)/*.result 2>/dev/null | awk '$$2 == "PASS"' | wc -l); \
	echo "formal: $$passed of $(words $(FORMAL_PROOFS)) proofs passed, left out: $(FORMAL_LEFT_OUT)"; \
	test -n "$(FORMAL_PROOFS)" && test "$$passed" -eq $(words $(FORMAL_PROOFS))

formal-all: $(addprefix formal-,$(FORMAL_PROOFS))

# The wall-clock limit is added to the proof's options, so SymbiYosys ends the
# engines itself and reports TIMEOUT. Every status but PASS, a missing one
# included, fails in the summary.
formal-%:
	@mkdir -p $(FORMAL_OUT); out=$(abspath $(FORMAL_OUT))/$*; start=$$(date +%s); rm -rf $$out; \
	sed '/^\[options\]/a timeout $(FORMAL_TIMEOUT)' $(FORMAL_DIR)/$*/$*.sby | \
	  (cd $(FORMAL_DIR)/$* && sby -d $$out) > $$out.log 2>&1; \
	status=$$(cut -d ' ' -f 1 $$out/status 2>/dev/null); \
	reach=$$(awk 'BEGIN { depth = 20 } $$1 == "mode" { mode = $$2 } $$1 == "depth" { depth = $$2 } \
	  $$1 == "abc" && $$2 == "pdr" { pdr = 1 } \
	  END { print mode == "bmc" ? "bounded at depth " depth : pdr ? "unbounded (pdr)" : \
	        "unbounded (k-induction, depth " depth ")" }' $(FORMAL_DIR)/$*/$*.sby); \
	printf '%-24s %-6s %-36s %5d s%s\n' $* "$${status:-ERROR}" "$$reach" \
	  $$(( $$(date +%s) - start )) "$$([ "$$status" = PASS ] || echo " see $$out.log")" \
	  > $$out.result
