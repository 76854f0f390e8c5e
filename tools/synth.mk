# ============================================================================
# synth.mk : gatesyn synthesis of the large and small builds
# ============================================================================

# ----------------------------------------------------------------------------
# Libraries
# ----------------------------------------------------------------------------
# ASAP7 slow corner (SS, 0.63 V, 100 C), regular threshold cells only. The
# first library sets the time unit (ps), so the macros, which are in ns,
# come last.
SYNTH_BUILDS      := large small
SYNTH_RUN_BUILDS   = $(or $(BUILD),$(SYNTH_BUILDS))
SYNTH_PLATFORM    ?= $(or $(FLOW_HOME),/opt/orfs/flow)/platforms/asap7
SYNTH_MACROS      := fakeram7_256x256 fakeram7_256x32 fakeregfile_128x64 fakeregfile_64x64 fakeregfile_32x46
SYNTH_CELL_LIBS    = $(addprefix $(SYNTH_PLATFORM)/lib/NLDM/asap7sc7p5t_, \
                       AO_RVT_SS_nldm_211120.lib.gz INVBUF_RVT_SS_nldm_220122.lib.gz \
                       OA_RVT_SS_nldm_211120.lib.gz SEQ_RVT_SS_nldm_220123.lib \
                       SIMPLE_RVT_SS_nldm_211120.lib.gz)
SYNTH_MACRO_LIBS   = $(SYNTH_MACROS:%=$(SYNTH_PLATFORM)/lib/NLDM/%.lib)
SYNTH_LIBS         = $(SYNTH_CELL_LIBS) $(SYNTH_MACRO_LIBS)
SYNTH_LEFS         = $(addprefix $(SYNTH_PLATFORM)/lef/,asap7_tech_1x_201209.lef \
                       asap7sc7p5t_28_R_1x_220121a.lef $(SYNTH_MACROS:=.lef))

SYNTH_SDC         := syn/bhn.sdc
SYNTH_SCRIPT      := tools/synth.tcl
SYNTH_THREADS     ?= $(or $(JOBS),$(shell nproc))
SYNTH_TIMEOUT     ?= 900

# A register array over this many bits stops synthesis, so a RAM left out of
# the RAM wrapper is found. A larger limit builds such an array from
# registers.
SYNTH_MEMORY_LIMIT ?= 4096

# Synthesis builds for this share of the clock period, which keeps room for
# the difference between its layout estimate and the timing of the verdict.
# The reports and the verdict time the full period.
SYNTH_AIM          ?= 0.92
SYNTH_DIR          = $(or $(OUT),build)/synth

.PHONY: synth synth-verdict $(addprefix synth-,$(SYNTH_BUILDS))

# ----------------------------------------------------------------------------
# Verdict
# ----------------------------------------------------------------------------
# The worst setup slack of report_checks decides. It times wires by the die
# area and before any repair, so it is the most pessimistic of the three
# figures printed.
synth: $(addprefix synth-,$(SYNTH_RUN_BUILDS))
	@$(MAKE) --no-print-directory synth-verdict BUILD="$(SYNTH_RUN_BUILDS)"

# The verdict alone, on the results in SYNTH_DIR; make pnr reads it too.
synth-verdict:
	@status=0; \
	for build in $(SYNTH_RUN_BUILDS); do \
	  dir=$(SYNTH_DIR)/$$build; \
	  code=$$(cat $$dir/exit_code 2>/dev/null || echo missing); \
	  set -- $$(awk '{ value[$$1] = $$2 } END { print value["worst_setup_slack_ps"], \
	    value["layout_estimate_slack_ps"], value["no_wire_slack_ps"] }' $$dir/summary.txt 2>/dev/null); \
	  if [ "$$code" != 0 ] || [ $$# != 3 ]; then \
	    echo "synth $$build: no result (exit $$code), see $$dir/synth.log"; status=1; continue; \
	  fi; \
	  verdict="clock met"; \
	  awk "BEGIN { exit !($$1 < 0) }" && { verdict="clock missed"; status=1; }; \
	  echo "synth $$build: worst setup slack $$1 ps, $$verdict (layout estimate $$2 ps, pin loads alone $$3 ps)"; \
	done; \
	exit $$status

# ----------------------------------------------------------------------------
# One build
# ----------------------------------------------------------------------------
# The layout estimate (FLOW-040) is only in the log, so it is copied into the
# summary from there.
$(addprefix synth-,$(SYNTH_BUILDS)): synth-%:
	@rm -rf $(SYNTH_DIR)/$* && mkdir -p $(SYNTH_DIR)/$* $(SYNTH_DIR)/libcache
	@echo "synth $*: gatesyn on rtl/build_$*.f, log in $(SYNTH_DIR)/$*/synth.log"
	@dir=$(SYNTH_DIR)/$*; start=$$(date +%s); \
	TMPDIR=/tmp timeout $(SYNTH_TIMEOUT) gatesyn --run-record $$dir/run.json $(SYNTH_SCRIPT) \
	  rtl/build_$*.f $(SYNTH_SDC) $$dir $(SYNTH_THREADS) "$(SYNTH_MACROS)" "$(SYNTH_LIBS)" \
	  "$(SYNTH_LEFS)" $(SYNTH_PLATFORM)/setRC.tcl $(SYNTH_MEMORY_LIMIT) \
	  $(SYNTH_AIM) > $$dir/synth.log 2>&1; \
	code=$$?; \
	[ $$code != 0 ] || grep -q '"end": *"pass"' $$dir/run.json || code=1; \
	echo $$code > $$dir/exit_code; \
	if [ -f $$dir/summary.txt ]; then \
	  printf '%-24s %d\n' wall_seconds $$(( $$(date +%s) - start )) >> $$dir/summary.txt; \
	  sed -n -e 's/^Note: \[FLOW-040\] .* is met with \([0-9.]*\) ps to spare.*/layout_estimate_slack_ps \1/p' \
	    -e 's/^Note: \[FLOW-040\] .* is missed by \([0-9.]*\) ps.*/layout_estimate_slack_ps -\1/p' \
	    $$dir/synth.log >> $$dir/summary.txt; \
	  grep '^Note: \[FLOW-04[01]\]' $$dir/synth.log >> $$dir/summary.txt; \
	fi; \
	test $$code = 0 || { tail -n 20 $$dir/synth.log; exit 1; }
