# ============================================================================
# synth.mk : gatesyn synthesis of the large and small builds
# ============================================================================

# ----------------------------------------------------------------------------
# Libraries
# ----------------------------------------------------------------------------
# ASAP7 slow corner (SS, 0.63 V, 100 C), regular threshold cells only. The
# first library sets the time unit (ps), so the macros, which are in ns,
# come last. The LEF files and the platform's wire values feed the layout
# estimate.
SYNTH_BUILDS     := large small
SYNTH_PLATFORM   ?= $(or $(FLOW_HOME),/opt/orfs/flow)/platforms/asap7
SYNTH_VT         := RVT
SYNTH_CELL_LIBS  := asap7sc7p5t_AO_$(SYNTH_VT)_SS_nldm_211120.lib.gz \
                    asap7sc7p5t_INVBUF_$(SYNTH_VT)_SS_nldm_220122.lib.gz \
                    asap7sc7p5t_OA_$(SYNTH_VT)_SS_nldm_211120.lib.gz \
                    asap7sc7p5t_SEQ_$(SYNTH_VT)_SS_nldm_220123.lib \
                    asap7sc7p5t_SIMPLE_$(SYNTH_VT)_SS_nldm_211120.lib.gz
SYNTH_MACROS     := fakeram7_256x256 \
                    fakeregfile_128x64 \
                    fakeregfile_64x64 \
                    fakeregfile_32x46
SYNTH_LEFS       := asap7_tech_1x_201209.lef \
                    asap7sc7p5t_28_R_1x_220121a.lef \
                    $(addsuffix .lef,$(SYNTH_MACROS))
SYNTH_INPUTS      = $(addprefix $(SYNTH_PLATFORM)/lib/NLDM/,$(SYNTH_CELL_LIBS) \
                      $(addsuffix .lib,$(SYNTH_MACROS))) \
                    $(addprefix $(SYNTH_PLATFORM)/lef/,$(SYNTH_LEFS)) \
                    $(SYNTH_PLATFORM)/setRC.tcl

SYNTH_SDC        := syn/bhn.sdc
SYNTH_SCRIPT     := tools/synth.tcl
SYNTH_THREADS    ?= $(or $(JOBS),$(shell nproc))
SYNTH_DIR         = $(or $(OUT),build)/synth
SYNTH_TIMEOUT    ?= 900

.PHONY: synth $(addprefix synth-,$(SYNTH_BUILDS))

# ----------------------------------------------------------------------------
# Verdict
# ----------------------------------------------------------------------------
# Every build is synthesized and reported before any is judged. A build
# passes where gatesyn exited 0, its record ends in pass and the worst setup
# slack of report_checks is not negative. That slack times wires by the die
# area and before any repair, so it is the most pessimistic of the three
# figures printed. The layout estimate (FLOW-040) and the slack with pin
# loads alone are printed beside it and never decide.
synth: $(addprefix synth-,$(SYNTH_BUILDS))
	@status=0; \
	for build in $(SYNTH_BUILDS); do \
	  dir=$(SYNTH_DIR)/$$build; \
	  field() { awk -v key=$$1 '$$1 == key { print $$2 }' $$dir/summary.txt 2>/dev/null; }; \
	  layout=$$(field layout_estimate_slack_ps); \
	  checks=$$(field worst_setup_slack_ps); \
	  bare=$$(field no_wire_slack_ps); \
	  code=$$(cat $$dir/exit_code 2>/dev/null || echo missing); \
	  if [ "$$code" != 0 ] || [ -z "$$layout" ] || [ -z "$$checks" ] || [ -z "$$bare" ]; then \
	    echo "synth $$build: no result (exit $$code), see $$dir/synth.log"; status=1; \
	    continue; \
	  fi; \
	  if awk "BEGIN { exit !($$checks < 0) }"; then \
	    verdict="clock missed"; status=1; \
	  else \
	    verdict="clock met"; \
	  fi; \
	  echo "synth $$build: worst setup slack $$checks ps, $$verdict" \
	    "(layout estimate $$layout ps, pin loads alone $$bare ps)"; \
	done; \
	exit $$status

# ----------------------------------------------------------------------------
# One build
# ----------------------------------------------------------------------------
$(addprefix synth-,$(SYNTH_BUILDS)): synth-%:
	@rm -rf $(SYNTH_DIR)/$*
	@mkdir -p $(SYNTH_DIR)/$* $(SYNTH_DIR)/libcache
	@echo "synth $*: gatesyn on rtl/build_$*.f, log in $(SYNTH_DIR)/$*/synth.log"
	@start=$$(date +%s); \
	TMPDIR=/tmp timeout $(SYNTH_TIMEOUT) gatesyn \
	  --run-record $(SYNTH_DIR)/$*/run.json $(SYNTH_SCRIPT) \
	  rtl/build_$*.f $(SYNTH_SDC) $(SYNTH_DIR)/$* $(SYNTH_THREADS) $(SYNTH_INPUTS) \
	  > $(SYNTH_DIR)/$*/synth.log 2>&1; \
	code=$$?; \
	if [ $$code = 0 ] && ! grep -q '"end": *"pass"' $(SYNTH_DIR)/$*/run.json; then \
	  code=1; \
	fi; \
	echo $$code > $(SYNTH_DIR)/$*/exit_code; \
	if [ -f $(SYNTH_DIR)/$*/summary.txt ]; then \
	  summary=$(SYNTH_DIR)/$*/summary.txt; \
	  printf '%-24s %d\n' wall_seconds $$(( $$(date +%s) - start )) >> $$summary; \
	  sed -n -e 's/^Note: \[FLOW-040\] .* is met with \([0-9.]*\) ps to spare.*/\1/p' \
	    -e 's/^Note: \[FLOW-040\] .* is missed by \([0-9.]*\) ps.*/-\1/p' \
	    $(SYNTH_DIR)/$*/synth.log \
	    | awk '{ printf "%-24s %s\n", "layout_estimate_slack_ps", $$1 }' >> $$summary; \
	  grep -h '^Note: \[FLOW-04[01]\]' $(SYNTH_DIR)/$*/synth.log >> $$summary; \
	fi; \
	test $$code = 0 || { tail -n 20 $(SYNTH_DIR)/$*/synth.log; exit 1; }
