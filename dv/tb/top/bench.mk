TEST_TARGETS += test-top
# The large build's data includes the long list, so its report needs both lists run (coverage-long)
COVERAGE_DATA_large += $(COVERAGE_BUILD)/top/large/logs/*.dat $(COVERAGE_BUILD)/top/large/logs-long/*.dat
COVERAGE_DATA_small += $(COVERAGE_BUILD)/top/small/logs/*.dat

TOP_BUILD := $(TEST_BUILD)/top
TOP_SUITE ?= dv/tests/cases/top_ci.txt
TOP_LONG_SUITE ?= dv/tests/cases/top_long.txt
TOP_KNOWN ?= dv/tests/cases/known_failing.txt
# A test's wall-clock guard against a hang. The cycle watchdog decides a test's failure. The longest
# large-build test on a coverage build (repair_flow, now in the long list) has used 1,146 s of
# processor time and needed more than 1,800 s of wall time on a machine loaded about twice over.
TOP_TIMEOUT ?= 3600
TOP_JOBS ?= $(shell nproc)
TOP_SOURCES := $(abspath $(wildcard dv/harness/*.cpp) dv/ram/sram_model.cpp dv/ram/sram_registry.cpp \
                 $(wildcard dv/model/*.cpp) $(wildcard dv/tests/top/*.cpp))
TOP_DEPENDS := $(TOP_SOURCES) $(wildcard dv/harness/*.h dv/ram/*.h dv/model/*.h dv/tests/top/*.h) include/tmb_regs.h \
               $(wildcard rtl/*.f rtl/*/*.f rtl/*/*.sv rtl/*/*/*.sv dv/ram/*.sv dv/ram/ram.f) \
               dv/harness/tmb_harness_top.sv dv/harness/tmb_chain_damage.sv dv/tb/top/bench.mk dv/sim/assert_control.cpp \
               $(COVERAGE_DEPS)
TOP_CFLAGS := -I$(CURDIR)/dv/harness -I$(CURDIR)/dv/ram -I$(CURDIR)/dv/model -I$(CURDIR)/include -DTMB_CHECK_DPI
TOP_TRACE ?=

.PHONY: build-top-large build-top-small test-top test-top-long

build-top-large: $(TOP_BUILD)/large/Vtmb_harness_top
build-top-small: $(TOP_BUILD)/small/Vtmb_harness_top

# The harness top reports the build constants, so one set of C++ sources serves both builds. The
# code that runs once at start (Verilator's Slow files, with every coverage point's registration) is
# compiled without optimization, which takes minutes off each build of the large model. The rest is
# compiled at -O1 (MODEL_OPT).
# Modules are kept apart (-fno-inline), so the instances of one module and shape share one copy of
# their code. Flattened, the small coverage model came to 59 MB of C++ and the large one to 213 MB.
# Kept apart, the small one comes to 34 MB, with the same coverage points and no slower tests.
# Verilator would join its output files into one group per build job, and a single group of the large
# model then held most of the build. The files are kept apart, so the compiler runs spread over every
# core and a mutant copy recompiles only the files its change touches. The large model's clocked
# block for its 64 fail slots is one function of several megabytes, which took one compiler run
# 13 minutes, so long functions are split as well. Verilator leaves the job count
# to a calling make that runs a job server, which would hold both models to that make's few jobs, so
# its build runs with no make flags and takes every core.
TOP_SPLIT ?= --output-groups 0 --output-split-cfuncs 5000

$(TOP_BUILD)/%/Vtmb_harness_top: $(TOP_DEPENDS) dv/tmb_dv_%.f
	mkdir -p $(TOP_BUILD)/$*
	MAKEFLAGS= $(VERILATOR) $(VFLAGS) --cc --exe --build -j 0 $(if $(TOP_TRACE),--trace-fst) $(COVERAGE_FLAGS) $(TOP_SPLIT) \
	  -fno-inline -MAKEFLAGS OPT_SLOW=-O0 $(MODEL_OPT) \
	  --top-module tmb_harness_top \
	  -Mdir $(TOP_BUILD)/$* -f dv/tmb_dv_$*.f dv/harness/tmb_harness_top.sv dv/harness/tmb_chain_damage.sv $(TOP_SOURCES) \
	  -CFLAGS "$(TOP_CFLAGS)" -LDFLAGS -lz $(ASSERT_CONTROL)

$(TOP_BUILD)/sram_model_test: dv/ram/sram_model.cpp dv/ram/sram_model_test.cpp dv/ram/sram_model.h
	mkdir -p $(TOP_BUILD)
	$(CXX) -std=c++17 -O2 -Wall -o $@ dv/ram/sram_model.cpp dv/ram/sram_model_test.cpp

# Runs a list on both builds at once, with each build's logs and coverage data in its folder $(4).
# The two runners share TOP_JOBS places through job tokens, so the longer build's tests fill the cores
# that the shorter one leaves. Tests in the known-failure list are reported as XFAIL or XPASS and do
# not fail the target.
define top_suite
	@passed=0; failed=0; known=0; surprise=0; status=0; pids=""; \
	rm -rf $(TOP_BUILD)/tokens-$(1); mkdir -p $(TOP_BUILD)/tokens-$(1); \
	for run in $(2) large small; do \
	  log=$(TOP_BUILD)/$(1)-$$run.log; \
	  if [ $$run = model ]; then \
	    $(TOP_BUILD)/sram_model_test >$$log 2>&1 & \
	  else \
	    mkdir -p $(TOP_BUILD)/$$run/$(4); rm -f $(TOP_BUILD)/$$run/$(4)/*.dat; \
	    $(TOP_BUILD)/$$run/Vtmb_harness_top --build $$run --suite $(3) --known $(TOP_KNOWN) --jobs $(TOP_JOBS) \
	      --job-tokens $(TOP_BUILD)/tokens-$(1) --timeout $(TOP_TIMEOUT) --log-dir $(TOP_BUILD)/$$run/$(4) \
	      --openocd-dir $(CURDIR)/dv/openocd >$$log 2>&1 & \
	  fi; \
	  pids="$$pids $$!"; \
	done; \
	for pid in $$pids; do wait $$pid || status=1; done; \
	for run in $(2) large small; do \
	  log=$(TOP_BUILD)/$(1)-$$run.log; \
	  grep -E '^(PASS|FAIL|XPASS|XFAIL) ' $$log | sed "s/^/$$run: /"; \
	  line=$$(grep -E '^[0-9]+ passed, [0-9]+ failed$$' $$log | tail -n 1); \
	  if [ -z "$$line" ]; then \
	    echo "$$run: no closing count, see $$log"; tail -n 20 $$log; failed=$$((failed + 1)); status=1; \
	  else \
	    passed=$$((passed + $${line%% passed*})); \
	    rest=$${line#* passed, }; failed=$$((failed + $${rest%% failed*})); \
	  fi; \
	  kline=$$(grep -E '^[0-9]+ known failures, [0-9]+ known-failing tests passed$$' $$log | tail -n 1); \
	  if [ -n "$$kline" ]; then \
	    known=$$((known + $${kline%% known failures*})); \
	    rest=$${kline#* known failures, }; surprise=$$((surprise + $${rest%% known-failing*})); \
	  fi; \
	done; \
	echo "$$known known failures, $$surprise known-failing tests passed"; \
	echo "$$passed passed, $$failed failed"; \
	exit $$status
endef

test-top: $(TOP_BUILD)/sram_model_test build-top-large build-top-small
	$(call top_suite,ci,model,$(TOP_SUITE),logs)

# The long list, outside CI: runs past a minute each and the large build's runs that CI leaves out
test-top-long: build-top-large build-top-small
	$(call top_suite,long,,$(TOP_LONG_SUITE),logs-long)
