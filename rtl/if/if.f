rtl/if/tmb_word_if.sv
rtl/if/tmb_stream_if.sv
rtl/if/tmb_ring_if.sv
rtl/if/tmb_reserve_if.sv
rtl/if/tmb_sideband_if.sv
rtl/if/tmb_chain_if.sv
rtl/if/tmb_func_if.sv
rtl/if/tmb_seq_ctrl_if.sv
rtl/if/tmb_test_if.sv
rtl/if/tmb_cmp_if.sv
rtl/if/tmb_fail_fb_if.sv
rtl/if/tmb_fail_ctrl_if.sv
rtl/if/tmb_wrap_ctrl_if.sv
rtl/if/tmb_ecc_if.sv
rtl/if/tmb_ecc_ctrl_if.sv
