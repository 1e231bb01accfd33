// Decode register and event properties of tmb_ecc_read.
module tmb_ecc_read_checker (
    input logic clk,
    input logic rst,
    input logic functional_arrival,
    input logic test_read,
    input logic fresh,
    input logic event_valid
);

  // Functional requests stop before the first test operation, so the two never share the register
  assert property (@(posedge clk) disable iff (rst) !(functional_arrival && test_read))
  else $error("tmb_ecc_read: functional and test read data in one clock");

  assert property (@(posedge clk) disable iff (rst) event_valid |-> $past(fresh))
  else $error("tmb_ecc_read: event without a decoded read");

endmodule

bind tmb_ecc_read tmb_ecc_read_checker ecc_read_checker (
    .clk               (clk),
    .rst               (rst),
    .functional_arrival(functional_stage[LATENCY]),
    .test_read         (test_read),
    .fresh             (fresh),
    .event_valid       (event_valid)
);
