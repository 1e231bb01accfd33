rtl/scan/tmb_scan_node.sv
