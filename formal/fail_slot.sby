[tasks]
check
bounded
reach

[options]
check: mode prove
bounded: mode bmc
bounded: depth 12
reach: mode cover
reach: depth 12
timeout 300
check: timeout 300

[engines]
check: abc dc2; pdr
bounded: smtbmc yices
reach: smtbmc yices

[script]
read_slang tmb_pkg.sv tmb_build_pkg.sv tmb_cmp_if.sv tmb_fail_fb_if.sv tmb_fail_fifo.sv tmb_fail_slot.sv tmb_fail_slot_props.sv --top tmb_fail_slot_props
prep -top tmb_fail_slot_props
memory_map
opt -full
techmap t:$shiftx
setundef -anyseq

[files]
rtl/pkg/tmb_pkg.sv
rtl/pkg/small/tmb_build_pkg.sv
rtl/if/tmb_cmp_if.sv
rtl/if/tmb_fail_fb_if.sv
rtl/fail/tmb_fail_fifo.sv
rtl/fail/tmb_fail_slot.sv
formal/tmb_fail_slot_props.sv
