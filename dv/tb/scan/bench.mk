TEST_TARGETS += test-scan
COVERAGE_DATA_large += $(COVERAGE_BUILD)/scan/sim/large/*.log.dat
COVERAGE_DATA_small += $(COVERAGE_BUILD)/scan/sim/small/*.log.dat

# One node's scan unit on each build, against chain models and a reference MISR in the bench.
SCAN_OUT := $(TEST_BUILD)/scan
SCAN_FILES = -f rtl/pkg_$(1).f -f rtl/if/if.f -f rtl/common/common.f -f rtl/scan/scan.f \
	-f rtl/sva/scan_sva.f dv/tb/scan/tb_scan.sv
SCAN_DEPS := $(wildcard rtl/pkg/*.sv rtl/pkg/*/*.sv rtl/if/*.sv rtl/common/*.sv rtl/scan/*.sv \
	rtl/sva/tmb_scan_*.sv rtl/*.f rtl/*/*.f dv/tb/scan/*) $(COVERAGE_DEPS)
SCAN_TESTS := small:verdicts:1 small:verdicts:2 small:verdicts:3 small:back_to_back:1 \
	small:back_to_back:2 small:staging:1 small:staging:2 small:compare:1 \
	small:compare:2 small:efficiency:1 large:verdicts:11 large:verdicts:12 large:verdicts:13 \
	large:back_to_back:11 large:back_to_back:12 large:staging:11 large:staging:12 \
	large:compare:11 large:compare:12 large:efficiency:11

# Runs every test with the binaries under $(1), passing $(2) as extra arguments.
define scan_run
	@pass=0; fail=0; \
	for entry in $(SCAN_TESTS); do \
	  build=$${entry%%:*}; test=$${entry#*:}; name=$${test%%:*}; seed=$${test##*:}; \
	  log=$(1)/$$build/$$name-$$seed.log; \
	  if $(1)/$$build/Vtb_scan +test=$$name +seed=$$seed +verilator+rand+reset+2 \
	      +verilator+seed+$$seed $(2) > $$log 2>&1 && grep -q '^PASS' $$log; then \
	    pass=$$((pass + 1)); echo "scan $$build $$name seed $$seed: pass"; \
	  else \
	    fail=$$((fail + 1)); echo "scan $$build $$name seed $$seed: FAIL (see $$log)"; \
	  fi; \
	  grep -h -E '^(efficiency|whole run)' $$log | sed "s/^/scan $$build: /"; \
	done; \
	echo "$$pass passed, $$fail failed"; test $$fail -eq 0
endef

$(SCAN_OUT)/sim/%/Vtb_scan: $(SCAN_DEPS) dv/sim/assert_control.cpp
	mkdir -p $(@D)
	$(VERILATOR) $(VFLAGS) --binary --timing --assert $(BENCH_OPT) $(COVERAGE_FLAGS) $(ASSERT_CONTROL) $(call SCAN_FILES,$*) \
	  --top-module tb_scan -Mdir $(@D)

.PHONY: build-scan test-scan

build-scan: $(SCAN_OUT)/sim/small/Vtb_scan $(SCAN_OUT)/sim/large/Vtb_scan

test-scan: $(SCAN_OUT)/sim/small/Vtb_scan $(SCAN_OUT)/sim/large/Vtb_scan
	@rm -f $(SCAN_OUT)/sim/*/*.log.dat
	$(call scan_run,$(SCAN_OUT)/sim,$(if $(COVERAGE_FLAGS),+verilator+coverage+file+$$log.dat))
