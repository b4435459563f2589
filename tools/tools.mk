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

# Run a netlist with the cells' delays and timing checks left out
# $(call SIM_NETLIST,top module,sources and plusargs,seed,cache folder)
SIM_NETLIST = $(call SIM_RUN,$1,-nospecify $2,$3,$4)

# Elaborate only, to tell a build error from a failing test
# $(call SIM_ELAB,top module,sources)
SIM_ELAB = $(SIM_EXE) elab --timescale 1ns/1ps --top $1 $2

# ============================================================================
# Synthesis
# ============================================================================

# Refuse latches, loops and undriven or multiply driven nets
# $(call SYN_LINT,top module,sources,black box modules)
SYN_LINT = $(SYN_EXE) lint --top $1 --rules chip --no-latches \
           $(addprefix --blackbox ,$3) $2

# Synthesize with the script of this folder; apart=MODULES builds these
# modules alone (synth.sh)
# $(call SYN_RUN,key=value settings)
SYN_RUN = $(TOOLS_DIR)/synth.sh $1

# ============================================================================
# Layout
# ============================================================================

# Threads of the flow's own steps
PNR_THREADS ?= $(shell nproc)

# The stock flow of OpenROAD-flow-scripts, with the router in OpenROAD's place
# $(call PNR_FLOW,work folder,variables and targets)
PNR_FLOW = env -u MAKEFLAGS -u MFLAGS -u MAKELEVEL $(MAKE) \
           -f $(FLOW_HOME)/Makefile WORK_HOME=$1 \
           OPENROAD_EXE=$(shell command -v $(PNR_EXE)) \
           NUM_CORES=$(PNR_THREADS) $2

# ============================================================================
# Equivalence
# ============================================================================

LEC_WALL_SECONDS ?= 1500

# Write the reference and job of one proof of a synthesized netlist against
# the RTL. The folder holds in/net.v and the stages of its synthesis in
# in/stages; the check runs inside the folder.
# $(call LEC_JOB,folder,top,sources,black boxes,libraries,clock,reset input,
#         more options of the reference)
LEC_JOB = $(SYN_EXE) ref --top $2 $(addprefix --lib ,$5) \
            $(addprefix --blackbox ,$4) $8 --ignore-assertions \
            --findings $1/in/ref.findings -o $1/in/ref.v $3 \
          && printf '%s\n' \
            "input_paths:" \
            "  - ['in/ref.v', 'in/ref.v.boxes']" \
            "  - ['in/net.v', 'in/ref.v.boxes']" \
            "verilog_design1_top: '$2'" \
            "verilog_design2_top: '$2'" \
            "liberty_files: [$(subst $(space),$(comma)$(space),$(strip $5))]" \
            "mode: replace" \
            "golden_x: free" \
            "coarse_cells: true" \
            "clock: ['$6']" \
            "reset: {$7: 0}" \
            "reset_cycles: 2" \
            "hints: ['in/stages']" \
            "budget_wall_s: $(LEC_WALL_SECONDS)" \
            "report_json: report.json" > $1/job.yaml

# Prove a synthesized netlist equal to the RTL. The folder holds in/net.v, the
# stages of its synthesis in in/stages, and in/apart/MODULE for each module
# that synthesis built apart (synth.sh). Each such module is proved alone in
# unit/MODULE and is a box of the design in the proof of the whole.
# $(call LEC_RUN,folder,top,sources,black boxes,libraries,clock,reset input)
LEC_RUN = (apart=$$(ls $1/in/apart 2> /dev/null | xargs); \
          for module in $$apart; do \
            unit=$1/unit/$$module; \
            mkdir -p $$unit/in; \
            cp $1/in/apart/$$module/netlist.v $$unit/in/net.v; \
            cp -r $1/in/apart/$$module/stages $$unit/in/stages; \
            $(call LEC_JOB,$$unit,$$module,$3,$4,$5,$6,$7) \
            && (cd $$unit && $(LEC_EXE) --config job.yaml) \
            && echo "equivalence of $$module: proved" \
            || { echo "equivalence of $$module: FAILED"; exit 1; }; \
          done; \
          mv $1/in/net.v $1/in/net_all.v; \
          awk -v apart=" $$apart " \
            '/^module / { name = $$2; sub(/\(.*/, "", name); \
                          skip = index(apart, " " name " ") > 0 } \
             !skip { print } \
             /^endmodule/ { skip = 0 }' $1/in/net_all.v > $1/in/net.v; \
          boxes=$$(for module in $$apart; do echo "--blackbox $$module"; done); \
          $(call LEC_JOB,$1,$2,$3,$4,$5,$6,$7,$$boxes) \
          && cd $1 && $(LEC_EXE) --config job.yaml)

# Prove a routed netlist equal to the synthesized one, register by register,
# since layout only buffers, sizes and places. The folder holds in/golden.v
# and in/net.v; the check runs inside the folder.
# $(call LEC_NET,folder,top,libraries,clock)
LEC_NET = (printf '%s\n' \
            "input_paths: ['in/golden.v', 'in/net.v']" \
            "verilog_design1_top: '$2'" \
            "verilog_design2_top: '$2'" \
            "liberty_files: [$(subst $(space),$(comma)$(space),$(strip $3))]" \
            "registers: paired" \
            "clock: ['$4']" \
            "budget_wall_s: $(LEC_WALL_SECONDS)" \
            "report_json: report.json" > $1/job.yaml \
          && cd $1 && $(LEC_EXE) --config job.yaml)

comma := ,
space := $(subst ,, )
