rtl/sva/tmb_inject_checker.sv
rtl/sva/tmb_merge_checker.sv
rtl/sva/tmb_egress_checker.sv
rtl/sva/tmb_merge_cover.sv
rtl/sva/tmb_egress_cover.sv
