# Commands of the team's synthesis, simulation and equivalence tools.
GATESYN ?= gatesyn
POPPY ?= poppy

# ELABORATION
# Reads each build as synthesis would and refuses latches, loops, undriven and multiply driven nets.
elab: $(addprefix elab-,$(BUILDS))

elab-%:
	$(GATESYN) lint --top tmb_top --rules chip --no-latches -f rtl/tmb_$*.f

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

.PHONY: sim-checkers sim-checkers-ci sim-ecc-props gate-small gate-small-test gate-small-reset check-poppy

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

# Concurrent form of the ECC code proof, every column pair with fixed and random data words
ECC_PROPS_FILES := rtl/pkg/tmb_pkg.sv rtl/pkg/tmb_ecc_pkg.sv rtl/array/tmb_ecc_encode.sv \
  rtl/array/tmb_ecc_decode.sv formal/tmb_ecc_props.sv formal/tmb_ecc_props_tb.sv
ECC_PROPS_SEED ?= 1

sim-ecc-props: | check-poppy
	mkdir -p $(POPPY_BUILD)
	$(POPPY) sim --timescale 1ns/1ps --top tmb_ecc_props_tb --seed $(ECC_PROPS_SEED) $(ECC_PROPS_FILES) \
	  > $(POPPY_BUILD)/ecc-props.log 2>&1; status=$$?; \
	  if [ $$status -ne 0 ] || ! grep "^ecc props: " $(POPPY_BUILD)/ecc-props.log; then \
	    head -n 20 $(POPPY_BUILD)/ecc-props.log; echo "sim-ecc-props: failed (exit $$status)"; exit 1; \
	  fi

# GATE LEVEL
# The small build's netlist from make synth-small, with the platform's RVT cell models and the
# behavioural models of the RAM macros. The checkers and the chain damage hook bind to RTL modules
# that the flat netlist no longer has, so they are left out.
GATE_TEST ?= smoke:1 diag_full_rate:1 ecc_gate_traffic:1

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

# LAYOUT
# The small build, whole, through the stock OpenROAD-flow-scripts flow with laypnr in place of
# openroad. The flow takes the netlist of tools/synth.tcl as its synthesis result: the two result
# files are copied in and given to make with -o, or make would run the flow's own synthesis again.
LAYPNR ?= laypnr
EQCHECK ?= eqcheck
PNR_BUILD := small
PNR_CORES ?= 3
PNR_DIR := $(BUILD)/pnr
PNR_SYNTH := $(PNR_DIR)/synth
PNR_RESULTS := $(PNR_DIR)/results/asap7/tmb/$(PNR_BUILD)
PNR_REPORTS := $(PNR_DIR)/reports/asap7/tmb/$(PNR_BUILD)
PNR_LOGS := $(PNR_DIR)/logs/asap7/tmb/$(PNR_BUILD)
PNR_TIMES := $(PNR_DIR)/stage_times.txt

PNR_FLOW = $(MAKE) --no-print-directory -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(CURDIR)/syn/config.mk \
  FLOW_VARIANT=$(PNR_BUILD) WORK_HOME=$(PNR_DIR) OPENROAD_EXE=$(shell command -v $(LAYPNR)) \
  NUM_CORES=$(PNR_CORES) SYNTH_NETLIST_FILES=$(PNR_SYNTH)/tmb_top.v \
  -o $(PNR_RESULTS)/1_2_yosys.v -o $(PNR_RESULTS)/1_2_yosys.sdc

.PHONY: pnr-layout pnr-report pnr-eqcheck check-laypnr

check-laypnr:
	@command -v $(LAYPNR) >/dev/null || { echo "missing tool: $(LAYPNR)"; exit 1; }
	@command -v $(EQCHECK) >/dev/null || { echo "missing tool: $(EQCHECK)"; exit 1; }
	@test -n "$(FLOW_HOME)" || { echo "pnr: FLOW_HOME must name the flow folder of OpenROAD-flow-scripts"; exit 1; }

# Every step runs even after a failure, so that one call shows every check. A missing result then
# fails the steps behind it.
pnr:
	@status=0; \
	$(MAKE) --no-print-directory pnr-layout || status=1; \
	$(MAKE) --no-print-directory pnr-report || status=1; \
	$(MAKE) --no-print-directory pnr-eqcheck || status=1; \
	cat $(PNR_TIMES); \
	exit $$status

pnr-layout: | check-laypnr
	rm -rf $(PNR_DIR) && mkdir -p $(PNR_SYNTH) $(PNR_RESULTS)
	@start=$$(date +%s); \
	$(GATESYN) tools/synth.tcl $(PNR_BUILD) $(PNR_SYNTH) $(PNR_CORES) $(PNR_SYNTH)/stages \
	  > $(PNR_SYNTH)/synth.log 2>&1 || { tail -n 20 $(PNR_SYNTH)/synth.log; exit 1; }; \
	echo "synthesis $$(( $$(date +%s) - start )) s" >> $(PNR_TIMES)
	cp -p $(PNR_SYNTH)/tmb_top.v $(PNR_RESULTS)/1_2_yosys.v
	cp -p syn/tmb_top.sdc $(PNR_RESULTS)/1_2_yosys.sdc
	@start=$$(date +%s); \
	$(PNR_FLOW) finish > $(PNR_DIR)/flow.log 2>&1; status=$$?; \
	echo "layout $$(( $$(date +%s) - start )) s" >> $(PNR_TIMES); \
	if [ $$status -ne 0 ]; then tail -n 30 $(PNR_DIR)/flow.log; exit 1; fi

