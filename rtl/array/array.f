rtl/array/tmb_march_seq.sv
rtl/array/tmb_background.sv
rtl/array/tmb_spare_cam.sv
rtl/array/tmb_repair_map.sv
rtl/array/tmb_ecc_encode.sv
rtl/array/tmb_ecc_decode.sv
rtl/array/tmb_ecc_write.sv
rtl/array/tmb_ecc_read.sv
rtl/array/tmb_compare.sv
rtl/array/tmb_mem_wrap.sv
