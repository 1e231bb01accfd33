rtl/sva/tmb_repair_ctrl_checker.sv
