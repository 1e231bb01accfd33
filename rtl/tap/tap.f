rtl/tap/tmb_tap.sv
rtl/tap/tmb_tap_bridge.sv
