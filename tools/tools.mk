# =============================================================================
# tools.mk
# Commands of the simulator and synthesis
# =============================================================================

# Simulator hook of scripts/run_tests
SIM_RUN      := $(ROOT)/tools/sim_run

# Structural check by synthesis: tools/elab NAME TOP FILELIST [FILE ...]
ELAB_CMD     := $(ROOT)/tools/elab
MACRO_MODELS := dv/unit/wrappers/macros

# Synthesis with timing: tools/synth NAME TOP FILELIST [WORD ...]
SYNTH_CMD    := $(ROOT)/tools/synth

# Tools that .ci/run checks for on PATH
TOOLS_NEEDED := poppy gatesyn

# Versions, as the tools print them
TOOL_VERSIONS := poppy --version; gatesyn --version; laypnr -version; eqcheck --version

export SIM_RUN MACRO_MODELS
