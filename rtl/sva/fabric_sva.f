rtl/sva/tmb_ring_buffer_checker.sv
rtl/sva/tmb_ring_router_checker.sv
