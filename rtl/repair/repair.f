rtl/repair/tmb_secded_encode.sv
rtl/repair/tmb_secded_decode.sv
rtl/repair/tmb_fuse_port.sv
rtl/repair/tmb_chain_driver.sv
rtl/repair/tmb_repair_ctrl.sv
