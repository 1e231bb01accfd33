TEST_TARGETS += test-repair

# The repair bench runs the controller against a bench-side chain and fuse macro in both builds
REPAIR_OUT := $(BUILD)/repair
REPAIR_FILES = -f rtl/pkg_$(1).f -f rtl/if/if.f -f rtl/common/common.f -f rtl/repair/repair.f \
	-f rtl/sva/repair_sva.f -f dv/fuse/fuse.f dv/tb/repair/tb_repair.sv
REPAIR_DEPS := $(wildcard rtl/pkg/*.sv rtl/pkg/*/*.sv rtl/repair/* rtl/sva/repair_sva.f \
	rtl/sva/tmb_repair_ctrl_checker.sv dv/fuse/* dv/tb/repair/*)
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

$(REPAIR_OUT)/sim/%/Vtb_repair: $(REPAIR_DEPS)
	mkdir -p $(@D)
	$(VERILATOR) $(VFLAGS) --binary --timing --assert $(call REPAIR_FILES,$*) \
	  --top-module tb_repair -Mdir $(@D) > $(@D)/build.log 2>&1 || (tail -40 $(@D)/build.log; exit 1)

$(REPAIR_OUT)/cov/%/Vtb_repair: $(REPAIR_DEPS)
	mkdir -p $(@D)
	$(VERILATOR) $(VFLAGS) --binary --timing --assert --coverage-line --coverage-user \
	  $(call REPAIR_FILES,$*) --top-module tb_repair -Mdir $(@D) > $(@D)/build.log 2>&1 \
	  || (tail -40 $(@D)/build.log; exit 1)

.PHONY: build-repair test-repair cov-repair

build-repair: $(REPAIR_OUT)/sim/small/Vtb_repair $(REPAIR_OUT)/sim/large/Vtb_repair

test-repair: $(REPAIR_OUT)/sim/small/Vtb_repair $(REPAIR_OUT)/sim/large/Vtb_repair
	$(call repair_run,$(REPAIR_OUT)/sim,)

cov-repair: $(REPAIR_OUT)/cov/small/Vtb_repair $(REPAIR_OUT)/cov/large/Vtb_repair
	rm -f $(REPAIR_OUT)/cov/*/*.dat
	$(call repair_run,$(REPAIR_OUT)/cov,+verilator+coverage+file+$(REPAIR_OUT)/cov/$$build/seed-$$seed.dat)
	verilator_coverage --write $(REPAIR_OUT)/cov/repair.dat $(REPAIR_OUT)/cov/*/*.dat
	verilator_coverage --annotate $(REPAIR_OUT)/cov/annotated --annotate-min 1 \
	  $(REPAIR_OUT)/cov/repair.dat | tail -3
