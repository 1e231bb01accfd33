rtl/root/tmb_root_ctrl.sv
rtl/root/tmb_power_sched.sv
rtl/root/tmb_tap_epoch.sv
rtl/root/tmb_inject.sv
rtl/root/tmb_merge.sv
rtl/root/tmb_egress.sv
