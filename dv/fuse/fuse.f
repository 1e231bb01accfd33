dv/fuse/tmb_fuse_model.sv
