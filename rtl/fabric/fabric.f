rtl/fabric/tmb_ring_buffer.sv
rtl/fabric/tmb_ring_router.sv
