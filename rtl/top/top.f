rtl/top/tmb_top.sv
