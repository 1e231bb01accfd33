[tasks]
credits
full
reach
order
path
path_deep
path_small
path_small_reach
tails
tails_deep
stalls
stalls_reach
path_reach
progress
progress_reach

[options]
credits: mode bmc
credits: depth 16
full: mode prove
full: depth 3
reach: mode cover
reach: depth 16
order: mode prove
order: depth 3
path: mode bmc
path: depth 12
path_deep: mode bmc
path_deep: depth 15
path_small: mode bmc
path_small: depth 16
path_small_reach: mode cover
path_small_reach: depth 16
tails: mode bmc
tails_deep: mode bmc
tails: depth 17
tails_deep: depth 20
stalls: mode prove
stalls: depth 8
stalls_reach: mode cover
stalls_reach: depth 12
path_reach: mode cover
path_reach: depth 12
progress: mode prove
progress: depth 4
progress_reach: mode cover
progress_reach: depth 24
timeout 300
path_deep: timeout 1800
path_small: timeout 1800
tails_deep: timeout 3600

[engines]
credits: abc bmc3
full: smtbmc yices
reach: smtbmc yices
order: smtbmc yices
path: smtbmc bitwuzla
path_deep: smtbmc bitwuzla
path_small: smtbmc bitwuzla
path_small_reach: smtbmc yices
tails: abc bmc3
tails_deep: abc bmc3
stalls: smtbmc yices
stalls_reach: smtbmc yices
path_reach: smtbmc yices
progress: smtbmc yices
progress_reach: smtbmc yices

[script]
path_small_reach: exec -- sed -i -e "s/MAX_CMD_PAYLOAD = 32;/MAX_CMD_PAYLOAD = 2;/" tmb_pkg.sv
path_small: exec -- sed -i -e "s/MAX_CMD_PAYLOAD = 32;/MAX_CMD_PAYLOAD = 2;/" tmb_pkg.sv
credits: read_slang tmb_pkg.sv tmb_build_pkg.sv tmb_ring_if.sv tmb_stream_if.sv tmb_fifo.sv tmb_ring_buffer.sv tmb_ring_router.sv tmb_ring_router_props.sv --top tmb_ring_router_props -G CHECK=0
full: read_slang tmb_pkg.sv tmb_build_pkg.sv tmb_ring_if.sv tmb_stream_if.sv tmb_fifo.sv tmb_ring_buffer.sv tmb_ring_router.sv tmb_ring_router_props.sv --top tmb_ring_router_props -G CHECK=0
reach: read_slang tmb_pkg.sv tmb_build_pkg.sv tmb_ring_if.sv tmb_stream_if.sv tmb_fifo.sv tmb_ring_buffer.sv tmb_ring_router.sv tmb_ring_router_props.sv --top tmb_ring_router_props -G CHECK=0
order: read_slang tmb_pkg.sv tmb_build_pkg.sv tmb_ring_if.sv tmb_stream_if.sv tmb_fifo.sv tmb_ring_buffer.sv tmb_ring_router.sv tmb_ring_router_props.sv --top tmb_ring_router_props -G CHECK=1
path: read_slang tmb_pkg.sv tmb_build_pkg.sv tmb_ring_if.sv tmb_stream_if.sv tmb_fifo.sv tmb_ring_buffer.sv tmb_ring_router.sv tmb_ring_path_props.sv --top tmb_ring_path_props
path_deep: read_slang tmb_pkg.sv tmb_build_pkg.sv tmb_ring_if.sv tmb_stream_if.sv tmb_fifo.sv tmb_ring_buffer.sv tmb_ring_router.sv tmb_ring_path_props.sv --top tmb_ring_path_props
progress: read_slang tmb_pkg.sv tmb_build_pkg.sv tmb_ring_if.sv tmb_stream_if.sv tmb_fifo.sv tmb_ring_buffer.sv tmb_ring_router.sv tmb_ring_progress_props.sv --top tmb_ring_progress_props
progress_reach: read_slang tmb_pkg.sv tmb_build_pkg.sv tmb_ring_if.sv tmb_stream_if.sv tmb_fifo.sv tmb_ring_buffer.sv tmb_ring_router.sv tmb_ring_progress_props.sv --top tmb_ring_progress_props
path_small: read_slang tmb_pkg.sv tmb_build_pkg.sv tmb_ring_if.sv tmb_stream_if.sv tmb_fifo.sv tmb_ring_buffer.sv tmb_ring_router.sv tmb_ring_path_props.sv --top tmb_ring_path_props -G CMD_WORDS=8
path_small_reach: read_slang tmb_pkg.sv tmb_build_pkg.sv tmb_ring_if.sv tmb_stream_if.sv tmb_fifo.sv tmb_ring_buffer.sv tmb_ring_router.sv tmb_ring_path_props.sv --top tmb_ring_path_props -G CMD_WORDS=8
tails: read_slang tmb_pkg.sv tmb_build_pkg.sv tmb_ring_if.sv tmb_stream_if.sv tmb_fifo.sv tmb_ring_buffer.sv tmb_ring_router.sv tmb_ring_path_props.sv --top tmb_ring_path_props -G CHECK=1
tails_deep: read_slang tmb_pkg.sv tmb_build_pkg.sv tmb_ring_if.sv tmb_stream_if.sv tmb_fifo.sv tmb_ring_buffer.sv tmb_ring_router.sv tmb_ring_path_props.sv --top tmb_ring_path_props -G CHECK=1
stalls: read_slang tmb_pkg.sv tmb_build_pkg.sv tmb_ring_if.sv tmb_stream_if.sv tmb_fifo.sv tmb_ring_buffer.sv tmb_ring_router.sv tmb_ring_path_props.sv --top tmb_ring_path_props -G CHECK=2
stalls_reach: read_slang tmb_pkg.sv tmb_build_pkg.sv tmb_ring_if.sv tmb_stream_if.sv tmb_fifo.sv tmb_ring_buffer.sv tmb_ring_router.sv tmb_ring_path_props.sv --top tmb_ring_path_props -G CHECK=2
path_reach: read_slang tmb_pkg.sv tmb_build_pkg.sv tmb_ring_if.sv tmb_stream_if.sv tmb_fifo.sv tmb_ring_buffer.sv tmb_ring_router.sv tmb_ring_path_props.sv --top tmb_ring_path_props
credits: prep -top tmb_ring_router_props
full: prep -top tmb_ring_router_props
reach: prep -top tmb_ring_router_props
order: prep -top tmb_ring_router_props
path: prep -top tmb_ring_path_props
path_deep: prep -top tmb_ring_path_props
path_small: prep -top tmb_ring_path_props
path_small_reach: prep -top tmb_ring_path_props
tails: prep -top tmb_ring_path_props
tails_deep: prep -top tmb_ring_path_props
stalls: prep -top tmb_ring_path_props
stalls_reach: prep -top tmb_ring_path_props
path_reach: prep -top tmb_ring_path_props
progress: prep -top tmb_ring_progress_props
progress_reach: prep -top tmb_ring_progress_props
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
formal/tmb_ring_path_props.sv
formal/tmb_ring_progress_props.sv
