rtl/sva/tmb_framer_checker.sv
rtl/sva/tmb_framer_cover.sv
