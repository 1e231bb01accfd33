module tmb_ring_path_props
  import tmb_pkg::*;
  import tmb_build_pkg::*;
#(
    parameter int NODE_ID = 1,
    parameter int CMD_WORDS = 38,
    parameter int CHECK = 0,  // 0 delivery and order, 1 scan tails, 2 head stalls
    parameter int NODE_WAIT = 2,  // clocks the node may hold off a word or keep scan_hold
    localparam int SERIAL_BITS = 8
) (
    input logic                   clk,
    input logic                   rst,
    input logic                   cmd_in_valid,
    input flit_t                  cmd_in_flit,
    input logic                   cmd_out_credit,
    input logic                   local_cmd_ready,
    input logic                   local_scan_ready,
    input logic                   scan_hold,
    input logic [SERIAL_BITS-1:0] pick_serial
);

  localparam int BOOK_BITS = 8;
  localparam logic [NODE_MASK_BITS-1:0] FURTHER = NODE_MASK_BITS'(((1 << NODES) - 1) &
                                                                  ~((2 << NODE_ID) - 1));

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
  assign local_cmd.ready = local_cmd_ready;
  assign local_scan.ready = local_scan_ready;

  // The response channel is idle in this proof
  assign rsp_in.valid = 1'b0;
  assign rsp_in.flit = '0;
  assign rsp_out.credit = 1'b0;
  assign local_rsp.valid = 1'b0;
  assign local_rsp.flit = '0;

  tmb_ring_router #(
      .NODE_ID(NODE_ID)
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

  // RING CONTRACT
  // The sender upstream sends only against a credit, and every packet has a route and a command
  // word. Credits downstream come back only for words held there.
  logic [BOOK_BITS-1:0] cmd_up;
  logic [BOOK_BITS-1:0] cmd_down;
  logic in_open;
  logic in_second;

  always_comb begin
    if (started && !rst) begin
      assume (!cmd_in_valid || cmd_up != '0);
      assume (!cmd_out_credit || cmd_down != '0);
      if (cmd_in_valid) begin
        assume (cmd_in_flit.first == !in_open);
        assume (!(cmd_in_flit.first && cmd_in_flit.last));
      end
    end
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      cmd_up <= BOOK_BITS'(CMD_WORDS);
      cmd_down <= '0;
      in_open <= 1'b0;
      in_second <= 1'b0;
    end else begin
      cmd_up <= cmd_up - BOOK_BITS'(cmd_in_valid) + BOOK_BITS'(cmd_in.credit);
      cmd_down <= cmd_down + BOOK_BITS'(cmd_out.valid) - BOOK_BITS'(cmd_out_credit);
      if (cmd_in_valid) begin
        in_open   <= !cmd_in_flit.last;
        in_second <= cmd_in_flit.first;
      end
    end
  end

  // REFERENCE ROUTING
  // A node takes a packet addressed to it or with its bit in the broadcast mask. A packet goes on
  // when a node further down the ring is addressed, and scan data always goes on to the root.
  // A packet's class is known at its command word, so its route word is counted then.
  route_t in_route;
  route_t route_now;
  command_t command_now;
  logic to_local_now;
  logic to_forward_now;
  logic scan_now;
  logic packet_local;
  logic packet_forward;
  logic packet_scan;
  logic skipped_seen;  // a packet that neither copy delivers has arrived

  assign route_now = route_t'(in_route);
  assign command_now = command_t'(cmd_in_flit.data);
  assign scan_now = command_now.opcode == OP_SCAN_DATA;
  assign to_local_now = route_now.broadcast ? route_now.node_mask[NODE_ID] :
      (route_now.dest == NODE_ID_BITS'(NODE_ID));
  assign to_forward_now = scan_now || (route_now.broadcast ? (route_now.node_mask & FURTHER) != '0 :
      (route_now.dest > NODE_ID_BITS'(NODE_ID) && route_now.dest < NODE_ID_BITS'(NODES)));

  // Counts of words each copy must deliver, and of words it delivered
  logic [SERIAL_BITS-1:0] in_count;
  logic [SERIAL_BITS-1:0] forward_due;
  logic [SERIAL_BITS-1:0] local_due;
  logic [SERIAL_BITS-1:0] forward_sent;
  logic [SERIAL_BITS-1:0] local_sent;
  logic [SERIAL_BITS-1:0] due_step;
  logic local_cmd_fire;
  logic local_scan_fire;
  logic local_fire;
  flit_t local_out_flit;

  assign due_step = in_second ? SERIAL_BITS'(2) : SERIAL_BITS'(1);
  assign local_cmd_fire = local_cmd.valid && local_cmd_ready;
  assign local_scan_fire = local_scan.valid && local_scan_ready;
  assign local_fire = local_cmd_fire || local_scan_fire;
  assign local_out_flit = local_scan_fire ? local_scan.flit : local_cmd.flit;

  always_ff @(posedge clk) begin
    if (rst) begin
      in_count <= '0;
      forward_due <= '0;
      local_due <= '0;
      forward_sent <= '0;
      local_sent <= '0;
      packet_local <= 1'b0;
      packet_forward <= 1'b0;
      packet_scan <= 1'b0;
      skipped_seen <= 1'b0;
    end else begin
      if (cmd_in_valid) begin
        in_count <= in_count + 1'b1;
        if (cmd_in_flit.first) begin
          in_route <= route_t'(cmd_in_flit.data);
        end else if (in_second) begin
          packet_local <= to_local_now;
          packet_forward <= to_forward_now;
          packet_scan <= scan_now;
          if (!to_local_now && !to_forward_now) begin
            skipped_seen <= 1'b1;
          end
          forward_due <= forward_due + (to_forward_now ? due_step : '0);
          local_due <= local_due + (to_local_now ? due_step : '0);
        end else begin
          forward_due <= forward_due + SERIAL_BITS'(packet_forward);
          local_due <= local_due + SERIAL_BITS'(packet_local);
        end
      end
      forward_sent <= forward_sent + SERIAL_BITS'(cmd_out.valid);
      local_sent <= local_sent + SERIAL_BITS'(local_fire);
    end
  end

  // TRACKED WORD
  // The solver picks one input word by its number at reset. Its place among the words of each copy
  // is fixed when its packet's class is known.
  logic [SERIAL_BITS-1:0] tracked_serial;
  logic tracked_in;  // the word has arrived
  logic tracked_known;  // and its class is known
  logic tracked_route;  // the word is a route word
  flit_t tracked_flit;
  logic tracked_forward;
  logic tracked_local;
  logic tracked_scan;
  logic [SERIAL_BITS-1:0] tracked_forward_index;
  logic [SERIAL_BITS-1:0] tracked_local_index;

  always_ff @(posedge clk) begin
    if (rst) begin
      tracked_serial <= pick_serial;
      tracked_in <= 1'b0;
      tracked_known <= 1'b0;
      tracked_route <= 1'b0;
    end else if (cmd_in_valid) begin
      if (in_count == tracked_serial) begin
        tracked_in <= 1'b1;
        tracked_flit <= cmd_in_flit;
        tracked_route <= cmd_in_flit.first;
        if (!cmd_in_flit.first) begin
          tracked_known <= 1'b1;
          tracked_forward <= in_second ? to_forward_now : packet_forward;
          tracked_local <= in_second ? to_local_now : packet_local;
          tracked_scan <= in_second ? scan_now : packet_scan;
          tracked_forward_index <= forward_due + SERIAL_BITS'(in_second);
          tracked_local_index <= local_due + SERIAL_BITS'(in_second);
        end
      end else if (tracked_in && !tracked_known && in_second) begin
        // The route word's class is that of the command word now arriving
        tracked_known <= 1'b1;
        tracked_forward <= to_forward_now;
        tracked_local <= to_local_now;
        tracked_scan <= scan_now;
        tracked_forward_index <= forward_due;
        tracked_local_index <= local_due;
      end
    end
  end

  always_comb begin
    if (started) begin
      // Serials never wrap within the proof depth
      assume (!(cmd_in_valid && in_count == '1));
    end
  end

  // SCAN TAILS
  // The words that leave are decoded as they leave. A scan packet that this node takes may send
  // its tail on only after the local copy has delivered that tail.
  logic out_open;
  logic out_second;
  logic out_local;
  logic out_local_scan;
  logic out_scan_now;
  logic [SERIAL_BITS-1:0] local_tails;
  logic [SERIAL_BITS-1:0] forward_tails;
  route_t out_route_now;

  assign out_route_now = route_t'(cmd_out.flit.data);
  assign out_scan_now = command_t'(cmd_out.flit.data).opcode == OP_SCAN_DATA;

  always_ff @(posedge clk) begin
    if (rst) begin
      out_open <= 1'b0;
      out_second <= 1'b0;
      out_local <= 1'b0;
      out_local_scan <= 1'b0;
      local_tails <= '0;
      forward_tails <= '0;
    end else begin
      if (cmd_out.valid) begin
        out_open <= !cmd_out.flit.last;
        out_second <= cmd_out.flit.first;
        if (cmd_out.flit.first) begin
          out_local <= out_route_now.broadcast ? out_route_now.node_mask[NODE_ID] :
              (out_route_now.dest == NODE_ID_BITS'(NODE_ID));
          out_local_scan <= 1'b0;
        end else if (out_second) begin
          out_local_scan <= out_local && out_scan_now;
        end
        if (cmd_out.flit.last && !cmd_out.flit.first && out_local_scan) begin
          forward_tails <= forward_tails + 1'b1;
        end
      end
      if (local_scan_fire && local_scan.flit.last) begin
        local_tails <= local_tails + 1'b1;
      end
    end
  end

  // PROPERTIES
  always_ff @(posedge clk) begin
    if (CHECK == 0 && started && !rst) begin
      // Never more words out of a copy than were due to it, one at a time at the node
      if (cmd_out.valid) begin
        assert (forward_sent < forward_due);
      end
      if (local_fire) begin
        assert (local_sent < local_due);
      end
      assert (!(local_cmd_fire && local_scan_fire));

      // The tracked word leaves each copy that is due to deliver it at its place, unchanged
      if (cmd_out.valid && tracked_known && tracked_forward &&
          forward_sent == tracked_forward_index) begin
        assert (cmd_out.flit == tracked_flit);
      end
      if (local_fire && tracked_known && tracked_local && local_sent == tracked_local_index) begin
        assert (local_out_flit == tracked_flit);
        assert (local_scan_fire == tracked_scan);
      end
    end

    if (CHECK == 1 && started && !rst) begin
      // A taken scan packet's tail goes on only after the scan unit has taken it
      if (cmd_out.valid && cmd_out.flit.last && !cmd_out.flit.first && out_local_scan) begin
        assert (forward_tails < local_tails);
      end
    end
  end

  // HEAD STALLS
  // On a fair link and a fair node, the head of each copy waits a bounded time. Downstream returns
  // a credit at least every NODE_WAIT clocks while it holds words, the node takes an offered word
  // within NODE_WAIT clocks, and scan_hold stays high at most NODE_WAIT clocks in a row. The
  // forward head is not timed while its store-and-forward packet is incomplete or its scan tail
  // waits for the local copy, which the local bound covers.
  localparam int FORWARD_STALL = NODE_WAIT + 1;
  localparam int LOCAL_STALL = 3 * NODE_WAIT;

  logic [BOOK_BITS-1:0] down_quiet;
  logic [BOOK_BITS-1:0] cmd_wait;
  logic [BOOK_BITS-1:0] scan_wait;
  logic [BOOK_BITS-1:0] hold_high;
  logic [BOOK_BITS-1:0] forward_stall;
  logic [BOOK_BITS-1:0] local_stall;
  logic forward_blocked;
  logic local_blocked;

  assign forward_blocked = dut.forward_valid && !dut.tail_wait && !dut.forward_take;
  assign local_blocked = dut.local_valid && !dut.local_take;

  always_comb begin
    if (CHECK == 2 && started && !rst) begin
      assume (!(cmd_down != '0 && !cmd_out_credit && down_quiet == BOOK_BITS'(NODE_WAIT - 1)));
      assume (!(local_cmd.valid && !local_cmd_ready && cmd_wait == BOOK_BITS'(NODE_WAIT - 1)));
      assume (!(local_scan.valid && !local_scan_ready && scan_wait == BOOK_BITS'(NODE_WAIT - 1)));
      assume (!(scan_hold && hold_high == BOOK_BITS'(NODE_WAIT)));
    end
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      down_quiet <= '0;
      cmd_wait <= '0;
      scan_wait <= '0;
      hold_high <= '0;
      forward_stall <= '0;
      local_stall <= '0;
    end else begin
      down_quiet <= (cmd_down != '0 && !cmd_out_credit) ? down_quiet + 1'b1 : '0;
      cmd_wait <= (local_cmd.valid && !local_cmd_ready) ? cmd_wait + 1'b1 : '0;
      scan_wait <= (local_scan.valid && !local_scan_ready) ? scan_wait + 1'b1 : '0;
      hold_high <= scan_hold ? hold_high + 1'b1 : '0;
      forward_stall <= forward_blocked ? forward_stall + 1'b1 : '0;
      local_stall <= local_blocked ? local_stall + 1'b1 : '0;
    end
  end

  int cmd_down_loop;

  assign cmd_down_loop = int'(dut.cmd_credits) + int'(dut.cmd_credit_in_q) +
      int'(dut.cmd_out_valid_q) + int'(cmd_down);

  always_ff @(posedge clk) begin
    if (CHECK == 2 && started && !rst) begin
      assert (cmd_down_loop == CMD_WORDS);
      assert (int'(down_quiet) < NODE_WAIT);
      assert (int'(cmd_wait) < NODE_WAIT);
      assert (int'(scan_wait) < NODE_WAIT);
      assert (int'(hold_high) <= NODE_WAIT);
      assert (int'(forward_stall) <= FORWARD_STALL);
      assert (int'(local_stall) <= LOCAL_STALL);
    end
  end

  // REACH
  logic tracked_forward_out;
  logic tracked_local_out;

  assign tracked_forward_out = cmd_out.valid && tracked_known && tracked_forward &&
      forward_sent == tracked_forward_index;
  assign tracked_local_out = local_fire && tracked_known && tracked_local &&
      local_sent == tracked_local_index;

  always_ff @(posedge clk) begin
    if (started && !rst) begin
      cover (cmd_out.valid && cmd_out.flit.last && out_local_scan);
      cover (tracked_forward_out && tracked_local && !tracked_route && tracked_forward_index >= 3);
      cover (tracked_local_out && tracked_scan && skipped_seen && local_sent >= 3);
      cover (tracked_forward_out && skipped_seen && cmd_down >= 2 && !tracked_local);
      cover (local_stall >= 4);
    end
  end

  // In a proof build with a short buffer, the buffer fills and its pointers wrap within the depth
  if (CMD_WORDS < 16) begin : g_short_buffer
    always_ff @(posedge clk) begin
      if (started && !rst) begin
        cover (cmd_up == '0 && in_count >= SERIAL_BITS'(CMD_WORDS));
        cover (tracked_forward_out && tracked_serial >= SERIAL_BITS'(CMD_WORDS));
        cover (tracked_local_out && tracked_serial >= SERIAL_BITS'(CMD_WORDS));
      end
    end
  end

endmodule
