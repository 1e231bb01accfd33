module tmb_framer_props
  import tmb_pkg::*;
  import tmb_build_pkg::*;
#(
    parameter int HISTORY = 32,
    parameter int QUEUE = 4,
    parameter int CRC_WORDWISE = 0  // 1 computes the reference CRC in the word form
) (
    input logic         clk,
    input logic         rst,
    input logic         port_reset,
    input logic         in_valid,
    input word_t        in_data,
    input idle_config_t idle_config,
    input logic         out_ready,
    input logic         error_ready,
    input logic         grant
);

  localparam int HISTORY_BITS = $clog2(HISTORY);
  localparam int QUEUE_BITS = $clog2(QUEUE);
  localparam logic [31:0] POLY = 32'hEDB8_8320;
  localparam logic [NODE_MASK_BITS-1:0] NODES_PRESENT = NODE_MASK_BITS'((1 << NODES) - 1);

  tmb_word_if word_bus ();
  tmb_stream_if packet_bus ();
  tmb_stream_if error_bus ();
  tmb_reserve_if reserve_bus ();
  port_counters_t counters;

  assign word_bus.valid = in_valid;
  assign word_bus.data = in_data;
  assign packet_bus.ready = out_ready;
  assign error_bus.ready = error_ready;
  assign reserve_bus.grant = grant;

  tmb_framer #(
      .PORT(PORT_PARALLEL)
  ) dut (
      .clk        (clk),
      .rst        (rst),
      .port_reset (port_reset),
      .word_in    (word_bus),
      .idle_config(idle_config),
      .packet_out (packet_bus),
      .error_out  (error_bus),
      .reserve    (reserve_bus),
      .counters   (counters)
  );

  // RESET AT START
  logic started = 1'b0;

  always_ff @(posedge clk) begin
    started <= 1'b1;
  end

  always_comb begin
    if (!started) begin
      assume (rst);
    end
  end

  // EGRESS CONTRACT
  // A grant answers a request. Any delay is allowed.
  always_comb begin
    if (!reserve_bus.request) begin
      assume (!grant);
    end
  end

  // PACKET RULES
  // The word form is the bit-serial form split by linearity, which framer:crc proves. It lets the
  // solver match the reference with the framer's own CRC instead of proving two XOR networks equal.
  function automatic logic [31:0] crc_next(logic [31:0] crc, word_t data);
    logic [31:0] value;
    if (CRC_WORDWISE != 0) begin
      return tmb_crc_pkg::crc32_word(crc, '0) ^ tmb_crc_pkg::crc32_word('0, data);
    end
    value = crc;
    for (int index = 0; index < WORD_BITS; index++) begin
      if (value[0] ^ data[index]) begin
        value = (value >> 1) ^ POLY;
      end else begin
        value = value >> 1;
      end
    end
    return value;
  endfunction

  function automatic logic header_passes(route_t route, command_t command);
    opcode_info_t info;
    info = opcode_info(command.opcode);
    if (route.reserved != '0 || command.reserved != '0 || command.status != '0) begin
      return 1'b0;
    end
    if (command.opcode[OPCODE_BITS-1] || !info.known || command.length > info.max_payload) begin
      return 1'b0;
    end
    if (info.scan_data && (command.length == '0 || (command.length % VECTOR_WORDS) != 0)) begin
      return 1'b0;
    end
    return 1'b1;
  endfunction

  function automatic logic address_passes(route_t route, command_t command);
    opcode_info_t info;
    logic slots;
    info = opcode_info(command.opcode);
    unique case (info.slot_rule)
      SLOTS_ANY: slots = route.slot_mask != '0;
      SLOTS_ONE: slots = ($countones(route.slot_mask) == 1);
      default:   slots = route.slot_mask == '0;
    endcase
    if (!slots) begin
      return 1'b0;
    end
    if (info.root) begin
      return !route.broadcast && route.dest == DEST_ROOT && route.node_mask == '0 &&
          route.slot_mask == '0;
    end
    if (route.broadcast) begin
      return info.multicast_ok && route.dest == '0 && route.node_mask != '0 &&
          (route.node_mask & ~NODES_PRESENT) == '0;
    end
    return route.dest != DEST_ROOT && int'(route.dest) < NODES && route.node_mask == '0;
  endfunction

  // INPUT HISTORY
  // Every accepted word is kept by its accept number, which never wraps within the proof depth.
  word_t history[HISTORY];
  logic [HISTORY_BITS-1:0] accepts;
  logic accept;

  assign accept = in_valid && word_bus.ready;

  always_ff @(posedge clk) begin
    if (rst) begin
      accepts <= '0;
    end else if (accept) begin
      history[accepts] <= in_data;
      accepts <= accepts + 1'b1;
    end
  end

  always_comb begin
    if (started) begin
      assume (!(accept && accepts == HISTORY_BITS'(HISTORY - 1)));
    end
  end

  // REFERENCE PARSER
  typedef enum logic [2:0] {
    P_HUNT,
    P_ROUTE,
    P_COMMAND,
    P_PAYLOAD,
    P_CRC
  } parse_e;

  typedef enum logic [1:0] {
    R_PENDING,
    R_PASS,
    R_FAIL,
    R_ABORT
  } result_e;

  typedef struct packed {
    logic [HISTORY_BITS-1:0] start;  // accept number of the route word
    logic [9:0]              words;  // route, command and payload
    logic                    scan;
    result_e                 result;
  } entry_t;

  parse_e parse;
  route_t route;
  command_t command;
  logic [31:0] crc;
  len_t remaining;
  logic [HISTORY_BITS-1:0] route_number;
  seq_t expected_seq;
  logic scan_forwarded;  // the open scan packet has a queue entry
  logic [IDLE_BITS-1:0] idle_count;
  logic idle;
  logic timeout;

  entry_t queue[QUEUE];
  logic [QUEUE_BITS:0] queue_count;

  // Output side
  logic out_fire;
  logic out_open;
  logic [9:0] out_offset;
  entry_t head;
  flit_t flit;

  assign head = queue[0];
  assign flit = packet_bus.flit;
  assign out_fire = packet_bus.valid && out_ready;

  // Idle gaps counted as the packet rules state them
  assign idle = (parse != P_HUNT) && word_bus.ready && !in_valid;
  assign timeout = idle && (idle_count >= idle_config.limit) &&
      ((command.opcode == OP_SCAN_DATA && (parse == P_PAYLOAD || parse == P_CRC)) ?
       idle_config.scan_enable : idle_config.command_enable);

  logic push;
  entry_t push_entry;
  logic set_open_result;
  result_e open_result;
  logic pop;
  logic keep_head;
  logic start_now;

  always_comb begin
    push = 1'b0;
    push_entry = '0;
    set_open_result = 1'b0;
    open_result = R_PENDING;
    if (parse == P_COMMAND && accept) begin
      if (header_passes(route, command_t'(in_data)) &&
          opcode_info(command_t'(in_data).opcode).scan_data &&
          command_t'(in_data).seq == expected_seq && address_passes(route, command_t'(in_data))) begin
        push = 1'b1;
        push_entry = '{
            start: route_number,
            words: 10'd2 + 10'(command_t'(in_data).length),
            scan: 1'b1,
            result: R_PENDING
        };
      end
    end
    if (parse == P_CRC && accept) begin
      if (scan_forwarded) begin
        set_open_result = 1'b1;
        open_result = (in_data == ~crc) ? R_PASS : R_FAIL;
      end else if (command.opcode != OP_SCAN_DATA && in_data == ~crc &&
                   command.seq == expected_seq && address_passes(route, command)) begin
        push = 1'b1;
        push_entry = '{
            start: route_number,
            words: 10'd2 + 10'(command.length),
            scan: 1'b0,
            result: R_PASS
        };
      end
    end
    if (timeout && scan_forwarded) begin
      set_open_result = 1'b1;
      open_result = R_ABORT;
    end
  end

  assign pop = out_fire && flit.last;
  assign start_now = out_fire && flit.first;
  assign keep_head = (out_open || start_now) && !pop;

  always_ff @(posedge clk) begin
    if (rst) begin
      parse <= P_HUNT;
      expected_seq <= '0;
      scan_forwarded <= 1'b0;
      idle_count <= '0;
      command <= '0;
    end else if (port_reset) begin
      parse <= P_HUNT;
      expected_seq <= '0;
      scan_forwarded <= 1'b0;
      idle_count <= '0;
      command <= '0;
    end else begin
      if (accept || parse == P_HUNT) begin
        idle_count <= '0;
      end else if (idle && idle_count != '1) begin
        idle_count <= idle_count + 1'b1;
      end

      if (timeout) begin
        parse <= P_HUNT;
        scan_forwarded <= 1'b0;
        command <= '0;
      end else if (accept) begin
        unique case (parse)
          P_HUNT: begin
            if (in_data == SYNC_WORD) begin
              parse <= P_ROUTE;
            end
          end
          P_ROUTE: begin
            route <= route_t'(in_data);
            route_number <= accepts;
            crc <= crc_next(32'hFFFF_FFFF, in_data);
            parse <= P_COMMAND;
          end
          P_COMMAND: begin
            command <= command_t'(in_data);
            crc <= crc_next(crc, in_data);
            remaining <= command_t'(in_data).length;
            scan_forwarded <= push;
            if (!header_passes(route, command_t'(in_data))) begin
              // Hunt again from the word after the false sync
              command <= '0;
              if (word_t'(route) == SYNC_WORD) begin
                route <= route_t'(in_data);
                route_number <= accepts;
                crc <= crc_next(32'hFFFF_FFFF, in_data);
                parse <= P_COMMAND;
              end else if (in_data == SYNC_WORD) begin
                parse <= P_ROUTE;
              end else begin
                parse <= P_HUNT;
              end
            end else begin
              parse <= (command_t'(in_data).length == '0) ? P_CRC : P_PAYLOAD;
            end
          end
          P_PAYLOAD: begin
            crc <= crc_next(crc, in_data);
            remaining <= remaining - 1'b1;
            if (remaining == len_t'(1)) begin
              parse <= P_CRC;
            end
          end
          default: begin
            parse <= P_HUNT;
            scan_forwarded <= 1'b0;
            command <= '0;
            if ((command.opcode == OP_SCAN_DATA) ? (in_data == ~crc && scan_forwarded) :
                push) begin
              expected_seq <= expected_seq + 1'b1;
            end
          end
        endcase
      end
    end
  end

  // EXPECTED PACKETS
  // A port reset drops every expected packet except one already leaving, and a scan packet
  // still arriving then ends aborted.
  always_ff @(posedge clk) begin
    if (rst) begin
      queue_count <= '0;
    end else begin
      if (set_open_result && !port_reset) begin
        for (int index = 0; index < QUEUE; index++) begin
          if (QUEUE_BITS'(index) == QUEUE_BITS'(queue_count - 1'b1)) begin
            queue[index].result <= open_result;
          end
        end
      end

      if (port_reset) begin
        queue_count <= keep_head ? 1 : 0;
        if (scan_forwarded && keep_head && queue_count == 1) begin
          queue[0].result <= R_ABORT;
        end
      end else if (pop) begin
        for (int index = 0; index < QUEUE - 1; index++) begin
          queue[index] <= queue[index+1];
        end
        if (set_open_result && queue_count >= 2) begin
          queue[queue_count-2].result <= open_result;
        end
        if (push) begin
          queue[queue_count-1] <= push_entry;
        end
        queue_count <= queue_count + push - 1'b1;
      end else if (push) begin
        queue[queue_count] <= push_entry;
        queue_count <= queue_count + 1'b1;
      end
    end
  end

  always_comb begin
    if (started) begin
      assume (!(push && queue_count == (QUEUE_BITS + 1)'(QUEUE)));
    end
  end

  // OUTPUT TRACKING
  always_ff @(posedge clk) begin
    if (rst) begin
      out_open <= 1'b0;
      out_offset <= '0;
    end else if (out_fire) begin
      out_open <= !flit.last;
      out_offset <= flit.last ? '0 : out_offset + 1'b1;
    end
  end

  // The clock after a CRC word hunts
  logic crc_word_taken;

  always_ff @(posedge clk) begin
    crc_word_taken <= !rst && !port_reset && accept && (parse == P_CRC);
  end

  // PROPERTIES
  always_ff @(posedge clk) begin
    if (started && !rst && !port_reset && crc_word_taken) begin
      assert (word_bus.ready);
    end
    if (started && !rst && packet_bus.valid) begin
      assert (queue_count != '0);
      assert (flit.first == !out_open);
      assert (out_offset < head.words);
      assert (flit.data == history[head.start+HISTORY_BITS'(out_offset)]);
      if (flit.last) begin
        if (head.scan) begin
          assert (head.result != R_PENDING);
          assert (flit.verdict == ((head.result == R_PASS) ? VERDICT_PASS :
                                   (head.result == R_FAIL) ? VERDICT_CRC : VERDICT_ABORTED));
        end else begin
          assert (flit.verdict == VERDICT_NONE);
        end
        if (flit.verdict != VERDICT_ABORTED) begin
          assert (out_offset == head.words - 1'b1);
        end
      end
    end
  end

  // REACH
  always_ff @(posedge clk) begin
    if (started && !rst) begin
      cover (packet_bus.valid && flit.first && !head.scan);
      cover (packet_bus.valid && flit.first && head.scan);
      cover (pop && head.result == R_ABORT);
    end
  end

endmodule
