rtl/common/tmb_fifo.sv
rtl/common/tmb_sync.sv
rtl/common/tmb_reset_sync.sv
rtl/common/tmb_async_fifo.sv
