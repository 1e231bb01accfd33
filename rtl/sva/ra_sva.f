rtl/sva/tmb_ra_intake_checker.sv
rtl/sva/tmb_ra_search_checker.sv
