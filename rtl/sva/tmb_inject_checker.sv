// Handshake, credit and fence properties of tmb_inject.
// Checkers read only the fields they check, so unused bits are waived for the whole module.
/* verilator lint_off UNUSEDSIGNAL */
module tmb_inject_checker
  import tmb_pkg::*;
#(
    parameter  int CMD_CREDITS = 39,
    localparam int CREDIT_BITS = $clog2(CMD_CREDITS + 1)
) (
    input logic                       clk,
    input logic                       rst,
    input logic                       tap_reset,
    input logic                       parallel_valid,
    input logic                       parallel_ready,
    input flit_t                      parallel_flit,
    input logic                       tap_valid,
    input logic                       tap_ready,
    input flit_t                      tap_flit,
    input logic                       tap_hold,
    input logic                       tap_epoch_wait,
    input logic                       parallel_hold,
    input logic                       b_root_valid,
    input logic                       root_ready,
    input logic                       b_to_root,
    input logic                       b_to_ring,
    input logic                       b_to_park,
    input logic                       park_valid,
    input logic                       park_handover,
    input flit_t                      b_flit,
    input logic                       class_scan,
    input logic                       root_busy,
    input logic                       root_claim,
    input logic  [   CREDIT_BITS-1:0] credits,
    input logic                       ring_valid,
    input flit_t                      ring_flit,
    input logic  [               7:0] outstanding,
    input logic                       outstanding_up,
    input logic                       ring_answered,
    input logic                       alloc_valid,
    input logic                       alloc_ready,
    input logic  [NODE_MASK_BITS-1:0] alloc_mask,
    input logic                       return_valid,
    input flit_t                      return_flit,
    input logic  [               7:0] scan_sent,
    input logic  [               7:0] scan_returned,
    input logic  [               7:0] scan_ahead,
    input logic  [               7:0] park_ahead
);

  // FRAMER HANDSHAKES
  assert property (@(posedge clk) disable iff (rst)
      parallel_valid && !parallel_ready |=> parallel_valid && $stable(
      parallel_flit
  ))
  else $error("tmb_inject: parallel framer dropped or changed a waiting flit");

  // A TAP reset may withdraw a flit that was not taken
  assert property (@(posedge clk) disable iff (rst)
      tap_valid && !tap_ready && !tap_reset |=> tap_valid && $stable(
      tap_flit
  ))
  else $error("tmb_inject: TAP framer dropped or changed a waiting flit");

  // FRAMER PACKETS
  logic parallel_open;
  logic tap_open;

  always_ff @(posedge clk) begin
    if (rst) begin
      parallel_open <= 1'b0;
      tap_open <= 1'b0;
    end else begin
      if (parallel_valid && parallel_ready) begin
        parallel_open <= !parallel_flit.last;
      end
      if (tap_valid && tap_ready) begin
        tap_open <= !tap_flit.last;
      end
    end
  end

  assert property (@(posedge clk) disable iff (rst)
      parallel_valid && parallel_ready |-> (parallel_flit.first == !parallel_open)
      && !(parallel_flit.first && parallel_flit.last))
  else $error("tmb_inject: parallel framer broke packet framing");

  assert property (@(posedge clk) disable iff (rst)
      tap_valid && tap_ready |-> (tap_flit.first == !tap_open) && !(tap_flit.first && tap_flit.last))
  else $error("tmb_inject: TAP framer broke packet framing");

  // FAIRNESS
  // A port whose packet waited, not held, while the other port started one is served next.
  logic parallel_passed;
  logic tap_passed;
  logic parallel_start;
  logic tap_start;
  logic parallel_free;
  logic tap_free;

  assign parallel_start = parallel_valid && parallel_ready && parallel_flit.first;
  assign tap_start = tap_valid && tap_ready && tap_flit.first;
  assign parallel_free = parallel_valid && parallel_flit.first && !parallel_hold;
  assign tap_free = tap_valid && tap_flit.first && !tap_hold && !tap_epoch_wait;

  always_ff @(posedge clk) begin
    if (rst) begin
      parallel_passed <= 1'b0;
      tap_passed <= 1'b0;
    end else begin
      if (parallel_start) begin
        parallel_passed <= 1'b0;
        tap_passed <= tap_free;
      end
      if (tap_start) begin
        tap_passed <= 1'b0;
        parallel_passed <= parallel_free;
      end
    end
  end

  assert property (@(posedge clk) disable iff (rst) parallel_start |-> !(tap_passed && tap_free))
  else $error("tmb_inject: TAP port passed over twice in a row");

  assert property (@(posedge clk) disable iff (rst) tap_start |-> !(parallel_passed && parallel_free))
  else $error("tmb_inject: parallel port passed over twice in a row");

  assert property (@(posedge clk) disable iff (rst) tap_start |-> !tap_hold)
  else $error("tmb_inject: held TAP packet taken");

  assert property (@(posedge clk) disable iff (rst) parallel_start |-> !parallel_hold)
  else $error("tmb_inject: held parallel packet taken");

  // The parallel port is held only behind a TAP ring command
  route_t tap_route;

  assign tap_route = route_t'(tap_flit.data);

  assert property (@(posedge clk) disable iff (rst) parallel_hold |-> $past(
      tap_valid && tap_flit.first && tap_route.dest != DEST_ROOT
  ))
  else $error("tmb_inject: parallel port held with no TAP command waiting");

  // ROOT STREAM
  assert property (@(posedge clk) disable iff (rst)
      b_root_valid && !root_ready |=> b_root_valid && $stable(
      b_flit
  ))
  else $error("tmb_inject: root command flit dropped or changed while waiting");

  // CREDITS
  assert property (@(posedge clk) disable iff (rst) credits <= CREDIT_BITS'(CMD_CREDITS))
  else $error("tmb_inject: command credits above the router buffer size");

  assert property (@(posedge clk) disable iff (rst) b_to_ring |-> credits != '0)
  else $error("tmb_inject: command word sent without a credit");

  // OUTSTANDING COMMANDS
  assert property (@(posedge clk) disable iff (rst) ring_answered |-> outstanding != '0)
  else $error("tmb_inject: answer without an outstanding ring command");

  assert property (@(posedge clk) disable iff (rst) outstanding_up |-> outstanding != '1)
  else $error("tmb_inject: outstanding count overflow");

  // FENCE
  // The opcode of the root command in progress, taken from its second flit, and a capture from the
  // park
  logic root_second;
  logic [OPCODE_BITS-1:0] root_opcode;
  command_t b_command;

  assign b_command = command_t'(b_flit.data);

  always_ff @(posedge clk) begin
    if (rst) begin
      root_second <= 1'b0;
      root_opcode <= '0;
    end else if (park_handover) begin
      root_opcode <= OP_SCAN_CAPTURE;
    end else if (b_to_root) begin
      root_second <= b_flit.first;
      if (root_second) begin
        root_opcode <= b_command.opcode;
      end
    end
  end

  assert property (@(posedge clk) disable iff (rst)
      b_to_ring && b_flit.first && !class_scan |-> !root_busy && !root_claim)
  else $error("tmb_inject: ring command injected while a root command runs");

  assert property (@(posedge clk) disable iff (rst)
      b_to_ring && b_flit.first && class_scan && (root_busy || root_claim)
      |-> root_opcode == OP_SCAN_CAPTURE)
  else $error("tmb_inject: scan data passed a root command other than SCAN_CAPTURE");

  assert property (@(posedge clk) disable iff (rst) b_to_root && b_flit.first |-> outstanding == '0)
  else $error("tmb_inject: root command passed before the ring commands were answered");

  assert property (@(posedge clk) disable iff (rst) b_to_root && b_flit.last |=> root_busy)
  else $error("tmb_inject: root controller did not report busy after taking a command");

  // MERGE ALLOCATION
  route_t   b_route;
  command_t return_command;

  assign b_route = route_t'(b_flit.data);
  assign return_command = command_t'(return_flit.data);

  assert property (@(posedge clk) disable iff (rst) alloc_valid |-> alloc_mask != '0)
  else $error("tmb_inject: multicast with an empty node mask");

  assert property (@(posedge clk) disable iff (rst)
      b_to_ring && b_flit.first && !class_scan && b_route.broadcast
      |-> alloc_valid && alloc_ready)
  else $error("tmb_inject: multicast injected without a merge entry");

  // RING PACKETS
  logic   ring_open;
  port_e  ring_port;
  epoch_t ring_epoch;

  always_ff @(posedge clk) begin
    if (rst) begin
      ring_open <= 1'b0;
    end else if (ring_valid) begin
      ring_open <= !ring_flit.last;
      if (ring_flit.first) begin
        ring_port  <= ring_flit.port;
        ring_epoch <= ring_flit.epoch;
      end
    end
  end

  assert property (@(posedge clk) disable iff (rst)
      ring_valid |-> (ring_flit.first == !ring_open)
      && (ring_flit.first || (ring_flit.port == ring_port && ring_flit.epoch == ring_epoch)))
  else $error("tmb_inject: ring packet framing or tags broken");

  // CAPTURE PARK
  logic park_second;

  always_ff @(posedge clk) begin
    if (rst) begin
      park_second <= 1'b0;
    end else if (b_to_park) begin
      park_second <= b_flit.first;
    end
  end

  assert property (@(posedge clk) disable iff (rst)
      b_to_park && park_second |-> b_command.opcode == OP_SCAN_CAPTURE && b_flit.last)
  else $error("tmb_inject: a packet other than SCAN_CAPTURE went to the park");

  // A capture is parked behind a capture or, with the root idle, behind ring commands
  assert property (@(posedge clk) disable iff (rst)
      b_to_park && b_flit.first |-> !park_valid &&
      (root_opcode == OP_SCAN_CAPTURE || (!root_busy && !root_claim && outstanding != '0)))
  else $error("tmb_inject: capture parked behind a root command other than a capture");

  assert property (@(posedge clk) disable iff (rst) b_to_root && b_flit.first |-> !park_valid)
  else $error("tmb_inject: root command passed a parked capture");

  assert property (@(posedge clk) disable iff (rst) park_ahead <= 8'(scan_sent - scan_returned))
  else $error("tmb_inject: more scan packets ahead of the parked capture than are on the ring");

  // CAPTURE EPOCH
  // Scan packets carry the count of SCAN_CAPTURE commands taken before them, handed to the root or
  // parked.
  epoch_t captures_taken;
  logic   ring_first_scan;

  always_ff @(posedge clk) begin
    if (rst) begin
      captures_taken <= '0;
    end else if ((b_to_root && root_second && b_command.opcode == OP_SCAN_CAPTURE) ||
                 (b_to_park && park_second)) begin
      captures_taken <= captures_taken + 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      ring_first_scan <= 1'b0;
    end else begin
      ring_first_scan <= b_to_ring && b_flit.first && class_scan;
    end
  end

  assert property (@(posedge clk) disable iff (rst)
      ring_valid && ring_flit.first && ring_first_scan |-> ring_flit.epoch == captures_taken)
  else $error("tmb_inject: scan packet tagged with the wrong capture count");

  assert property (@(posedge clk) disable iff (rst) scan_ahead <= 8'(scan_sent - scan_returned))
  else $error("tmb_inject: more scan packets ahead of the capture than are on the ring");

  // SCAN RETURN
  logic return_open;
  logic return_second;

  always_ff @(posedge clk) begin
    if (rst) begin
      return_open   <= 1'b0;
      return_second <= 1'b0;
    end else if (return_valid) begin
      return_open   <= !return_flit.last;
      return_second <= return_flit.first;
    end
  end

  assert property (@(posedge clk) disable iff (rst)
      return_valid |-> (return_flit.first == !return_open))
  else $error("tmb_inject: returning packet framing broken");

  assert property (@(posedge clk) disable iff (rst)
      return_valid && return_second |-> return_command.opcode == OP_SCAN_DATA)
  else $error("tmb_inject: a packet other than scan data returned from the ring");

  assert property (@(posedge clk) disable iff (rst) 8'(scan_sent - scan_returned) < 8'd128)
  else $error("tmb_inject: more scan packets returned than were sent");

endmodule
/* verilator lint_on UNUSEDSIGNAL */

bind tmb_inject tmb_inject_checker #(
    .CMD_CREDITS(CMD_CREDITS)
) inject_checker (
    .clk           (clk),
    .rst           (rst),
    .tap_reset     (tap_reset),
    .parallel_valid(parallel_valid),
    .parallel_ready(parallel_ready),
    .parallel_flit (parallel_flit),
    .tap_valid     (tap_valid),
    .tap_ready     (tap_ready),
    .tap_flit      (tap_flit),
    .tap_hold      (tap_hold),
    .tap_epoch_wait(tap_epoch_wait),
    .parallel_hold (parallel_hold),
    .b_root_valid  (b_root_valid),
    .root_ready    (root_ready),
    .b_to_root     (b_to_root),
    .b_to_ring     (b_to_ring),
    .b_to_park     (b_to_park),
    .park_valid    (park_valid),
    .park_handover (park_handover),
    .b_flit        (b_flit),
    .class_scan    (class_scan),
    .root_busy     (root_busy),
    .root_claim    (root_claim),
    .credits       (credits),
    .ring_valid    (ring_valid),
    .ring_flit     (ring_flit),
    .outstanding   (outstanding),
    .outstanding_up(outstanding_up),
    .ring_answered (ring_answered),
    .alloc_valid   (alloc_valid),
    .alloc_ready   (alloc_ready),
    .alloc_mask    (alloc_mask),
    .return_valid  (return_valid),
    .return_flit   (return_flit),
    .scan_sent     (scan_sent),
    .scan_returned (scan_returned),
    .scan_ahead    (scan_ahead),
    .park_ahead    (park_ahead)
);
