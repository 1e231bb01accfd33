rtl/sva/tmb_node_ctrl_checker.sv
rtl/sva/tmb_fail_capture_checker.sv
rtl/sva/tmb_fail_capture_cover.sv
rtl/sva/tmb_node_cover.sv
rtl/sva/tmb_ecc_log_checker.sv
rtl/sva/tmb_ecc_log_cover.sv
