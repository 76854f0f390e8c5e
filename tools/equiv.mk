# ============================================================================
# equiv.mk : eqcheck of the routed netlist against the RTL
# ============================================================================
# eqcheck refuses inputs in its own folder, so each job runs in
# build/equiv/<build> with its inputs in in/.
EQUIV_BUILDS      := large small
EQUIV_RUN_BUILDS   = $(or $(BUILD),$(EQUIV_BUILDS))
EQUIV_DIR          = $(or $(OUT),build)/equiv
EQUIV_FROM        ?= routed
EQUIV_THREADS     ?= 4
EQUIV_WALL_S      ?= 3600
EQUIV_TIMEOUT     ?= 4000
EQUIV_NETLIST      = $(if $(filter synth,$(EQUIV_FROM)),$(SYNTH_DIR)/$(1)/netlist.v,$(call PNR_FOLDER,$(1),results)/6_final.v)

.PHONY: equiv $(addprefix equiv-,$(EQUIV_BUILDS))
.NOTPARALLEL: equiv

# Only exit 0 of eqcheck passes: 1 is a difference and 2 no answer.
equiv: $(addprefix equiv-,$(EQUIV_RUN_BUILDS))
	@status=0; \
	for build in $(EQUIV_RUN_BUILDS); do \
	  dir=$(EQUIV_DIR)/$$build; \
	  code=$$(cat $$dir/exit_code 2>/dev/null || echo missing); \
	  case $$code in \
	    0) verdict="equivalent" ;; 1) verdict="not equivalent" ;; 2) verdict="no answer" ;; \
	    *) verdict="no result (exit $$code)" ;; \
	  esac; \
	  [ "$$code" = 0 ] || status=1; \
	  echo "equiv $$build: $$verdict, $(EQUIV_FROM) netlist against the RTL, log in $$dir/eqcheck.log"; \
	  grep -h -m 1 'Verdict:' $$dir/eqcheck.log 2>/dev/null | sed 's/.*Verdict: /  /'; \
	done; \
	exit $$status

# The stages of make synth guide the search.
$(addprefix equiv-,$(EQUIV_BUILDS)): equiv-%:
	@test -f $(call EQUIV_NETLIST,$*) || \
	  { echo "equiv $*: no $(EQUIV_FROM) netlist at $(call EQUIV_NETLIST,$*)"; exit 1; }
	@test -d $(SYNTH_DIR)/$*/stages || \
	  { echo "equiv $*: no synthesis stages in $(SYNTH_DIR)/$*/stages"; exit 1; }
	@rm -rf $(EQUIV_DIR)/$* && mkdir -p $(EQUIV_DIR)/$*/in
	@echo "equiv $*: reference of rtl/build_$*.f, log in $(EQUIV_DIR)/$*/ref.log"
	@gatesyn ref --top $(TOP) $(addprefix --lib ,$(SYNTH_LIBS)) -o $(EQUIV_DIR)/$*/in/ref.v \
	  --findings $(EQUIV_DIR)/$*/in/ref.found -f rtl/build_$*.f > $(EQUIV_DIR)/$*/ref.log 2>&1 || \
	  { tail -n 20 $(EQUIV_DIR)/$*/ref.log; echo 4 > $(EQUIV_DIR)/$*/exit_code; exit 1; }
	@cp $(call EQUIV_NETLIST,$*) $(EQUIV_DIR)/$*/in/net.v
	@cp -r $(SYNTH_DIR)/$*/stages $(EQUIV_DIR)/$*/in/st
	@printf '%s\n' "input_paths:" "  - ['in/ref.v', 'in/ref.v.boxes']" "  - ['in/net.v', 'in/ref.v.boxes']" \
	  "verilog_design1_top: '$(TOP)'" "verilog_design2_top: '$(TOP)'" "liberty_files:" \
	  $(foreach lib,$(realpath $(SYNTH_LIBS)),"  - '$(lib)'") "mode: replace" "golden_x: free" \
	  "coarse_cells: true" "clock: ['clk']" "hints: ['in/st']" "threads: $(EQUIV_THREADS)" \
	  "budget_wall_s: $(EQUIV_WALL_S)" "report_json: 'report.json'" > $(EQUIV_DIR)/$*/job.yaml
	@echo "equiv $*: eqcheck on $(call EQUIV_NETLIST,$*), log in $(EQUIV_DIR)/$*/eqcheck.log"
	@start=$$(date +%s); \
	cd $(EQUIV_DIR)/$* && timeout $(EQUIV_TIMEOUT) eqcheck --config job.yaml > eqcheck.log 2>&1; \
	code=$$?; \
	echo $$code > exit_code; \
	echo "equiv $*: eqcheck exit $$code after $$(( $$(date +%s) - start )) s"; \
	tail -n 5 eqcheck.log
