rtl/ram/tmb_ram_1p.sv
rtl/ram/tmb_ram_1r1w.sv
