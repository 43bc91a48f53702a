# commands of the team's simulator, synthesis and equivalence tools; the rest of the flow names none of them

# simulator: verilator-compatible build of c++ harnesses, and sv testbenches
SIM_VERILATE ?= poppy verilate
SIM_VERSION = poppy --version

# elaboration check of one top: no latch, loop, undriven or multiply driven net
ELAB_CMD = gatesyn lint --top $(1) --rules chip --no-latches -F rtl/gdv.f
ELAB_VERSION = gatesyn --version
