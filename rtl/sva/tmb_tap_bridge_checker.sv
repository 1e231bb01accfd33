// Port and reset properties of tmb_tap_bridge.
// Checkers read only the fields they check, so unused bits are waived for the whole module.
/* verilator lint_off UNUSEDSIGNAL */
module tmb_tap_bridge_checker
  import tmb_pkg::*;
(
    input logic  tck,
    input logic  tap_in_reset,
    input logic  packet_in_ready,
    input logic  packet_out_valid,
    input logic  packet_write,
    input logic  packet_read,
    input logic  boot_done_tck,
    input logic  clk,
    input logic  rst,
    input logic  tap_reset,
    input logic  tap_in_reset_clk,
    input logic  framer_valid,
    input logic  framer_ready,
    input word_t framer_data,
    input logic  egress_ready
);

  // CORE SIDE
  assert property (@(posedge clk) rst |-> !framer_valid && !egress_ready)
  else $error("tmb_tap_bridge: core port open during core reset");

  assert property (@(posedge clk) disable iff (rst) tap_reset |=> !tap_reset)
  else $error("tmb_tap_bridge: TAP reset pulse longer than one clock");

  assert property (@(posedge clk) disable iff (rst) tap_reset |=> !framer_valid && !egress_ready)
  else $error("tmb_tap_bridge: core port open right after a TAP reset");

  assert property (@(posedge clk) disable iff (rst || tap_in_reset_clk)
      framer_valid && !framer_ready ##1 !tap_in_reset_clk |-> framer_valid && $stable(
      framer_data
  ))
  else $error("tmb_tap_bridge: inbound word withdrawn before the framer took it");

  // TCK SIDE
  assert property (@(posedge tck) tap_in_reset |-> !packet_in_ready && !packet_out_valid)
  else $error("tmb_tap_bridge: PACKET ready while the TAP is in reset");

  assert property (@(posedge tck) disable iff (tap_in_reset)
      packet_in_ready || packet_out_valid |-> boot_done_tck)
  else $error("tmb_tap_bridge: PACKET ready before boot is done");

endmodule
/* verilator lint_on UNUSEDSIGNAL */

bind tmb_tap_bridge tmb_tap_bridge_checker tap_bridge_checker (
    .tck(tck),
    .tap_in_reset(tap_in_reset),
    .packet_in_ready(packet_in_ready),
    .packet_out_valid(packet_out_valid),
    .packet_write(packet_write),
    .packet_read(packet_read),
    .boot_done_tck(boot_done_tck),
    .clk(clk),
    .rst(rst),
    .tap_reset(tap_reset),
    .tap_in_reset_clk(tap_in_reset_clk),
    .framer_valid(to_framer.valid),
    .framer_ready(to_framer.ready),
    .framer_data(to_framer.data),
    .egress_ready(from_egress.ready)
);
