TEST_TARGETS += test-router
COVERAGE_DATA_large += $(COVERAGE_BUILD)/router/sim/large/*.log.dat
COVERAGE_DATA_small += $(COVERAGE_BUILD)/router/sim/small/*.log.dat

# The bench runs a ring of the small build's four routers, and a few tests again on the large
# build's sixteen.
ROUTER_OUT := $(TEST_BUILD)/router
ROUTER_FILES = -f rtl/pkg_$(1).f -f rtl/if/if.f -f rtl/common/common.f -f rtl/fabric/fabric.f \
	rtl/sva/tmb_fifo_checker.sv -f rtl/sva/fabric_sva.f dv/tb/router/tb_router.sv
ROUTER_DEPS := $(wildcard rtl/pkg/*.sv rtl/pkg/*/*.sv rtl/if/*.sv rtl/common/*.sv rtl/fabric/*.sv \
	rtl/sva/tmb_fifo_checker.sv rtl/sva/tmb_ring_*.sv rtl/*.f rtl/*/*.f dv/tb/router/*) \
	$(COVERAGE_DEPS)
ROUTER_TESTS := small:random:1 small:random:2 small:random:3 small:random:4 small:random:5 \
	small:random:6 small:random:7 small:random:8 small:stall:11 small:stall:12 small:stall:13 \
	small:long_scan:21 small:long_scan:22 small:burst:31 small:burst:32 small:reset:41 small:reset:42 \
	small:reset:43 small:tp_unicast:1 small:tp_broadcast:1 small:tp_scan:1 small:tp_response:1 \
	small:latency:1 small:scan_hold:1 small:scan_tail:1 small:scan_tail:2 small:scan_tail:3 \
	small:tail_stall:61 small:tail_stall:62 small:tail_stall:63 \
	small:tail_hold:71 small:tail_hold:72 \
	large:random:51 large:stall:52 large:reset:53 large:tp_unicast:1 large:tp_broadcast:1 \
	large:tp_scan:1 large:tp_response:1 large:latency:1 large:scan_hold:1 large:scan_tail:1 \
	large:tail_stall:64 large:tail_hold:73

# Runs every test with the binaries under $(1), passing $(2) as extra arguments.
define router_run
	@scripts/run_cases.sh router $(1) Vtb_router '$(2)' $(ROUTER_TESTS)
endef

$(ROUTER_OUT)/sim/%/Vtb_router: $(ROUTER_DEPS) dv/sim/assert_control.cpp
	mkdir -p $(@D)
	$(VERILATOR) $(VFLAGS) --binary --timing --assert $(BENCH_OPT) $(COVERAGE_FLAGS) $(ASSERT_CONTROL) $(call ROUTER_FILES,$*) \
	  --top-module tb_router -Mdir $(@D)

.PHONY: test-router

build-router: $(ROUTER_OUT)/sim/small/Vtb_router $(ROUTER_OUT)/sim/large/Vtb_router

test-router: $(ROUTER_OUT)/sim/small/Vtb_router $(ROUTER_OUT)/sim/large/Vtb_router
	@rm -f $(ROUTER_OUT)/sim/*/*.log.dat
	$(call router_run,$(ROUTER_OUT)/sim,$(if $(COVERAGE_FLAGS),+verilator+coverage+file+{log}.dat))
