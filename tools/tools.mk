# =============================================================================
# tools.mk
# Commands of the simulator, synthesis, layout and equivalence
# =============================================================================

# Simulator hook of scripts/run_tests
SIM_RUN      := $(ROOT)/tools/sim_run

# Structural check by synthesis: tools/elab NAME TOP FILELIST [FILE ...]
ELAB_CMD     := $(ROOT)/tools/elab
MACRO_MODELS := dv/unit/wrappers/macros

# Synthesis with timing: tools/synth NAME TOP FILELIST [WORD ...]
SYNTH_CMD    := $(ROOT)/tools/synth

# Synthesis and layout of a reduced build: tools/pnr NAME TOP FILELIST [WORD ...]
PNR_CMD      := $(ROOT)/tools/pnr

# Equivalence of the synthesized and routed netlists with the RTL, unit by
# unit: tools/equiv NAME TOP FILELIST [WORD ...]
EQUIV_CMD    := $(ROOT)/tools/equiv

# Netlist test from unknown state: tools/gate_sim NAME NETLIST FILELIST TOP
GATE_SIM_CMD := $(ROOT)/tools/gate_sim

# Tools that .ci/run checks for on PATH
TOOLS_NEEDED := poppy gatesyn

# Versions, as the tools print them
TOOL_VERSIONS := poppy --version; gatesyn --version; laypnr -version; eqcheck --version

export SIM_RUN MACRO_MODELS
