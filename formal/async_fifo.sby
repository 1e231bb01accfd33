[tasks]
order
bounded
reach
clear
clear_deep
clear_reach
clear_handshake

[options]
order: mode prove
bounded: mode bmc
bounded: depth 70
reach: mode cover
reach: depth 70
reach: skip 64
clear: mode bmc
clear: depth 52
clear_deep: mode bmc
clear_deep: depth 60
clear_reach: mode cover
clear_reach: depth 60
clear_reach: skip 40
clear_handshake: mode bmc
clear_handshake: depth 40
timeout 300
order: timeout 3600
clear: timeout 900
clear_deep: timeout 3600
clear_reach: timeout 3600
reach: timeout 3600
multiclock on

[engines]
order: abc pdr
bounded: abc dc2; bmc3
reach: smtbmc boolector
clear: abc bmc3
clear_deep: abc bmc3
clear_reach: smtbmc boolector
clear_handshake: abc bmc3

[script]
order: read_slang tmb_sync.sv tmb_async_fifo.sv tmb_async_fifo_props.sv --top tmb_async_fifo_props
bounded: read_slang tmb_sync.sv tmb_async_fifo.sv tmb_async_fifo_props.sv --top tmb_async_fifo_props
reach: read_slang tmb_sync.sv tmb_async_fifo.sv tmb_async_fifo_props.sv --top tmb_async_fifo_props
clear: read_slang tmb_sync.sv tmb_async_fifo.sv tmb_async_fifo_clear_props.sv --top tmb_async_fifo_clear_props -G CHECK=0
clear_deep: read_slang tmb_sync.sv tmb_async_fifo.sv tmb_async_fifo_clear_props.sv --top tmb_async_fifo_clear_props -G CHECK=0
clear_reach: read_slang tmb_sync.sv tmb_async_fifo.sv tmb_async_fifo_clear_props.sv --top tmb_async_fifo_clear_props -G CHECK=0
clear_handshake: read_slang tmb_sync.sv tmb_async_fifo.sv tmb_async_fifo_clear_props.sv --top tmb_async_fifo_clear_props -G CHECK=1
order: prep -top tmb_async_fifo_props
bounded: prep -top tmb_async_fifo_props
reach: prep -top tmb_async_fifo_props
clear: prep -top tmb_async_fifo_clear_props
clear_deep: prep -top tmb_async_fifo_clear_props
clear_reach: prep -top tmb_async_fifo_clear_props
clear_handshake: prep -top tmb_async_fifo_clear_props

[files]
rtl/common/tmb_sync.sv
rtl/common/tmb_async_fifo.sv
formal/tmb_async_fifo_props.sv
formal/tmb_async_fifo_clear_props.sv
