rtl/pkg/tmb_pkg.sv
rtl/pkg/tmb_crc_pkg.sv
rtl/pkg/tmb_ecc_pkg.sv
rtl/pkg/large/tmb_build_pkg.sv
