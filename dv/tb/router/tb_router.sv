module tb_router;
  import tmb_pkg::*;
  import tmb_build_pkg::*;

  localparam int CMD_WORDS = HEADER_WORDS + MAX_CMD_PAYLOAD + 4;  // router default
  localparam int RSP_WORDS = 4;  // router default
  localparam int CMD_WORDS_PACKET = HEADER_WORDS + MAX_CMD_PAYLOAD;
  localparam int RETURN_CMD_WORDS = 8;
  localparam int RETURN_RSP_WORDS = 8;
  localparam int SOURCES = NODES + 1;  // node responses plus the upstream source
  localparam int UPSTREAM = NODES;
  localparam logic [NODE_ID_BITS-1:0] UPSTREAM_DEST = 5'h1E;

  // CLOCK AND RESET
  logic clk;
  logic rst;

  initial clk = 1'b0;
  always #5 clk = ~clk;

  // RING
  tmb_ring_if cmd_link[NODES+1] ();
  tmb_ring_if rsp_link[NODES+1] ();
  tmb_stream_if local_cmd[NODES] ();
  tmb_stream_if local_scan[NODES] ();
  tmb_stream_if local_rsp[NODES] ();

  logic  scan_hold         [  NODES];
  logic  cmd_valid         [NODES+1];
  flit_t cmd_flit          [NODES+1];
  logic  cmd_credit        [NODES+1];
  logic  rsp_valid         [NODES+1];
  flit_t rsp_flit          [NODES+1];
  logic  rsp_credit        [NODES+1];
  logic  node_cmd_valid    [  NODES];
  logic  node_cmd_ready    [  NODES];
  flit_t node_cmd_flit     [  NODES];
  logic  node_scan_valid   [  NODES];
  logic  node_scan_ready   [  NODES];
  logic  node_scan_accept  [  NODES];
  logic  node_tail_ready   [  NODES];
  flit_t node_scan_flit    [  NODES];
  logic  node_rsp_valid    [  NODES];
  logic  node_rsp_ready    [  NODES];
  flit_t node_rsp_flit     [  NODES];

  // Root source and return sinks
  logic  source_valid;
  flit_t source_flit;
  logic  upstream_valid;
  flit_t upstream_flit;
  logic  cmd_return_credit;
  logic  rsp_return_credit;

  for (genvar n = 0; n < NODES; n++) begin : g_node
    tmb_ring_router #(
        .NODE_ID       (n),
        .CMD_NEXT_WORDS(n == NODES - 1 ? RETURN_CMD_WORDS : CMD_WORDS),
        .RSP_NEXT_WORDS(n == NODES - 1 ? RETURN_RSP_WORDS : RSP_WORDS)
    ) router (
        .clk       (clk),
        .rst       (rst),
        .cmd_in    (cmd_link[n]),
        .cmd_out   (cmd_link[n+1]),
        .rsp_in    (rsp_link[n]),
        .rsp_out   (rsp_link[n+1]),
        .local_cmd (local_cmd[n]),
        .local_scan(local_scan[n]),
        .local_rsp (local_rsp[n]),
        .scan_hold (scan_hold[n])
    );

    assign node_cmd_valid[n] = local_cmd[n].valid;
    assign node_cmd_flit[n] = local_cmd[n].flit;
    assign local_cmd[n].ready = node_cmd_ready[n];
    assign node_scan_valid[n] = local_scan[n].valid;
    assign node_scan_flit[n] = local_scan[n].flit;
    assign local_scan[n].ready = node_scan_accept[n];
    // The scan unit stalls only a packet's first word, for want of a free half. A tail stall
    // test holds off tails on a ready of their own.
    assign node_scan_accept[n] = ((tail_stall_percent != 0 || tail_hold_min != 0)
        && local_scan[n].flit.last && !local_scan[n].flit.first) ? node_tail_ready[n]
        : node_scan_ready[n] || (scan_unit_sink && !local_scan[n].flit.first);
    assign local_rsp[n].valid = node_rsp_valid[n];
    assign local_rsp[n].flit = node_rsp_flit[n];
    assign node_rsp_ready[n] = local_rsp[n].ready;
  end

  for (genvar l = 0; l <= NODES; l++) begin : g_link
    assign cmd_valid[l]  = cmd_link[l].valid;
    assign cmd_flit[l]   = cmd_link[l].flit;
    assign cmd_credit[l] = cmd_link[l].credit;
    assign rsp_valid[l]  = rsp_link[l].valid;
    assign rsp_flit[l]   = rsp_link[l].flit;
    assign rsp_credit[l] = rsp_link[l].credit;
  end

  assign cmd_link[0].valid = source_valid;
  assign cmd_link[0].flit = source_flit;
  assign rsp_link[0].valid = upstream_valid;
  assign rsp_link[0].flit = upstream_flit;
  assign cmd_link[NODES].credit = cmd_return_credit;
  assign rsp_link[NODES].credit = rsp_return_credit;

  // RANDOM NUMBERS
  // A private xorshift generator keeps every run reproducible from its seed on any simulator.
  logic [63:0] rng_state;

  function automatic int unsigned rand_word();
    rng_state = rng_state ^ (rng_state << 13);
    rng_state = rng_state ^ (rng_state >> 7);
    rng_state = rng_state ^ (rng_state << 17);
    return rng_state[31:0];
  endfunction

  function automatic int unsigned rand_below(int unsigned limit);
    return (limit == 0) ? 0 : rand_word() % limit;
  endfunction

  function automatic bit chance(int unsigned percent);
    return rand_below(100) < percent;
  endfunction

  // TEST SETTINGS
  string       test_name;
  int unsigned seed;
  int          commands;  // command and scan packets from the root
  int          scan_percent;
  int          broadcast_percent;
  int          scan_max_payload;
  int          source_gap_percent;
  int          cmd_ready_percent;
  int          scan_ready_percent;
  bit          scan_unit_sink;  // scan sinks take every word after a head at once
  int          tail_stall_percent;  // chance that a scan sink holds off a tail for a clock
  int          tail_hold_min;  // clocks a scan sink holds off every tail, at least
  int          tail_hold_spread;
  int          hold_max;
  int          response_packets;  // per node and upstream
  int          response_start_percent;
  int          upstream_gap_percent;
  int          return_drain_percent;
  int          watchdog_cycles;
  bit          measure;
  int          reset_at;  // cycle of a reset in mid-traffic, or -1

  // SCOREBOARD
  typedef struct packed {
    logic  scan;
    flit_t flit;
  } expect_t;

  expect_t     expect_local   [  NODES] [$];
  flit_t       expect_return  [      $];
  flit_t       expect_rsp     [SOURCES] [$];
  flit_t       source_queue   [      $];
  flit_t       rsp_queue      [SOURCES] [$];

  int          errors;
  longint      cycle;
  int          packets_local;
  int          packets_return;
  int          packets_rsp;
  int unsigned response_seq   [SOURCES];

  task automatic fail(string message);
    errors++;
    if (errors <= 20) begin
      $display("ERROR cycle %0d: %s", cycle, message);
    end
  endtask

  function automatic flit_t make_flit(logic first, logic last, port_e port, epoch_t epoch,
                                      verdict_e verdict, word_t data);
    flit_t flit;
    flit.first = first;
    flit.last = last;
    flit.port = port;
    flit.epoch = epoch;
    flit.verdict = verdict;
    flit.data = data;
    return flit;
  endfunction

  // Nodes that take a packet locally, from the route word alone
  function automatic logic [NODES-1:0] takers(route_t route);
    logic [NODES-1:0] result;
    for (int n = 0; n < NODES; n++) begin
      result[n] = route.broadcast ? route.node_mask[n] : (route.dest == NODE_ID_BITS'(n));
    end
    return result;
  endfunction

  // PACKET GENERATION
  localparam int NODE_OPCODES = 18;
  localparam logic [OPCODE_BITS-1:0] OPCODE_LIST[NODE_OPCODES] = '{
      OP_NOP,
      OP_ECHO,
      OP_CONFIG_ALG,
      OP_START,
      OP_STOP,
      OP_RESUME,
      OP_SET_BP,
      OP_CLEAR_BP,
      OP_READ_STATUS,
      OP_READ_FAIL,
      OP_CLEAR_STATUS,
      OP_RUN_RA,
      OP_READ_RA,
      OP_APPLY_RA,
      OP_READ_REPAIR,
      OP_WRITE_REPAIR,
      OP_SCAN_CONFIG,
      OP_SCAN_READ
  };

  int unsigned command_seq;

  // Queue one ring packet at the root and record where its copies must appear.
  task automatic queue_packet(bit scan, logic broadcast, logic [NODES-1:0] mask, int dest,
                              int payload, logic [OPCODE_BITS-1:0] opcode);
    route_t               route;
    command_t             command;
    port_e                port;
    epoch_t               epoch;
    flit_t                flits   [$];
    logic     [NODES-1:0] take;

    route = '0;
    route.broadcast = broadcast;
    route.dest = broadcast ? '0 : NODE_ID_BITS'(dest);
    route.node_mask = broadcast ? NODE_MASK_BITS'(mask) : '0;
    route.slot_mask = SLOT_MASK_BITS'(rand_word());
    command = '0;
    command.opcode = scan ? OP_SCAN_DATA : opcode;
    command.length = LEN_BITS'(payload);
    command.seq = SEQ_BITS'(command_seq);
    command_seq++;
    port  = scan ? PORT_PARALLEL : port_e'(rand_below(2));
    epoch = epoch_t'(rand_word());

    flits.push_back(make_flit(1'b1, 1'b0, port, epoch, VERDICT_NONE, route));
    flits.push_back(make_flit(1'b0, payload == 0, port, epoch, VERDICT_NONE, command));
    for (int i = 0; i < payload; i++) begin
      flits.push_back(make_flit(1'b0, i == payload - 1, port, epoch, VERDICT_NONE, rand_word()));
    end
    if (scan) begin
      flits[flits.size()-1].verdict = verdict_e'(1 + rand_below(3));
    end

    take = takers(route);
    foreach (flits[i]) begin
      source_queue.push_back(flits[i]);
      for (int n = 0; n < NODES; n++) begin
        if (take[n]) begin
          expect_local[n].push_back({scan, flits[i]});
        end
      end
      if (scan) begin
        expect_return.push_back(flits[i]);
      end
    end
  endtask

  task automatic queue_random_packet();
    bit scan;
    logic broadcast;
    logic [NODES-1:0] mask;
    int payload;
    scan = chance(scan_percent);
    broadcast = chance(broadcast_percent);
    mask = NODES'(rand_word());
    if (broadcast && mask == '0) begin
      mask[rand_below(NODES)] = 1'b1;
    end
    if (scan) begin
      payload = chance(10) ? scan_max_payload : 1 + rand_below(scan_max_payload);
    end else begin
      payload = chance(15) ? MAX_CMD_PAYLOAD : rand_below(MAX_CMD_PAYLOAD + 1);
    end
    queue_packet(scan, broadcast, mask, rand_below(NODES), payload, OPCODE_LIST[rand_below(
                 NODE_OPCODES)]);
  endtask

  // Queue one response packet of a node, or of the upstream source.
  task automatic queue_response(int source, int payload);
    route_t   route;
    command_t command;
    port_e    port;
    epoch_t   epoch;
    flit_t    flit;

    route = '0;
    route.dest = (source == UPSTREAM) ? UPSTREAM_DEST : NODE_ID_BITS'(source);
    route.slot_mask = SLOT_MASK_BITS'(rand_word());
    command = '0;
    command.opcode = OPCODE_LIST[rand_below(NODE_OPCODES)] | RESPONSE_BIT;
    command.length = LEN_BITS'(payload);
    command.seq = SEQ_BITS'(response_seq[source]);
    command.status = STATUS_BITS'(rand_below(14));
    response_seq[source]++;
    port  = port_e'(rand_below(2));
    epoch = epoch_t'(rand_word());

    for (int i = 0; i < payload + HEADER_WORDS; i++) begin
      flit = make_flit(
          i == 0,
          i == payload + 1,
          port,
          epoch,
          VERDICT_NONE,
          (i == 0) ? word_t'(route) : (i == 1) ? word_t'(command) : rand_word()
      );
      rsp_queue[source].push_back(flit);
      expect_rsp[source].push_back(flit);
    end
  endtask

  // AGENT STATE
  int                       source_credits;
  flit_t                    cmd_return_queue  [    $];
  flit_t                    rsp_return_queue  [    $];
  int                       rsp_return_source;
  logic                     rsp_return_open;
  int                       hold_count        [NODES];
  logic                     response_active   [NODES];
  int                       upstream_credits;
  logic                     command_second    [NODES];
  logic   [OPCODE_BITS-1:0] command_opcode    [NODES];
  longint                   hold_release_cycle[NODES];
  bit                       hold_fixed;
  bit                       local_waiting     [NODES];
  longint                   waiting_since     [NODES];
  int                       passing_bypass    [NODES];
  longint                   passing_arrival   [NODES] [$];
  int                       local_bypass      [NODES];
  logic                     rst_previous;

  // SCAN TAIL ORDER
  // Scan tails that node n has taken, and tails of scan packets taken by node n that router n has
  // sent on, counted from reset. Link state decodes each packet on link n+1.
  int                       scan_tails_taken  [NODES];
  int                       scan_tails_sent   [NODES];
  int                       scan_tails_held   [NODES];
  int                       taken_earlier;
  logic   [      NODES-1:0] link_takers       [NODES];
  int                       link_word         [NODES];
  bit                       link_scan         [NODES];

  // LONG TAIL HOLD
  // Clocks left before a held tail is taken, or -1 with no tail held. A clock counts as a wait at
  // the tail when the node holds its copy of the tail, the forward copy has sent every other word
  // of that packet on link n+1, and the bench's count of that link's credits is at least two.
  int                       tail_hold_left    [NODES];
  int                       tails_long_held   [NODES];
  int                       link_credits      [NODES];
  bit                       link_open         [NODES];
  int                       link_length       [NODES];
  int                       wait_run          [NODES];
  int                       wait_clocks       [NODES];
  int                       wait_longest      [NODES];

  // THROUGHPUT
  // Index 0 to NODES-1 local command, NODES to 2*NODES-1 local scan, then the two return sinks
  localparam int POINTS = 2 * NODES + 2;
  localparam int POINT_CMD_RETURN = 2 * NODES;
  localparam int POINT_RSP_RETURN = 2 * NODES + 1;
  longint first_cycle          [POINTS];
  longint last_cycle           [POINTS];
  longint words                [POINTS];
  longint source_sent;
  longint source_first_cycle;
  longint upstream_sent;
  longint upstream_first_cycle;

  task automatic note_word(int point);
    if (words[point] == 0) begin
      first_cycle[point] = cycle;
    end
    last_cycle[point] = cycle;
    words[point]++;
  endtask

  task automatic clear_agents();
    source_queue.delete();
    expect_return.delete();
    cmd_return_queue.delete();
    rsp_return_queue.delete();
    for (int n = 0; n < NODES; n++) begin
      expect_local[n].delete();
      hold_count[n] = 0;
      response_active[n] = 1'b0;
      command_second[n] = 1'b0;
      command_opcode[n] = '0;
      hold_release_cycle[n] = 0;
      local_waiting[n] = 1'b0;
      waiting_since[n] = 0;
      passing_bypass[n] = 0;
      passing_arrival[n].delete();
      local_bypass[n] = 0;
    end
    for (int s = 0; s < SOURCES; s++) begin
      expect_rsp[s].delete();
      rsp_queue[s].delete();
    end
    source_credits = CMD_WORDS;
    upstream_credits = RSP_WORDS;
    rsp_return_open = 1'b0;
    rsp_return_source = 0;
    source_sent = 0;
    upstream_sent = 0;
    for (int p = 0; p < POINTS; p++) begin
      words[p] = 0;
      first_cycle[p] = 0;
      last_cycle[p] = 0;
    end
  endtask

  task automatic queue_traffic();
    for (int i = 0; i < commands; i++) begin
      queue_random_packet();
    end
    for (int s = 0; s < SOURCES; s++) begin
      for (int i = 0; i < response_packets; i++) begin
        queue_response(s, chance(10) ? MAX_RSP_PAYLOAD : rand_below(MAX_RSP_PAYLOAD + 1));
      end
    end
  endtask

  // AGENTS
  // Every agent samples the values before the edge and drives with nonblocking assignments.
  always @(posedge clk) begin
    cycle <= cycle + 1;
    rst_previous <= rst;
    if (rst) begin
      // Nothing may leave a router that has seen a reset edge.
      if (rst_previous) begin
        if (cmd_credit[0] || rsp_credit[0] || cmd_valid[NODES] || rsp_valid[NODES]) begin
          fail("ring active in reset");
        end
        for (int n = 0; n < NODES; n++) begin
          if (node_cmd_valid[n] || node_scan_valid[n]) begin
            fail($sformatf("node %0d delivers in reset", n));
          end
        end
      end
      source_valid <= 1'b0;
      upstream_valid <= 1'b0;
      cmd_return_credit <= 1'b0;
      rsp_return_credit <= 1'b0;
      for (int n = 0; n < NODES; n++) begin
        scan_tails_taken[n] = 0;
        scan_tails_sent[n] = 0;
        scan_tails_held[n] = 0;
        link_word[n] = 0;
        link_scan[n] = 1'b0;
        link_takers[n] = '0;
        tail_hold_left[n] = -1;
        link_credits[n] = (n == NODES - 1) ? RETURN_CMD_WORDS : CMD_WORDS;
        link_open[n] = 1'b0;
        link_length[n] = 0;
        wait_run[n] = 0;
        wait_clocks[n] = 0;
        wait_longest[n] = 0;
        tails_long_held[n] = 0;
        node_cmd_ready[n] <= 1'b0;
        node_scan_ready[n] <= 1'b0;
        node_tail_ready[n] <= 1'b0;
        node_rsp_valid[n] <= 1'b0;
        scan_hold[n] <= 1'b0;
        if (node_rsp_ready[n]) begin
          fail($sformatf("node %0d accepts a response in reset", n));
        end
      end
    end else begin
      // Root command source
      if (cmd_credit[0]) begin
        source_credits++;
      end
      if (source_credits > CMD_WORDS) begin
        fail("node 0 returned more command credits than its buffer has");
      end
      if (source_credits > 0 && source_queue.size() != 0 && !chance(source_gap_percent)) begin
        if (source_sent == 0) begin
          source_first_cycle = cycle;
        end
        source_sent++;
        source_valid <= 1'b1;
        source_flit  <= source_queue.pop_front();
        source_credits--;
      end else begin
        source_valid <= 1'b0;
      end

      // Command return at the root
      if (cmd_valid[NODES]) begin
        cmd_return_queue.push_back(cmd_flit[NODES]);
        if (cmd_return_queue.size() > RETURN_CMD_WORDS) begin
          fail("command return overrun");
        end
        if (measure) begin
          note_word(POINT_CMD_RETURN);
        end
        if (expect_return.size() == 0) begin
          fail($sformatf("unexpected word %h at the command return", cmd_flit[NODES]));
        end else begin
          if (cmd_flit[NODES] != expect_return[0]) begin
            fail($sformatf("command return got %h, expected %h", cmd_flit[NODES], expect_return[0]
                 ));
          end
          void'(expect_return.pop_front());
          if (cmd_flit[NODES].last) begin
            packets_return++;
          end
        end
      end
      if (cmd_return_queue.size() != 0 && chance(return_drain_percent)) begin
        void'(cmd_return_queue.pop_front());
        cmd_return_credit <= 1'b1;
      end else begin
        cmd_return_credit <= 1'b0;
      end

      // Upstream response source
      if (rsp_credit[0]) begin
        upstream_credits++;
      end
      if (upstream_credits > RSP_WORDS) begin
        fail("node 0 returned more response credits than its buffer has");
      end
      if (upstream_credits > 0 && rsp_queue[UPSTREAM].size() != 0 && !chance(
              upstream_gap_percent
          )) begin
        if (upstream_sent == 0) begin
          upstream_first_cycle = cycle;
        end
        upstream_sent++;
        upstream_valid <= 1'b1;
        upstream_flit  <= rsp_queue[UPSTREAM].pop_front();
        upstream_credits--;
      end else begin
        upstream_valid <= 1'b0;
      end

      // Response return at the root
      if (rsp_valid[NODES]) begin
        flit_t flit;
        flit = rsp_valid[NODES] ? rsp_flit[NODES] : '0;
        rsp_return_queue.push_back(flit);
        if (rsp_return_queue.size() > RETURN_RSP_WORDS) begin
          fail("response return overrun");
        end
        if (measure) begin
          note_word(POINT_RSP_RETURN);
        end
        if (flit.first) begin
          route_t route;
          if (rsp_return_open) begin
            fail("response packets interleaved at the return");
          end
          route = route_t'(flit.data);
          rsp_return_source = (route.dest == UPSTREAM_DEST) ? UPSTREAM : int'(route.dest);
          if (rsp_return_source >= SOURCES) begin
            fail($sformatf("response from unknown source %0d", route.dest));
            rsp_return_source = 0;
          end
          rsp_return_open = 1'b1;
        end else if (!rsp_return_open) begin
          fail("response word outside a packet at the return");
        end
        if (expect_rsp[rsp_return_source].size() == 0) begin
          fail($sformatf("unexpected response word %h from source %0d", flit, rsp_return_source));
        end else begin
          if (flit != expect_rsp[rsp_return_source][0]) begin
            fail($sformatf(
                 "response from source %0d got %h, expected %h",
                 rsp_return_source,
                 flit,
                 expect_rsp[rsp_return_source][0]
                 ));
          end
          void'(expect_rsp[rsp_return_source].pop_front());
        end
        if (flit.last) begin
          rsp_return_open = 1'b0;
          packets_rsp++;
        end
      end
      if (rsp_return_queue.size() != 0 && chance(return_drain_percent)) begin
        void'(rsp_return_queue.pop_front());
        rsp_return_credit <= 1'b1;
      end else begin
        rsp_return_credit <= 1'b0;
      end

      for (int n = 0; n < NODES; n++) begin
        if (hold_count[n] > 0) begin
          hold_count[n]--;
          if (hold_count[n] == 0 && hold_release_cycle[n] == 0) begin
            hold_release_cycle[n] = cycle;
          end
        end

        // Local command sink
        if (node_cmd_valid[n] && node_cmd_ready[n]) begin
          if (measure) begin
            note_word(n);
          end
          if (expect_local[n].size() == 0) begin
            fail($sformatf("unexpected command word %h at node %0d", node_cmd_flit[n], n));
          end else begin
            if (expect_local[n][0].scan || node_cmd_flit[n] != expect_local[n][0].flit) begin
              fail($sformatf(
                   "node %0d command got %h, expected %h (scan %0d)",
                   n,
                   node_cmd_flit[n],
                   expect_local[n][0].flit,
                   expect_local[n][0].scan
                   ));
            end
            void'(expect_local[n].pop_front());
          end
          if (command_second[n]) begin
            command_t command;
            command = command_t'(node_cmd_flit[n].data);
            command_opcode[n] = command.opcode;
          end
          command_second[n] = node_cmd_flit[n].first;
          if (node_cmd_flit[n].last) begin
            packets_local++;
            if (opcode_info(command_opcode[n]).scan_class) begin
              hold_count[n] = hold_fixed ? hold_max : 1 + rand_below(hold_max);
            end
          end
        end
        node_cmd_ready[n] <= chance(cmd_ready_percent);

        // Local scan sink
        if (node_scan_valid[n] && scan_hold[n]) begin
          fail($sformatf("node %0d offers a scan word while scan_hold is high", n));
        end
        taken_earlier = scan_tails_taken[n];
        if (node_scan_valid[n] && node_scan_flit[n].last && !node_scan_accept[n]) begin
          scan_tails_held[n]++;
        end
        if (node_scan_valid[n] && node_scan_accept[n]) begin
          if (node_scan_flit[n].last) begin
            scan_tails_taken[n]++;
          end
          if (measure) begin
            note_word(NODES + n);
          end
          if (expect_local[n].size() == 0) begin
            fail($sformatf("unexpected scan word %h at node %0d", node_scan_flit[n], n));
          end else begin
            if (!expect_local[n][0].scan || node_scan_flit[n] != expect_local[n][0].flit) begin
              fail($sformatf(
                   "node %0d scan got %h, expected %h (scan %0d)",
                   n,
                   node_scan_flit[n],
                   expect_local[n][0].flit,
                   expect_local[n][0].scan
                   ));
            end
            void'(expect_local[n].pop_front());
          end
          if (node_scan_flit[n].last) begin
            packets_local++;
          end
        end
        node_scan_ready[n] <= chance(scan_ready_percent);
        if (tail_hold_min != 0) begin
          if (node_scan_valid[n] && node_scan_accept[n] && node_scan_flit[n].last) begin
            tail_hold_left[n] = -1;
          end else if (node_scan_valid[n] && node_scan_flit[n].last && !node_scan_flit[n].first) begin
            if (tail_hold_left[n] < 0) begin
              tail_hold_left[n] = tail_hold_min + rand_below(tail_hold_spread + 1);
              tails_long_held[n]++;
            end else if (tail_hold_left[n] > 0) begin
              tail_hold_left[n]--;
            end
          end
          node_tail_ready[n] <= tail_hold_left[n] == 0;
        end else begin
          node_tail_ready[n] <= !chance(tail_stall_percent);
        end

        // Scan tail order
        // The next router takes a word in the clock it is valid on the link. A scan tail for this
        // node may be valid there only in a clock after the node has taken its own copy, so the
        // count of taken tails from before this edge must cover it.
        if (cmd_valid[n+1]) begin
          command_t command;
          command = command_t'(cmd_flit[n+1].data);
          if (cmd_flit[n+1].first) begin
            link_takers[n] = takers(route_t'(cmd_flit[n+1].data));
            link_word[n]   = 0;
            link_scan[n]   = 1'b0;
          end else begin
            link_word[n]++;
          end
          if (link_word[n] == 1) begin
            link_scan[n]   = (command.opcode == OP_SCAN_DATA);
            link_length[n] = int'(command.length);
          end
          link_open[n] = !cmd_flit[n+1].last;
          if (cmd_flit[n+1].last && link_word[n] != 0 && link_scan[n] && link_takers[n][n]) begin
            scan_tails_sent[n]++;
            if (scan_tails_sent[n] > taken_earlier) begin
              fail($sformatf(
                   "router %0d sent scan tail %0d before its node took it", n, scan_tails_sent[n]));
            end
          end
        end

        // Wait of the forward copy at a held tail
        link_credits[n] += int'(cmd_credit[n+1]) - int'(cmd_valid[n+1]);
        if (node_scan_valid[n] && node_scan_flit[n].last && !node_scan_flit[n].first &&
            !node_scan_accept[n] && link_open[n] && link_scan[n] && link_takers[n][n] &&
            link_word[n] == link_length[n] && link_credits[n] >= 2) begin
          wait_run[n]++;
          wait_clocks[n]++;
          if (wait_run[n] > wait_longest[n]) begin
            wait_longest[n] = wait_run[n];
          end
        end else begin
          wait_run[n] = 0;
        end

        // Scan hold of the node controller
        scan_hold[n] <= (hold_count[n] > 0);

        // Node responses, sent without gaps once started
        if (node_rsp_valid[n] && node_rsp_ready[n]) begin
          if (node_rsp_flit[n].first) begin
            local_waiting[n] = 1'b0;
          end
          void'(rsp_queue[n].pop_front());
          if (rsp_queue[n].size() == 0 || rsp_queue[n][0].first) begin
            response_active[n] = 1'b0;
          end
        end
        if (!response_active[n] && rsp_queue[n].size() != 0 && chance(response_start_percent)) begin
          response_active[n] = 1'b1;
          local_waiting[n]   = 1'b1;
          waiting_since[n]   = cycle;
          passing_bypass[n]  = 0;
        end
        node_rsp_valid[n] <= response_active[n];
        node_rsp_flit[n]  <= (rsp_queue[n].size() != 0) ? rsp_queue[n][0] : '0;

        // Response fairness
        // Link n+1 shows a send decided one clock earlier, and that decision saw a word one clock
        // after it reached the router's buffer or the node's valid, hence the margins below.
        if (rsp_valid[n] && rsp_flit[n].first) begin
          passing_arrival[n].push_back(cycle);
        end
        if (rsp_valid[n+1] && rsp_flit[n+1].first) begin
          route_t route;
          route = route_t'(rsp_flit[n+1].data);
          if (route.dest == NODE_ID_BITS'(n)) begin
            if (passing_arrival[n].size() != 0 && cycle >= passing_arrival[n][0] + 3) begin
              local_bypass[n]++;
              if (local_bypass[n] > 1) begin
                fail($sformatf("node %0d sent two own responses past a waiting one", n));
              end
            end
          end else begin
            local_bypass[n] = 0;
            if (passing_arrival[n].size() == 0) begin
              fail($sformatf("node %0d passed a response that never arrived", n));
            end else begin
              void'(passing_arrival[n].pop_front());
            end
            if (local_waiting[n] && cycle >= waiting_since[n] + 2) begin
              passing_bypass[n]++;
              if (passing_bypass[n] > 1) begin
                fail($sformatf("node %0d passed two responses while its own waited", n));
              end
            end
          end
        end
      end
    end
  end

  // TEST CONTROL
  function automatic bit all_done();
    if (source_queue.size() != 0 || expect_return.size() != 0) return 1'b0;
    if (cmd_return_queue.size() != 0 || rsp_return_queue.size() != 0) return 1'b0;
    for (int n = 0; n < NODES; n++) begin
      if (expect_local[n].size() != 0) return 1'b0;
    end
    for (int s = 0; s < SOURCES; s++) begin
      if (expect_rsp[s].size() != 0 || rsp_queue[s].size() != 0) return 1'b0;
    end
    return 1'b1;
  endfunction

  task automatic report_left();
    $display("left: source %0d, return %0d, cmd return %0d, rsp return %0d", source_queue.size(),
             expect_return.size(), cmd_return_queue.size(), rsp_return_queue.size());
    for (int n = 0; n < NODES; n++) begin
      $display("left: node %0d local %0d, hold %0d", n, expect_local[n].size(), hold_count[n]);
    end
    for (int s = 0; s < SOURCES; s++) begin
      $display("left: source %0d responses %0d unsent, %0d unseen", s, rsp_queue[s].size(),
               expect_rsp[s].size());
    end
  endtask

  // Present words in the first clock after reset ends, before any agent has run.
  task automatic first_access();
    // The drive stands for one made at the previous edge.
    if (source_queue.size() != 0) begin
      if (source_sent == 0) begin
        source_first_cycle = cycle - 1;
      end
      source_sent++;
      source_valid = 1'b1;
      source_flit  = source_queue.pop_front();
      source_credits--;
    end
    for (int n = 0; n < NODES; n++) begin
      if (rsp_queue[n].size() != 0) begin
        response_active[n] = 1'b1;
        node_rsp_valid[n]  = 1'b1;
        node_rsp_flit[n]   = rsp_queue[n][0];
      end
    end
  endtask

  task automatic run_until_done();
    while (!all_done() && cycle < watchdog_cycles) begin
      @(negedge clk);
    end
    if (!all_done()) begin
      fail($sformatf("watchdog: traffic not finished after %0d cycles", watchdog_cycles));
      report_left();
    end
    repeat (100) @(negedge clk);
  endtask

  task automatic check_rate(int point, string name, longint expected_words);
    longint span;
    span = last_cycle[point] - first_cycle[point] + 1;
    $display("throughput %s: %0d words in %0d clocks", name, words[point], span);
    if (words[point] != expected_words) begin
      fail($sformatf("%s carried %0d words, expected %0d", name, words[point], expected_words));
    end else if (span != words[point]) begin
      fail($sformatf("%s below one word per clock", name));
    end
  endtask

  // A word driven at the edge numbered c is seen by the bench again at c + 1 + the ring's clocks.
  task automatic check_latency(string name, longint sent, longint seen, longint expected);
    $display("latency %s: %0d clocks", name, seen - sent - 1);
    if (seen - sent - 1 != expected) begin
      fail($sformatf("%s took %0d clocks, expected %0d", name, seen - sent - 1, expected));
    end
  endtask

  task automatic set_defaults();
    commands = 400;
    scan_percent = 20;
    broadcast_percent = 40;
    scan_max_payload = 64;
    source_gap_percent = 20;
    cmd_ready_percent = 70;
    scan_ready_percent = 70;
    hold_max = 40;
    hold_fixed = 1'b0;
    scan_unit_sink = 1'b0;
    tail_stall_percent = 0;
    tail_hold_min = 0;
    tail_hold_spread = 0;
    response_packets = 60;
    response_start_percent = 20;
    upstream_gap_percent = 20;
    return_drain_percent = 60;
    watchdog_cycles = 200000;
    measure = 1'b0;
    reset_at = -1;
  endtask

  task automatic set_unstalled();
    commands = 0;
    response_packets = 0;
    source_gap_percent = 0;
    cmd_ready_percent = 100;
    scan_ready_percent = 100;
    response_start_percent = 100;
    upstream_gap_percent = 0;
    return_drain_percent = 100;
    measure = 1'b1;
  endtask

  initial begin
    logic [NODES-1:0] all_nodes;
    all_nodes = '1;
    if (!$value$plusargs("test=%s", test_name)) test_name = "random";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    rng_state = {32'h9E37_79B9, seed} ^ 64'hD1B5_4A32_D192_ED03;
    errors = 0;
    cycle = 0;
    rst_previous = 1'b0;
    command_seq = 0;
    packets_local = 0;
    packets_return = 0;
    packets_rsp = 0;
    for (int s = 0; s < SOURCES; s++) response_seq[s] = 0;
    set_defaults();

    case (test_name)
      "random": ;
      "stall": begin
        cmd_ready_percent = 20;
        scan_ready_percent = 20;
        hold_max = 200;
        return_drain_percent = 25;
        source_gap_percent = 50;
        upstream_gap_percent = 50;
        response_start_percent = 5;
      end
      "long_scan": begin
        commands = 120;
        scan_percent = 50;
        scan_max_payload = MAX_SCAN_PAYLOAD;
      end
      "burst": begin
        source_gap_percent = 0;
        cmd_ready_percent = 95;
        scan_ready_percent = 95;
        return_drain_percent = 95;
        upstream_gap_percent = 0;
        response_start_percent = 90;
        hold_max = 4;
      end
      "reset": reset_at = 3000;
      "scan_tail": begin
        // Short scan packets fit whole in the command buffer, so only the tail rule keeps the
        // forward copy from running ahead of a node whose scan unit holds off a head.
        scan_unit_sink = 1'b1;
        commands = 300;
        scan_percent = 60;
        scan_max_payload = 24;
        broadcast_percent = 50;
        scan_ready_percent = 10;
        hold_max = 100;
      end
      "tail_stall": begin
        // The scan sinks take every word after a head at once but hold off tails at random, so
        // the forward copy reaches each tail first and must wait there.
        scan_unit_sink = 1'b1;
        tail_stall_percent = 60;
        commands = 300;
        scan_percent = 60;
        scan_max_payload = 24;
        broadcast_percent = 50;
        scan_ready_percent = 60;
      end
      "tail_hold": begin
        // Every scan sink holds each tail for 40 to 160 clocks while the rest of the ring drains
        // at once, so the forward copy waits at the tail with credits in hand.
        scan_unit_sink = 1'b1;
        tail_hold_min = 40;
        tail_hold_spread = 120;
        commands = 80;
        scan_percent = 70;
        scan_max_payload = 24;
        broadcast_percent = 50;
        scan_ready_percent = 100;
        cmd_ready_percent = 100;
        hold_max = 4;
        source_gap_percent = 0;
        return_drain_percent = 100;
        watchdog_cycles = 400000;
      end
      "tp_unicast", "tp_broadcast", "tp_scan", "tp_response", "latency", "scan_hold":
      set_unstalled();
      default: begin
        $display("unknown test %s", test_name);
        $fatal(1);
      end
    endcase

    rst = 1'b1;
    clear_agents();
    repeat (5) @(negedge clk);

    case (test_name)
      "tp_unicast": begin
        for (int i = 0; i < 24; i++) begin
          queue_packet(1'b0, 1'b0, '0, NODES - 1, MAX_CMD_PAYLOAD, OP_ECHO);
        end
      end
      "tp_broadcast": begin
        for (int i = 0; i < 24; i++) begin
          queue_packet(1'b0, 1'b1, all_nodes, 0, MAX_CMD_PAYLOAD, OP_START);
        end
      end
      "tp_scan": begin
        for (int i = 0; i < 6; i++) begin
          queue_packet(1'b1, 1'b1, all_nodes, 0, MAX_SCAN_PAYLOAD, OP_SCAN_DATA);
        end
      end
      "tp_response": begin
        for (int s = 0; s < SOURCES; s++) begin
          for (int i = 0; i < 12; i++) begin
            queue_response(s, MAX_RSP_PAYLOAD);
          end
        end
      end
      "latency": begin
        queue_packet(1'b1, 1'b1, all_nodes, 0, 8, OP_SCAN_DATA);
        queue_response(UPSTREAM, 4);
      end
      "scan_hold": begin
        // SCAN_CONFIG for node 1, then scan data for every node right behind it
        hold_max = 300;
        hold_fixed = 1'b1;
        measure = 1'b1;
        queue_packet(1'b0, 1'b0, '0, 1, 3, OP_SCAN_CONFIG);
        queue_packet(1'b1, 1'b1, all_nodes, 0, 128, OP_SCAN_DATA);
        queue_packet(1'b0, 1'b0, '0, 1, 0, OP_SCAN_READ);
      end
      default: queue_traffic();
    endcase

    rst = 1'b0;
    first_access();

    if (reset_at >= 0) begin
      while (cycle < reset_at) @(negedge clk);
      if (all_done()) fail("reset test finished its traffic before the reset");
      rst = 1'b1;
      repeat (3) @(negedge clk);
      clear_agents();
      commands = 200;
      response_packets = 30;
      queue_traffic();
      rst = 1'b0;
      first_access();
    end

    run_until_done();

    case (test_name)
      "tp_unicast": check_rate(NODES - 1, "command to the last node", 24 * CMD_WORDS_PACKET);
      "tp_broadcast": begin
        for (int n = 0; n < NODES; n++) begin
          check_rate(n, $sformatf("broadcast command at node %0d", n), 24 * CMD_WORDS_PACKET);
        end
      end
      "tp_scan": begin
        check_rate(POINT_CMD_RETURN, "scan at the return", 6 * (MAX_SCAN_PAYLOAD + 2));
        for (int n = 0; n < NODES; n++) begin
          check_rate(NODES + n, $sformatf("scan at node %0d", n), 6 * (MAX_SCAN_PAYLOAD + 2));
        end
      end
      "latency": begin
        // A scan packet's route word waits one clock at every router for the command word.
        check_latency("scan packet round the ring", source_first_cycle,
                      first_cycle[POINT_CMD_RETURN], 3 * NODES);
        check_latency("response round the ring", upstream_first_cycle,
                      first_cycle[POINT_RSP_RETURN], 2 * NODES);
      end
      "tp_response": begin
        check_rate(POINT_RSP_RETURN, "responses at the return",
                   SOURCES * 12 * (MAX_RSP_PAYLOAD + 2));
      end
      "scan_hold": begin
        // Node 1's first hold comes from SCAN_CONFIG, and SCAN_READ raises a second one later.
        $display("node 1 hold released at %0d, first scan word at node 1 %0d, at node 2 %0d",
                 hold_release_cycle[1], first_cycle[NODES+1], first_cycle[NODES+2]);
        if (hold_release_cycle[1] == 0) begin
          fail("SCAN_CONFIG did not raise scan_hold at node 1");
        end
        if (first_cycle[NODES+1] <= hold_release_cycle[1]) begin
          fail("scan data reached node 1 before its SCAN_CONFIG finished");
        end
        if (last_cycle[POINT_CMD_RETURN] <= hold_release_cycle[1]) begin
          fail("scan packet passed node 1 while node 1 held its local copy");
        end
        if (first_cycle[NODES+2] >= hold_release_cycle[1]) begin
          fail("scan data did not reach node 2 while node 1 held its local copy");
        end
      end
      "scan_tail": begin
        int checked;
        checked = 0;
        for (int n = 0; n < NODES; n++) begin
          checked += scan_tails_sent[n];
        end
        $display("scan tails checked against their node's copy: %0d", checked);
        if (checked == 0) begin
          fail("no scan tail passed a node that took the packet");
        end
      end
      "tail_hold": begin
        int checked;
        int held;
        int clocks;
        int longest;
        checked = 0;
        held = 0;
        clocks = 0;
        longest = 0;
        for (int n = 0; n < NODES; n++) begin
          checked += scan_tails_sent[n];
          held += tails_long_held[n];
          clocks += wait_clocks[n];
          if (wait_longest[n] > longest) begin
            longest = wait_longest[n];
          end
        end
        $display("scan tails checked: %0d, tails held long: %0d", checked, held);
        $display("forward copy waiting at a held tail with credits: %0d clocks, longest %0d",
                 clocks, longest);
        if (checked < 20 || held < 20) begin
          fail("fewer than 20 scan tails were held at a node that took the packet");
        end
        if (longest < tail_hold_min - 8) begin
          fail($sformatf(
               "no forward copy waited %0d clocks at a held tail with credits", tail_hold_min - 8));
        end
      end
      "tail_stall": begin
        int checked;
        int held;
        checked = 0;
        held = 0;
        for (int n = 0; n < NODES; n++) begin
          checked += scan_tails_sent[n];
          held += scan_tails_held[n];
        end
        $display("scan tails checked against their node's copy: %0d, clocks a tail was held: %0d",
                 checked, held);
        if (checked == 0 || held == 0) begin
          fail("no scan tail was held at a node that took the packet");
        end
      end
      default: ;
    endcase

    $display(
        "%s test %s seed %0d: %0d local, %0d returned scan and %0d response packets, %0d cycles",
        (errors == 0) ? "PASS" : "FAIL", test_name, seed, packets_local, packets_return,
        packets_rsp, cycle);
    if (errors != 0) $fatal(1, "%0d errors", errors);
    $finish;
  end

endmodule
