// Packet arbiter from the two framers to the ring's command channel and the root controller.
module tmb_inject
  import tmb_pkg::*;
  import tmb_build_pkg::*;
#(
    parameter  int CMD_CREDITS = HEADER_WORDS + MAX_CMD_PAYLOAD + 4,  // first router's input buffer
    localparam int CREDIT_BITS = $clog2(CMD_CREDITS + 1)
) (
    input logic clk,
    input logic rst,
    input logic tap_reset,

    // FRAMERS
    tmb_stream_if.sink framer_parallel,
    tmb_stream_if.sink framer_tap,

    // ROOT CONTROLLER
    tmb_stream_if.source root_command,
    input logic root_busy,

    // RING COMMAND CHANNEL
    tmb_ring_if.tx ring_command,
    tmb_ring_if.rx ring_return,

    // MERGE TABLE
    output logic                        alloc_valid,
    input  logic                        alloc_ready,
    output port_e                       alloc_port,
    output epoch_t                      alloc_epoch,
    output seq_t                        alloc_seq,
    output logic   [NODE_MASK_BITS-1:0] alloc_mask,
    input  logic                        ring_answered,

    // TAP RESPONSES RETIRED BY THE EGRESS
    input logic   tap_retire_valid,
    input epoch_t tap_retire_epoch,

    // STATUS
    output logic [1:0][EPOCH_BITS-1:0] port_epoch,
    output logic                       tap_epoch_wait,
    output logic                       scan_quiet
);

  localparam int OUTSTANDING_BITS = 8;
  localparam int SCAN_COUNT_BITS = 8;
  localparam logic [NODE_MASK_BITS-1:0] NODE_LIMIT = NODE_MASK_BITS'((1 << NODES) - 1);

  // FLATTENED PORTS
  logic  parallel_valid;
  logic  parallel_ready;
  flit_t parallel_flit;
  logic  tap_valid;
  logic  tap_ready;
  flit_t tap_flit;

  assign parallel_valid = framer_parallel.valid;
  assign parallel_flit = framer_parallel.flit;
  assign framer_parallel.ready = parallel_ready;
  assign tap_valid = framer_tap.valid;
  assign tap_flit = framer_tap.flit;
  assign framer_tap.ready = tap_ready;

  logic  root_ready;
  logic  command_credit;
  logic  return_valid;
  logic  return_last;

  // Returning scan packets are only counted, and the checker reads their words.
  /* verilator lint_off UNUSEDSIGNAL */
  flit_t return_flit;
  /* verilator lint_on UNUSEDSIGNAL */

  assign root_ready = root_command.ready;
  assign command_credit = ring_command.credit;
  assign return_valid = ring_return.valid;
  assign return_flit = ring_return.flit;
  assign return_last = return_flit.last;

  // EPOCHS
  // The parallel port is reset only with the whole block, so its epoch stays zero. The TAP port
  // takes no packet while responses of an earlier session still carry its current epoch.
  epoch_t tap_epoch;
  logic   tap_tag;

  tmb_tap_epoch tap_epochs (
      .clk         (clk),
      .rst         (rst),
      .tap_reset   (tap_reset),
      .tag_valid   (tap_tag),
      .retire_valid(tap_retire_valid),
      .retire_epoch(tap_retire_epoch),
      .tap_epoch   (tap_epoch),
      .epoch_wait  (tap_epoch_wait)
  );

  assign port_epoch[PORT_PARALLEL] = '0;
  assign port_epoch[PORT_TAP] = tap_epoch;

  // PORT SELECTION
  logic   lock_valid;
  port_e  lock_port;
  port_e  last_port;
  port_e  select_port;
  logic   in_valid;
  flit_t  in_flit;
  flit_t  in_tagged;
  logic   in_accept;
  logic   a_space;
  epoch_t packet_epoch;
  logic   expect_command;
  logic   tap_hold;
  logic   parallel_hold;
  logic   tap_open;
  logic   parallel_open;
  logic   select_open;

  // A held port's head is left in its framer, so the other port's packets are not queued behind it
  assign tap_open = tap_valid && !tap_hold && !tap_epoch_wait;
  assign parallel_open = parallel_valid && !parallel_hold;

  always_comb begin
    select_open = 1'b1;
    if (lock_valid) begin
      select_port = lock_port;
    end else if (parallel_open && tap_open) begin
      select_port = (last_port == PORT_PARALLEL) ? PORT_TAP : PORT_PARALLEL;
    end else if (tap_open) begin
      select_port = PORT_TAP;
    end else begin
      select_port = PORT_PARALLEL;
      select_open = !parallel_hold;
    end
  end

  assign in_valid = (select_port == PORT_TAP) ? tap_valid : parallel_valid;
  assign in_flit = (select_port == PORT_TAP) ? tap_flit : parallel_flit;
  assign in_accept = in_valid && a_space && select_open;
  assign parallel_ready = a_space && select_open && (select_port == PORT_PARALLEL);
  assign tap_ready = a_space && select_open && (select_port == PORT_TAP);
  assign tap_tag = tap_valid && tap_ready && tap_flit.first;

  always_comb begin
    in_tagged = in_flit;
    in_tagged.port = select_port;
    if (in_flit.first) begin
      in_tagged.epoch = port_epoch[select_port];
    end else begin
      in_tagged.epoch = packet_epoch;
    end
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      lock_valid <= 1'b0;
      lock_port <= PORT_PARALLEL;
      last_port <= PORT_TAP;
      packet_epoch <= '0;
      expect_command <= 1'b0;
    end else if (in_accept) begin
      if (in_flit.first) begin
        lock_valid <= 1'b1;
        lock_port <= select_port;
        last_port <= select_port;
        packet_epoch <= in_tagged.epoch;
      end else if (in_flit.last) begin
        lock_valid <= 1'b0;
      end
      expect_command <= in_flit.first;
    end
  end

  // STAGE A, COMMAND DECODE
  // The class of a packet is taken from its command word, which sits in stage A while the
  // route word waits in stage B.
  logic a_valid;
  flit_t a_flit;
  logic a_to_b;
  logic class_known;
  logic class_root;
  logic class_scan;
  logic class_capture;
  logic b_first_leave;

  // Field views of whole words, of which only a few fields are read
  /* verilator lint_off UNUSEDSIGNAL */
  command_t in_command;
  opcode_info_t in_info;
  route_t b_route;
  command_t a_command;
  /* verilator lint_on UNUSEDSIGNAL */

  assign in_command = command_t'(in_flit.data);
  assign in_info = opcode_info(in_command.opcode);

  always_ff @(posedge clk) begin
    if (rst) begin
      a_valid <= 1'b0;
      class_known <= 1'b0;
      class_root <= 1'b0;
      class_scan <= 1'b0;
      class_capture <= 1'b0;
    end else begin
      if (in_accept) begin
        a_valid <= 1'b1;
      end else if (a_to_b) begin
        a_valid <= 1'b0;
      end
      if (in_accept && expect_command) begin
        class_known <= 1'b1;
        class_root <= in_info.root;
        class_scan <= in_info.scan_data;
        class_capture <= in_command.opcode == OP_SCAN_CAPTURE;
      end else if (b_first_leave) begin
        class_known <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (in_accept) begin
      a_flit <= in_tagged;
    end
  end

  assign a_space = !a_valid || a_to_b;

  // STAGE B, ROUTING
  logic  b_valid;
  flit_t b_flit;
  logic  b_leave;
  logic  b_to_ring;
  logic  b_root_valid;
  logic  b_to_root;
  logic  b_to_park;
  logic  packet_park;
  logic  park_start;
  logic  park_valid;
  logic  park_full;
  logic  park_send;
  logic  park_handover;
  logic  b_multicast;
  logic  ring_clear;
  logic  packet_ring;
  logic  credit_ok;
  logic  outstanding_zero;
  logic  root_claim;
  logic  capture_held;
  logic  scan_clear;
  logic  packet_clear;

  assign b_route = route_t'(b_flit.data);
  assign a_command = command_t'(a_flit.data);
  assign b_multicast = b_route.broadcast && !class_scan;
  assign ring_clear = !root_busy && !root_claim && !park_valid;
  assign scan_clear = ring_clear || capture_held;
  assign packet_clear = class_scan ? scan_clear : ring_clear;

  // A SCAN_CAPTURE that meets a capture held by the root, or ring commands not yet answered, goes
  // to the park
  assign park_start = class_known && class_capture && (capture_held || !outstanding_zero) &&
      !park_valid;

  always_comb begin
    b_to_ring = 1'b0;
    b_root_valid = 1'b0;
    b_to_park = 1'b0;
    alloc_valid = 1'b0;
    if (b_valid && b_flit.first) begin
      if (class_known && class_root) begin
        b_to_park = park_start;
        b_root_valid = outstanding_zero && !park_valid && !park_start;
      end else if (class_known && credit_ok && packet_clear) begin
        alloc_valid = b_multicast;
        b_to_ring   = !b_multicast || alloc_ready;
      end
    end else if (b_valid) begin
      b_to_park = packet_park;
      b_root_valid = !packet_ring && !packet_park;
      b_to_ring = packet_ring && credit_ok;
    end
  end

  assign b_to_root = b_root_valid && root_ready;
  assign b_leave = b_to_ring || b_to_root || b_to_park;
  assign b_first_leave = b_leave && b_flit.first;
  assign a_to_b = a_valid && (!b_valid || b_leave);

  assign alloc_port = b_flit.port;
  assign alloc_epoch = b_flit.epoch;
  assign alloc_seq = a_command.seq;
  assign alloc_mask = b_route.node_mask & NODE_LIMIT;

  always_ff @(posedge clk) begin
    if (rst) begin
      b_valid <= 1'b0;
      packet_ring <= 1'b0;
      packet_park <= 1'b0;
    end else begin
      if (a_to_b) begin
        b_valid <= 1'b1;
      end else if (b_leave) begin
        b_valid <= 1'b0;
      end
      if (b_first_leave) begin
        packet_ring <= b_to_ring;
        packet_park <= b_to_park;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (a_to_b) begin
      b_flit <= a_flit;
    end
  end

  // CAPTURE PARK
  // One SCAN_CAPTURE waits here while the root holds another, so the scan data behind it keeps
  // flowing. It has no payload, so the park holds its route and command flits only.
  logic park_write_index;
  logic park_read_index;
  flit_t [HEADER_WORDS-1:0] park_flit;

  assign park_send = park_full && outstanding_zero;

  always_ff @(posedge clk) begin
    if (rst) begin
      park_valid <= 1'b0;
      park_full <= 1'b0;
      park_write_index <= 1'b0;
      park_read_index <= 1'b0;
    end else begin
      if (b_to_park) begin
        park_valid <= 1'b1;
        park_write_index <= !b_flit.last;
        if (b_flit.last) begin
          park_full <= 1'b1;
        end
      end
      if (park_send && root_ready) begin
        park_read_index <= !park_flit[park_read_index].last;
        if (park_flit[park_read_index].last) begin
          park_valid <= 1'b0;
          park_full  <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (b_to_park) begin
      park_flit[park_write_index] <= b_flit;
    end
  end

  assign park_handover = park_send && root_ready && park_flit[park_read_index].first;

  assign root_command.valid = park_send || b_root_valid;
  assign root_command.flit = park_send ? park_flit[park_read_index] : b_flit;

  // ROOT FENCE
  // Ring injection stays closed from a root command's first flit until the controller has
  // raised root_busy for it, so no ring packet slips in before busy is visible.
  logic root_tail_sent;

  always_ff @(posedge clk) begin
    if (rst) begin
      root_claim <= 1'b0;
      root_tail_sent <= 1'b0;
    end else if ((b_to_root && b_flit.first) || park_handover) begin
      root_claim <= 1'b1;
      root_tail_sent <= 1'b0;
    end else if ((b_to_root && b_flit.last) ||
                 (park_send && root_ready && park_flit[park_read_index].last)) begin
      root_tail_sent <= 1'b1;
    end else if (root_claim && root_tail_sent && root_busy) begin
      root_claim <= 1'b0;
      root_tail_sent <= 1'b0;
    end
  end

  // RING COMMAND WAIT
  // A TAP ring command that the fence would hold is left in its framer, so the parallel port's
  // scan data is not queued behind it. While it waits, no root command is taken from the parallel
  // port, so it waits only for the root commands held, parked or queued when it arrived.
  // The holds are registered a clock ahead from the heads' route words, which tell a root command
  // from a ring packet. Only the TAP port never carries scan data, so only its ring packets are
  // held. A head seen for the first time is held for that clock when it could be one to hold, and
  // the clock after a head is taken is always locked, because every packet has at least two flits.
  logic   tap_ring_head;
  logic   tap_root_head;
  logic   parallel_ring_head;
  logic   root_queued;
  logic   fence_next;

  // Route views, of which only the destination is read
  /* verilator lint_off UNUSEDSIGNAL */
  route_t tap_route;
  route_t parallel_route;
  route_t a_route;
  /* verilator lint_on UNUSEDSIGNAL */

  assign tap_route = route_t'(tap_flit.data);
  assign parallel_route = route_t'(parallel_flit.data);
  assign a_route = route_t'(a_flit.data);

  assign tap_ring_head = tap_valid && tap_flit.first && (tap_route.dest != DEST_ROOT);
  assign tap_root_head = tap_valid && tap_flit.first && (tap_route.dest == DEST_ROOT);
  assign parallel_ring_head = parallel_valid && parallel_flit.first &&
      (parallel_route.dest != DEST_ROOT);

  assign root_queued = (a_valid && a_flit.first && (a_route.dest == DEST_ROOT)) ||
      (b_valid && b_flit.first && (b_route.dest == DEST_ROOT));
  assign fence_next = root_busy || root_claim || park_valid || root_queued;

  always_ff @(posedge clk) begin
    if (rst) begin
      tap_hold <= 1'b0;
      parallel_hold <= 1'b0;
    end else begin
      tap_hold <= fence_next && !tap_root_head;
      parallel_hold <= tap_ring_head && fence_next && !parallel_ring_head;
    end
  end

  // CAPTURE PASSING
  // Scan data may pass a SCAN_CAPTURE that the root holds or that waits in the park. Scan packets
  // come only from the parallel port, whose epoch is always zero, and have no response on the
  // ring, so their epoch tag carries the count of captures taken before them instead. Each node
  // compares it with the strobes it has seen to tell which pattern a packet belongs to.
  logic   capture_handover;
  logic   capture_parked;
  epoch_t capture_epoch;

  assign capture_handover = b_to_root && b_flit.first && class_capture;
  assign capture_parked   = b_to_park && b_flit.first;

  always_ff @(posedge clk) begin
    if (rst) begin
      capture_held  <= 1'b0;
      capture_epoch <= '0;
    end else begin
      if (b_to_root && b_flit.first) begin
        capture_held <= class_capture;
      end else if (capture_parked || park_handover) begin
        capture_held <= 1'b1;
      end else if (ring_clear) begin
        capture_held <= 1'b0;
      end
      if (capture_handover || capture_parked) begin
        capture_epoch <= capture_epoch + 1'b1;
      end
    end
  end

  // OUTSTANDING RING COMMANDS
  logic [OUTSTANDING_BITS-1:0] outstanding;
  logic outstanding_up;

  assign outstanding_up   = b_to_ring && b_flit.first && !class_scan;
  assign outstanding_zero = (outstanding == '0);

  always_ff @(posedge clk) begin
    if (rst) begin
      outstanding <= '0;
    end else begin
      outstanding <= outstanding + OUTSTANDING_BITS'(outstanding_up)
          - OUTSTANDING_BITS'(ring_answered);
    end
  end

  // COMMAND CHANNEL CREDITS
  logic [CREDIT_BITS-1:0] credits;
  logic ring_valid;
  flit_t ring_flit;

  assign credit_ok = (credits != '0);

  always_ff @(posedge clk) begin
    if (rst) begin
      credits <= CREDIT_BITS'(CMD_CREDITS);
      ring_valid <= 1'b0;
    end else begin
      credits <= credits - CREDIT_BITS'(b_to_ring) + CREDIT_BITS'(command_credit);
      ring_valid <= b_to_ring;
    end
  end

  always_ff @(posedge clk) begin
    if (b_to_ring) begin
      ring_flit <= b_flit;
      if (class_scan) begin
        ring_flit.epoch <= capture_epoch;
      end
    end
  end

  assign ring_command.valid = ring_valid;
  assign ring_command.flit  = ring_flit;

  // SCAN RETURN
  // Every scan packet comes back from the last node. It is only counted, and its words are
  // sunk at once. Tails return in injection order, so the packets ahead of a capture are the
  // next ones to return after its handover.
  logic [SCAN_COUNT_BITS-1:0] scan_sent;
  logic [SCAN_COUNT_BITS-1:0] scan_returned;
  logic [SCAN_COUNT_BITS-1:0] scan_ahead;
  logic [SCAN_COUNT_BITS-1:0] park_ahead;
  logic [SCAN_COUNT_BITS-1:0] ring_ahead;
  logic return_tail;
  logic return_credit;

  assign return_tail = return_valid && return_last;
  assign ring_ahead  = scan_sent - scan_returned - SCAN_COUNT_BITS'(return_tail);

  always_ff @(posedge clk) begin
    if (rst) begin
      scan_sent <= '0;
      scan_returned <= '0;
      scan_ahead <= '0;
      park_ahead <= '0;
      return_credit <= 1'b0;
    end else begin
      if (b_to_ring && b_flit.first && class_scan) begin
        scan_sent <= scan_sent + 1'b1;
      end
      if (return_tail) begin
        scan_returned <= scan_returned + 1'b1;
      end
      if (capture_handover) begin
        scan_ahead <= ring_ahead;
      end else if (park_handover) begin
        scan_ahead <= park_ahead - SCAN_COUNT_BITS'(return_tail && park_ahead != '0);
      end else if (return_tail && scan_ahead != '0) begin
        scan_ahead <= scan_ahead - 1'b1;
      end
      if (capture_parked) begin
        park_ahead <= ring_ahead;
      end else if (return_tail && park_ahead != '0) begin
        park_ahead <= park_ahead - 1'b1;
      end
      return_credit <= return_valid;
    end
  end

  assign ring_return.credit = return_credit;
  assign scan_quiet = (scan_ahead == '0);

endmodule
