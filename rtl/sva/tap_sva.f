rtl/sva/tmb_async_fifo_checker.sv
rtl/sva/tmb_tap_checker.sv
rtl/sva/tmb_tap_bridge_checker.sv
rtl/sva/tmb_tap_bridge_cover.sv
