# ============================================================================
# tools.mk : simulator and synthesis command lines
# ============================================================================

# ----------------------------------------------------------------------------
# Simulator
# ----------------------------------------------------------------------------
# Scripts fill the fields in braces and append their own plusargs.
SIM                 := poppy
SIM_RUN             := poppy sim -f {list} --top {top} --seed {seed}
SIM_COMPILE         := poppy sim --lint-only -f {list} --top {top}
SIM_RANDOM_INIT     := --two-state=random:{seed} --two-state-module {dut}

export BHN_SIM_CMD         := $(SIM_RUN)
export BHN_SIM_COMPILE_CMD := $(SIM_COMPILE)
export BHN_SIM_RANDOM_INIT := $(SIM_RANDOM_INIT)

# ----------------------------------------------------------------------------
# Synthesis lint
# ----------------------------------------------------------------------------
# Macro models are read as trusted cells, so only the RTL is judged.
SYNTH_LINT_RULES    := --rules chip --no-latches --no-async --rising-only \
                       --no-three-state --portable --known-constants
SYNTH_LINT_MACROS    = $(foreach model,$(MACRO_FILES),--ours $(model))

# $(call SYNTH_LINT_CMD,build,output prefix)
SYNTH_LINT_CMD       = gatesyn --run-record $(2).run.json lint --top $(TOP) \
                       $(SYNTH_LINT_RULES) $(SYNTH_LINT_MACROS) \
                       --lists $(2)_ -f rtl/build_$(1).f

# $(call SYNTH_LINT_CHECK,output prefix)
SYNTH_LINT_CHECK     = tools/synth_lint.py --waivers tools/synth_lint.waive \
                       --record $(1).run.json --log $(1).log --lists $(1)_

# ----------------------------------------------------------------------------
# Versions
# ----------------------------------------------------------------------------
TOOL_VERSIONS       := poppy --version; gatesyn --version; \
                       laypnr -version; eqcheck --version
