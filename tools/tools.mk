# Commands of the team's synthesis, simulation and equivalence tools.
GATESYN ?= gatesyn
POPPY ?= poppy

# ELABORATION
# Reads each build as synthesis would and refuses latches, loops, undriven and multiply driven nets.
# The clock gate cell is a black box, as it maps to the library's integrated clock gate.
elab: $(addprefix elab-,$(BUILDS))

elab-%:
	$(GATESYN) lint --top tmb_top --rules chip --no-latches --blackbox tmb_clock_gate -f rtl/tmb_$*.f
