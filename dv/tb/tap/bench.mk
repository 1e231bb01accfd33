TEST_TARGETS += test-tap

# The TAP and its crossing read no build constant, so the two builds' package lists give the same
# model, byte for byte. One model is built, and its data counts toward both builds.
COVERAGE_DATA_large += $(COVERAGE_BUILD)/tap/sim/any/*.log.dat $(COVERAGE_BUILD)/tap/sim/fifo/*.log.dat
COVERAGE_DATA_small += $(COVERAGE_BUILD)/tap/sim/any/*.log.dat $(COVERAGE_BUILD)/tap/sim/fifo/*.log.dat

# The crossing stress test replaces the synchronizer with a model that resolves a late change at
# random, and runs on its own seeds, at random, with a clear in each phase of a handshake, and once
# on a counterexample trace of the clearing proof.
TAP_OUT := $(TEST_BUILD)/tap
TAP_FILES := -f rtl/pkg_small.f -f rtl/if/if.f -f rtl/common/common.f -f rtl/tap/tap.f \
	-f rtl/sva/tap_sva.f dv/tb/tap/tb_tap.sv
TAP_FIFO_FILES := dv/tb/tap/tmb_sync_meta.sv rtl/common/tmb_async_fifo.sv \
	rtl/sva/tmb_async_fifo_checker.sv dv/tb/tap/tb_async_fifo.sv
TAP_DEPS := $(wildcard rtl/pkg/*.sv rtl/pkg/*/*.sv rtl/if/*.sv rtl/common/*.sv rtl/tap/*.sv \
	rtl/sva/tmb_tap*.sv rtl/sva/tmb_async_fifo_checker.sv rtl/*.f rtl/*/*.f dv/tb/tap/*) \
	$(COVERAGE_DEPS)
TAP_TESTS := any:walk:1 any:walk:2 any:walk:3 any:walk:4 any:status:1 any:status:2 \
	any:packet:1 any:packet:2 any:packet:3 any:packet:4 any:trst:1 any:trst:2 any:trst:3 \
	any:tms_reset:1 any:tms_reset:2 any:tms_reset:3 any:core_reset:1 any:core_reset:2 \
	any:core_reset:3 any:core_reset:4 any:status_offsets:1 any:status_offsets:2 \
	any:status_offsets:3
TAP_FIFO_SEEDS := 1 2 3 4 5 6 7 8 9 10 11 12 13 14 15 16 17 18 19 20 21 22 23 24 25 26 27 28 \
	29 30 31 32 33 34 35 36 37 38 39 40
TAP_FIFO_PHASE_SEEDS := 1 2

# Runs every test with the binaries under $(1), passing $(2) as extra arguments, a few at a time
define tap_run
	@scripts/run_cases.sh tap $(1) Vtb_tap '$(2)' $(TAP_TESTS) > $(1)/cases.txt; \
	scripts/run_cases.sh "tap crossing stress" $(1) Vtb_async_fifo '$(2)' \
	  $(addprefix fifo:fifo:,$(TAP_FIFO_SEEDS)) $(addprefix fifo:phases:,$(TAP_FIFO_PHASE_SEEDS)) \
	  fifo:trace:1 \
	  >> $(1)/cases.txt; \
	grep -v -E '^[0-9]+ passed' $(1)/cases.txt; \
	pass=0; fail=0; \
	for line in $$(grep -E '^[0-9]+ passed, [0-9]+ failed$$' $(1)/cases.txt | tr ' ,' '__'); do \
	  count=$${line%%_passed*}; rest=$${line#*passed__}; \
	  pass=$$((pass + count)); fail=$$((fail + $${rest%%_failed*})); \
	done; \
	echo "$$pass passed, $$fail failed"; test $$fail -eq 0 -a $$pass -gt 0
endef

$(TAP_OUT)/sim/fifo/Vtb_async_fifo: $(TAP_DEPS) dv/sim/assert_control.cpp
	mkdir -p $(@D)
	$(VERILATOR) $(VFLAGS) --binary --timing --assert -j 0 $(MODEL_OPT) $(COVERAGE_FLAGS) $(ASSERT_CONTROL) $(TAP_FIFO_FILES) \
	  --top-module tb_async_fifo -Mdir $(@D)

$(TAP_OUT)/sim/any/Vtb_tap: $(TAP_DEPS) dv/sim/assert_control.cpp
	mkdir -p $(@D)
	$(VERILATOR) $(VFLAGS) --binary --timing --assert -j 0 $(MODEL_OPT) $(COVERAGE_FLAGS) $(ASSERT_CONTROL) $(TAP_FILES) \
	  --top-module tb_tap -Mdir $(@D)

.PHONY: test-tap

build-tap: $(TAP_OUT)/sim/any/Vtb_tap $(TAP_OUT)/sim/fifo/Vtb_async_fifo

test-tap: $(TAP_OUT)/sim/any/Vtb_tap $(TAP_OUT)/sim/fifo/Vtb_async_fifo
	@rm -f $(TAP_OUT)/sim/*/*.log.dat
	$(call tap_run,$(TAP_OUT)/sim,$(if $(COVERAGE_FLAGS),+verilator+coverage+file+{log}.dat))
