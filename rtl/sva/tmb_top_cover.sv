// Cover points of tmb_top: words after each reset, and the ECC interrupt and status bits.
module tmb_top_cover (
    input logic clk,
    input logic rst,
    input logic boot_done,
    input logic tap_reset,
    input logic port_in_valid,
    input logic port_in_ready,
    input logic irq_ecc,
    input logic ecc_uncorrectable
);

  logic take;

  assign take = port_in_valid && port_in_ready;

  // The port opens when boot ends, which is the end of the core reset for a tester
  cp_parallel_word_after_core_reset :
  cover property (@(posedge clk) disable iff (rst) boot_done && !$past(boot_done) && take);

  // A TAP reset leaves the parallel port working
  cp_parallel_word_at_tap_reset :
  cover property (@(posedge clk) disable iff (rst) tap_reset && take);

  cp_parallel_word_after_tap_reset :
  cover property (@(posedge clk) disable iff (rst) $past(tap_reset) && take);

  // ECC INTERRUPT AND STATUS
  cp_irq_ecc_rise :
  cover property (@(posedge clk) disable iff (rst) irq_ecc && !$past(irq_ecc));

  // CLEAR_ECC is the only way down short of a core reset
  cp_irq_ecc_fall :
  cover property (@(posedge clk) disable iff (rst) !irq_ecc && $past(irq_ecc));

  cp_status_ecc_uncorrectable :
  cover property (@(posedge clk) disable iff (rst) ecc_uncorrectable);

  cp_irq_ecc_without_uncorrectable :
  cover property (@(posedge clk) disable iff (rst) irq_ecc && !ecc_uncorrectable);

endmodule

bind tmb_top tmb_top_cover cover_points (
    .clk              (clk),
    .rst              (rst),
    .boot_done        (boot_done),
    .tap_reset        (tap_reset),
    .port_in_valid    (port_in_valid),
    .port_in_ready    (port_in_ready),
    .irq_ecc          (irq_ecc),
    .ecc_uncorrectable(ecc_uncorrectable_seen)
);
