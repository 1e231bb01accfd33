// Ring router of one node, with a command and a response channel under credit flow control.
module tmb_ring_router
  import tmb_pkg::*;
  import tmb_build_pkg::*;
#(
    parameter int NODE_ID = 0,

    // The buffers take words straight from the link, so a hop costs the sender's output register
    // and the buffer. A credit spends four clocks away from the buffer on its loop: the sender's
    // output register, the release decision, the credit register here and the credit register at
    // the sender. A store-and-forward packet is held whole while the next one streams in behind it,
    // so one word per clock needs the longest command packet plus those four words.
    localparam int CMD_PACKET_WORDS = HEADER_WORDS + MAX_CMD_PAYLOAD,    // 2 + 32 = 34
    localparam int CMD_LOOP_WORDS   = 4,
    localparam int CMD_BUFFER_MIN   = CMD_PACKET_WORDS + CMD_LOOP_WORDS, // 34 + 4 = 38

    // A cut-through response holds its word a clock in the buffer, on top of three loop registers.
    localparam int RSP_LOOP_WORDS = 4,
    localparam int RSP_BUFFER_MIN = RSP_LOOP_WORDS,

    parameter int CMD_BUFFER_WORDS = CMD_BUFFER_MIN,
    parameter int RSP_BUFFER_WORDS = RSP_BUFFER_MIN,
    parameter int CMD_NEXT_WORDS = CMD_BUFFER_WORDS,  // command buffer of the receiver downstream
    parameter int RSP_NEXT_WORDS = RSP_BUFFER_WORDS  // response buffer of the receiver downstream
) (
    input logic clk,
    input logic rst,

    // COMMAND CHANNEL
    tmb_ring_if.rx cmd_in,
    tmb_ring_if.tx cmd_out,

    // RESPONSE CHANNEL
    tmb_ring_if.rx rsp_in,
    tmb_ring_if.tx rsp_out,

    // LOCAL DELIVERY
          tmb_stream_if.source local_cmd,
          tmb_stream_if.source local_scan,
          tmb_stream_if.sink   local_rsp,
    input logic                scan_hold
);

  localparam int CMD_CREDIT_BITS = $clog2(CMD_NEXT_WORDS + 1);
  localparam int RSP_CREDIT_BITS = $clog2(RSP_NEXT_WORDS + 1);
  localparam int RSP_COUNT_BITS = $clog2(RSP_BUFFER_WORDS + 1);

  if (NODE_ID < 0 || NODE_ID >= NODES) begin : g_bad_node
    $error("tmb_ring_router: NODE_ID %0d outside the build's %0d nodes", NODE_ID, NODES);
  end
  if (CMD_BUFFER_WORDS < CMD_BUFFER_MIN) begin : g_small_cmd
    $error("tmb_ring_router: command buffer below %0d words", CMD_BUFFER_MIN);
  end
  if (RSP_BUFFER_WORDS < RSP_BUFFER_MIN) begin : g_small_rsp
    $error("tmb_ring_router: response buffer below %0d words", RSP_BUFFER_MIN);
  end

  // COMMAND BUFFER
  logic  cmd_credit_out_q;
  logic  local_valid;
  flit_t local_flit;
  logic  local_is_scan;
  logic  local_take;
  logic  forward_valid;
  flit_t forward_flit;
  logic  forward_take;
  logic  cmd_release;

  tmb_ring_buffer #(
      .NODE_ID(NODE_ID),
      .DEPTH  (CMD_BUFFER_WORDS)
  ) cmd_buffer (
      .clk          (clk),
      .rst          (rst),
      .write_valid  (cmd_in.valid && !rst),
      .write_flit   (cmd_in.flit),
      .local_valid  (local_valid),
      .local_flit   (local_flit),
      .local_scan   (local_is_scan),
      .local_take   (local_take),
      .forward_valid(forward_valid),
      .forward_flit (forward_flit),
      .forward_take (forward_take),
      .release_word (cmd_release)
  );

  always_ff @(posedge clk) begin
    if (rst) begin
      cmd_credit_out_q <= 1'b0;
    end else begin
      cmd_credit_out_q <= cmd_release;
    end
  end

  assign cmd_in.credit = cmd_credit_out_q;

  // COMMAND FORWARD
  logic  [CMD_CREDIT_BITS-1:0] cmd_credits;
  logic                        cmd_credit_in_q;
  logic                        cmd_out_valid_q;
  flit_t                       cmd_out_flit_q;
  logic                        tail_wait;

  // A returning credit is spent in the clock after it arrives, which keeps the loop at four words.
  assign forward_take = forward_valid && ((cmd_credits != '0) || cmd_credit_in_q) && !tail_wait;

  // SCAN TAIL ORDER
  // The tail of a scan packet that this node takes is forwarded in the clock its scan unit accepts
  // it at the earliest, so it reaches the link a clock after that acceptance. The root reads the
  // idle flags once the tails are back, and the local copy can fall a whole buffer behind the
  // forward copy while the scan unit has no free half. The buffer starts the local copy of such a
  // packet a word ahead, so a tail taken at once costs the forward copy nothing.
  localparam int TAIL_COUNT_BITS = 6;

  // Word of the forwarded packet
  localparam logic [1:0] WORD_ROUTE = 2'd0;
  localparam logic [1:0] WORD_COMMAND = 2'd1;
  localparam logic [1:0] WORD_PAYLOAD = 2'd2;

  // Only the routing fields and the opcode of the forwarded word are read here.
  /* verilator lint_off UNUSEDSIGNAL */
  route_t forward_route;
  command_t forward_command;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [1:0] forward_word;
  logic forward_local_q;
  logic forward_scan_q;
  logic forward_local;
  logic forward_scan;
  logic [TAIL_COUNT_BITS-1:0] local_tails;
  logic [TAIL_COUNT_BITS-1:0] forward_tails;
  logic forward_gated;
  logic local_tail_taken;

  assign forward_route = route_t'(forward_flit.data);
  assign forward_command = command_t'(forward_flit.data);
  assign forward_local = forward_route.broadcast ? forward_route.node_mask[NODE_ID]
      : (forward_route.dest == NODE_ID_BITS'(NODE_ID));
  assign forward_scan = (forward_word == WORD_COMMAND) ? (forward_command.opcode == OP_SCAN_DATA)
      : forward_scan_q;
  assign forward_gated = forward_valid && forward_flit.last && !forward_flit.first
      && forward_local_q && forward_scan;
  assign tail_wait = forward_gated && (local_tails == forward_tails) && !local_tail_taken;

  always_ff @(posedge clk) begin
    if (rst) begin
      forward_word <= WORD_ROUTE;
      forward_local_q <= 1'b0;
      forward_scan_q <= 1'b0;
      forward_tails <= '0;
    end else begin
      if (forward_take) begin
        if (forward_flit.last) begin
          forward_word <= WORD_ROUTE;
        end else if (forward_word != WORD_PAYLOAD) begin
          forward_word <= forward_word + 1'b1;
        end
        if (forward_flit.first) begin
          forward_local_q <= forward_local;
        end
        if (forward_word == WORD_COMMAND) begin
          forward_scan_q <= forward_scan;
        end
        if (forward_gated) begin
          forward_tails <= forward_tails + 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      cmd_credits     <= CMD_CREDIT_BITS'(CMD_NEXT_WORDS);
      cmd_credit_in_q <= 1'b0;
      cmd_out_valid_q <= 1'b0;
    end else begin
      cmd_credits <= cmd_credits + CMD_CREDIT_BITS'(cmd_credit_in_q)
          - CMD_CREDIT_BITS'(forward_take);
      cmd_credit_in_q <= cmd_out.credit;
      cmd_out_valid_q <= forward_take;
    end
  end

  always_ff @(posedge clk) begin
    if (forward_take) begin
      cmd_out_flit_q <= forward_flit;
    end
  end

  assign cmd_out.valid = cmd_out_valid_q;
  assign cmd_out.flit  = cmd_out_flit_q;

  // LOCAL DELIVERY
  logic  local_cmd_valid_q;
  flit_t local_cmd_flit_q;
  logic  local_scan_valid_q;
  flit_t local_scan_flit_q;
  logic  cmd_load_ok;
  logic  scan_load_ok;
  logic  cmd_load;
  logic  scan_load;

  // Commands and scan words reach the node strictly in ring order. A scan word waits until the
  // command register is empty, because scan_hold only rises in the clock after the node
  // controller accepts the tail of a scan-class command.
  assign cmd_load_ok = !rst && (!local_cmd_valid_q || local_cmd.ready)
      && (!local_scan_valid_q || local_scan.ready);
  assign scan_load_ok = !rst && (!local_scan_valid_q || local_scan.ready) && !local_cmd_valid_q
      && !scan_hold;

  assign local_take = local_valid && (local_is_scan ? scan_load_ok : cmd_load_ok);
  assign cmd_load = local_take && !local_is_scan;
  assign scan_load = local_take && local_is_scan;

  always_ff @(posedge clk) begin
    if (rst) begin
      local_cmd_valid_q  <= 1'b0;
      local_scan_valid_q <= 1'b0;
    end else begin
      if (cmd_load) begin
        local_cmd_valid_q <= 1'b1;
      end else if (local_cmd.ready) begin
        local_cmd_valid_q <= 1'b0;
      end
      if (scan_load) begin
        local_scan_valid_q <= 1'b1;
      end else if (local_scan.ready) begin
        local_scan_valid_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (cmd_load) begin
      local_cmd_flit_q <= local_flit;
    end
    if (scan_load) begin
      local_scan_flit_q <= local_flit;
    end
  end

  assign local_tail_taken = local_scan_valid_q && local_scan.ready && local_scan_flit_q.last;

  always_ff @(posedge clk) begin
    if (rst) begin
      local_tails <= '0;
    end else if (local_tail_taken) begin
      local_tails <= local_tails + 1'b1;
    end
  end

  assign local_cmd.valid  = local_cmd_valid_q;
  assign local_cmd.flit   = local_cmd_flit_q;
  assign local_scan.valid = local_scan_valid_q;
  assign local_scan.flit  = local_scan_flit_q;

  // RESPONSE INPUT
  logic                       rsp_credit_out_q;
  logic                       pass_empty;
  flit_t                      pass_flit;
  logic                       pass_send;

  // Credits keep the buffer from filling, and the FIFO's own checker watches its occupancy.
  /* verilator lint_off UNUSEDSIGNAL */
  logic                       pass_full;
  logic  [RSP_COUNT_BITS-1:0] pass_count;
  /* verilator lint_on UNUSEDSIGNAL */

  tmb_fifo #(
      .WIDTH($bits(flit_t)),
      .DEPTH(RSP_BUFFER_WORDS)
  ) rsp_buffer (
      .clk      (clk),
      .rst      (rst),
      .flush    (1'b0),
      .push     (rsp_in.valid && !rst),
      .push_data(rsp_in.flit),
      .full     (pass_full),
      .pop      (pass_send),
      .pop_data (pass_flit),
      .empty    (pass_empty),
      .count    (pass_count)
  );

  always_ff @(posedge clk) begin
    if (rst) begin
      rsp_credit_out_q <= 1'b0;
    end else begin
      rsp_credit_out_q <= pass_send;
    end
  end

  assign rsp_in.credit = rsp_credit_out_q;

  // RESPONSE ARBITER
  typedef enum logic [1:0] {
    OWNER_NONE  = 2'd0,
    OWNER_PASS  = 2'd1,
    OWNER_LOCAL = 2'd2
  } owner_e;

  owner_e                       rsp_owner;
  logic                         local_served_last;
  logic   [RSP_CREDIT_BITS-1:0] rsp_credits;
  logic                         rsp_credit_in_q;
  logic                         rsp_credit_ok;
  logic                         pick_pass;
  logic                         pick_local;
  logic                         local_send;
  logic                         rsp_send;
  flit_t                        rsp_send_flit;
  logic                         rsp_out_valid_q;
  flit_t                        rsp_out_flit_q;

  assign rsp_credit_ok = (rsp_credits != '0) || rsp_credit_in_q;

  // Packets alternate between passing and local traffic when both wait.
  always_comb begin
    pick_pass  = 1'b0;
    pick_local = 1'b0;
    case (rsp_owner)
      OWNER_PASS:  pick_pass = 1'b1;
      OWNER_LOCAL: pick_local = 1'b1;
      default: begin
        if (!pass_empty && (!local_rsp.valid || local_served_last)) begin
          pick_pass = 1'b1;
        end else begin
          pick_local = local_rsp.valid;
        end
      end
    endcase
  end

  assign pass_send = !rst && rsp_credit_ok && pick_pass && !pass_empty;
  assign local_send = !rst && rsp_credit_ok && pick_local && local_rsp.valid;
  assign rsp_send = pass_send || local_send;
  assign rsp_send_flit = pass_send ? pass_flit : local_rsp.flit;
  assign local_rsp.ready = local_send;

  always_ff @(posedge clk) begin
    if (rst) begin
      rsp_owner         <= OWNER_NONE;
      local_served_last <= 1'b0;
    end else if (rsp_send) begin
      if (rsp_send_flit.last) begin
        rsp_owner <= OWNER_NONE;
      end else begin
        rsp_owner <= pass_send ? OWNER_PASS : OWNER_LOCAL;
      end
      local_served_last <= local_send;
    end
  end

  // RESPONSE OUTPUT
  always_ff @(posedge clk) begin
    if (rst) begin
      rsp_credits     <= RSP_CREDIT_BITS'(RSP_NEXT_WORDS);
      rsp_credit_in_q <= 1'b0;
      rsp_out_valid_q <= 1'b0;
    end else begin
      rsp_credits <= rsp_credits + RSP_CREDIT_BITS'(rsp_credit_in_q) - RSP_CREDIT_BITS'(rsp_send);
      rsp_credit_in_q <= rsp_out.credit;
      rsp_out_valid_q <= rsp_send;
    end
  end

  always_ff @(posedge clk) begin
    if (rsp_send) begin
      rsp_out_flit_q <= rsp_send_flit;
    end
  end

  assign rsp_out.valid = rsp_out_valid_q;
  assign rsp_out.flit  = rsp_out_flit_q;

endmodule
