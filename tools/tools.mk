# ============================================================================
# tools.mk : simulator and synthesis command lines
# ============================================================================

# ----------------------------------------------------------------------------
# Simulator
# ----------------------------------------------------------------------------
# Scripts fill the fields in braces and append their own plusargs.
SIM                        := poppy
SIM_RUN                    := poppy sim -f {list} --top {top} --seed {seed}
SIM_COMPILE                := poppy sim --lint-only -f {list} --top {top}
export BHN_SIM_CMD         := $(SIM_RUN)
export BHN_SIM_COMPILE_CMD := $(SIM_COMPILE)
export BHN_SIM_RANDOM_INIT := --two-state=random:{seed} --two-state-module {dut}

# ----------------------------------------------------------------------------
# Synthesis lint
# ----------------------------------------------------------------------------
# $(call SYNTH_LINT_CMD,build,output prefix)
SYNTH_LINT_CMD              = timeout 600 gatesyn --run-record $(2).run.json lint --top $(TOP) \
                              --rules chip --no-latches --no-async --rising-only --no-three-state \
                              --portable --known-constants $(addprefix --ours ,$(MACRO_FILES)) \
                              --lists $(2)_ -f rtl/build_$(1).f

# $(call SYNTH_LINT_CHECK,output prefix)
SYNTH_LINT_CHECK            = tools/synth_lint.py --waivers tools/synth_lint.waive --prefix $(1)

TOOL_VERSIONS              := poppy --version && gatesyn --version && laypnr -version && eqcheck --version
