[tasks]
fifo
fail_fifo

[options]
timeout 300
mode prove

[engines]
abc pdr

[script]
fifo: read_slang tmb_fifo.sv tmb_fifo_props.sv --top tmb_fifo_props
fail_fifo: read_slang tmb_fail_fifo.sv tmb_fail_fifo_props.sv --top tmb_fail_fifo_props
fifo: prep -top tmb_fifo_props
fail_fifo: prep -top tmb_fail_fifo_props

[files]
fifo: rtl/common/tmb_fifo.sv
fifo: formal/tmb_fifo_props.sv
fail_fifo: rtl/fail/tmb_fail_fifo.sv
fail_fifo: formal/tmb_fail_fifo_props.sv
