rtl/sva/tmb_framer_checker.sv
