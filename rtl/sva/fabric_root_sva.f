rtl/sva/tmb_inject_checker.sv
rtl/sva/tmb_merge_checker.sv
rtl/sva/tmb_egress_checker.sv
rtl/sva/tmb_tap_epoch_checker.sv
rtl/sva/tmb_tap_session_checker.sv
rtl/sva/tmb_merge_cover.sv
rtl/sva/tmb_egress_cover.sv
