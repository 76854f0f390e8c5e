# ============================================================================
# gatesim.mk : Poppy tests of a build's netlist
# ============================================================================
# The top-level tests run on the netlist of make synth or the routed netlist
# of make pnr, with the macro models and the platform's cell models, from
# unknown register values. BUILD picks the build (small by default) and
# GATESIM_FROM the netlist (synth by default, or routed).
GATESIM_BUILDS   := large small
GATESIM_BUILD     = $(or $(BUILD),small)
GATESIM_FROM     ?= synth
GATESIM_TESTS_small := smoke,random,reset_mid
GATESIM_TESTS_large := smoke
GATESIM_TESTS    ?= $(GATESIM_TESTS_$(GATESIM_BUILD))
GATESIM_DIR       = $(or $(OUT),build)/gatesim/$(GATESIM_BUILD)/$(GATESIM_FROM)
GATESIM_NETLIST   = $(if $(filter routed,$(GATESIM_FROM)),$(call PNR_FOLDER,$(GATESIM_BUILD),results)/6_final.v,$(SYNTH_DIR)/$(GATESIM_BUILD)/netlist.v)
GATESIM_CELLS     = $(sort $(wildcard $(SYNTH_PLATFORM)/verilog/stdcell/asap7sc7p5t_*_RVT_*.v)) \
                    $(SYNTH_PLATFORM)/verilog/stdcell/empty.v
GATESIM_RESET_CYCLES := 8
GATESIM_THREADS  ?= 2
GATESIM_MACRO_LIBS = $(SYNTH_MACRO_LIBS)
GATESIM_CELL_LIBS  = $(SYNTH_CELL_LIBS)

.PHONY: gatesim

# ----------------------------------------------------------------------------
# Netlist, file lists and tests
# ----------------------------------------------------------------------------
# The synthesized netlist is made again by the rule of make pnr when the RTL
# has changed; a routed netlist must already be there. A run passes when the
# reset testbench finishes, every test passes, and every log shows the
# control outputs unknown before the first clock edge and known at the first
# edge after reset. The unknown registers of the reset testbench and the
# reset check of gatesyn are printed beside the verdict and do not decide it.
gatesim:
	@case "$(GATESIM_BUILD)" in large|small) ;; \
	  *) echo "gatesim: BUILD=$(GATESIM_BUILD) is not one of $(GATESIM_BUILDS)"; exit 1 ;; esac
	@case "$(GATESIM_FROM)" in synth|routed) ;; \
	  *) echo "gatesim: GATESIM_FROM=$(GATESIM_FROM) is not synth or routed"; exit 1 ;; esac
	@if [ "$(GATESIM_FROM)" = synth ]; then \
	  $(MAKE) --no-print-directory $(GATESIM_NETLIST) PNR_CORES=$(GATESIM_THREADS) || exit 1; \
	  test "$$(cat $(SYNTH_DIR)/$(GATESIM_BUILD)/exit_code 2>/dev/null)" = 0 || \
	    { echo "gatesim $(GATESIM_BUILD): synthesis in $(SYNTH_DIR)/$(GATESIM_BUILD) did not pass"; exit 1; }; \
	fi
	@test -f $(GATESIM_NETLIST) || \
	  { echo "gatesim $(GATESIM_BUILD): no $(GATESIM_FROM) netlist at $(GATESIM_NETLIST)"; exit 1; }
	@rm -rf $(GATESIM_DIR)
	@mkdir -p $(GATESIM_DIR)
	@echo "gatesim $(GATESIM_BUILD): tests $(GATESIM_TESTS) on $(GATESIM_NETLIST)"
	@start=$$(date +%s); \
	$(PYTHON) tools/gatesim_list.py \
	  --netlist $(GATESIM_NETLIST) \
	  --build-list rtl/build_$(GATESIM_BUILD).f \
	  --cells $(GATESIM_CELLS) --macros $(MACRO_FILES) \
	  --reset-cycles $(GATESIM_RESET_CYCLES) --out $(GATESIM_DIR)/list || exit 1; \
	code=0; \
	poppy sim -f $(GATESIM_DIR)/list/reset.f --top bhn_gate_reset --seed 1 \
	  > $(GATESIM_DIR)/reset_tb.log 2>&1 || \
	  { echo "gatesim: reset testbench failed, see $(GATESIM_DIR)/reset_tb.log"; code=1; }; \
	$(PYTHON) tools/gatesim_unknown.py --log $(GATESIM_DIR)/reset_tb.log \
	  --out $(GATESIM_DIR)/unknown_registers.txt || code=1; \
	sim_start=$$(date +%s); \
	$(PYTHON) dv/scripts/run_tests.py --sim $(SIM) --build $(GATESIM_BUILD) \
	  --tests $(GATESIM_TESTS) --seeds 1 --jobs $(GATESIM_THREADS) --no-checkers \
	  --design $(GATESIM_DIR)/list/gate.f --out $(GATESIM_DIR)/run \
	  > $(GATESIM_DIR)/run.log 2>&1 || code=1; \
	cat $(GATESIM_DIR)/run.log; \
	logs=$$(ls $(GATESIM_DIR)/run/*.s1.log 2>/dev/null); \
	test -n "$$logs" || { echo "gatesim: no test log in $(GATESIM_DIR)/run"; code=1; }; \
	for log in $$logs; do \
	  grep -q '^GATESIM controls at start .*x' $$log || \
	    { echo "gatesim: $$log does not show unknown controls at the start"; code=1; }; \
	  grep -m 1 '^GATESIM controls after reset ' $$log | grep -q ' [01]*$$' || \
	    { echo "gatesim: $$log does not show known controls after reset"; code=1; }; \
	done; \
	end=$$(date +%s); \
	gatesyn reset-check $(addprefix --lib ,$(GATESIM_CELL_LIBS)) \
	  $(addprefix --macro-lib ,$(GATESIM_MACRO_LIBS)) --top $(TOP) \
	  --cycles $(GATESIM_RESET_CYCLES) --clock clk --reset rst_n --threads $(GATESIM_THREADS) \
	  -o $(GATESIM_DIR)/reset_check.txt \
	  $(GATESIM_DIR)/list/netlist_logic.v > $(GATESIM_DIR)/reset_check.log 2>&1 || \
	  { echo "gatesim: gatesyn reset-check failed, see $(GATESIM_DIR)/reset_check.log"; code=1; }; \
	test -s $(GATESIM_DIR)/reset_check.txt && \
	  echo "gatesim: reset check, after $(GATESIM_RESET_CYCLES) reset cycles with other inputs unknown," \
	    "$$(sed -n 1p $(GATESIM_DIR)/reset_check.txt) register bits in" \
	    "$$(sed -n 2p $(GATESIM_DIR)/reset_check.txt) registers stay unknown" \
	    "(those an output depends on), first names in $(GATESIM_DIR)/reset_check.txt"; \
	echo "gatesim $(GATESIM_BUILD): tests $$(( end - sim_start )) s, all $$(( end - start )) s"; \
	exit $$code
