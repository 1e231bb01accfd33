# Top-level tests: the C++ harness around tmb_top, built once per build
TEST_TARGETS += test-top

TOP_BUILD := $(BUILD)/top
TOP_SUITE ?= dv/tests/cases/top_ci.txt
TOP_TIMEOUT ?= 900
TOP_SOURCES := $(abspath $(wildcard dv/harness/*.cpp) dv/ram/sram_model.cpp dv/ram/sram_registry.cpp \
                 $(wildcard dv/tests/top/*.cpp))
TOP_DEPENDS := $(TOP_SOURCES) $(wildcard dv/harness/*.h dv/ram/*.h dv/tests/top/*.h) \
               $(wildcard rtl/*.f rtl/*/*.f rtl/*/*.sv rtl/*/*/*.sv dv/ram/*.sv dv/ram/ram.f) \
               dv/harness/tmb_harness_top.sv dv/tb/top/bench.mk
TOP_CFLAGS := -I$(CURDIR)/dv/harness -I$(CURDIR)/dv/ram -DTMB_CHECK_DPI
TOP_TRACE ?=

.PHONY: build-top-large build-top-small test-top

build-top-large: $(TOP_BUILD)/large/Vtmb_harness_top
build-top-small: $(TOP_BUILD)/small/Vtmb_harness_top

# The harness top reports the build constants, so one set of C++ sources serves both builds
$(TOP_BUILD)/%/Vtmb_harness_top: $(TOP_DEPENDS) dv/tmb_dv_%.f
	mkdir -p $(TOP_BUILD)/$*
	$(VERILATOR) $(VFLAGS) --cc --exe --build -j 0 $(if $(TOP_TRACE),--trace-fst) --top-module tmb_harness_top \
	  -Mdir $(TOP_BUILD)/$* -f dv/tmb_dv_$*.f dv/harness/tmb_harness_top.sv $(TOP_SOURCES) \
	  -CFLAGS "$(TOP_CFLAGS)" -LDFLAGS -lz

$(TOP_BUILD)/sram_model_test: dv/ram/sram_model.cpp dv/ram/sram_model_test.cpp dv/ram/sram_model.h
	mkdir -p $(TOP_BUILD)
	$(CXX) -std=c++17 -O2 -Wall -o $@ dv/ram/sram_model.cpp dv/ram/sram_model_test.cpp

# Runs the SRAM model's own test and the list on both builds, then sums the counts
test-top: $(TOP_BUILD)/sram_model_test build-top-large build-top-small
	@passed=0; failed=0; status=0; \
	for run in model large small; do \
	  log=$(TOP_BUILD)/$$run.log; \
	  if [ $$run = model ]; then \
	    $(TOP_BUILD)/sram_model_test >$$log 2>&1 || status=1; \
	  else \
	    mkdir -p $(TOP_BUILD)/$$run/logs; \
	    $(TOP_BUILD)/$$run/Vtmb_harness_top --build $$run --suite $(TOP_SUITE) \
	      --timeout $(TOP_TIMEOUT) --log-dir $(TOP_BUILD)/$$run/logs \
	      --openocd-dir $(CURDIR)/dv/openocd >$$log 2>&1 || status=1; \
	  fi; \
	  grep -E '^(PASS|FAIL) ' $$log | sed "s/^/$$run: /"; \
	  line=$$(grep -E '^[0-9]+ passed, [0-9]+ failed$$' $$log | tail -n 1); \
	  if [ -z "$$line" ]; then \
	    echo "$$run: no closing count, see $$log"; tail -n 20 $$log; failed=$$((failed + 1)); status=1; \
	  else \
	    passed=$$((passed + $${line%% passed*})); \
	    rest=$${line#* passed, }; failed=$$((failed + $${rest%% failed*})); \
	  fi; \
	done; \
	echo "$$passed passed, $$failed failed"; \
	exit $$status
