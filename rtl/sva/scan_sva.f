rtl/sva/tmb_scan_node_checker.sv
