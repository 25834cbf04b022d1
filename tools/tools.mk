# Commands of the team's tools

# Simulator, with Verilator's options and C++ harnesses
SIM_VERILATE := poppy verilate
SIM_SV := poppy sim

# Synthesis, layout and equivalence
SYNTH := gatesyn
PNR := laypnr
EQUIV := eqcheck

# Design read: no latch, loop, undriven or multiply driven net; macros as port-only cells
ELAB_CHECK = gatesyn lint --top $(1) --rules chip --no-latches --ours $(3) --empty-blackboxes -f $(2)

# Synthesis, layout and equivalence recipes
include tools/synth.mk
