// Session property of the TAP port's responses, across the injection and the egress: since a TAP
// reset the egress writes no more ring or root responses for the TAP than TAP packets have been
// injected since it. It holds whatever the epoch tags say, so it fails on an answer of an earlier
// session that is written for the current one.
module tmb_tap_session_checker (
    input logic clk,
    input logic rst,
    input logic tap_reset,
    input logic tap_injected,  // first flit of a TAP packet taken by the injection
    input logic tap_written,  // ring or root response for the TAP started by the egress writer
    input logic tap_dropped,  // ring or root response for the TAP dropped by the egress
    input logic tap_epoch_wait,
    input logic tap_head_waiting  // a TAP packet's first flit offered to the injection
);

  localparam int COUNT_BITS = 16;

  logic [COUNT_BITS-1:0] injected;
  logic [COUNT_BITS-1:0] written;

  // A packet taken in the clock of the reset belongs to the session that ends
  always_ff @(posedge clk) begin
    if (rst || tap_reset) begin
      injected <= '0;
      written  <= '0;
    end else begin
      if (tap_injected && injected != '1) begin
        injected <= injected + 1'b1;
      end
      if (tap_written && written != '1) begin
        written <= written + 1'b1;
      end
    end
  end

  assert property (@(posedge clk) disable iff (rst)
      tap_written && !tap_reset |-> written < injected)
  else
    $error("tmb_top: TAP response written with no TAP packet injected since the TAP reset for it");

  // COVERAGE
  // A response of an earlier session that carries the current epoch is dropped while the port waits
  cp_stale_drop_while_waiting :
  cover property (@(posedge clk) disable iff (rst) tap_dropped && tap_epoch_wait);

  // A TAP packet waits in its framer while the port waits
  cp_packet_held_while_waiting :
  cover property (@(posedge clk) disable iff (rst) tap_head_waiting && tap_epoch_wait);

endmodule

bind tmb_top tmb_tap_session_checker tap_session (
    .clk             (clk),
    .rst             (rst),
    .tap_reset       (tap_reset),
    .tap_injected    (inject.tap_tag),
    .tap_written     (egress.start_write[tmb_pkg::PORT_TAP] && egress.g_port[1].pick <= 2'd1),
    .tap_dropped     (egress.start_drop[tmb_pkg::PORT_TAP] && egress.g_port[1].pick <= 2'd1),
    .tap_epoch_wait  (inject.tap_epoch_wait),
    .tap_head_waiting(inject.tap_valid && inject.tap_flit.first)
);
