// Port and reset properties of tmb_tap_bridge.

// Checkers read only the fields they check, so unused bits are waived for the whole module.
/* verilator lint_off UNUSEDSIGNAL */
module tmb_tap_bridge_checker
  import tmb_pkg::*;
#(
    parameter  int FIFO_DEPTH = 8,
    localparam int COUNT_BITS = $clog2(FIFO_DEPTH) + 1
) (
    input logic tck,
    input logic tap_in_reset,
    input logic packet_in_ready,
    input logic packet_out_valid,
    input logic packet_write,
    input logic packet_read,
    input logic snapshot_boot_done,
    input word_t status_snapshot,
    input logic inbound_ready,
    input logic clk,
    input logic rst,
    input logic tap_reset,
    input logic tap_in_reset_clk,
    input logic framer_valid,
    input logic framer_ready,
    input word_t framer_data,
    input logic egress_ready,
    input logic outbound_active,
    input logic outbound_push,
    input logic outbound_retire,
    input logic [COUNT_BITS-1:0] unretired,
    input logic [COUNT_BITS-1:0] outbound_words,
    input logic [COUNT_BITS-1:0] outbound_answers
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

  // OUTBOUND COUNTS
  assert property (@(posedge clk) disable iff (rst)
      unretired <= COUNT_BITS'(FIFO_DEPTH) && outbound_answers <= unretired)
  else $error("tmb_tap_bridge: more outbound flags held than the FIFO holds");

  assert property (@(posedge clk) disable iff (rst) outbound_active |-> outbound_words <= unretired)
  else $error("tmb_tap_bridge: outbound FIFO holds a word that was never handed over");

  // A flag is overwritten only in the clock in which it is retired
  assert property (@(posedge clk) disable iff (rst)
      outbound_push && unretired == COUNT_BITS'(FIFO_DEPTH) |-> outbound_retire)
  else $error("tmb_tap_bridge: last-word flag overwritten before it was retired");

  assert property (@(posedge clk) disable iff (rst) tap_reset |=> outbound_answers == '0 && unretired == '0)
  else $error("tmb_tap_bridge: outbound counts kept through a TAP reset");

  // TCK SIDE
  assert property (@(posedge tck) tap_in_reset |-> !packet_in_ready && !packet_out_valid)
  else $error("tmb_tap_bridge: PACKET ready while the TAP is in reset");

  assert property (@(posedge tck) disable iff (tap_in_reset)
      packet_in_ready || packet_out_valid |-> snapshot_boot_done)
  else $error("tmb_tap_bridge: PACKET ready before boot is done");

  // Every capture sees one snapshot, so STATUS and PACKET agree in each TCK cycle
  assert property (@(posedge tck) status_snapshot[2] |-> status_snapshot[0])
  else $error("tmb_tap_bridge: STATUS shows PACKET ready without boot done");

  assert property (@(posedge tck) packet_in_ready || packet_out_valid |-> status_snapshot[2])
  else $error("tmb_tap_bridge: PACKET ready while STATUS shows it not ready");

  assert property (@(posedge tck) disable iff (tap_in_reset) packet_write |-> inbound_ready)
  else $error("tmb_tap_bridge: PACKET word written without a free slot");

endmodule
/* verilator lint_on UNUSEDSIGNAL */

bind tmb_tap_bridge tmb_tap_bridge_checker #(
    .FIFO_DEPTH(FIFO_DEPTH)
) tap_bridge_checker (
    .tck(tck),
    .tap_in_reset(tap_in_reset),
    .packet_in_ready(packet_in_ready),
    .packet_out_valid(packet_out_valid),
    .packet_write(packet_write),
    .packet_read(packet_read),
    .snapshot_boot_done(snapshot_boot_done),
    .status_snapshot(status_snapshot),
    .inbound_ready(inbound_ready),
    .clk(clk),
    .rst(rst),
    .tap_reset(tap_reset),
    .tap_in_reset_clk(tap_in_reset_clk),
    .framer_valid(to_framer.valid),
    .framer_ready(to_framer.ready),
    .framer_data(to_framer.data),
    .egress_ready(from_egress.ready),
    .outbound_active(outbound_write_active),
    .outbound_push(outbound_push),
    .outbound_retire(outbound_retire),
    .unretired(unretired),
    .outbound_words(outbound_words),
    .outbound_answers(outbound_answers)
);
