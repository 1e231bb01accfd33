// Handshake, framing and packet-integrity properties of tmb_framer.
module tmb_framer_checker
  import tmb_pkg::*;
  import tmb_build_pkg::*;
#(
    parameter port_e PORT = PORT_PARALLEL,
    parameter int STORE_DEPTH = 2 * (HEADER_WORDS + MAX_CMD_PAYLOAD),
    localparam int STORE_COUNT_BITS = $clog2(STORE_DEPTH + 1)
) (
    input logic clk,
    input logic rst,
    input logic port_reset,

    // PORTS
    input logic               in_valid,
    input word_t              in_data,
    input logic               in_ready,
    input idle_config_t       idle_config,
    input logic               out_valid,
    input logic               out_ready,
    input flit_t              out_flit,
    input logic               error_valid,
    input logic               error_ready,
    input flit_t              error_flit,
    input logic               request,
    input logic         [6:0] words,
    input logic               grant,
    input logic               release_valid,
    input logic         [6:0] release_words,

    // INTERNALS
    input logic     [                 3:0] state,
    input logic                            seed_init,
    input logic                            open,
    input logic                            scan,
    input logic                            accepted,
    input logic                            crc_match,
    input logic                            seq_ok_held,
    input logic                            address_ok_held,
    input logic                            store_write,
    input logic                            store_last,
    input verdict_e                        store_verdict,
    input logic                            store_commit,
    input logic                            store_rollback,
    input logic     [STORE_COUNT_BITS-1:0] store_used
);

  // Framer state codes
  localparam logic [3:0] S_COMMAND = 4'd2;
  localparam logic [3:0] S_PAYLOAD = 4'd5;
  localparam logic [3:0] S_CRC = 4'd6;
  localparam logic [3:0] S_CHECK = 4'd7;

  logic out_fire;
  logic error_fire;
  logic out_open;  // a packet has started on the output and not ended
  logic out_scan;  // the open packet is scan data
  logic out_second;  // the next flit is the command word
  logic error_second;
  logic flit_scan;
  int   pending_commands;  // accepted command packets not yet sent whole

  assign out_fire   = out_valid && out_ready;
  assign error_fire = error_valid && error_ready;
  assign flit_scan  = out_second ? (out_flit.data[31:24] == OP_SCAN_DATA) : out_scan;

  // INPUT
  assert property (@(posedge clk) (rst || port_reset) |-> !in_ready)
  else $error("tmb_framer: input ready during reset");

  // HANDSHAKES
  // Port reset may withdraw a flit, as the sink flushes the same port in the same cycle
  assert property (@(posedge clk) disable iff (rst || port_reset)
      out_valid && !out_ready |=> out_valid && $stable(
      out_flit
  ))
  else $error("tmb_framer: packet flit dropped or changed before ready");

  assert property (@(posedge clk) disable iff (rst || port_reset)
      error_valid && !error_ready |=> error_valid && $stable(
      error_flit
  ))
  else $error("tmb_framer: error flit dropped or changed before ready");

  assert property (@(posedge clk) disable iff (rst || port_reset)
      request && !grant |=> request && $stable(
      words
  ))
  else $error("tmb_framer: reservation request withdrawn or changed before grant");

  assert property (@(posedge clk) disable iff (rst) request |-> (words >= 7'd4))
  else $error("tmb_framer: reservation smaller than an error response");

  assert property (@(posedge clk) disable iff (rst) release_valid |-> (release_words != '0))
  else $error("tmb_framer: empty release");

  assert property (@(posedge clk) disable iff (rst)
      port_reset |-> !request && !error_valid ##1 !request && !release_valid)
  else $error("tmb_framer: reservation left over a port reset");

  // Only a response whose route word has gone may go on after a port reset
  assert property (@(posedge clk) disable iff (rst) port_reset && !error_second |=> !error_valid)
  else $error("tmb_framer: error response left over a port reset");

  // OUTPUT FRAMING
  always_ff @(posedge clk) begin
    if (rst) begin
      out_open <= 1'b0;
      out_scan <= 1'b0;
      out_second <= 1'b0;
      error_second <= 1'b0;
    end else begin
      if (out_fire) begin
        out_open   <= !out_flit.last;
        out_second <= out_flit.first && !out_flit.last;
        out_scan   <= flit_scan;
      end
      if (error_fire) begin
        error_second <= !error_second;
      end
    end
  end

  assert property (@(posedge clk) disable iff (rst) out_valid |-> (out_flit.first == !out_open))
  else $error("tmb_framer: packet start flag out of place");

  assert property (@(posedge clk) disable iff (rst)
      out_valid && !out_flit.last |-> (out_flit.verdict == VERDICT_NONE))
  else $error("tmb_framer: verdict before the tail");

  assert property (@(posedge clk) disable iff (rst)
      out_valid && out_flit.last && !out_flit.first |->
      ((out_flit.verdict != VERDICT_NONE) == flit_scan))
  else $error("tmb_framer: tail verdict does not match the packet class");

  assert property (@(posedge clk) disable iff (rst) out_valid && out_flit.first |-> !out_flit.last)
  else $error("tmb_framer: packet without command word");

  assert property (@(posedge clk) disable iff (rst)
      error_valid |-> (error_flit.first == !error_second) && (error_flit.last == error_second))
  else $error("tmb_framer: error response is not two flits");

  // REFERENCE PARSE
  // The accepted words are parsed again by the packet rules, and every packet that leaves must be
  // the next one that this parse accepted, word for word, with its verdict. Words are kept by their
  // accept number in a ring far larger than anything the framer can hold back.
  localparam int HISTORY = 4096;
  localparam int HISTORY_BITS = $clog2(HISTORY);
  localparam int EXPECTED = STORE_DEPTH / HEADER_WORDS + 2;  // store full of empty packets
  localparam logic [31:0] POLY = 32'hEDB8_8320;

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
    logic [31:0] start;   // accept number of the route word
    logic [9:0]  words;   // route, command and payload
    logic        scan;
    result_e     result;
  } expected_t;

  function automatic logic [31:0] crc_next(logic [31:0] crc_in, word_t data);
    logic [31:0] value;
    value = crc_in;
    for (int index = 0; index < WORD_BITS; index++) begin
      if (value[0] ^ data[index]) begin
        value = (value >> 1) ^ POLY;
      end else begin
        value = value >> 1;
      end
    end
    return value;
  endfunction

  // Each rule reads only a few fields of the words
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic header_passes(route_t route_word, command_t command_word);
    opcode_info_t info;
    info = opcode_info(command_word.opcode);
    if (route_word.reserved != '0 || command_word.reserved != '0 || command_word.status != '0) begin
      return 1'b0;
    end
    if (command_word.opcode[OPCODE_BITS-1] || !info.known ||
        command_word.length > info.max_payload) begin
      return 1'b0;
    end
    if (info.scan_data && (command_word.length == '0 ||
                           (int'(command_word.length) % VECTOR_WORDS) != 0)) begin
      return 1'b0;
    end
    return 1'b1;
  endfunction

  function automatic logic address_passes(route_t route_word, command_t command_word);
    opcode_info_t info;
    logic slots;
    logic [NODE_MASK_BITS-1:0] present;
    info = opcode_info(command_word.opcode);
    present = NODE_MASK_BITS'((1 << NODES) - 1);
    unique case (info.slot_rule)
      SLOTS_ANY: slots = route_word.slot_mask != '0;
      SLOTS_ONE: slots = ($countones(route_word.slot_mask) == 1);
      default:   slots = route_word.slot_mask == '0;
    endcase
    if (!slots || (info.scan_data && PORT == PORT_TAP)) begin
      return 1'b0;
    end
    if (info.root) begin
      return !route_word.broadcast && route_word.dest == DEST_ROOT &&
          route_word.node_mask == '0 && route_word.slot_mask == '0;
    end
    if (route_word.broadcast) begin
      return info.multicast_ok && route_word.dest == '0 && route_word.node_mask != '0 &&
          (route_word.node_mask & ~present) == '0;
    end
    return route_word.dest != DEST_ROOT && int'(route_word.dest) < NODES &&
        route_word.node_mask == '0;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  word_t history[HISTORY];
  logic [31:0] accepts;
  logic accept;
  parse_e parse;
  route_t ref_route;
  command_t ref_command;
  logic [31:0] ref_crc;
  len_t ref_remaining;
  logic [31:0] route_number;
  seq_t ref_seq;
  logic scan_forwarded;  // the open scan packet has an expected entry
  logic [IDLE_BITS-1:0] ref_idle_count;
  logic ref_idle;
  logic ref_timeout;
  expected_t expected[EXPECTED];
  int expected_count;
  logic ref_push;
  expected_t push_entry;
  logic set_open_result;
  result_e open_result;
  logic ref_pop;
  logic keep_head;
  logic [9:0] out_offset;
  expected_t head;
  word_t head_word;
  command_t in_command;

  assign accept = in_valid && in_ready;
  assign in_command = command_t'(in_data);
  assign head = expected[0];
  assign head_word = history[HISTORY_BITS'(head.start+32'(out_offset))];

  assign ref_idle = (parse != P_HUNT) && in_ready && !in_valid;
  assign ref_timeout = ref_idle && (ref_idle_count >= idle_config.limit) &&
      ((ref_command.opcode == OP_SCAN_DATA && (parse == P_PAYLOAD || parse == P_CRC)) ?
       idle_config.scan_enable : idle_config.command_enable);

  always_comb begin
    ref_push = 1'b0;
    push_entry = '0;
    set_open_result = 1'b0;
    open_result = R_PENDING;
    if (parse == P_COMMAND && accept) begin
      if (header_passes(
              ref_route, in_command
          ) && opcode_info(
              in_command.opcode
          ).scan_data && in_command.seq == ref_seq && address_passes(
              ref_route, in_command
          )) begin
        ref_push = 1'b1;
        push_entry = '{
            start: route_number,
            words: 10'd2 + 10'(in_command.length),
            scan: 1'b1,
            result: R_PENDING
        };
      end
    end
    if (parse == P_CRC && accept) begin
      if (scan_forwarded) begin
        set_open_result = 1'b1;
        open_result = (in_data == ~ref_crc) ? R_PASS : R_FAIL;
      end else if (ref_command.opcode != OP_SCAN_DATA && in_data == ~ref_crc &&
                   ref_command.seq == ref_seq && address_passes(
              ref_route, ref_command
          )) begin
        ref_push = 1'b1;
        push_entry = '{
            start: route_number,
            words: 10'd2 + 10'(ref_command.length),
            scan: 1'b0,
            result: R_PASS
        };
      end
    end
    if (ref_timeout && scan_forwarded) begin
      set_open_result = 1'b1;
      open_result = R_ABORT;
    end
  end

  assign ref_pop   = out_fire && out_flit.last;
  assign keep_head = (out_open || (out_fire && out_flit.first)) && !ref_pop;

  // Parse state
  always_ff @(posedge clk) begin
    if (accept) begin
      history[HISTORY_BITS'(accepts)] <= in_data;
    end
    if (rst) begin
      accepts <= '0;
    end else if (accept) begin
      accepts <= accepts + 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (rst || port_reset) begin
      parse <= P_HUNT;
      ref_seq <= '0;
      scan_forwarded <= 1'b0;
      ref_idle_count <= '0;
      ref_command <= '0;
    end else begin
      if (accept || parse == P_HUNT) begin
        ref_idle_count <= '0;
      end else if (ref_idle && ref_idle_count != '1) begin
        ref_idle_count <= ref_idle_count + 1'b1;
      end

      if (ref_timeout) begin
        parse <= P_HUNT;
        scan_forwarded <= 1'b0;
        ref_command <= '0;
      end else if (accept) begin
        unique case (parse)
          P_HUNT: begin
            if (in_data == SYNC_WORD) begin
              parse <= P_ROUTE;
            end
          end
          P_ROUTE: begin
            ref_route <= route_t'(in_data);
            route_number <= accepts;
            ref_crc <= crc_next(32'hFFFF_FFFF, in_data);
            parse <= P_COMMAND;
          end
          P_COMMAND: begin
            ref_command <= in_command;
            ref_crc <= crc_next(ref_crc, in_data);
            ref_remaining <= in_command.length;
            scan_forwarded <= ref_push;
            if (!header_passes(ref_route, in_command)) begin
              // Hunt again from the word after the false sync
              ref_command <= '0;
              if (word_t'(ref_route) == SYNC_WORD) begin
                ref_route <= route_t'(in_data);
                route_number <= accepts;
                ref_crc <= crc_next(32'hFFFF_FFFF, in_data);
                parse <= P_COMMAND;
              end else if (in_data == SYNC_WORD) begin
                parse <= P_ROUTE;
              end else begin
                parse <= P_HUNT;
              end
            end else begin
              parse <= (in_command.length == '0) ? P_CRC : P_PAYLOAD;
            end
          end
          P_PAYLOAD: begin
            ref_crc <= crc_next(ref_crc, in_data);
            ref_remaining <= ref_remaining - 1'b1;
            if (ref_remaining == len_t'(1)) begin
              parse <= P_CRC;
            end
          end
          default: begin
            parse <= P_HUNT;
            scan_forwarded <= 1'b0;
            ref_command <= '0;
            if ((ref_command.opcode == OP_SCAN_DATA) ? (in_data == ~ref_crc && scan_forwarded) :
                ref_push) begin
              ref_seq <= ref_seq + 1'b1;
            end
          end
        endcase
      end
    end
  end

  // Expected packets. A port reset drops every one except a packet already leaving, and a scan
  // packet still arriving then ends aborted.
  always_ff @(posedge clk) begin
    if (rst) begin
      expected_count <= 0;
    end else begin
      if (set_open_result && !port_reset && expected_count > 0) begin
        expected[expected_count-1].result <= open_result;
      end

      if (port_reset) begin
        expected_count <= keep_head ? 1 : 0;
        if (scan_forwarded && keep_head && expected_count == 1) begin
          expected[0].result <= R_ABORT;
        end
      end else if (ref_pop) begin
        for (int index = 0; index < EXPECTED - 1; index++) begin
          expected[index] <= expected[index+1];
        end
        if (set_open_result && expected_count >= 2) begin
          expected[expected_count-2].result <= open_result;
        end
        if (ref_push && expected_count > 0) begin
          expected[expected_count-1] <= push_entry;
        end
        expected_count <= expected_count + int'(ref_push) - 1;
      end else if (ref_push && expected_count < EXPECTED) begin
        expected[expected_count] <= push_entry;
        expected_count <= expected_count + 1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      out_offset <= '0;
    end else if (out_fire) begin
      out_offset <= out_flit.last ? '0 : out_offset + 1'b1;
    end
  end

  // The reference itself must keep up, or the match below means nothing
  assert property (@(posedge clk) disable iff (rst) !(ref_push && !ref_pop && expected_count == EXPECTED))
  else $error("tmb_framer: more than %0d packets accepted and not yet sent", EXPECTED);

  assert property (@(posedge clk) disable iff (rst)
      expected_count == 0 || (accepts - head.start) < 32'(HISTORY))
  else $error("tmb_framer: reference history overrun by the oldest expected packet");

  // WORD FOR WORD
  assert property (@(posedge clk) disable iff (rst)
      out_valid |-> expected_count != 0 && out_offset < head.words && out_flit.data == head_word)
  else $error("tmb_framer: packet word %0d differs from the reference parse", out_offset);

  assert property (@(posedge clk) disable iff (rst)
      out_valid && out_flit.last && head.scan |-> head.result != R_PENDING &&
      out_flit.verdict == ((head.result == R_PASS) ? VERDICT_PASS :
                           (head.result == R_FAIL) ? VERDICT_CRC : VERDICT_ABORTED))
  else $error("tmb_framer: scan tail verdict differs from the reference parse");

  assert property (@(posedge clk) disable iff (rst)
      out_valid && out_flit.last && !head.scan |-> out_flit.verdict == VERDICT_NONE)
  else $error("tmb_framer: command packet tail carries a verdict");

  assert property (@(posedge clk) disable iff (rst)
      out_valid && out_flit.last && out_flit.verdict != VERDICT_ABORTED |->
      out_offset == head.words - 1'b1)
  else
    $error(
        "tmb_framer: packet ends at word %0d, the reference parse at %0d", out_offset, head.words
    );

  // FAILED COMMANDS NEVER LEAVE
  // After a port reset only the packet already leaving may still end
  always_ff @(posedge clk) begin
    if (rst) begin
      pending_commands <= 0;
    end else if (port_reset) begin
      pending_commands <= (out_fire ? !out_flit.last : out_open) ? 1 : 0;
    end else begin
      pending_commands <= pending_commands + ((accepted && !scan) ? 1 : 0) -
          ((out_fire && out_flit.last && !flit_scan) ? 1 : 0);
    end
  end

  assert property (@(posedge clk) disable iff (rst)
      out_valid && out_flit.last && !flit_scan |-> (pending_commands > 0))
  else $error("tmb_framer: command packet sent without being accepted");

  assert property (@(posedge clk) disable iff (rst)
      accepted |-> crc_match && seq_ok_held && address_ok_held)
  else $error("tmb_framer: packet accepted with a failed check");

  assert property (@(posedge clk) disable iff (rst)
      (state == S_CHECK) && !accepted && !scan |-> store_rollback && !store_commit && !store_write)
  else $error("tmb_framer: failed command packet not rolled back");

  // CHECK CLOCK HUNTS
  assert property (@(posedge clk) disable iff (rst)
      (state == S_CRC) && in_valid && in_ready |=> in_ready || port_reset)
  else $error("tmb_framer: input held in the clock after the CRC word");

  // REGISTERED STATE DECODES
  assert property (@(posedge clk) disable iff (rst) seed_init == (state == S_COMMAND))
  else $error("tmb_framer: registered CRC seed select out of step with the state");

  // CUT-THROUGH PACKETS END
  assert property (@(posedge clk) disable iff (rst)
      open |-> (state == S_PAYLOAD) || (state == S_CRC) || (state == S_CHECK))
  else $error("tmb_framer: cut-through packet open outside its payload");

  assert property (@(posedge clk) disable iff (rst) $fell(
      open
  ) && !$past(
      rst
  ) |-> $past(
      store_write && store_last
  ))
  else $error("tmb_framer: cut-through packet closed without a tail");

  assert property (@(posedge clk) disable iff (rst)
      open && store_write && store_last |-> (store_verdict != VERDICT_NONE) && store_commit)
  else $error("tmb_framer: cut-through tail without a verdict");

  // STORE
  assert property (@(posedge clk) disable iff (rst)
      store_write |-> (store_used < STORE_COUNT_BITS'(STORE_DEPTH)))
  else $error("tmb_framer: store written while full");

  assert property (@(posedge clk) disable iff (rst) !(store_rollback && (store_commit || store_write)))
  else $error("tmb_framer: store rollback mixed with a write or commit");

endmodule

bind tmb_framer tmb_framer_checker #(
    .PORT(PORT)
) framer_checker (
    .clk(clk),
    .rst(rst),
    .port_reset(port_reset),
    .in_valid(word_in.valid),
    .in_data(word_in.data),
    .in_ready(word_in.ready),
    .idle_config(idle_config),
    .out_valid(packet_out.valid),
    .out_ready(packet_out.ready),
    .out_flit(packet_out.flit),
    .error_valid(error_out.valid),
    .error_ready(error_out.ready),
    .error_flit(error_out.flit),
    .request(reserve.request),
    .words(reserve.words),
    .grant(reserve.grant),
    .release_valid(reserve.release_valid),
    .release_words(reserve.release_words),
    .state(state),
    .seed_init(seed_init),
    .open(open),
    .scan(scan),
    .accepted(events.accepted),
    .crc_match(crc_match),
    .seq_ok_held(seq_ok_held),
    .address_ok_held(address_ok_held),
    .store_write(store_write),
    .store_last(store_last),
    .store_verdict(store_verdict),
    .store_commit(store_commit),
    .store_rollback(store_rollback),
    .store_used(packet_store.used_count)
);
