[tasks]
check
reach

[options]
timeout 300
check: mode prove
check: depth 10
reach: mode cover
reach: depth 16

[engines]
check: smtbmc bitwuzla
reach: smtbmc yices

[script]
read_slang tmb_pkg.sv tmb_tap_epoch.sv tmb_tap_epoch_props.sv --top tmb_tap_epoch_props
prep -top tmb_tap_epoch_props

[files]
rtl/pkg/tmb_pkg.sv
rtl/root/tmb_tap_epoch.sv
formal/tmb_tap_epoch_props.sv
