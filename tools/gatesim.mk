# ============================================================================
# gatesim.mk : Poppy tests of a build's netlist
# ============================================================================
GATESIM_BUILD          = $(or $(BUILD),small)
GATESIM_FROM          ?= synth
GATESIM_TESTS_small   := smoke,random,reset_mid
GATESIM_TESTS_large   := smoke
GATESIM_TESTS         ?= $(GATESIM_TESTS_$(GATESIM_BUILD))
GATESIM_THREADS       ?= 2
GATESIM_RESET_CYCLES  := 8
GATESIM_DIR            = $(or $(OUT),build)/gatesim/$(GATESIM_BUILD)/$(GATESIM_FROM)
GATESIM_NETLIST_synth  = $(SYNTH_DIR)/$(GATESIM_BUILD)/netlist.v
GATESIM_NETLIST_routed = $(call PNR_FOLDER,$(GATESIM_BUILD),results)/6_final.v
GATESIM_NETLIST        = $(GATESIM_NETLIST_$(GATESIM_FROM))
GATESIM_CELLS          = $(sort $(wildcard $(SYNTH_PLATFORM)/verilog/stdcell/asap7sc7p5t_*_RVT_*.v)) \
                         $(SYNTH_PLATFORM)/verilog/stdcell/empty.v

.PHONY: gatesim

# A run passes when the reset testbench finishes, every test passes, and
# every log shows the control outputs unknown before the first clock edge and
# known at the first edge after reset. The unknown registers and the reset
# check are printed beside the verdict and do not decide it. The synthesized
# netlist is made again by the rule of make pnr when the RTL has changed.
gatesim:
	@if [ "$(GATESIM_FROM)" = synth ]; then \
	  $(MAKE) --no-print-directory $(GATESIM_NETLIST) PNR_CORES=$(GATESIM_THREADS) || exit 1; \
	  test "$$(cat $(SYNTH_DIR)/$(GATESIM_BUILD)/exit_code 2>/dev/null)" = 0 || \
	    { echo "gatesim $(GATESIM_BUILD): synthesis in $(SYNTH_DIR)/$(GATESIM_BUILD) did not pass"; exit 1; }; \
	fi
	@test -f "$(GATESIM_NETLIST)" || \
	  { echo "gatesim $(GATESIM_BUILD): no $(GATESIM_FROM) netlist at $(GATESIM_NETLIST)"; exit 1; }
	@rm -rf $(GATESIM_DIR) && mkdir -p $(GATESIM_DIR)
	@echo "gatesim $(GATESIM_BUILD): tests $(GATESIM_TESTS) on $(GATESIM_NETLIST)"
	@dir=$(GATESIM_DIR); start=$$(date +%s); code=0; \
	$(PYTHON) tools/gatesim_list.py --netlist $(GATESIM_NETLIST) --build-list rtl/build_$(GATESIM_BUILD).f \
	  --cells $(GATESIM_CELLS) --macros $(MACRO_FILES) --reset-cycles $(GATESIM_RESET_CYCLES) \
	  --out $$dir/list || exit 1; \
	poppy sim -f $$dir/list/reset.f --top bhn_gate_reset --seed 1 > $$dir/reset_tb.log 2>&1 || \
	  { echo "gatesim: reset testbench failed, see $$dir/reset_tb.log"; code=1; }; \
	$(PYTHON) tools/gatesim_unknown.py $$dir/reset_tb.log $$dir/unknown_registers.txt || code=1; \
	sim_start=$$(date +%s); \
	$(PYTHON) dv/scripts/run_tests.py --sim $(SIM) --build $(GATESIM_BUILD) --tests $(GATESIM_TESTS) \
	  --seeds 1 --jobs $(GATESIM_THREADS) --no-checkers --design $$dir/list/gate.f --out $$dir/run \
	  > $$dir/run.log 2>&1 || code=1; \
	cat $$dir/run.log; \
	logs=$$(ls $$dir/run/*.s1.log 2>/dev/null); \
	test -n "$$logs" || { echo "gatesim: no test log in $$dir/run"; code=1; }; \
	for log in $$logs; do \
	  grep -q '^GATESIM controls at start .*x' $$log || \
	    { echo "gatesim: $$log does not show unknown controls at the start"; code=1; }; \
	  grep -m 1 '^GATESIM controls after reset ' $$log | grep -q ' [01]*$$' || \
	    { echo "gatesim: $$log does not show known controls after reset"; code=1; }; \
	done; \
	end=$$(date +%s); \
	gatesyn reset-check $(addprefix --lib ,$(SYNTH_CELL_LIBS)) $(addprefix --macro-lib ,$(SYNTH_MACRO_LIBS)) \
	  --top $(TOP) --cycles $(GATESIM_RESET_CYCLES) --clock clk --reset rst_n --threads $(GATESIM_THREADS) \
	  -o $$dir/reset_check.txt $$dir/list/netlist_logic.v > $$dir/reset_check.log 2>&1 || \
	  { echo "gatesim: gatesyn reset-check failed, see $$dir/reset_check.log"; code=1; }; \
	test -s $$dir/reset_check.txt && \
	  echo "gatesim: reset check, after $(GATESIM_RESET_CYCLES) reset cycles with other inputs unknown," \
	    "$$(sed -n 1p $$dir/reset_check.txt) register bits in $$(sed -n 2p $$dir/reset_check.txt)" \
	    "registers stay unknown (those an output depends on), first names in $$dir/reset_check.txt"; \
	echo "gatesim $(GATESIM_BUILD): tests $$(( end - sim_start )) s, all $$(( end - start )) s"; \
	exit $$code
