TEST_TARGETS += test-root
COVERAGE_DATA_large += $(COVERAGE_BUILD)/root/sim/large/*.log.dat
COVERAGE_DATA_small += $(COVERAGE_BUILD)/root/sim/small/*.log.dat

# The root controller and power scheduler on both builds: every root command, budget refusals, and
# random array requests with a priority check of each grant.
ROOT_OUT := $(TEST_BUILD)/root
ROOT_FILES = -f rtl/pkg_$(1).f -f rtl/if/if.f rtl/root/tmb_power_sched.sv rtl/root/tmb_root_ctrl.sv \
	rtl/sva/tmb_root_ctrl_checker.sv rtl/sva/tmb_power_sched_checker.sv dv/tb/root/tb_root.sv
ROOT_DEPS := $(wildcard rtl/pkg/*.sv rtl/pkg/*/*.sv rtl/if/*.sv rtl/root/tmb_power_sched.sv \
	rtl/root/tmb_root_ctrl.sv rtl/sva/tmb_root_ctrl_checker.sv rtl/sva/tmb_power_sched_checker.sv \
	rtl/*.f dv/tb/root/*) $(COVERAGE_DEPS)
ROOT_TESTS := small:1 small:2 small:3 large:1 large:2 large:3

# The injection arbiter between framer, root and ring models, on the small build only, because
# nothing in it depends on the build but the node count.
INJECT_FILES := -f rtl/pkg_small.f -f rtl/if/if.f rtl/root/tmb_tap_epoch.sv rtl/root/tmb_inject.sv \
	rtl/sva/tmb_tap_epoch_checker.sv rtl/sva/tmb_inject_checker.sv dv/tb/root/tb_inject.sv
INJECT_DEPS := $(wildcard rtl/pkg/*.sv rtl/pkg/small/*.sv rtl/if/*.sv rtl/root/tmb_tap_epoch.sv \
	rtl/root/tmb_inject.sv rtl/sva/tmb_tap_epoch_checker.sv rtl/sva/tmb_inject_checker.sv rtl/*.f dv/tb/root/tb_inject.sv) $(COVERAGE_DEPS)
INJECT_SEEDS := 1 2 3 4

# Runs every test with the binaries under $(1), passing $(2) as extra arguments.
define root_run
	@pass=0; fail=0; \
	for entry in $(ROOT_TESTS); do \
	  build=$${entry%%:*}; seed=$${entry##*:}; log=$(1)/$$build/root-$$seed.log; \
	  if $(1)/$$build/Vtb_root +seed=$$seed +verilator+rand+reset+2 +verilator+seed+$$seed $(2) \
	      > $$log 2>&1 && grep -q '^PASS' $$log; then \
	    pass=$$((pass + 1)); echo "root $$build seed $$seed: pass"; \
	  else \
	    fail=$$((fail + 1)); echo "root $$build seed $$seed: FAIL (see $$log)"; \
	  fi; \
	done; \
	for seed in $(INJECT_SEEDS); do \
	  log=$(1)/small/inject-$$seed.log; \
	  if $(1)/inject/Vtb_inject +seed=$$seed +verilator+rand+reset+2 +verilator+seed+$$seed $(2) \
	      > $$log 2>&1 && grep -q '^PASS' $$log; then \
	    pass=$$((pass + 1)); echo "inject seed $$seed: pass"; \
	  else \
	    fail=$$((fail + 1)); echo "inject seed $$seed: FAIL (see $$log)"; \
	  fi; \
	  grep -h '^inject seed' $$log || true; \
	done; \
	echo "$$pass passed, $$fail failed"; test $$fail -eq 0
endef

$(ROOT_OUT)/sim/%/Vtb_root: $(ROOT_DEPS) dv/sim/assert_control.cpp
	mkdir -p $(@D)
	$(VERILATOR) $(VFLAGS) --binary --timing --assert $(BENCH_OPT) $(COVERAGE_FLAGS) $(ASSERT_CONTROL) $(call ROOT_FILES,$*) \
	  --top-module tb_root -Mdir $(@D)

$(ROOT_OUT)/sim/inject/Vtb_inject: $(INJECT_DEPS) dv/sim/assert_control.cpp
	mkdir -p $(@D)
	$(VERILATOR) $(VFLAGS) --binary --timing --assert $(BENCH_OPT) $(COVERAGE_FLAGS) $(ASSERT_CONTROL) $(INJECT_FILES) \
	  --top-module tb_inject -Mdir $(@D)

.PHONY: test-root

build-root: $(ROOT_OUT)/sim/small/Vtb_root $(ROOT_OUT)/sim/large/Vtb_root \
	$(ROOT_OUT)/sim/inject/Vtb_inject

test-root: $(ROOT_OUT)/sim/small/Vtb_root $(ROOT_OUT)/sim/large/Vtb_root \
	$(ROOT_OUT)/sim/inject/Vtb_inject
	@rm -f $(ROOT_OUT)/sim/*/*.log.dat
	$(call root_run,$(ROOT_OUT)/sim,$(if $(COVERAGE_FLAGS),+verilator+coverage+file+$$log.dat))
