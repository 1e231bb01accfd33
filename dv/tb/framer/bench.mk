FRAMER_TB := dv/tb/framer
FRAMER_OUT := $(TEST_BUILD)/framer
FRAMER_SOURCES := \
	-f rtl/if/if.f \
	-f rtl/common/common.f \
	-f rtl/ingress/ingress.f \
	-f rtl/sva/ingress_sva.f \
	rtl/sva/tmb_fifo_checker.sv \
	$(FRAMER_TB)/tmb_framer_bench.sv
FRAMER_CPP := $(CURDIR)/$(FRAMER_TB)/framer_tb.cpp $(CURDIR)/$(FRAMER_TB)/framer_model.cpp
FRAMER_DEPS := $(wildcard rtl/pkg/*.sv rtl/pkg/*/*.sv rtl/if/*.sv rtl/common/*.sv rtl/ingress/*.sv \
	rtl/*.f rtl/*/*.f rtl/sva/tmb_framer_checker.sv rtl/sva/tmb_framer_cover.sv \
	rtl/sva/tmb_fifo_checker.sv $(FRAMER_TB)/*) $(COVERAGE_DEPS)
FRAMER_SEED ?= 1

# CI runs the frame-lock check on 5,000 corrupted packets per port and build. test-framer-long runs
# 100,000 per port in the large build, which give the README's figure, and 20,000 in the small build.
FRAMER_EPISODES_large ?= 5000
FRAMER_EPISODES_small ?= 5000
FRAMER_LONG_EPISODES := 100000
FRAMER_LONG_EPISODES_small := 20000
FRAMER_DEFINE_small := -DFRAMER_BUILD_SMALL

# Builds the bench for one package list into $(1)
define framer_build
	@mkdir -p $(@D)
	$(VERILATOR) $(VFLAGS) -Wno-fatal --cc --exe --build --assert -j 2 $(COVERAGE_FLAGS) $(ASSERT_CONTROL) -Mdir $(@D) \
		-f rtl/pkg_$(1).f $(FRAMER_SOURCES) --top-module tmb_framer_bench \
		-CFLAGS "-O2 -I$(CURDIR)/$(FRAMER_TB) $(FRAMER_DEFINE_$(1))" -LDFLAGS -lz \
		$(FRAMER_CPP) -o Vtmb_framer_bench > $(@D)/build.log 2>&1 || (tail -40 $(@D)/build.log; exit 1)
endef

# Runs both builds' binaries under $(1) with extra arguments $(2) and sums their closing counts
define framer_run
	@status=0; \
	for build in large small; do \
		episodes=$(FRAMER_EPISODES_large); [ $$build = small ] && episodes=$(FRAMER_EPISODES_small); \
		echo "framer bench, $$build build"; \
		$(1)-$$build/Vtmb_framer_bench --seed $(FRAMER_SEED) --episodes $$episodes $(2) \
			> $(1)-$$build/test.log 2>&1 || status=1; \
		grep -v '^\[' $(1)-$$build/test.log | head -200; \
	done; \
	cat $(1)-large/test.log $(1)-small/test.log \
		| awk '/^PASS /{p++} /^FAIL /{f++} END{printf "%d passed, %d failed\n", p, f; exit (f > 0 || p == 0)}' \
		|| status=1; \
	exit $$status
endef

$(FRAMER_OUT)/sim-%/Vtmb_framer_bench: $(FRAMER_DEPS) dv/sim/assert_control.cpp
	$(call framer_build,$*)

.PHONY: test-framer test-framer-long

build-framer: $(FRAMER_OUT)/sim-large/Vtmb_framer_bench $(FRAMER_OUT)/sim-small/Vtmb_framer_bench

test-framer: $(FRAMER_OUT)/sim-large/Vtmb_framer_bench $(FRAMER_OUT)/sim-small/Vtmb_framer_bench
	$(if $(COVERAGE_FLAGS),@rm -rf $(FRAMER_OUT)/sim-*/coverage; \
	  mkdir -p $(FRAMER_OUT)/sim-large/coverage $(FRAMER_OUT)/sim-small/coverage)
	$(call framer_run,$(FRAMER_OUT)/sim,$(if $(COVERAGE_FLAGS),--coverage-dir $(FRAMER_OUT)/sim-$$build/coverage \
	  --coverage-per-instance))

TEST_TARGETS += test-framer
COVERAGE_DATA_large += $(COVERAGE_BUILD)/framer/sim-large/coverage/*.dat
COVERAGE_DATA_small += $(COVERAGE_BUILD)/framer/sim-small/coverage/*.dat

test-framer-long:
	@$(MAKE) --no-print-directory test-framer FRAMER_EPISODES_large=$(FRAMER_LONG_EPISODES) \
	  FRAMER_EPISODES_small=$(FRAMER_LONG_EPISODES_small)
