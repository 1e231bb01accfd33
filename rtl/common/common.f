rtl/common/tmb_fifo.sv
