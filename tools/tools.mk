# Tool commands of the flow, included by the Makefile

# Simulation
SIM_RUN := tools/sim-run

# Elaboration check of the whole design by the synthesis tool
ELAB = gatesyn lint --rules chip --no-latches --top ty_pta_top

# Open tools
VERILATOR := verilator
SLANG := slang
