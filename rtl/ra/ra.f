rtl/ra/tmb_ra_pkg.sv
rtl/ra/tmb_ra_intake.sv
rtl/ra/tmb_ra_search.sv
