rtl/sva/tmb_march_seq_checker.sv
rtl/sva/tmb_mem_wrap_checker.sv
rtl/sva/tmb_ecc_read_checker.sv
rtl/sva/tmb_march_seq_cover.sv
rtl/sva/tmb_mem_wrap_cover.sv
