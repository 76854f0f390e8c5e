# ============================================================================
# gatesim.mk : Poppy tests of the small build's netlist
# ============================================================================
# The small build is synthesized as by make synth, with the internal DMA
# handshakes that the testbench's reference model reads kept by name. The
# top-level tests then run on that netlist, the macro models and the
# platform's cell models, from unknown register values.
GATESIM_BUILD    := small
GATESIM_TESTS    := smoke,random,reset_mid
GATESIM_DIR       = $(or $(OUT),build)/gatesim/$(GATESIM_BUILD)
GATESIM_KEEP     := dma_req_valid dma_req_ready dma_req_entry[*] dma_req_addr[*] \
                    dma_req_write dma_end_valid dma_end_entry[*] dma_end_err
GATESIM_BUSES    := dma_req_entry dma_req_addr dma_end_entry
GATESIM_CELLS     = $(sort $(wildcard $(SYNTH_PLATFORM)/verilog/stdcell/asap7sc7p5t_*_RVT_*.v)) \
                    $(SYNTH_PLATFORM)/verilog/stdcell/empty.v
GATESIM_RESET_CYCLES := 8
GATESIM_THREADS  ?= 4
GATESIM_MACRO_LIBS = $(filter $(addprefix %/,$(addsuffix .lib,$(SYNTH_MACROS))),$(SYNTH_INPUTS))
GATESIM_CELL_LIBS  = $(filter-out $(GATESIM_MACRO_LIBS),$(filter %.lib %.lib.gz,$(SYNTH_INPUTS)))

.PHONY: gatesim

# ----------------------------------------------------------------------------
# Netlist, file list and tests
# ----------------------------------------------------------------------------
# A run passes when every test passes, every log shows the control outputs
# unknown before the first clock edge, and known at the first edge after
# reset. The reset check of gatesyn is printed beside the verdict and does
# not decide it.
gatesim:
	@rm -rf $(GATESIM_DIR)
	@mkdir -p $(GATESIM_DIR)
	@start=$$(date +%s); \
	SYNTH_KEEP_NETS='$(GATESIM_KEEP)' $(MAKE) --no-print-directory \
	  synth-$(GATESIM_BUILD) SYNTH_DIR=$(GATESIM_DIR)/synth SYNTH_THREADS=$(GATESIM_THREADS) || exit 1; \
	$(PYTHON) tools/gatesim_list.py \
	  --netlist $(GATESIM_DIR)/synth/$(GATESIM_BUILD)/netlist.v \
	  --build-list rtl/build_$(GATESIM_BUILD).f \
	  --cells $(GATESIM_CELLS) --macros $(MACRO_FILES) \
	  --bus $(GATESIM_BUSES) --out $(GATESIM_DIR)/list || exit 1; \
	sim_start=$$(date +%s); \
	$(PYTHON) dv/scripts/run_tests.py --sim $(SIM) --build $(GATESIM_BUILD) \
	  --tests $(GATESIM_TESTS) --seeds 1 --jobs 2 --no-checkers \
	  --design $(GATESIM_DIR)/list/gate.f --out $(GATESIM_DIR)/run \
	  > $(GATESIM_DIR)/run.log 2>&1; \
	code=$$?; \
	cat $(GATESIM_DIR)/run.log; \
	for log in $(GATESIM_DIR)/run/*.s1.log; do \
	  grep -q '^GATESIM controls at start .*x' $$log || \
	    { echo "gatesim: $$log does not show unknown controls at the start"; code=1; }; \
	  grep -m 1 '^GATESIM controls after reset ' $$log | grep -q ' [01]*$$' || \
	    { echo "gatesim: $$log does not show known controls after reset"; code=1; }; \
	done; \
	end=$$(date +%s); \
	gatesyn reset-check $(addprefix --lib ,$(GATESIM_CELL_LIBS)) \
	  $(addprefix --macro-lib ,$(GATESIM_MACRO_LIBS)) --top $(TOP) \
	  --cycles $(GATESIM_RESET_CYCLES) --clock clk --reset rst_n \
	  -o $(GATESIM_DIR)/reset_check.txt \
	  $(GATESIM_DIR)/synth/$(GATESIM_BUILD)/netlist.v > $(GATESIM_DIR)/reset_check.log 2>&1 || \
	  { echo "gatesim: gatesyn reset-check failed, see $(GATESIM_DIR)/reset_check.log"; code=1; }; \
	test -s $(GATESIM_DIR)/reset_check.txt && \
	  echo "gatesim: after $(GATESIM_RESET_CYCLES) reset cycles with other inputs unknown," \
	    "$$(sed -n 1p $(GATESIM_DIR)/reset_check.txt) register bits in" \
	    "$$(sed -n 2p $(GATESIM_DIR)/reset_check.txt) registers stay unknown" \
	    "(data fields without reset among them), first names in $(GATESIM_DIR)/reset_check.txt"; \
	echo "gatesim: tests $$(( end - sim_start )) s, all with synthesis $$(( end - start )) s"; \
	exit $$code
