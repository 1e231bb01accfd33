TEST_TARGETS += test-ra

# The driver streams random fault maps into the intakes of the small build's four slot shapes and
# checks every search result against its own exhaustive solver, then prints the repair rate.
RA_OUT := $(BUILD)/ra
RA_FILES := -f rtl/pkg_small.f -f rtl/if/if.f -f rtl/ra/ra.f -f rtl/sva/ra_sva.f dv/tb/ra/tb_ra.sv
RA_DEPS := $(wildcard rtl/pkg/*.sv rtl/pkg/small/*.sv rtl/if/*.sv rtl/ra/* rtl/sva/tmb_ra_*_checker.sv \
	rtl/sva/ra_sva.f dv/tb/ra/*)

$(RA_OUT)/sim/Vtb_ra: $(RA_DEPS)
	@mkdir -p $(@D)
	$(VERILATOR) $(VFLAGS) --cc --exe --build -j 0 $(RA_FILES) $(abspath dv/tb/ra/tb_ra.cpp) \
	  --top-module tb_ra -Mdir $(@D) -o Vtb_ra > $(@D)/build.log 2>&1 || (tail -40 $(@D)/build.log; exit 1)

.PHONY: build-ra test-ra

# Extra arguments of the bench, such as +maps=N for a shorter run
RA_ARGS ?=

build-ra: $(RA_OUT)/sim/Vtb_ra

test-ra: $(RA_OUT)/sim/Vtb_ra
	@log=$(RA_OUT)/test.log; \
	$(RA_OUT)/sim/Vtb_ra $(RA_ARGS) > $$log 2>&1; status=$$?; \
	grep -E '^(FAIL|ERROR|REPAIR RATE|repairable|open)|%Error|%Fatal' $$log; \
	line=$$(grep -E '^[0-9]+ passed, [0-9]+ failed$$' $$log | tail -n 1); \
	if [ -z "$$line" ]; then \
	  echo "ra bench ended without its count (exit $$status), see $$log"; \
	  echo "0 passed, 1 failed"; exit 1; \
	fi; \
	echo "$$line"; test $$status -eq 0
