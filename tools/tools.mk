# Tool commands of the flow, included by the Makefile

# Simulation
SIM_RUN := tools/sim-run

# Elaboration check of the whole design by the synthesis tool, of the top in ELAB_TOP
ELAB_TOP ?= ty_pta_top
ELAB = gatesyn lint --rules chip --no-latches --top $(ELAB_TOP)

# Open tools
VERILATOR := verilator
SLANG := slang
