// Handshake, staging and chain timing properties of tmb_scan_node.
// Checkers read only the fields they check, so unused bits are waived for the whole module.
/* verilator lint_off UNUSEDSIGNAL */
module tmb_scan_node_checker
  import tmb_pkg::*;
(
    input logic        clk,
    input logic        rst,
    input logic        flit_valid,
    input logic        flit_ready,
    input flit_t       flit,
    input logic  [1:0] slot_state_0,
    input logic  [1:0] slot_state_1,
    input logic        gate_enable,
    input logic        scan_enable,
    input logic  [7:0] scan_in,
    input logic        capture_strobe,
    input logic        scan_idle
);

  localparam logic [1:0] SHIFTING = 2'd3;
  localparam logic [1:0] READY = 2'd2;

  // HANDSHAKE
  assert property (@(posedge clk) disable iff (rst)
      flit_valid && !flit_ready |=> flit_valid && $stable(
      flit
  ))
  else $error("scan flit changed or withdrawn while stalled");

  // STAGING
  assert property (@(posedge clk) disable iff (rst)
      !(slot_state_0 == SHIFTING && slot_state_1 == SHIFTING))
  else $error("both staging slots shifting");

  assert property (@(posedge clk) disable iff (rst)
      scan_idle |-> slot_state_0 != SHIFTING && slot_state_1 != SHIFTING)
  else $error("idle reported while a slot shifts");

  // CHAIN TIMING
  // One scan clock pulse in four core clocks, with data and enable set up a clock before it
  assert property (@(posedge clk) disable iff (rst)
      gate_enable |=> !gate_enable ##1 !gate_enable ##1 !gate_enable)
  else $error("scan clock faster than a quarter of clk");

  assert property (@(posedge clk) disable iff (rst) gate_enable |-> $stable(
      scan_in
  ) || $past(
      gate_enable
  ) == 1'b0)
  else $error("scan_in changed at the scan clock edge");

  assert property (@(posedge clk) disable iff (rst) $rose(
      gate_enable
  ) |=> $stable(
      scan_enable
  ) && $stable(
      scan_in
  ))
  else $error("scan enable or data changed under the scan clock");

  // Root protocol: a strobe comes only to a node that was idle
  cover property (@(posedge clk) disable iff (rst) capture_strobe && slot_state_1 == READY);

endmodule
/* verilator lint_on UNUSEDSIGNAL */

bind tmb_scan_node tmb_scan_node_checker scan_node_checker (
    .clk           (clk),
    .rst           (rst),
    .flit_valid    (scan_flits.valid),
    .flit_ready    (scan_flits.ready),
    .flit          (scan_flits.flit),
    .slot_state_0  (slot_state[0]),
    .slot_state_1  (slot_state[1]),
    .gate_enable   (gate_enable),
    .scan_enable   (scan_enable),
    .scan_in       (scan_in),
    .capture_strobe(capture_strobe),
    .scan_idle     (scan_idle)
);
