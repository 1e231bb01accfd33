# Entry points: lint, test and elab run in CI; the rest run on demand.
BUILD ?= $(CURDIR)/build
VERILATOR ?= verilator
SLANG ?= slang
JOBS ?= $(shell nproc)
VFLAGS ?= --assert -Wno-fatal -Wno-lint -Wno-style -Wno-UNOPTFLAT -O2 --x-assign unique --x-initial unique
BUILDS := large small

# COVERAGE
# COVERAGE=1 builds every bench with line and cover-property coverage into build/coverage, so the
# plain and the instrumented binaries never mix. Every process writes its own .dat file there.
COVERAGE ?=
ifneq ($(filter-out 0 1,$(COVERAGE)),)
$(error COVERAGE must be 0 or 1)
endif
ifeq ($(COVERAGE),1)
TEST_BUILD := $(BUILD)/coverage
COVERAGE_FLAGS := --coverage-line --coverage-user --coverage-per-instance \
  $(CURDIR)/dv/coverage/exclusions.vlt
COVERAGE_DEPS := dv/coverage/exclusions.vlt
else
TEST_BUILD := $(BUILD)
COVERAGE_FLAGS :=
COVERAGE_DEPS :=
endif
COVERAGE_BUILD := $(BUILD)/coverage

# Coverage data of the benches, per build, as shell patterns
COVERAGE_DATA_large :=
COVERAGE_DATA_small :=

.PHONY: all lint lint-format test elab model coverage coverage-long coverage-report formal mutants synth pnr clean test-top-small

all: lint test elab

# LINT
# Every RTL file must be formatted as the formatter writes it
VERIBLE_FORMAT ?= verible-verilog-format
RTL_FILES := $(sort $(wildcard rtl/*/*.sv rtl/*/*/*.sv))

lint: $(addprefix lint-,$(BUILDS)) lint-format

lint-format:
	@failed=0; \
	for file in $(RTL_FILES); do \
	  $(VERIBLE_FORMAT) --verify $$file >/dev/null 2>&1 || { echo "not formatted: $$file"; failed=$$((failed + 1)); }; \
	done; \
	echo "format: $$failed of $(words $(RTL_FILES)) RTL files differ"; \
	test $$failed -eq 0

lint-%:
	$(VERILATOR) --lint-only -Wall lint/waivers.vlt -f rtl/tmb_$*.f -f rtl/sva/sva.f --top-module tmb_top
	$(SLANG) --quiet -f rtl/tmb_$*.f -f rtl/sva/sva.f --top tmb_top

# TESTS
TEST_TARGETS :=

# Benches whose runs take seconds compile their models without optimization, because the optimizer
# spends minutes of processor time on the largest file of each coverage model
BENCH_OPT := -MAKEFLAGS OPT_FAST=-O0 -MAKEFLAGS OPT_GLOBAL=-O0

# Models that run for minutes compile their per-clock code at -O1 in place of Verilator's -Os. On the
# coverage models that took about a quarter less compile time and ran a little faster.
MODEL_OPT := -MAKEFLAGS OPT_FAST=-O1

# ASSERTION CONTROL
# The runtime's assertion-control query rebuilds a mask on each call, and the models call it at every
# evaluation of each assertion and cover point. Every Verilator bench links dv/sim/assert_control.cpp,
# which keeps the answers until a control changes, through the linker's --wrap option.
ASSERT_CONTROL_CALLS := _ZNK16VerilatedContext12assertCtlGetE23VerilatedAssertCtlQueryhh \
  _ZN16VerilatedContextC1Ev _ZN16VerilatedContext8assertOnEb _ZN16VerilatedContext11assertOnSetEhh \
  _ZN16VerilatedContext13assertOnClearEhh _ZN16VerilatedContext9assertCtlEjhh \
  _ZN16VerilatedContext11commandArgsEiPPKc _ZN16VerilatedContext14commandArgsAddEiPPKc
COMMA := ,
ASSERT_CONTROL := $(CURDIR)/dv/sim/assert_control.cpp \
  $(foreach symbol,$(ASSERT_CONTROL_CALLS),-LDFLAGS -Wl$(COMMA)--wrap=$(symbol))

-include $(sort $(wildcard dv/tb/*/bench.mk))

# The top-level suite is the longest target, so it starts first
test:
	@BUILD=$(BUILD) LOG_DIR=$(TEST_BUILD)/logs MAKE="$(MAKE)" scripts/run_tests.sh $(filter test-top,$(TEST_TARGETS)) $(filter-out test-top,$(TEST_TARGETS))

# COVERAGE REPORT
COVERAGE_POINTS := dv/coverage/cover_points.txt
COVERAGE_KNOWN := dv/coverage/known_misses.txt

# CI runs only part of the large build's top-level tests, so the report covers the small build, and
# coverage-long covers the large build with the CI and long lists both run
COVERAGE_BUILDS ?= small

coverage:
	@status=0; \
	$(MAKE) --no-print-directory test COVERAGE=1 || status=1; \
	$(MAKE) --no-print-directory coverage-report || status=1; \
	exit $$status

coverage-long:
	@status=0; \
	$(MAKE) --no-print-directory test COVERAGE=1 || status=1; \
	$(MAKE) --no-print-directory test-top-long COVERAGE=1 || status=1; \
	$(MAKE) --no-print-directory coverage-report COVERAGE_BUILDS=large || status=1; \
	exit $$status

coverage-report:
	python3 scripts/coverage_report.py --output $(COVERAGE_BUILD)/report \
	  --cover-points $(COVERAGE_POINTS) --known $(COVERAGE_KNOWN) --exclusions dv/coverage/exclusions.vlt \
	  $(foreach build,$(COVERAGE_BUILDS),$(foreach data,$(COVERAGE_DATA_$(build)),--data $(build) '$(data)'))

# FORMAL PROOFS
include formal/formal.mk

# PROTOCOL MODELS
# Rumur comes from the distribution's package, installed here when missing, as CI installs its own
model:
	@dpkg -s rumur >/dev/null 2>&1 || { apt-get update -qq && \
	  DEBIAN_FRONTEND=noninteractive apt-get install -y -qq rumur; }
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
