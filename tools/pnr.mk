# ============================================================================
# pnr.mk : laypnr layout of the large and small builds
# ============================================================================
# The stock OpenROAD-flow-scripts Makefile runs on syn/layout/config.mk, with
# laypnr as its OpenROAD and the netlist of make synth in place of its own
# synthesis.
PNR_BUILDS        := large small
PNR_RUN_BUILDS     = $(or $(BUILD),$(PNR_BUILDS))
PNR_CONFIG        := syn/layout/config.mk
PNR_FLOW_HOME     ?= $(or $(FLOW_HOME),/opt/orfs/flow)
PNR_EXE           ?= $(shell command -v laypnr)
PNR_CORES         ?= 4
PNR_TIMEOUT       ?= 10800
PNR_DIR            = $(or $(OUT),build)/pnr
PNR_SYNTH_INPUTS  := $(wildcard rtl/*.v rtl/include/*) $(SYNTH_SDC) $(SYNTH_SCRIPT) tools/synth.mk

# $(call PNR_FOLDER,build,kind): results, reports or logs of the flow
PNR_FOLDER         = $(PNR_DIR)/$(1)/$(2)/asap7/bhn_$(1)/base

.PHONY: pnr $(addprefix pnr-,$(PNR_BUILDS))
.NOTPARALLEL: pnr

# A build passes when its netlist meets the clock at the synthesis verdict,
# the layout meets every routed check, the routed netlist is equivalent to
# the RTL, and the synthesized netlist passes its gate-level tests and leaves
# reset with every control output known. Every check runs, whatever the
# others gave.
pnr: $(addprefix pnr-,$(PNR_RUN_BUILDS))
	@status=0; \
	$(MAKE) --no-print-directory synth-verdict BUILD="$(PNR_RUN_BUILDS)" || status=1; \
	$(PYTHON) tools/pnr_report.py $(foreach build,$(PNR_RUN_BUILDS),--build $(build) \
	  $(call PNR_FOLDER,$(build),reports) $(call PNR_FOLDER,$(build),results) \
	  $(PNR_DIR)/$(build)/exit_code) || status=1; \
	for build in $(PNR_RUN_BUILDS); do \
	  $(MAKE) --no-print-directory equiv BUILD=$$build EQUIV_FROM=routed || status=1; \
	  $(MAKE) --no-print-directory gatesim BUILD=$$build GATESIM_FROM=synth || status=1; \
	done; \
	if [ $$status = 0 ]; then echo "pnr: pass ($(PNR_RUN_BUILDS))"; else echo "pnr: fail, see above"; exit 1; fi

# The netlist is made again when the RTL, the build's list, the constraints
# or the synthesis script change.
$(SYNTH_DIR)/%/netlist.v: $(PNR_SYNTH_INPUTS) rtl/build_%.f
	$(MAKE) synth-$* SYNTH_THREADS=$(PNR_CORES)

# Each run starts from an empty folder, so every stage runs once on the
# current netlist.
$(addprefix pnr-,$(PNR_BUILDS)): pnr-%: $(SYNTH_DIR)/%/netlist.v
	@rm -rf $(PNR_DIR)/$* && mkdir -p $(PNR_DIR)/$*
	@echo "pnr $*: laypnr in $(PNR_DIR)/$*, log in $(PNR_DIR)/$*/flow.log"
	@start=$$(date +%s); \
	env -u MAKEFLAGS -u MFLAGS -u MAKELEVEL TMPDIR=/tmp timeout $(PNR_TIMEOUT) \
	  $(MAKE) -f $(PNR_FLOW_HOME)/Makefile \
	  DESIGN_CONFIG=$(abspath $(PNR_CONFIG)) \
	  BUILD=$* \
	  WORK_HOME=$(abspath $(PNR_DIR)/$*) \
	  OPENROAD_EXE=$(PNR_EXE) \
	  SYNTH_NETLIST_FILES=$(abspath $<) \
	  NUM_CORES=$(PNR_CORES) \
	  finish > $(PNR_DIR)/$*/flow.log 2>&1; \
	code=$$?; \
	echo $$code > $(PNR_DIR)/$*/exit_code; \
	echo "pnr $*: flow exit $$code after $$(( $$(date +%s) - start )) s"; \
	test $$code = 0 || tail -n 20 $(PNR_DIR)/$*/flow.log
