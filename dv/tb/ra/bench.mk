TEST_TARGETS += test-ra
COVERAGE_DATA_small += $(COVERAGE_BUILD)/ra/sim/ra.dat

# The driver streams random fault maps into the intakes of the small build's four slot shapes and
# checks every search result against its own exhaustive solver, then prints the repair rate.
RA_OUT := $(TEST_BUILD)/ra
RA_FILES := -f rtl/pkg_small.f -f rtl/if/if.f -f rtl/ra/ra.f -f rtl/sva/ra_sva.f dv/tb/ra/tb_ra.sv
RA_DEPS := $(wildcard rtl/pkg/*.sv rtl/pkg/small/*.sv rtl/if/*.sv rtl/ra/* rtl/sva/tmb_ra_*_checker.sv \
	rtl/sva/ra_sva.f dv/tb/ra/*) $(COVERAGE_DEPS)

$(RA_OUT)/sim/Vtb_ra: $(RA_DEPS) dv/sim/assert_control.cpp
	@mkdir -p $(@D)
	$(VERILATOR) $(VFLAGS) --cc --exe --build -j 0 $(MODEL_OPT) $(COVERAGE_FLAGS) $(ASSERT_CONTROL) $(RA_FILES) $(abspath dv/tb/ra/tb_ra.cpp) \
	  --top-module tb_ra -Mdir $(@D) -o Vtb_ra > $(@D)/build.log 2>&1 || (tail -40 $(@D)/build.log; exit 1)

.PHONY: build-ra test-ra test-ra-long

# CI checks the repair rate on the first 4,000 maps of the fixed seed. The README's figure comes from
# 20,000 maps, through test-ra-long.
RA_ARGS ?= +maps=4000
RA_LONG_ARGS := +maps=20000

build-ra: $(RA_OUT)/sim/Vtb_ra

test-ra: $(RA_OUT)/sim/Vtb_ra
	@log=$(RA_OUT)/test.log; \
	rm -f $(RA_OUT)/sim/ra.dat; \
	$(RA_OUT)/sim/Vtb_ra $(RA_ARGS) $(if $(COVERAGE_FLAGS),+verilator+coverage+file+$(RA_OUT)/sim/ra.dat) \
	  > $$log 2>&1; status=$$?; \
	grep -E '^(FAIL|ERROR|REPAIR RATE|repairable|open|late|repeated)|%Error|%Fatal' $$log; \
	line=$$(grep -E '^[0-9]+ passed, [0-9]+ failed$$' $$log | tail -n 1); \
	if [ -z "$$line" ]; then \
	  echo "ra bench ended without its count (exit $$status), see $$log"; \
	  echo "0 passed, 1 failed"; exit 1; \
	fi; \
	echo "$$line"; test $$status -eq 0

test-ra-long:
	@$(MAKE) --no-print-directory test-ra RA_ARGS=$(RA_LONG_ARGS)
