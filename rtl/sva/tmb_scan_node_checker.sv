// Handshake, staging and chain timing properties of tmb_scan_node.

// Checkers read only the fields they check, so unused bits are waived for the whole module.
/* verilator lint_off UNUSEDSIGNAL */
module tmb_scan_node_checker
  import tmb_pkg::*;
#(
    parameter bit FILL_BEHIND = 1'b0,
    parameter int ENTRY_BITS  = 8
) (
    input logic                    clk,
    input logic                    rst,
    input logic                    flit_valid,
    input logic                    flit_ready,
    input flit_t                   flit,
    input logic   [           1:0] slot_state_0,
    input logic   [           1:0] slot_state_1,
    input logic                    gate_enable,
    input logic                    scan_enable,
    input logic   [           7:0] scan_in,
    input logic                    capture_strobe,
    input logic                    scan_idle,
    input logic                    fill_slot,
    input logic                    shift_slot,
    input logic                    start_shift,
    input logic                    start_slot,
    input logic                    shifting,
    input logic                    shift_final,
    input logic                    take_slice,
    input logic   [ENTRY_BITS-1:0] fill_count,
    input logic   [ENTRY_BITS-1:0] shift_index,
    input logic   [           1:0] phase,
    input epoch_t                  slot_epoch_0,
    input epoch_t                  slot_epoch_1,
    input epoch_t                  strobe_epoch,
    input logic   [           1:0] slot_busy
);

  localparam logic [1:0] EMPTY = 2'd0;
  localparam logic [1:0] SHIFTING = 2'd3;
  localparam logic [1:0] READY = 2'd2;

  logic [1:0] fill_state;
  logic [1:0] start_state;
  epoch_t start_epoch;

  assign fill_state  = fill_slot ? slot_state_1 : slot_state_0;
  assign start_state = start_slot ? slot_state_1 : slot_state_0;
  assign start_epoch = start_slot ? slot_epoch_1 : slot_epoch_0;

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

  assert property (@(posedge clk) disable iff (rst) scan_idle |-> !shifting || shift_final)
  else $error("idle reported while a shift is under way");

  // A head with both halves taken waits on the ring
  assert property (@(posedge clk) disable iff (rst)
      flit_valid && flit_ready && flit.first |-> fill_state != READY &&
      (FILL_BEHIND || fill_state != SHIFTING))
  else $error("scan head written over a half that has not shifted out");

  // A packet filling the half under shift writes only entries the engine has read
  if (FILL_BEHIND) begin : g_fill_behind
    assert property (@(posedge clk) disable iff (rst)
        take_slice && shifting && fill_slot == shift_slot |->
        fill_count < shift_index || (fill_count == shift_index && phase != 2'd0))
    else $error("scan entry written ahead of the shift that reads it");
  end else begin : g_fill_apart
    assert property (@(posedge clk) disable iff (rst)
        !(take_slice && shifting && fill_slot == shift_slot))
    else $error("scan entry written into the half under shift");
  end

  // CAPTURE EPOCHS
  assert property (@(posedge clk) disable iff (rst)
      start_shift |-> start_state == READY && start_epoch == strobe_epoch)
  else $error("a packet of the next pattern shifted before its strobe");

  assert property (@(posedge clk) disable iff (rst)
      (slot_state_0 == EMPTY || slot_state_0 == SHIFTING || 2'(slot_epoch_0 - strobe_epoch) <= 2'd2)
      && (slot_state_1 == EMPTY || slot_state_1 == SHIFTING ||
          2'(slot_epoch_1 - strobe_epoch) <= 2'd2))
  else $error("staged packet more than two captures ahead");

  assert property (@(posedge clk) disable iff (rst)
      flit_valid |-> 2'(flit.epoch - strobe_epoch) <= 2'd2)
  else $error("scan flit more than two captures ahead");

  // Root protocol: a strobe comes only to a node with nothing of the current pattern left
  assert property (@(posedge clk) disable iff (rst) capture_strobe |-> slot_busy == '0)
  else $error("capture strobe while a packet of the current pattern is staged");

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

bind tmb_scan_node tmb_scan_node_checker #(
    .FILL_BEHIND(FILL_BEHIND),
    .ENTRY_BITS (ENTRY_BITS)
) scan_node_checker (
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
    .scan_idle     (scan_idle),
    .fill_slot     (fill_slot),
    .shift_slot    (shift_slot),
    .start_shift   (start_shift),
    .start_slot    (start_slot),
    .shifting      (engine_state == ENGINE_SHIFT),
    .shift_final   (engine_quiet),
    .take_slice    (take_slice),
    .fill_count    (fill_count),
    .shift_index   (shift_index),
    .phase         (phase),
    .slot_epoch_0  (slot_epoch[0]),
    .slot_epoch_1  (slot_epoch[1]),
    .strobe_epoch  (strobe_epoch),
    .slot_busy     (slot_busy)
);
