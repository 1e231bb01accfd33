rtl/sva/tmb_fifo_checker.sv
-f rtl/sva/tap_sva.f
-f rtl/sva/ingress_sva.f
-f rtl/sva/fabric_sva.f
-f rtl/sva/root_sva.f
-f rtl/sva/fabric_root_sva.f
-f rtl/sva/array_sva.f
-f rtl/sva/node_sva.f
-f rtl/sva/ra_sva.f
-f rtl/sva/repair_sva.f
-f rtl/sva/scan_sva.f
rtl/sva/tmb_top_cover.sv
