[tasks]
code

[options]
mode prove
depth 1
timeout 300

[engines]
smtbmc bitwuzla

[script]
read_slang -D FORMAL tmb_pkg.sv tmb_ecc_pkg.sv tmb_ecc_encode.sv tmb_ecc_decode.sv tmb_ecc_props.sv --top tmb_ecc_props
prep -top tmb_ecc_props

[files]
rtl/pkg/tmb_pkg.sv
rtl/pkg/tmb_ecc_pkg.sv
rtl/array/tmb_ecc_encode.sv
rtl/array/tmb_ecc_decode.sv
formal/tmb_ecc_props.sv
