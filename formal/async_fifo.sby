[tasks]
order
bounded
reach

[options]
timeout 900
order: mode prove
bounded: mode bmc
bounded: depth 60
reach: mode cover
reach: depth 60
multiclock on

[engines]
order: abc pdr
bounded: abc bmc3
reach: smtbmc yices

[script]
read_slang tmb_sync.sv tmb_async_fifo.sv tmb_async_fifo_props.sv --top tmb_async_fifo_props
prep -top tmb_async_fifo_props

[files]
rtl/common/tmb_sync.sv
rtl/common/tmb_async_fifo.sv
formal/tmb_async_fifo_props.sv
