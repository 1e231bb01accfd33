# Commands of the team's synthesis, simulation and equivalence tools.
GATESYN ?= gatesyn
POPPY ?= poppy

# ELABORATION
# Reads each build as synthesis would and refuses latches, loops, undriven and multiply driven nets.
# The clock gate cell is a black box, as it maps to the library's integrated clock gate.
elab: $(addprefix elab-,$(BUILDS))

elab-%:
	$(GATESYN) lint --top tmb_top --rules chip --no-latches --blackbox tmb_clock_gate -f rtl/tmb_$*.f

# SYNTHESIS
# Full-size synthesis of each build at the slow corner and the core clock, with the worst setup path
# of every unit. The script defines TMB_RAM_MACROS, under which the RAM wrappers must build arrays
# over 4,096 bits from macros, or synthesis refuses those arrays.
SYNTH_THREADS ?= 4

synth: $(addprefix synth-,$(BUILDS))
	@for build in $(BUILDS); do \
	  grep -H "^setup:" $(BUILD)/synth/$$build/units.txt || exit 1; \
	done
	@! grep -q "^setup: MISSED" $(foreach build,$(BUILDS),$(BUILD)/synth/$(build)/units.txt)

synth-%:
	@test -n "$(FLOW_HOME)" || { echo "synth: FLOW_HOME must name the flow folder of OpenROAD-flow-scripts"; exit 1; }
	@for wrapper in rtl/ram/tmb_ram_1p.sv rtl/ram/tmb_ram_1r1w.sv; do \
	  grep -q TMB_RAM_MACROS $$wrapper || { echo "synth: $$wrapper has no macro mapping"; exit 1; }; \
	done
	@rm -rf $(BUILD)/synth/$* && mkdir -p $(BUILD)/synth/$*
	$(GATESYN) tools/synth.tcl $* $(BUILD)/synth/$* $(SYNTH_THREADS) > $(BUILD)/synth/$*/synth.log 2>&1 \
	  || { tail -n 20 $(BUILD)/synth/$*/synth.log; exit 1; }
	@grep -h "FLOW-040" $(BUILD)/synth/$*/synth.log
	@cat $(BUILD)/synth/$*/units.txt

# The synthesis tool must be present for elab
.PHONY: check-tools
check-tools:
	@command -v $(GATESYN) >/dev/null || { echo "missing tool: $(GATESYN)"; exit 1; }