pnr-report:
	python3 scripts/pnr_report.py --reports $(PNR_REPORTS) --logs $(PNR_LOGS)

# EQUIVALENCE OF THE ROUTED NETLIST
# Proved in two jobs whose chain gives the routed netlist against the RTL: the synthesized netlist
# against the RTL's reference, guided by the synthesis stages, then the routed netlist against the
# synthesized one, gate against gate. eqcheck refuses inputs in its working folder and paths through
# links, so each job copies its inputs one folder below its own folder. The two clocks are
# asynchronous, so the pulse rule is off and crossings are not checked. The reference holds x where
# the RTL leaves a value open (reads past the end of an array, defaults of cases), so an x of the
# reference may take any value.
PNR_EQ := $(PNR_DIR)/eqcheck
comma := ,
PNR_EQ_WALL ?= 5400
PNR_EQ_THREADS ?= 2
PNR_EQ_LIBS = $(addprefix $(FLOW_HOME)/platforms/asap7/lib/NLDM/, \
  asap7sc7p5t_AO_RVT_SS_nldm_211120.lib.gz asap7sc7p5t_INVBUF_RVT_SS_nldm_220122.lib.gz \
  asap7sc7p5t_OA_RVT_SS_nldm_211120.lib.gz asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib \
  asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120.lib.gz \
  fakeram7_2048x39.lib fakeram7_256x32.lib fakeregfile_64x64.lib)

# The job file of $(1), golden $(2) and candidate $(3) in in/, then its other keys $(4)
define eqcheck_job
@libs=""; for lib in $(PNR_EQ_LIBS); do libs="$$libs, '$$lib'"; done; \
{ \
  echo "input_paths:"; \
  echo "  - [$(2)]"; \
  echo "  - [$(3)]"; \
  echo "verilog_design1_top: 'tmb_top'"; \
  echo "verilog_design2_top: 'tmb_top'"; \
  echo "liberty_files: [$${libs#, }]"; \
  echo "mode: replace"; \
  echo "clock: ['clk', 'tck']"; \
  echo "control_rule: off"; \
  for line in $(4); do echo "$$line" | tr '=' ' '; done; \
  echo "report_json: 'report.json'"; \
  echo "budget_wall_s: $(PNR_EQ_WALL)"; \
  echo "threads: $(PNR_EQ_THREADS)"; \
} > $(1)/job.yaml
endef

# Runs the job in $(1) and leaves passed there only on exit 0
define eqcheck_run
@start=$$(date +%s); \
cd $(1) && $(EQCHECK) --config job.yaml > eqcheck.log 2>&1; status=$$?; \
echo "equivalence, $(2): $$(( $$(date +%s) - start )) s, exit $$status" >> $(PNR_TIMES); \
grep -v "search is at work" eqcheck.log | tail -n 4; \
if [ $$status -ne 0 ]; then echo "pnr-eqcheck: $(2) not proved, eqcheck exit $$status"; exit 1; fi; \
touch passed
endef

pnr-eqcheck: $(PNR_EQ)/rtl/passed $(PNR_EQ)/layout/passed

$(PNR_EQ)/rtl/passed: | check-laypnr
	@for file in $(PNR_SYNTH)/reference.v $(PNR_SYNTH)/reference.v.boxes $(PNR_SYNTH)/tmb_top.v; do \
	  test -f $$file || { echo "pnr-eqcheck: no $$file"; exit 1; }; \
	done
	@test -d $(PNR_SYNTH)/stages || { echo "pnr-eqcheck: no synthesis stages"; exit 1; }
	rm -rf $(@D) && mkdir -p $(@D)/in
	cp $(PNR_SYNTH)/reference.v $(PNR_SYNTH)/reference.v.boxes $(@D)/in/
	cp $(PNR_SYNTH)/tmb_top.v $(@D)/in/synthesized.v
	cp -r $(PNR_SYNTH)/stages $(@D)/in/stages
	$(call eqcheck_job,$(@D),'in/reference.v'$(comma) 'in/reference.v.boxes',\
	  'in/synthesized.v'$(comma) 'in/reference.v.boxes',golden_x:=dont_care coarse_cells:=true \
	  "hints:=['in/stages']")
	$(call eqcheck_run,$(@D),synthesized netlist against the RTL)

$(PNR_EQ)/layout/passed: | check-laypnr
	@for file in $(PNR_SYNTH)/tmb_top.v $(PNR_RESULTS)/6_final.v; do \
	  test -f $$file || { echo "pnr-eqcheck: no $$file"; exit 1; }; \
	done
	rm -rf $(@D) && mkdir -p $(@D)/in
	cp $(PNR_SYNTH)/tmb_top.v $(@D)/in/synthesized.v
	cp $(PNR_RESULTS)/6_final.v $(@D)/in/routed.v
	$(call eqcheck_job,$(@D),'in/synthesized.v','in/routed.v',)
	$(call eqcheck_run,$(@D),routed netlist against the synthesized one)
