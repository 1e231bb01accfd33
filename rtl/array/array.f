rtl/array/tmb_march_seq.sv
rtl/array/tmb_background.sv
rtl/array/tmb_spare_cam.sv
rtl/array/tmb_repair_map.sv
rtl/array/tmb_compare.sv
rtl/array/tmb_mem_wrap.sv
