TEST_TARGETS += test-repair
COVERAGE_DATA_large += $(COVERAGE_BUILD)/repair/sim/large/*.log.dat
COVERAGE_DATA_small += $(COVERAGE_BUILD)/repair/sim/small/*.log.dat

# The repair bench runs the controller against a bench-side chain and fuse macro in both builds
REPAIR_OUT := $(TEST_BUILD)/repair
REPAIR_FILES = -f rtl/pkg_$(1).f -f rtl/if/if.f -f rtl/common/common.f -f rtl/repair/repair.f \
	-f rtl/sva/repair_sva.f -f dv/fuse/fuse.f dv/tb/repair/tb_repair.sv
REPAIR_DEPS := $(wildcard rtl/pkg/*.sv rtl/pkg/*/*.sv rtl/repair/* rtl/sva/repair_sva.f \
	rtl/sva/tmb_repair_ctrl_checker.sv dv/fuse/* dv/tb/repair/*) $(COVERAGE_DEPS)
REPAIR_RUNS := small:1 small:2 small:3 large:1

# Runs every entry of REPAIR_RUNS with the binaries under $(1), passing $(2) as extra arguments
define repair_run
	@pass=0; fail=0; \
	for entry in $(REPAIR_RUNS); do \
	  build=$${entry%%:*}; seed=$${entry##*:}; log=$(1)/$$build/seed-$$seed.log; \
	  $(1)/$$build/Vtb_repair +seed=$$seed $(2) > $$log 2>&1; \
	  p=$$(grep -c '^PASS ' $$log); f=$$(grep -c '^FAIL ' $$log); \
	  if ! grep -q '^[0-9]* passed, 0 failed' $$log; then f=$$((f + 1)); fi; \
	  pass=$$((pass + p)); fail=$$((fail + f)); \
	  echo "repair $$build seed $$seed: $$p passed, $$f failed ($$log)"; \
	done; \
	echo "$$pass passed, $$fail failed"; test $$fail -eq 0 -a $$pass -gt 0
endef

$(REPAIR_OUT)/sim/%/Vtb_repair: $(REPAIR_DEPS) dv/sim/assert_control.cpp
	mkdir -p $(@D)
	$(VERILATOR) $(VFLAGS) --binary --timing --assert $(BENCH_OPT) $(COVERAGE_FLAGS) $(ASSERT_CONTROL) $(call REPAIR_FILES,$*) \
	  --top-module tb_repair -Mdir $(@D) > $(@D)/build.log 2>&1 || (tail -40 $(@D)/build.log; exit 1)

.PHONY: build-repair test-repair

build-repair: $(REPAIR_OUT)/sim/small/Vtb_repair $(REPAIR_OUT)/sim/large/Vtb_repair

test-repair: $(REPAIR_OUT)/sim/small/Vtb_repair $(REPAIR_OUT)/sim/large/Vtb_repair
	@rm -f $(REPAIR_OUT)/sim/*/*.log.dat
	$(call repair_run,$(REPAIR_OUT)/sim,$(if $(COVERAGE_FLAGS),+verilator+coverage+file+$$log.dat))
