rtl/sva/tmb_root_ctrl_checker.sv
rtl/sva/tmb_power_sched_checker.sv
