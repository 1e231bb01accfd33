rtl/sva/tmb_fifo_checker.sv
