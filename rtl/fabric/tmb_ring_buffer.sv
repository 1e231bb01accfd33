// Command input buffer of a ring router, read independently by the local and the forward copy.
module tmb_ring_buffer
  import tmb_pkg::*;
  import tmb_build_pkg::*;
#(
    parameter int NODE_ID = 0,
    parameter int DEPTH = 38,
    localparam int PACKETS = DEPTH / 2 + 1,
    localparam int INDEX_BITS = $clog2(DEPTH),
    localparam int COUNT_BITS = $clog2(DEPTH + 1),
    localparam int PACKET_INDEX_BITS = $clog2(PACKETS),
    localparam int PACKET_COUNT_BITS = $clog2(PACKETS + 1)
) (
    input logic clk,
    input logic rst,

    // WRITE SIDE
    input logic  write_valid,
    input flit_t write_flit,

    // LOCAL COPY
    output logic  local_valid,
    output flit_t local_flit,
    output logic  local_scan,
    input  logic  local_take,

    // FORWARD COPY
    output logic  forward_valid,
    output flit_t forward_flit,
    input  logic  forward_take,

    // One word left the buffer
    output logic release_word
);

  localparam int ALL_NODES = (1 << NODES) - 1;
  localparam int AT_OR_BELOW = (2 << NODE_ID) - 1;
  localparam logic [NODE_MASK_BITS-1:0] FURTHER_MASK = NODE_MASK_BITS'(ALL_NODES & ~AT_OR_BELOW);

  // BOUNDED INDICES
  // The pointers wrap at the last entry, so the bound never changes a value. It lets synthesis see
  // that no access leaves an array whose depth is not a power of two.
  function automatic logic [INDEX_BITS-1:0] word_entry(logic [INDEX_BITS-1:0] index);
    return (index > INDEX_BITS'(DEPTH - 1)) ? INDEX_BITS'(DEPTH - 1) : index;
  endfunction

  function automatic logic [PACKET_INDEX_BITS-1:0] packet_entry(
      logic [PACKET_INDEX_BITS-1:0] index);
    return (index > PACKET_INDEX_BITS'(PACKETS - 1)) ? PACKET_INDEX_BITS'(PACKETS - 1) : index;
  endfunction

  typedef struct packed {
    logic to_local;
    logic to_forward;
    logic scan;
    logic complete;    // tail written
  } packet_t;

  flit_t                            storage              [  DEPTH];
  packet_t                          packets              [PACKETS];

  logic     [       INDEX_BITS-1:0] write_index;
  logic     [       INDEX_BITS-1:0] local_index;
  logic     [       INDEX_BITS-1:0] forward_index;
  logic     [       COUNT_BITS-1:0] local_pending;
  logic     [       COUNT_BITS-1:0] forward_pending;
  logic     [       COUNT_BITS-1:0] local_lead;
  logic     [       COUNT_BITS-1:0] forward_lead;

  logic     [PACKET_INDEX_BITS-1:0] packet_write_index;
  logic     [PACKET_INDEX_BITS-1:0] packet_last_index;
  logic     [PACKET_INDEX_BITS-1:0] local_packet_index;
  logic     [PACKET_INDEX_BITS-1:0] forward_packet_index;
  logic     [PACKET_COUNT_BITS-1:0] local_packets;
  logic     [PACKET_COUNT_BITS-1:0] forward_packets;

  // HEADER DECODE
  // Only the routing fields and the opcode are decoded here.
  /* verilator lint_off UNUSEDSIGNAL */
  route_t                           write_route;
  command_t                         write_command;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                             route_local;
  logic                             route_forward;
  logic                             expect_command;
  logic                             route_local_q;
  logic                             route_forward_q;
  logic                             write_scan;
  logic                             packet_push;
  packet_t                          packet_new;
  logic                             tail_update;

  assign write_route   = route_t'(write_flit.data);
  assign write_command = command_t'(write_flit.data);
  assign write_scan    = (write_command.opcode == OP_SCAN_DATA);

  always_comb begin
    if (write_route.broadcast) begin
      route_local   = write_route.node_mask[NODE_ID];
      route_forward = |(write_route.node_mask & FURTHER_MASK);
    end else begin
      route_local = (write_route.dest == NODE_ID_BITS'(NODE_ID));
      route_forward = (write_route.dest > NODE_ID_BITS'(NODE_ID))
          && (write_route.dest < NODE_ID_BITS'(NODES));
    end
  end

  // A one-word packet carries no command word, so it gets an empty entry and is dropped by both
  // copies to keep the entries in step with the words.
  always_comb begin
    packet_push = 1'b0;
    tail_update = 1'b0;
    packet_new  = '0;
    if (write_valid) begin
      if (write_flit.first) begin
        packet_push         = write_flit.last;
        packet_new.complete = 1'b1;
      end else if (expect_command) begin
        packet_push           = 1'b1;
        packet_new.to_local   = route_local_q;
        packet_new.to_forward = route_forward_q || write_scan;
        packet_new.scan       = write_scan;
        packet_new.complete   = write_flit.last;
      end else begin
        tail_update = write_flit.last;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      expect_command <= 1'b0;
    end else if (write_valid) begin
      expect_command <= write_flit.first && !write_flit.last;
    end
  end

  always_ff @(posedge clk) begin
    if (write_valid && write_flit.first) begin
      route_local_q   <= route_local;
      route_forward_q <= route_forward;
    end
  end

  // STORAGE
  always_ff @(posedge clk) begin
    if (write_valid) begin
      storage[word_entry(write_index)] <= write_flit;
    end
  end

  always_ff @(posedge clk) begin
    if (packet_push) begin
      packets[packet_entry(packet_write_index)] <= packet_new;
    end else if (tail_update) begin
      packets[packet_entry(packet_last_index)].complete <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      write_index        <= '0;
      packet_write_index <= '0;
      packet_last_index  <= '0;
    end else begin
      if (write_valid) begin
        write_index <= (write_index == INDEX_BITS'(DEPTH - 1)) ? '0 : write_index + 1'b1;
      end
      if (packet_push) begin
        packet_last_index <= packet_write_index;
        packet_write_index <= (packet_write_index == PACKET_INDEX_BITS'(PACKETS - 1)) ? '0
            : packet_write_index + 1'b1;
      end
    end
  end

  // LOCAL COPY
  // Only the local fields of the stored entry are read here.
  /* verilator lint_off UNUSEDSIGNAL */
  packet_t local_stored;
  /* verilator lint_on UNUSEDSIGNAL */
  logic local_early;
  logic local_to_local;
  logic local_complete;
  logic local_move;
  logic local_ready;

  // The local copy takes the route word of a scan packet for this node in the clock its command
  // word arrives, from the entry being written. It then runs a word ahead of the forward copy, so
  // a scan unit that takes the tail at once never makes the router wait to forward it.
  assign local_early = (local_packets == '0) && (local_pending != '0) && packet_push
      && packet_new.scan && packet_new.to_local;

  assign local_stored = packets[packet_entry(local_packet_index)];
  assign local_to_local = local_early ? packet_new.to_local : local_stored.to_local;
  assign local_complete = local_early ? packet_new.complete : local_stored.complete;
  assign local_scan = local_early ? packet_new.scan : local_stored.scan;
  assign local_flit = storage[word_entry(local_index)];

  // Words of a packet this node does not take are skipped at one per clock.
  assign local_ready = ((local_packets != '0) || local_early) && (local_pending != '0);
  assign local_valid = local_ready && local_to_local && (local_scan || local_complete);
  assign local_move = local_ready && (local_to_local ? local_take : 1'b1);

  always_ff @(posedge clk) begin
    if (rst) begin
      local_index        <= '0;
      local_packet_index <= '0;
    end else if (local_move) begin
      local_index <= (local_index == INDEX_BITS'(DEPTH - 1)) ? '0 : local_index + 1'b1;
      if (local_flit.last) begin
        local_packet_index <= (local_packet_index == PACKET_INDEX_BITS'(PACKETS - 1)) ? '0
            : local_packet_index + 1'b1;
      end
    end
  end

  // FORWARD COPY
  logic forward_to_forward;
  logic forward_scan;
  logic forward_complete;
  logic forward_move;
  logic forward_ready;

  assign forward_to_forward = packets[packet_entry(forward_packet_index)].to_forward;
  assign forward_scan = packets[packet_entry(forward_packet_index)].scan;
  assign forward_complete = packets[packet_entry(forward_packet_index)].complete;
  assign forward_flit = storage[word_entry(forward_index)];

  assign forward_ready = (forward_packets != '0) && (forward_pending != '0);
  assign forward_valid = forward_ready && forward_to_forward && (forward_scan || forward_complete);
  assign forward_move = forward_ready && (forward_to_forward ? forward_take : 1'b1);

  always_ff @(posedge clk) begin
    if (rst) begin
      forward_index        <= '0;
      forward_packet_index <= '0;
    end else if (forward_move) begin
      forward_index <= (forward_index == INDEX_BITS'(DEPTH - 1)) ? '0 : forward_index + 1'b1;
      if (forward_flit.last) begin
        forward_packet_index <= (forward_packet_index == PACKET_INDEX_BITS'(PACKETS - 1)) ? '0
            : forward_packet_index + 1'b1;
      end
    end
  end

  // OCCUPANCY
  logic local_packet_done;
  logic forward_packet_done;

  assign local_packet_done = local_move && local_flit.last;
  assign forward_packet_done = forward_move && forward_flit.last;

  // A word is freed once both copies have passed it, one word per clock.
  assign release_word = (local_lead != '0) && (forward_lead != '0);

  always_ff @(posedge clk) begin
    if (rst) begin
      local_pending   <= '0;
      forward_pending <= '0;
      local_lead      <= '0;
      forward_lead    <= '0;
      local_packets   <= '0;
      forward_packets <= '0;
    end else begin
      local_pending <= local_pending + COUNT_BITS'(write_valid) - COUNT_BITS'(local_move);
      forward_pending <= forward_pending + COUNT_BITS'(write_valid) - COUNT_BITS'(forward_move);
      local_lead <= local_lead + COUNT_BITS'(local_move) - COUNT_BITS'(release_word);
      forward_lead <= forward_lead + COUNT_BITS'(forward_move) - COUNT_BITS'(release_word);
      local_packets <= local_packets + PACKET_COUNT_BITS'(packet_push)
          - PACKET_COUNT_BITS'(local_packet_done);
      forward_packets <= forward_packets + PACKET_COUNT_BITS'(packet_push)
          - PACKET_COUNT_BITS'(forward_packet_done);
    end
  end

endmodule
