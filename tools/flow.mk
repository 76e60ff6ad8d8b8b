# Commands of the team's tools, included by the Makefile

SIM_HOOK := tools/sim.sh

# Synthesis lint: no latches, loops, undriven or multiply driven nets
ELAB_TOOL := gatesyn
ELAB_CMD = gatesyn lint --rules chip --no-latches --blackbox snk_clk_gate

TOOL_VERSIONS = poppy --version; gatesyn --version; eqcheck --version; laypnr -version

# Synthesis: gatesyn script at the slow corner (args TOP FILE_LIST SDC OUT_DIR THREADS DEFINES LIBERTY...)
SYNTH_THREADS ?= 4
SYNTH_DEFINES := SNK_ASAP7_MACROS SNK_ASAP7_CELLS
SYNTH_CMD = gatesyn tools/synth.tcl
# Estimated setup slack, CPU time and peak memory of a run, from its log
SYNTH_FIGURES = awk -f tools/synth_figures.awk

# Layout: the stock OpenROAD-flow-scripts with laypnr in place of openroad
PNR_EXE = $(or $(shell command -v laypnr),$(error laypnr is not on PATH))
PNR_CORES ?= 4

# Equivalence of a routed netlist with its RTL (args UNIT FILE_LIST NETLIST STAGES_DIR WORK_DIR DEFINES LIBERTY...)
EQ_CMD = tools/eqcheck.sh
