dv/tb/slice/slice_pkg.sv
dv/tb/slice/slice_ram_1p.sv
dv/tb/slice/slice_ram_1r1w.sv
dv/tb/slice/slice_harness.sv
dv/tb/slice/tb.sv
