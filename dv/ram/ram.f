dv/ram/tmb_ram_dpi_pkg.sv
dv/ram/tmb_ram_1p.sv
dv/ram/tmb_ram_1r1w.sv
