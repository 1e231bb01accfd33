rtl/fail/tmb_fail_fifo.sv
rtl/fail/tmb_fail_slot.sv
rtl/fail/tmb_fail_capture.sv
rtl/node/tmb_node_decode.sv
rtl/node/tmb_node_response.sv
rtl/node/tmb_node_readout.sv
rtl/node/tmb_ecc_log.sv
rtl/node/tmb_node_ctrl.sv
rtl/node/tmb_node.sv
