# Entry points: lint, test and elab run in CI; the rest run on demand.
BUILD ?= $(CURDIR)/build
VERILATOR ?= verilator
SLANG ?= slang
JOBS ?= $(shell nproc)
VFLAGS ?= --assert -Wno-fatal -Wno-lint -Wno-style -Wno-UNOPTFLAT -O2 --x-assign unique --x-initial unique
BUILDS := large small

.PHONY: all lint test elab model coverage formal mutants synth pnr clean test-top-small

all: lint test elab

# LINT
lint: $(addprefix lint-,$(BUILDS))

lint-%:
	$(VERILATOR) --lint-only -Wall lint/waivers.vlt -f rtl/tmb_$*.f -f rtl/sva/sva.f --top-module tmb_top
	$(SLANG) --quiet -f rtl/tmb_$*.f -f rtl/sva/sva.f --top tmb_top

# TESTS
TEST_TARGETS :=
-include $(sort $(wildcard dv/tb/*/bench.mk))

test:
	@BUILD=$(BUILD) MAKE="$(MAKE)" scripts/run_tests.sh $(TEST_TARGETS)

# FORMAL PROOFS
include formal/formal.mk

# PROTOCOL MODELS
model:
	$(MAKE) -C model BUILD_DIR=$(BUILD)/protocol

clean:
	rm -rf $(BUILD)

# Synthesis, layout, the simulator and equivalence
include tools/tools.mk

# MUTANTS
MUTANT_ROWS ?=

mutants:
	BUILD=$(BUILD) scripts/mutants_run.sh $(MUTANT_ROWS)

test-top-small: build-top-small
	mkdir -p $(TOP_BUILD)/small/mutant-logs
	$(TOP_BUILD)/small/Vtmb_harness_top --build small --suite dv/tests/cases/top_ci.txt \
	  --openocd-dir $(CURDIR)/dv/openocd --log-dir $(TOP_BUILD)/small/mutant-logs
