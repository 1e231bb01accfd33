// Credit, framing, handshake and scan-hold properties of the ring router.
module tmb_ring_router_checker
  import tmb_pkg::*;
#(
    parameter  int CMD_BUFFER_WORDS = 38,
    parameter  int RSP_BUFFER_WORDS = 4,
    parameter  int CMD_NEXT_WORDS   = 38,
    parameter  int RSP_NEXT_WORDS   = 4,
    localparam int CMD_CREDIT_BITS  = $clog2(CMD_NEXT_WORDS + 1),
    localparam int RSP_CREDIT_BITS  = $clog2(RSP_NEXT_WORDS + 1)
) (
    input logic clk,
    input logic rst,

    input logic  cmd_in_valid,
    input flit_t cmd_in_flit,
    input logic  cmd_in_credit,
    input logic  cmd_out_valid,
    input flit_t cmd_out_flit,
    input logic  cmd_out_credit,
    input logic  rsp_in_valid,
    input flit_t rsp_in_flit,
    input logic  rsp_in_credit,
    input logic  rsp_out_valid,
    input flit_t rsp_out_flit,
    input logic  rsp_out_credit,

    input logic  local_cmd_valid,
    input logic  local_cmd_ready,
    input flit_t local_cmd_flit,
    input logic  local_scan_valid,
    input logic  local_scan_ready,
    input flit_t local_scan_flit,
    input logic  local_rsp_valid,
    input logic  local_rsp_ready,
    input flit_t local_rsp_flit,
    input logic  scan_hold,

    input logic [CMD_CREDIT_BITS-1:0] cmd_credits,
    input logic                       cmd_credit_in_q,
    input logic [RSP_CREDIT_BITS-1:0] rsp_credits,
    input logic                       rsp_credit_in_q
);

  // CREDIT ACCOUNTING AT THE PORTS
  int cmd_rx_held;
  int rsp_rx_held;
  int cmd_tx_held;
  int rsp_tx_held;

  always_ff @(posedge clk) begin
    if (rst) begin
      cmd_rx_held <= 0;
      rsp_rx_held <= 0;
      cmd_tx_held <= 0;
      rsp_tx_held <= 0;
    end else begin
      cmd_rx_held <= cmd_rx_held + int'(cmd_in_valid) - int'(cmd_in_credit);
      rsp_rx_held <= rsp_rx_held + int'(rsp_in_valid) - int'(rsp_in_credit);
      cmd_tx_held <= cmd_tx_held + int'(cmd_out_valid) - int'(cmd_out_credit);
      rsp_tx_held <= rsp_tx_held + int'(rsp_out_valid) - int'(rsp_out_credit);
    end
  end

  assert property (@(posedge clk) disable iff (rst)
      cmd_rx_held >= 0 && cmd_rx_held <= CMD_BUFFER_WORDS)
  else $error("tmb_ring_router: command input holds %0d words", cmd_rx_held);

  assert property (@(posedge clk) disable iff (rst)
      rsp_rx_held >= 0 && rsp_rx_held <= RSP_BUFFER_WORDS)
  else $error("tmb_ring_router: response input holds %0d words", rsp_rx_held);

  assert property (@(posedge clk) disable iff (rst)
      cmd_tx_held >= 0 && cmd_tx_held <= CMD_NEXT_WORDS)
  else $error("tmb_ring_router: %0d command words outstanding downstream", cmd_tx_held);

  assert property (@(posedge clk) disable iff (rst)
      rsp_tx_held >= 0 && rsp_tx_held <= RSP_NEXT_WORDS)
  else $error("tmb_ring_router: %0d response words outstanding downstream", rsp_tx_held);

  assert property (@(posedge clk) disable iff (rst)
      int'(cmd_credits) + int'(cmd_credit_in_q) <= CMD_NEXT_WORDS)
  else $error("tmb_ring_router: command credits above the downstream buffer");

  assert property (@(posedge clk) disable iff (rst)
      int'(rsp_credits) + int'(rsp_credit_in_q) <= RSP_NEXT_WORDS)
  else $error("tmb_ring_router: response credits above the downstream buffer");

  // PACKET FRAMING
  // Index 0 to 2 are inputs, 3 to 6 outputs.
  localparam int STREAMS = 7;
  logic  [STREAMS-1:0] transfer;
  flit_t               flit        [STREAMS];
  logic  [STREAMS-1:0] open_packet;

  assign transfer[0] = cmd_in_valid;
  assign transfer[1] = rsp_in_valid;
  assign transfer[2] = local_rsp_valid && local_rsp_ready;
  assign transfer[3] = cmd_out_valid;
  assign transfer[4] = rsp_out_valid;
  assign transfer[5] = local_cmd_valid && local_cmd_ready;
  assign transfer[6] = local_scan_valid && local_scan_ready;
  assign flit[0] = cmd_in_flit;
  assign flit[1] = rsp_in_flit;
  assign flit[2] = local_rsp_flit;
  assign flit[3] = cmd_out_flit;
  assign flit[4] = rsp_out_flit;
  assign flit[5] = local_cmd_flit;
  assign flit[6] = local_scan_flit;

  always_ff @(posedge clk) begin
    if (rst) begin
      open_packet <= '0;
    end else begin
      for (int i = 0; i < STREAMS; i++) begin
        if (transfer[i]) begin
          open_packet[i] <= !flit[i].last;
        end
      end
    end
  end

  for (genvar i = 0; i < STREAMS; i++) begin : g_framing
    assert property (@(posedge clk) disable iff (rst)
        transfer[i] |-> flit[i].first == !open_packet[i])
    else $error("tmb_ring_router: first flag out of place on stream %0d", i);

    assert property (@(posedge clk) disable iff (rst)
        transfer[i] && flit[i].first |-> !flit[i].last)
    else $error("tmb_ring_router: packet without a command word on stream %0d", i);
  end

  // STREAM HANDSHAKES
  assert property (@(posedge clk) disable iff (rst)
      local_cmd_valid && !local_cmd_ready |=> local_cmd_valid && $stable(
      local_cmd_flit
  ))
  else $error("tmb_ring_router: local command flit withdrawn or changed while stalled");

  assert property (@(posedge clk) disable iff (rst)
      local_scan_valid && !local_scan_ready |=> local_scan_valid && $stable(
      local_scan_flit
  ))
  else $error("tmb_ring_router: local scan flit withdrawn or changed while stalled");

  assert property (@(posedge clk) disable iff (rst)
      local_rsp_valid && !local_rsp_ready |=> local_rsp_valid && $stable(
      local_rsp_flit
  ))
  else $error("tmb_ring_router: node response flit withdrawn or changed while stalled");

  // The node controller sends each response without gaps, so passing traffic never waits on it.
  assert property (@(posedge clk) disable iff (rst)
      local_rsp_valid && local_rsp_ready && !local_rsp_flit.last |=> local_rsp_valid)
  else $error("tmb_ring_router: gap inside a node response");

  // SCAN HOLD
  // The node controller raises scan_hold in the clock after it accepts the tail of a scan-class
  // command, and no scan flit can be offered by then.
  assert property (@(posedge clk) disable iff (rst) scan_hold |-> !local_scan_valid)
  else $error("tmb_ring_router: scan flit offered locally while scan_hold is high");

  assert property (@(posedge clk) disable iff (rst) !(local_cmd_valid && local_scan_valid))
  else $error("tmb_ring_router: command and scan flits offered locally together");

  // RESET
  assert property (@(posedge clk) rst |-> !local_rsp_ready)
  else $error("tmb_ring_router: node response accepted in reset");

  assert property (@(posedge clk) rst |=> !cmd_in_credit && !rsp_in_credit && !cmd_out_valid
      && !rsp_out_valid && !local_cmd_valid && !local_scan_valid)
  else $error("tmb_ring_router: output active right after reset");

