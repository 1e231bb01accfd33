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

# SIMULATOR
# Sign-off simulations, outside CI. poppy verilate takes Verilator's options and builds the C++
# top-level harness; poppy sim runs a plain SystemVerilog bench in four states.
POPPY_BUILD := $(BUILD)/poppy
POPPY_JOBS ?= 2
POPPY_VFLAGS ?= $(VFLAGS)
POPPY_HARNESS_SOURCES := $(TOP_SOURCES) -CFLAGS "$(TOP_CFLAGS)" -LDFLAGS -lz

ASAP7_CELL_MODELS = $(addprefix $(FLOW_HOME)/platforms/asap7/verilog/stdcell/, \
  asap7sc7p5t_AO_RVT_TT_201020.v asap7sc7p5t_INVBUF_RVT_TT_201020.v asap7sc7p5t_OA_RVT_TT_201020.v \
  asap7sc7p5t_SEQ_RVT_TT_220101.v asap7sc7p5t_SIMPLE_RVT_TT_201020.v)
GATE_NETLIST := $(BUILD)/synth/small/tmb_top.v

.PHONY: sim-checkers sim-checkers-ci gate-small gate-small-test gate-small-reset check-poppy

check-poppy:
	@command -v $(POPPY) >/dev/null || { echo "missing tool: $(POPPY)"; exit 1; }

# RTL with every bound checker, top-level tests of the small build. A failed assertion fails the run.
SIM_CHECKER_TESTS ?= smoke:1 march_stuck_at:1 status_snapshot:1 reset_core_mid_packet:1 \
  tap_reset_in_flight:1 scan_load_capture:1

sim-checkers: $(POPPY_BUILD)/checkers-small/Vtmb_harness_top
	tools/harness_run.sh $< small $(POPPY_BUILD)/checkers-small/run.log $(SIM_CHECKER_TESTS)

# Every small-build line of the CI list, about 14 minutes
SIM_CHECKER_CI_TESTS = $(shell awk 'NF >= 2 && $$1 ~ /^[a-z]/ && ($$3 == "" || $$3 == "small") \
  {print $$1 ":" $$2}' $(TOP_SUITE))

sim-checkers-ci: $(POPPY_BUILD)/checkers-small/Vtmb_harness_top
	tools/harness_run.sh $< small $(POPPY_BUILD)/checkers-small/ci.log $(SIM_CHECKER_CI_TESTS)

$(POPPY_BUILD)/checkers-small/Vtmb_harness_top: $(TOP_DEPENDS) dv/tmb_dv_small.f | check-poppy
	rm -rf $(POPPY_BUILD)/checkers-small && mkdir -p $(POPPY_BUILD)/checkers-small
	$(POPPY) verilate $(POPPY_VFLAGS) --cc --exe --build -j $(POPPY_JOBS) --top-module tmb_harness_top \
	  -Mdir $(POPPY_BUILD)/checkers-small -f dv/tmb_dv_small.f dv/harness/tmb_harness_top.sv \
	  dv/harness/tmb_chain_damage.sv $(POPPY_HARNESS_SOURCES) > $(POPPY_BUILD)/checkers-small.log 2>&1 \
	  || { tail -n 30 $(POPPY_BUILD)/checkers-small.log; exit 1; }

# GATE LEVEL
# The small build's netlist from make synth-small, with the platform's RVT cell models and the
# behavioural models of the RAM macros. The checkers and the chain damage hook bind to RTL modules
# that the flat netlist no longer has, so they are left out.
GATE_TEST ?= smoke:1 diag_full_rate:1

$(GATE_NETLIST):
	@echo "gate-small: no netlist at $@, run make synth-small"; exit 1

gate-small: gate-small-test gate-small-reset

gate-small-test: $(POPPY_BUILD)/gate-small/Vtmb_harness_top
	tools/harness_run.sh $< small $(POPPY_BUILD)/gate-small/run.log $(GATE_TEST)

$(POPPY_BUILD)/gate-small/Vtmb_harness_top: $(GATE_NETLIST) $(TOP_DEPENDS) | check-poppy
	@test -n "$(FLOW_HOME)" || { echo "gate-small: FLOW_HOME must name the flow folder of OpenROAD-flow-scripts"; exit 1; }
	rm -rf $(POPPY_BUILD)/gate-small && mkdir -p $(POPPY_BUILD)/gate-small
	$(POPPY) verilate $(POPPY_VFLAGS) --cc --exe --build -j $(POPPY_JOBS) --top-module tmb_harness_top \
	  -Mdir $(POPPY_BUILD)/gate-small -f rtl/pkg_small.f -f dv/fuse/fuse.f dv/harness/tmb_harness_top.sv \
	  $(GATE_NETLIST) -f rtl/ram/macros/macros.f $(ASAP7_CELL_MODELS) $(POPPY_HARNESS_SOURCES) \
	  > $(POPPY_BUILD)/gate-small.log 2>&1 || { tail -n 30 $(POPPY_BUILD)/gate-small.log; exit 1; }

# Four states from X, no random start, timing off in the cell models
gate-small-reset: dv/gate/tmb_gate_reset_tb.sv | check-poppy
	@test -n "$(FLOW_HOME)" || { echo "gate-small: FLOW_HOME must name the flow folder of OpenROAD-flow-scripts"; exit 1; }
	@test -f $(GATE_NETLIST) || { echo "gate-small: no netlist at $(GATE_NETLIST), run make synth-small"; exit 1; }
	mkdir -p $(POPPY_BUILD)
	$(POPPY) sim --timescale 1ns/1ps -nospecify --top tmb_gate_reset_tb -f rtl/pkg_small.f -f dv/fuse/fuse.f \
	  $(GATE_NETLIST) -f rtl/ram/macros/macros.f $(ASAP7_CELL_MODELS) dv/gate/tmb_gate_reset_tb.sv \
	  > $(POPPY_BUILD)/gate-small-reset.log 2>&1; status=$$?; \
	  grep -A 40 "^reset held" $(POPPY_BUILD)/gate-small-reset.log; \
	  if [ $$status -ne 0 ] || ! grep -q "^boot_done high" $(POPPY_BUILD)/gate-small-reset.log; then \
	    tail -n 30 $(POPPY_BUILD)/gate-small-reset.log; exit 1; \
	  fi
