[tasks]
credits
full
reach

[options]
credits: mode bmc
credits: depth 16
full: mode prove
reach: mode cover
reach: depth 16
timeout 300
full: timeout 900

[engines]
credits: abc bmc3
full: abc pdr
reach: smtbmc yices

[script]
read_slang tmb_pkg.sv tmb_build_pkg.sv tmb_ring_if.sv tmb_stream_if.sv tmb_fifo.sv tmb_ring_buffer.sv tmb_ring_router.sv tmb_ring_router_props.sv --top tmb_ring_router_props
prep -top tmb_ring_router_props
memory_map
opt -full

[files]
rtl/pkg/tmb_pkg.sv
rtl/pkg/small/tmb_build_pkg.sv
rtl/if/tmb_ring_if.sv
rtl/if/tmb_stream_if.sv
rtl/common/tmb_fifo.sv
rtl/fabric/tmb_ring_buffer.sv
rtl/fabric/tmb_ring_router.sv
formal/tmb_ring_router_props.sv
