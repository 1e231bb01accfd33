TEST_TARGETS += test-slice

# The slice bench runs the array shapes of both builds, so its data counts toward each
COVERAGE_DATA_large += $(COVERAGE_BUILD)/slice/sim/slice.dat
COVERAGE_DATA_small += $(COVERAGE_BUILD)/slice/sim/slice.dat

# One simulation runs every array shape of the builds plus the corners of the parameter range, each
# slice on its own fixed seed, with the bound checkers on. Shapes of a build slot also run that
# slot's fail slot on their compare results.
SLICE_OUT := $(TEST_BUILD)/slice
SLICE_FAIL := rtl/fail/tmb_fail_fifo.sv rtl/fail/tmb_fail_slot.sv rtl/sva/tmb_fail_capture_checker.sv \
	rtl/sva/tmb_fail_capture_cover.sv
SLICE_FILES := -f rtl/pkg_large.f -f rtl/if/if.f -f rtl/array/array.f -f rtl/sva/array_sva.f \
	$(SLICE_FAIL) -f dv/tb/slice/slice.f
SLICE_DEPS := $(wildcard rtl/pkg/*.sv rtl/pkg/*/*.sv rtl/if/*.sv rtl/array/*.sv rtl/array/array.f \
	rtl/sva/tmb_march_seq_checker.sv rtl/sva/tmb_mem_wrap_checker.sv rtl/sva/tmb_march_seq_cover.sv \
	rtl/sva/tmb_mem_wrap_cover.sv rtl/sva/tmb_ecc_read_checker.sv rtl/sva/array_sva.f dv/tb/slice/*) $(SLICE_FAIL) $(COVERAGE_DEPS)

# Runs the bench binary $(1) with the extra arguments $(2) and prints the closing count.
define slice_run
	@log=$(dir $(1))test.log; \
	$(1) +verilator+rand+reset+2 +verilator+seed+1 $(2) > $$log 2>&1; status=$$?; \
	grep -E '^(PASS|FAIL|ERROR|BUDGET)|%Error|%Fatal' $$log; \
	line=$$(grep -E '^[0-9]+ passed, [0-9]+ failed$$' $$log | tail -n 1); \
	if [ -z "$$line" ]; then \
	  echo "slice bench ended without its count (exit $$status), see $$log"; \
	  echo "0 passed, 1 failed"; exit 1; \
	fi; \
	echo "$$line"; test $$status -eq 0
endef

$(SLICE_OUT)/sim/Vtb_slice: $(SLICE_DEPS) dv/sim/assert_control.cpp
	@mkdir -p $(@D)
	$(VERILATOR) $(VFLAGS) --binary --timing --assert --timescale 1ns/1ps -j 0 $(MODEL_OPT) $(COVERAGE_FLAGS) $(ASSERT_CONTROL) \
	  $(SLICE_FILES) --top-module tb -Mdir $(@D) -o Vtb_slice > $(@D)/build.log 2>&1 \
	  || (tail -40 $(@D)/build.log; exit 1)

.PHONY: test-slice

build-slice: $(SLICE_OUT)/sim/Vtb_slice

test-slice: $(SLICE_OUT)/sim/Vtb_slice
	@rm -f $(SLICE_OUT)/sim/slice.dat
	$(call slice_run,$(SLICE_OUT)/sim/Vtb_slice,\
	  $(if $(COVERAGE_FLAGS),+verilator+coverage+file+$(SLICE_OUT)/sim/slice.dat))