endmodule

bind tmb_ring_router tmb_ring_router_checker #(
    .CMD_BUFFER_WORDS(CMD_BUFFER_WORDS),
    .RSP_BUFFER_WORDS(RSP_BUFFER_WORDS),
    .CMD_NEXT_WORDS  (CMD_NEXT_WORDS),
    .RSP_NEXT_WORDS  (RSP_NEXT_WORDS)
) router_checker (
    .clk             (clk),
    .rst             (rst),
    .cmd_in_valid    (cmd_in.valid),
    .cmd_in_flit     (cmd_in.flit),
    .cmd_in_credit   (cmd_in.credit),
    .cmd_out_valid   (cmd_out.valid),
    .cmd_out_flit    (cmd_out.flit),
    .cmd_out_credit  (cmd_out.credit),
    .rsp_in_valid    (rsp_in.valid),
    .rsp_in_flit     (rsp_in.flit),
    .rsp_in_credit   (rsp_in.credit),
    .rsp_out_valid   (rsp_out.valid),
    .rsp_out_flit    (rsp_out.flit),
    .rsp_out_credit  (rsp_out.credit),
    .local_cmd_valid (local_cmd.valid),
    .local_cmd_ready (local_cmd.ready),
    .local_cmd_flit  (local_cmd.flit),
    .local_scan_valid(local_scan.valid),
    .local_scan_ready(local_scan.ready),
    .local_scan_flit (local_scan.flit),
    .local_rsp_valid (local_rsp.valid),
    .local_rsp_ready (local_rsp.ready),
    .local_rsp_flit  (local_rsp.flit),
    .scan_hold       (scan_hold),
    .cmd_credits     (cmd_credits),
    .cmd_credit_in_q (cmd_credit_in_q),
    .rsp_credits     (rsp_credits),
    .rsp_credit_in_q (rsp_credit_in_q)
);
