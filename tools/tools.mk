# ============================================================================
# tools.mk : command lines of the simulator, synthesis and layout tools
# ============================================================================

TOOLS_DIR ?= tools

# ============================================================================
# Executables
# ============================================================================

SIM_EXE := poppy
SYN_EXE := gatesyn
PNR_EXE := laypnr
LEC_EXE := eqcheck

# Tools that the per-landing checks need
TOOLS_CI := $(SIM_EXE) $(SYN_EXE)

# Every tool of this file
TOOLS_ALL := $(SIM_EXE) $(SYN_EXE) $(PNR_EXE) $(LEC_EXE)

# Print one version line of a tool
# $(call TOOL_VERSION,executable)
TOOL_VERSION = $1 --version 2>&1 | head -n 1

# ============================================================================
# Four-state simulation
# ============================================================================

# Compile and run one test in one call
# $(call SIM_RUN,top module,sources and plusargs,seed,cache folder)
SIM_RUN = $(SIM_EXE) sim --timescale 1ns/1ps --top $1 --seed $3 --cache $4 $2

# ============================================================================
# Synthesis
# ============================================================================

# Refuse latches, loops and undriven or multiply driven nets
# $(call SYN_LINT,top module,sources,black box modules)
SYN_LINT = $(SYN_EXE) lint --top $1 --rules chip --no-latches \
           $(addprefix --blackbox ,$3) $2

# Synthesize with the script of this folder
# $(call SYN_RUN,key=value settings)
SYN_RUN = $(SYN_EXE) $(TOOLS_DIR)/synth.tcl $1
