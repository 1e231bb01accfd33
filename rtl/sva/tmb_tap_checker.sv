// Controller, instruction and PACKET update properties of tmb_tap.

// Checkers read only the fields they check, so unused bits are waived for the whole module.
/* verilator lint_off UNUSEDSIGNAL */
module tmb_tap_checker
  import tmb_pkg::*;
(
    input logic               tck,
    input logic               trst_n,
    input logic               tms,
    input logic [        3:0] state,
    input logic [IR_BITS-1:0] instruction,
    input logic               tap_in_reset,
    input logic               tdo_enable,
    input logic               packet_write,
    input logic               packet_read,
    input logic               captured_in_ready,
    input logic               captured_out_valid,
    input logic               packet_complete
);

  // A flop of the checker's own stands in for trst_n, which the design uses only asynchronously
  logic released;

  always_ff @(posedge tck or negedge trst_n) begin
    if (!trst_n) begin
      released <= 1'b0;
    end else begin
      released <= 1'b1;
    end
  end

  localparam logic [3:0] SHIFT_DR = 4'h2;
  localparam logic [3:0] CAPTURE_DR = 4'h6;
  localparam logic [3:0] UPDATE_DR = 4'h5;
  localparam logic [3:0] SHIFT_IR = 4'hA;
  localparam logic [3:0] TEST_LOGIC_RESET = 4'hF;

  // CONTROLLER
  assert property (@(posedge tck) disable iff (!released) tms [* 5] |=> state == TEST_LOGIC_RESET)
  else $error("tmb_tap: five clocks with TMS high did not reach Test-Logic-Reset");

  assert property (@(posedge tck) disable iff (!released)
      tap_in_reset == (state == TEST_LOGIC_RESET))
  else $error("tmb_tap: reset flag differs from the controller state");

  assert property (@(posedge tck) disable iff (!released)
      state == TEST_LOGIC_RESET |-> instruction == IR_IDCODE)
  else $error("tmb_tap: instruction is not IDCODE in Test-Logic-Reset");

  assert property (@(posedge tck) disable iff (!released)
      tdo_enable == (state == SHIFT_IR || state == SHIFT_DR))
  else $error("tmb_tap: TDO enable outside the shift states");

  // PACKET REGISTER
  assert property (@(posedge tck) disable iff (!released)
      packet_write || packet_read |-> state == UPDATE_DR && instruction == IR_PACKET)
  else $error("tmb_tap: PACKET update outside Update-DR");

  assert property (@(posedge tck) disable iff (!released)
      packet_write |-> captured_in_ready && packet_complete)
  else $error("tmb_tap: word written without a reserved slot or a whole scan");

  assert property (@(posedge tck) disable iff (!released)
      captured_in_ready || captured_out_valid |-> instruction == IR_PACKET)
  else $error("tmb_tap: PACKET capture flags held under another instruction");

  assert property (@(posedge tck) disable iff (!released)
      state != CAPTURE_DR && !captured_in_ready |=> !captured_in_ready)
  else $error("tmb_tap: PACKET slot reservation raised outside Capture-DR");

  assert property (@(posedge tck) disable iff (!released)
      state != CAPTURE_DR && !captured_out_valid |=> !captured_out_valid)
  else $error("tmb_tap: PACKET response flag raised outside Capture-DR");

endmodule
/* verilator lint_on UNUSEDSIGNAL */

bind tmb_tap tmb_tap_checker tap_checker (
    .tck(tck),
    .trst_n(trst_n),
    .tms(tms),
    .state(state),
    .instruction(instruction),
    .tap_in_reset(tap_in_reset),
    .tdo_enable(tdo_enable),
    .packet_write(packet_write),
    .packet_read(packet_read),
    .captured_in_ready(captured_in_ready),
    .captured_out_valid(captured_out_valid),
    .packet_complete(packet_complete)
);
