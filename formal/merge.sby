[tasks]
check
deep
reach

[options]
check: mode bmc
check: depth 12
reach: mode cover
deep: mode bmc
deep: depth 18
reach: depth 18
timeout 300
deep: timeout 1800

[engines]
check: abc bmc3
deep: smtbmc bitwuzla
reach: smtbmc bitwuzla

[script]
read_slang tmb_pkg.sv tmb_build_pkg.sv tmb_ring_if.sv tmb_stream_if.sv tmb_fifo.sv tmb_merge.sv tmb_merge_props.sv --top tmb_merge_props
prep -top tmb_merge_props
memory_map
opt -full

[files]
rtl/pkg/tmb_pkg.sv
rtl/pkg/small/tmb_build_pkg.sv
rtl/if/tmb_ring_if.sv
rtl/if/tmb_stream_if.sv
rtl/common/tmb_fifo.sv
rtl/root/tmb_merge.sv
formal/tmb_merge_props.sv
