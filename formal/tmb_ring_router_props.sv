// Proof wrapper for tmb_ring_router that keeps the credit books of both channels on both sides.
module tmb_ring_router_props
  import tmb_pkg::*;
  import tmb_build_pkg::*;
#(
    parameter int CMD_WORDS = 38,
    parameter int RSP_WORDS = 4
) (
    input logic  clk,
    input logic  rst,
    input logic  cmd_in_valid,
    input flit_t cmd_in_flit,
    input logic  cmd_out_credit,
    input logic  rsp_in_valid,
    input flit_t rsp_in_flit,
    input logic  rsp_out_credit,
    input logic  local_cmd_ready,
    input logic  local_scan_ready,
    input logic  local_rsp_valid,
    input flit_t local_rsp_flit,
    input logic  scan_hold
);

  localparam int BOOK_BITS = 8;

  tmb_ring_if cmd_in ();
  tmb_ring_if cmd_out ();
  tmb_ring_if rsp_in ();
  tmb_ring_if rsp_out ();
  tmb_stream_if local_cmd ();
  tmb_stream_if local_scan ();
  tmb_stream_if local_rsp ();

  assign cmd_in.valid = cmd_in_valid;
  assign cmd_in.flit = cmd_in_flit;
  assign cmd_out.credit = cmd_out_credit;
  assign rsp_in.valid = rsp_in_valid;
  assign rsp_in.flit = rsp_in_flit;
  assign rsp_out.credit = rsp_out_credit;
  assign local_cmd.ready = local_cmd_ready;
  assign local_scan.ready = local_scan_ready;
  assign local_rsp.valid = local_rsp_valid;
  assign local_rsp.flit = local_rsp_flit;

  tmb_ring_router #(
      .NODE_ID(0)
  ) dut (
      .clk       (clk),
      .rst       (rst),
      .cmd_in    (cmd_in),
      .cmd_out   (cmd_out),
      .rsp_in    (rsp_in),
      .rsp_out   (rsp_out),
      .local_cmd (local_cmd),
      .local_scan(local_scan),
      .local_rsp (local_rsp),
      .scan_hold (scan_hold)
  );

  // RESET AT START
  logic started = 1'b0;

  always_ff @(posedge clk) begin
    started <= 1'b1;
  end

  always_comb begin
    if (!started) begin
      assume (rst);
    end else begin
      assume (!rst);
    end
  end

  // CREDIT BOOKS
  // Upstream books count the credits the sender holds, downstream books the words the receiver
  // holds. Senders send only against a credit, and receivers return a credit only for a word held.
  logic [BOOK_BITS-1:0] cmd_up;
  logic [BOOK_BITS-1:0] rsp_up;
  logic [BOOK_BITS-1:0] cmd_down;
  logic [BOOK_BITS-1:0] rsp_down;
  logic cmd_open;
  logic rsp_open;
  logic local_open;

  always_comb begin
    if (started && !rst) begin
      assume (!cmd_in_valid || cmd_up != '0);
      assume (!rsp_in_valid || rsp_up != '0);
      assume (!cmd_out_credit || cmd_down != '0);
      assume (!rsp_out_credit || rsp_down != '0);
      if (cmd_in_valid) begin
        assume (cmd_in_flit.first == !cmd_open);
      end
      if (rsp_in_valid) begin
        assume (rsp_in_flit.first == !rsp_open);
      end
      if (local_rsp_valid) begin
        assume (local_rsp_flit.first == !local_open);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      cmd_up <= BOOK_BITS'(CMD_WORDS);
      rsp_up <= BOOK_BITS'(RSP_WORDS);
      cmd_down <= '0;
      rsp_down <= '0;
      cmd_open <= 1'b0;
      rsp_open <= 1'b0;
      local_open <= 1'b0;
    end else begin
      cmd_up <= cmd_up - BOOK_BITS'(cmd_in_valid) + BOOK_BITS'(cmd_in.credit);
      rsp_up <= rsp_up - BOOK_BITS'(rsp_in_valid) + BOOK_BITS'(rsp_in.credit);
      cmd_down <= cmd_down + BOOK_BITS'(cmd_out.valid) - BOOK_BITS'(cmd_out_credit);
      rsp_down <= rsp_down + BOOK_BITS'(rsp_out.valid) - BOOK_BITS'(rsp_out_credit);
      if (cmd_in_valid) begin
        cmd_open <= !cmd_in_flit.last;
      end
      if (rsp_in_valid) begin
        rsp_open <= !rsp_in_flit.last;
      end
      if (local_rsp_valid && local_rsp.ready) begin
        local_open <= !local_rsp_flit.last;
      end
    end
  end

  // PROPERTIES
  always_ff @(posedge clk) begin
    if (started && !rst) begin
      // Never a credit returned for a word not received, so the sender's buffer never overflows
      assert (cmd_up <= BOOK_BITS'(CMD_WORDS));
      assert (rsp_up <= BOOK_BITS'(RSP_WORDS));

      // Never a word sent without a credit, so the receiver's buffer never overflows
      assert (cmd_down <= BOOK_BITS'(CMD_WORDS));
      assert (rsp_down <= BOOK_BITS'(RSP_WORDS));
      if (cmd_down == BOOK_BITS'(CMD_WORDS)) begin
        assert (!cmd_out.valid || cmd_out_credit);
      end
    end
  end

  // REACH
  always_ff @(posedge clk) begin
    if (started && !rst) begin
      cover (rsp_down == BOOK_BITS'(RSP_WORDS) && rsp_up == '0);
      cover (cmd_out.valid && cmd_in.credit);
    end
  end

endmodule
