// Credit, framing, handshake and scan-hold properties of the ring router.
module tmb_ring_router_checker
  import tmb_pkg::*;
  import tmb_build_pkg::*;
#(
    parameter  int NODE_ID          = 0,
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
    input logic                       rsp_credit_in_q,
    input logic                       pass_send,
    input logic                       forward_valid,
    input logic                       forward_take,
    input logic                       tail_wait,
    input logic                       local_valid,
    input logic                       local_take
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

  // PASSING ORDER
  // A queue model of its own takes each passing response word, and every word that the arbiter
  // passes on must be the oldest one, unchanged.
  localparam int PASS_WORDS = RSP_BUFFER_WORDS + 1;

  flit_t pass_model[PASS_WORDS];
  int pass_head;
  int pass_count;
  logic pass_sent;

  always_ff @(posedge clk) begin
    if (rst) begin
      pass_head  <= 0;
      pass_count <= 0;
      pass_sent  <= 1'b0;
    end else begin
      pass_sent <= pass_send;
      if (rsp_in_valid) begin
        pass_model[(pass_head+pass_count)%PASS_WORDS] <= rsp_in_flit;
      end
      if (pass_sent) begin
        pass_head <= (pass_head + 1) % PASS_WORDS;
      end
      pass_count <= pass_count + int'(rsp_in_valid) - int'(pass_sent);
    end
  end

  assert property (@(posedge clk) disable iff (rst)
      pass_sent |-> pass_count != 0 && rsp_out_valid && rsp_out_flit == pass_model[pass_head])
  else $error("tmb_ring_router: passing response word lost, repeated or changed");

  // COMMAND DELIVERY
  // Each copy has a queue model of its own. The routing rules decide at a packet's command word
  // which copies take its words, and every word a copy delivers must be the oldest in its model,
  // unchanged, on the stream of its class.
  localparam logic [NODE_MASK_BITS-1:0] FURTHER_NODES = NODE_MASK_BITS'(((1 << NODES) - 1) &
                                                                        ~((2 << NODE_ID) - 1));
  localparam int DELIVERY_WORDS = 2 * CMD_BUFFER_WORDS;

  flit_t    forward_model     [DELIVERY_WORDS];
  flit_t    local_model       [DELIVERY_WORDS];
  logic     local_model_scan  [DELIVERY_WORDS];
  int       forward_head;
  int       forward_count;
  int       local_head;
  int       local_count;
  flit_t    route_held;
  logic     command_next;
  logic     packet_to_local;
  logic     packet_to_forward;
  logic     packet_scan;
  // Field views of whole words, of which only the routing fields and the opcode are read
  /* verilator lint_off UNUSEDSIGNAL */
  route_t   held_route;
  command_t in_command;
  /* verilator lint_on UNUSEDSIGNAL */
  logic     route_to_local;
  logic     route_to_forward;
  logic     in_scan;
  logic     local_cmd_fire;
  logic     local_scan_fire;
  flit_t    local_out_flit;
  int       forward_pushes;
  int       local_pushes;

  assign held_route = route_t'(route_held.data);
  assign in_command = command_t'(cmd_in_flit.data);
  assign in_scan = in_command.opcode == OP_SCAN_DATA;
  assign route_to_local = held_route.broadcast ? held_route.node_mask[NODE_ID] :
      (held_route.dest == NODE_ID_BITS'(NODE_ID));
  assign route_to_forward = in_scan || (held_route.broadcast ?
      ((held_route.node_mask & FURTHER_NODES) != '0) :
      (held_route.dest > NODE_ID_BITS'(NODE_ID) && held_route.dest < NODE_ID_BITS'(NODES)));
  assign local_cmd_fire = local_cmd_valid && local_cmd_ready;
  assign local_scan_fire = local_scan_valid && local_scan_ready;
  assign local_out_flit = local_scan_fire ? local_scan_flit : local_cmd_flit;

  always_comb begin
    forward_pushes = 0;
    local_pushes   = 0;
    if (cmd_in_valid && !cmd_in_flit.first) begin
      if (command_next) begin
        forward_pushes = route_to_forward ? 2 : 0;
        local_pushes   = route_to_local ? 2 : 0;
      end else begin
        forward_pushes = packet_to_forward ? 1 : 0;
        local_pushes   = packet_to_local ? 1 : 0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      forward_head <= 0;
      forward_count <= 0;
      local_head <= 0;
      local_count <= 0;
      command_next <= 1'b0;
      packet_to_local <= 1'b0;
      packet_to_forward <= 1'b0;
      packet_scan <= 1'b0;
    end else begin
      if (cmd_in_valid) begin
        command_next <= cmd_in_flit.first && !cmd_in_flit.last;
        if (cmd_in_flit.first) begin
          route_held <= cmd_in_flit;
        end else if (command_next) begin
          packet_to_local <= route_to_local;
          packet_to_forward <= route_to_forward;
          packet_scan <= in_scan;
          if (route_to_forward) begin
            forward_model[(forward_head+forward_count)%DELIVERY_WORDS]   <= route_held;
            forward_model[(forward_head+forward_count+1)%DELIVERY_WORDS] <= cmd_in_flit;
          end
          if (route_to_local) begin
            local_model[(local_head+local_count)%DELIVERY_WORDS] <= route_held;
            local_model[(local_head+local_count+1)%DELIVERY_WORDS] <= cmd_in_flit;
            local_model_scan[(local_head+local_count)%DELIVERY_WORDS] <= in_scan;
            local_model_scan[(local_head+local_count+1)%DELIVERY_WORDS] <= in_scan;
          end
        end else begin
          if (packet_to_forward) begin
            forward_model[(forward_head+forward_count)%DELIVERY_WORDS] <= cmd_in_flit;
          end
          if (packet_to_local) begin
            local_model[(local_head+local_count)%DELIVERY_WORDS] <= cmd_in_flit;
            local_model_scan[(local_head+local_count)%DELIVERY_WORDS] <= packet_scan;
          end
        end
      end
      if (cmd_out_valid) begin
        forward_head <= (forward_head + 1) % DELIVERY_WORDS;
      end
      if (local_cmd_fire || local_scan_fire) begin
        local_head <= (local_head + 1) % DELIVERY_WORDS;
      end
      forward_count <= forward_count + forward_pushes - int'(cmd_out_valid);
      local_count   <= local_count + local_pushes - int'(local_cmd_fire || local_scan_fire);
    end
  end

  assert property (@(posedge clk) disable iff (rst)
      forward_count + forward_pushes <= DELIVERY_WORDS && local_count + local_pushes <= DELIVERY_WORDS)
  else $error("tmb_ring_router: command delivery model overflows");

  assert property (@(posedge clk) disable iff (rst)
      cmd_out_valid |-> forward_count != 0 && cmd_out_flit == forward_model[forward_head])
  else $error("tmb_ring_router: forwarded command word lost, repeated, reordered or changed");

  assert property (@(posedge clk) disable iff (rst)
      local_cmd_fire || local_scan_fire |-> local_count != 0 &&
      local_out_flit == local_model[local_head] && local_scan_fire == local_model_scan[local_head])
  else
    $error(
        "tmb_ring_router: command word delivered to the node lost, repeated, reordered, changed or on the wrong stream"
    );

  assert property (@(posedge clk) disable iff (rst) !(local_cmd_fire && local_scan_fire))
  else $error("tmb_ring_router: command and scan words delivered together");

  // PASSING HOLD TIME
  // A passing response word must reach rsp_out within HOLD_BOUND clocks of its arrival while the
  // link is fair: downstream returns a credit at least every CREDIT_WAIT clocks while it holds
  // words, and node responses have at most LOCAL_WORDS words. A word that waited through an unfair
  // clock is not timed.
  localparam int CREDIT_WAIT = 2;
  localparam int LOCAL_WORDS = HEADER_WORDS + MAX_RSP_PAYLOAD;
  localparam int HOLD_BOUND = (CREDIT_WAIT + 1) * ((RSP_BUFFER_WORDS - 1) +
                                                   RSP_BUFFER_WORDS * LOCAL_WORDS) + CREDIT_WAIT + 1;

  longint cycle;
  longint unfair_cycle;  // last clock in which the link was not fair
  longint pass_arrival                                               [PASS_WORDS];
  int     rsp_quiet;
  int     local_words;
  logic   unfair_now;

  assign unfair_now = (rsp_tx_held != 0 && !rsp_out_credit && rsp_quiet >= CREDIT_WAIT - 1) ||
      (local_rsp_valid && local_rsp_ready && local_words >= LOCAL_WORDS);

  always_ff @(posedge clk) begin
    if (rst) begin
      cycle <= 0;
      unfair_cycle <= 0;
      rsp_quiet <= 0;
      local_words <= 0;
    end else begin
      cycle <= cycle + 1;
      if (unfair_now) begin
        unfair_cycle <= cycle;
      end
      rsp_quiet <= (rsp_tx_held != 0 && !rsp_out_credit) ? rsp_quiet + 1 : 0;
      if (local_rsp_valid && local_rsp_ready) begin
        local_words <= local_rsp_flit.last ? 0 : local_words + 1;
      end
      if (rsp_in_valid) begin
        pass_arrival[(pass_head+pass_count)%PASS_WORDS] <= cycle;
      end
    end
  end

  assert property (@(posedge clk) disable iff (rst)
      pass_count != 0 && !pass_sent && pass_arrival[pass_head] > unfair_cycle |->
      cycle - pass_arrival[pass_head] <= longint'(HOLD_BOUND))
  else
    $error(
        "tmb_ring_router: passing response word held %0d clocks", cycle - pass_arrival[pass_head]
    );

  // HEAD STALLS
  // On a fair link and node the forward head waits at most NODE_WAIT + 1 clocks and the local
  // head at most 3 * NODE_WAIT. Fair means a credit back at least every NODE_WAIT clocks while
  // downstream holds words, an offered local word taken within NODE_WAIT clocks and scan_hold high
  // for at most NODE_WAIT clocks. Only stalls that start well after the last unfair clock are timed.
  localparam int NODE_WAIT = 2;
  localparam int FORWARD_STALL = NODE_WAIT + 1;
  localparam int LOCAL_STALL = 3 * NODE_WAIT;
  localparam longint SETTLE = 8;

  int     cmd_quiet;
  int     cmd_wait;
  int     scan_wait;
  int     hold_high;
  logic   node_unfair;
  longint node_unfair_cycle;
  longint forward_stall_start;
  longint local_stall_start;
  logic   forward_blocked;
  logic   local_blocked;
  logic   forward_blocked_q;
  logic   local_blocked_q;

  assign forward_blocked = forward_valid && !tail_wait && !forward_take;
  assign local_blocked = local_valid && !local_take;
  assign node_unfair = (cmd_tx_held != 0 && !cmd_out_credit && cmd_quiet >= NODE_WAIT - 1) ||
      (local_cmd_valid && !local_cmd_ready && cmd_wait >= NODE_WAIT - 1) ||
      (local_scan_valid && !local_scan_ready && scan_wait >= NODE_WAIT - 1) ||
      (scan_hold && hold_high >= NODE_WAIT);

  always_ff @(posedge clk) begin
    if (rst) begin
      cmd_quiet <= 0;
      cmd_wait <= 0;
      scan_wait <= 0;
      hold_high <= 0;
      node_unfair_cycle <= 0;
      forward_blocked_q <= 1'b0;
      local_blocked_q <= 1'b0;
    end else begin
      cmd_quiet <= (cmd_tx_held != 0 && !cmd_out_credit) ? cmd_quiet + 1 : 0;
      cmd_wait  <= (local_cmd_valid && !local_cmd_ready) ? cmd_wait + 1 : 0;
      scan_wait <= (local_scan_valid && !local_scan_ready) ? scan_wait + 1 : 0;
      hold_high <= scan_hold ? hold_high + 1 : 0;
      if (node_unfair) begin
        node_unfair_cycle <= cycle;
      end
      forward_blocked_q <= forward_blocked;
      local_blocked_q   <= local_blocked;
      if (forward_blocked && !forward_blocked_q) begin
        forward_stall_start <= cycle;
      end
      if (local_blocked && !local_blocked_q) begin
        local_stall_start <= cycle;
      end
    end
  end

  assert property (@(posedge clk) disable iff (rst)
      forward_blocked && forward_blocked_q && forward_stall_start > node_unfair_cycle + SETTLE |->
      cycle - forward_stall_start < longint'(FORWARD_STALL))
  else
    $error(
        "tmb_ring_router: forward head stalled %0d clocks on a fair link",
        cycle - forward_stall_start + 1
    );

  assert property (@(posedge clk) disable iff (rst)
      local_blocked && local_blocked_q && local_stall_start > node_unfair_cycle + SETTLE |->
      cycle - local_stall_start < longint'(LOCAL_STALL))
  else
    $error(
        "tmb_ring_router: local head stalled %0d clocks on a fair node",
        cycle - local_stall_start + 1
    );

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

  // SCAN TAIL ORDER
  // The tail of a scan packet that this node takes may reach the link only in a clock after the
  // node's scan unit has accepted it, whatever the scan unit's ready does. Tails are counted at
  // both ends from reset, and the link's packets are decoded from their route and command words.
  int       scan_tails_accepted;
  int       scan_tails_sent;
  logic     link_second;
  logic     link_local;
  logic     link_scan;
  logic     link_tail;
  // Only the routing fields and the opcode are decoded here.
  /* verilator lint_off UNUSEDSIGNAL */
  route_t   link_route;
  command_t link_command;
  /* verilator lint_on UNUSEDSIGNAL */

  assign link_route = route_t'(cmd_out_flit.data);
  assign link_command = command_t'(cmd_out_flit.data);
  assign link_tail = cmd_out_valid && cmd_out_flit.last && !cmd_out_flit.first && link_local
      && (link_second ? link_command.opcode == OP_SCAN_DATA : link_scan);

  always_ff @(posedge clk) begin
    if (rst) begin
      scan_tails_accepted <= 0;
      scan_tails_sent <= 0;
      link_second <= 1'b0;
      link_local <= 1'b0;
      link_scan <= 1'b0;
    end else begin
      if (local_scan_valid && local_scan_ready && local_scan_flit.last) begin
        scan_tails_accepted <= scan_tails_accepted + 1;
      end
      if (link_tail) begin
        scan_tails_sent <= scan_tails_sent + 1;
      end
      if (cmd_out_valid) begin
        link_second <= cmd_out_flit.first;
        if (cmd_out_flit.first) begin
          link_local <= link_route.broadcast ? link_route.node_mask[NODE_ID]
              : (link_route.dest == NODE_ID_BITS'(NODE_ID));
        end
        if (link_second) begin
          link_scan <= link_command.opcode == OP_SCAN_DATA;
        end
      end
    end
  end

  assert property (@(posedge clk) disable iff (rst)
      link_tail |-> scan_tails_sent < scan_tails_accepted)
  else
    $error(
        "tmb_ring_router: scan tail %0d sent on before the scan unit accepted it",
        scan_tails_sent + 1
    );

  // RESET
  assert property (@(posedge clk) rst |-> !local_rsp_ready)
  else $error("tmb_ring_router: node response accepted in reset");

  assert property (@(posedge clk) rst |=> !cmd_in_credit && !rsp_in_credit && !cmd_out_valid
      && !rsp_out_valid && !local_cmd_valid && !local_scan_valid)
  else $error("tmb_ring_router: output active right after reset");

endmodule

bind tmb_ring_router tmb_ring_router_checker #(
    .NODE_ID         (NODE_ID),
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
    .rsp_credit_in_q (rsp_credit_in_q),
    .pass_send       (pass_send),
    .forward_valid   (forward_valid),
    .forward_take    (forward_take),
    .tail_wait       (tail_wait),
    .local_valid     (local_valid),
    .local_take      (local_take)
);
