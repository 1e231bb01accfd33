// Packet framer of one test port: sync hunt, header and CRC checks, sequence tracking and resync.
module tmb_framer
  import tmb_pkg::*;
  import tmb_crc_pkg::*;
#(
    parameter port_e PORT = PORT_PARALLEL
) (
    input  logic                 clk,
    input  logic                 rst,
    input  logic                 port_reset,
           tmb_word_if.sink      word_in,
    input  idle_config_t         idle_config,
           tmb_stream_if.source  packet_out,
           tmb_stream_if.source  error_out,
           tmb_reserve_if.framer reserve,
    output port_counters_t       counters
);

  localparam int RESERVE_BITS = 7;
  localparam logic [31:0] CRC_INIT_CARRY = crc32_word(CRC_INIT, '0);
  localparam logic [RESERVE_BITS-1:0] ERROR_WORDS = 7'd4;  // sync, route, command and CRC
  localparam route_t ROOT_ROUTE = '{
      broadcast: 1'b0,
      dest: DEST_ROOT,
      node_mask: '0,
      slot_mask: '0,
      reserved: '0
  };

  typedef enum logic [3:0] {
    S_HUNT    = 4'd0,
    S_ROUTE   = 4'd1,
    S_COMMAND = 4'd2,
    S_HEADER  = 4'd3,
    S_RESERVE = 4'd4,
    S_PAYLOAD = 4'd5,
    S_CRC     = 4'd6,
    S_CHECK   = 4'd7,
    S_RESPOND = 4'd8
  } state_e;

  typedef struct packed {
    logic [OPCODE_BITS-1:0] opcode;
    seq_t                   seq;
    status_e                status;
  } error_t;

  typedef struct packed {
    logic       accepted;
    logic [1:0] discards;
    logic       crc_error;
    logic       header_error;
    logic       seq_error;
    logic       duplicate;
    logic       addr_error;
    logic       timeout;
    logic       reset_drop;
  } events_t;

  // PACKET STATE
  state_e state;
  state_e state_next;
  state_e resume;  // where a response hands back to
  state_e resume_next;
  route_t route;
  command_t command;
  logic [31:0] crc;
  word_t staged;  // newest word, written to the store when the next one arrives
  len_t remaining;
  logic scan;
  logic keep;  // the packet's words go to the store
  logic open;  // cut-through packet started and its tail not yet written
  logic seq_ok_held;
  logic duplicate_held;
  logic address_ok_held;
  logic [RESERVE_BITS-1:0] words;
  logic respond_reserve;
  error_t respond_error;
  seq_t expected_seq;
  logic previous_valid;
  logic [IDLE_BITS-1:0] idle_count;

  // CONTROL
  logic accept;
  logic sync_seen;
  logic ready_state;
  logic counting;
  logic idle;
  logic idle_enable;
  logic timeout;
  logic route_sync;
  logic command_sync;
  status_e check_status;
  logic seed_init;  // registered decode of the command state
  logic crc_match;
  logic [31:0] crc_carry;
  logic [31:0] crc_fresh;
  logic [31:0] crc_step;
  events_t events;
  events_t events_held;
  logic release_now;
  logic [RESERVE_BITS-1:0] release_amount;
  logic release_valid;
  logic [RESERVE_BITS-1:0] release_words;
  logic respond_load;
  logic respond_needs_reserve;
  logic respond_now;
  logic respond_direct;
  error_t respond_next;
  logic header_load;
  logic reexamine;
  logic cut_through_started;

  // STORE PORT
  logic store_write;
  logic store_last;
  verdict_e store_verdict;
  logic store_commit;
  logic store_rollback;
  logic store_almost_full;

  // CHECK RESULTS
  logic header_ok;
  logic scan_data;
  logic seq_ok;
  logic duplicate;
  logic address_ok;
  logic [RESERVE_BITS-1:0] reserve_words;

  // ERROR QUEUE
  logic error_push;
  logic error_full;
  logic error_done;
  logic sending_valid;
  logic waiting_valid;
  error_t sending;
  error_t waiting;
  error_t error_in;
  logic error_phase;
  command_t error_command;

  tmb_framer_check #(
      .PORT(PORT)
  ) header_check (
      .route(route),
      .command(command),
      .expected_seq(expected_seq),
      .previous_valid(previous_valid),
      .header_ok(header_ok),
      .scan_data(scan_data),
      .seq_ok(seq_ok),
      .duplicate(duplicate),
      .address_ok(address_ok),
      .reserve_words(reserve_words)
  );

  tmb_packet_store #(
      .PORT(PORT)
  ) packet_store (
      .clk(clk),
      .rst(rst),
      .flush(port_reset),
      .write(store_write),
      .write_data(staged),
      .write_last(store_last),
      .write_verdict(store_verdict),
      .commit(store_commit),
      .rollback(store_rollback),
      .almost_full(store_almost_full),
      .packet_out(packet_out)
  );

  // INPUT HANDSHAKE
  always_comb begin
    unique case (state)
      S_HUNT, S_ROUTE, S_CRC, S_CHECK: ready_state = 1'b1;
      S_COMMAND: ready_state = !store_almost_full;
      S_PAYLOAD: ready_state = !keep || !store_almost_full;
      default: ready_state = 1'b0;
    endcase
  end

  assign word_in.ready = ready_state && !rst && !port_reset;
  assign accept = word_in.valid && word_in.ready;
  assign sync_seen = (word_in.data == SYNC_WORD);

  // IDLE LIMIT
  assign counting = (state == S_ROUTE) || (state == S_COMMAND) || (state == S_PAYLOAD) ||
      (state == S_CRC);
  assign idle = counting && word_in.ready && !word_in.valid;
  assign idle_enable = (scan && ((state == S_PAYLOAD) || (state == S_CRC))) ?
      idle_config.scan_enable : idle_config.command_enable;
  assign timeout = idle && idle_enable && (idle_count >= idle_config.limit);

  // CRC
  // The sum runs one word behind the input, on the staged word, to keep the input port off the XOR
  // trees. It starts when the route word is staged, and the CRC word is folded in inverted as it
  // arrives, so a match leaves zero. The update is linear, so the running sum and the staged word go
  // through separate trees and the seed is chosen after them, which keeps the state decode off them.
  assign crc_carry = crc32_word(crc, '0);
  assign crc_fresh = crc32_word('0, staged);
  assign crc_step = (seed_init ? CRC_INIT_CARRY : crc_carry) ^ crc_fresh;
  assign crc_match = (crc == '0);

  // CHECK ORDER
  always_comb begin
    if (!crc_match) begin
      check_status = ST_CRC_ERROR;
    end else if (!seq_ok_held) begin
      check_status = duplicate_held ? ST_DUPLICATE : ST_SEQ_ERROR;
    end else if (!address_ok_held) begin
      check_status = ST_ADDR_ERROR;
    end else begin
      check_status = ST_OK;
    end
  end

  // A scan packet counts as started from its command word on, whether or not its reservation has
  // come, so its outcome at a port reset does not depend on the grant.
  assign cut_through_started = open ||
      ((state == S_HEADER) && header_ok && scan_data && seq_ok && address_ok) ||
      ((state == S_RESERVE) && scan && keep);

  assign route_sync = (word_t'(route) == SYNC_WORD);
  assign command_sync = (word_t'(command) == SYNC_WORD);

  // PACKET CONTROL
  always_comb begin
    state_next = state;
    resume_next = resume;
    store_write = 1'b0;
    store_last = 1'b0;
    store_verdict = VERDICT_NONE;
    store_commit = 1'b0;
    store_rollback = 1'b0;
    release_now = 1'b0;
    release_amount = words;
    respond_load = 1'b0;
    respond_needs_reserve = 1'b0;
    respond_direct = 1'b0;
    respond_next = '{opcode: command.opcode, seq: command.seq, status: ST_OK};
    header_load = 1'b0;
    reexamine = 1'b0;
    events = '0;

    unique case (state)
      S_HUNT: begin
        if (accept) begin
          if (sync_seen) begin
            state_next = S_ROUTE;
          end else begin
            events.discards = 2'd1;
          end
        end
      end

      S_ROUTE, S_COMMAND: begin
        if (accept) begin
          if (state == S_COMMAND) begin
            store_write = 1'b1;
            state_next  = S_HEADER;
          end else begin
            state_next = S_COMMAND;
          end
        end else if (timeout) begin
          events.timeout = 1'b1;
          store_rollback = 1'b1;
          respond_load = 1'b1;
          respond_needs_reserve = 1'b1;
          respond_next = '{opcode: '0, seq: '0, status: ST_TIMEOUT};
          resume_next = S_HUNT;
          state_next = S_RESPOND;
        end
      end

      S_HEADER: begin
        if (!header_ok) begin
          // Hunting restarts at the word after the false sync, so both header words are sync
          // candidates again.
          events.header_error = 1'b1;
          store_rollback = 1'b1;
          respond_load = 1'b1;
          respond_needs_reserve = 1'b1;
          respond_next.status = ST_HEADER_ERROR;
          state_next = S_RESPOND;
          if (route_sync) begin
            reexamine   = 1'b1;
            resume_next = S_COMMAND;
          end else if (command_sync) begin
            events.discards = 2'd1;
            resume_next = S_ROUTE;
          end else begin
            events.discards = 2'd2;
            resume_next = S_HUNT;
          end
        end else begin
          header_load = 1'b1;
          if (scan_data && !(seq_ok && address_ok)) begin
            store_rollback = 1'b1;
          end
          state_next = S_RESERVE;
        end
      end

      S_RESERVE: begin
        if (reserve.grant) begin
          store_commit = scan && keep;
          state_next   = (remaining == '0) ? S_CRC : S_PAYLOAD;
        end
      end

      S_PAYLOAD, S_CRC: begin
        if (accept) begin
          if (state == S_PAYLOAD) begin
            store_write  = keep;
            store_commit = open;
            if (remaining == len_t'(1)) begin
              state_next = S_CRC;
            end
          end else begin
            state_next = S_CHECK;
          end
        end else if (timeout) begin
          events.timeout = 1'b1;
          if (open) begin
            store_write = 1'b1;
            store_last = 1'b1;
            store_verdict = VERDICT_ABORTED;
            store_commit = 1'b1;
          end else if (keep) begin
            store_rollback = 1'b1;
            release_now = (words != ERROR_WORDS);
            release_amount = words - ERROR_WORDS;
          end
          respond_load = 1'b1;
          respond_next.status = ST_TIMEOUT;
          resume_next = S_HUNT;
          state_next = S_RESPOND;
        end
      end

      S_CHECK: begin
        state_next  = S_HUNT;
        resume_next = S_HUNT;
        if (accept) begin
          if (sync_seen) begin
            state_next  = S_ROUTE;
            resume_next = S_ROUTE;
          end else begin
            events.discards = 2'd1;
          end
        end

        if (check_status == ST_OK) begin
          events.accepted = 1'b1;
          store_write = keep;
          store_last = 1'b1;
          store_verdict = scan ? VERDICT_PASS : VERDICT_NONE;
          store_commit = 1'b1;
          release_now = scan;
        end else begin
          events.crc_error  = (check_status == ST_CRC_ERROR);
          events.seq_error  = (check_status == ST_SEQ_ERROR);
          events.duplicate  = (check_status == ST_DUPLICATE);
          events.addr_error = (check_status == ST_ADDR_ERROR);
          if (open) begin
            store_write = 1'b1;
            store_last = 1'b1;
            store_verdict = VERDICT_CRC;
            store_commit = 1'b1;
          end else if (keep) begin
            store_rollback = 1'b1;
            release_now = (words != ERROR_WORDS);
            release_amount = words - ERROR_WORDS;
          end
          // The error response goes straight to the queue when there is room. Its four words
          // were kept from the packet's reservation.
          respond_load = 1'b1;
          respond_next.status = check_status;
          if (error_full) begin
            state_next = S_RESPOND;
          end else begin
            respond_direct = 1'b1;
          end
        end
      end

      S_RESPOND: begin
        if (respond_now) begin
          state_next = resume;
        end
      end

      default: state_next = S_HUNT;
    endcase

    // Port reset flushes this port's whole path in step with the egress: partial and decided
    // packets that have not started to leave, error responses and reservations. Counters still
    // see every decision. A scan packet past its header checks gets an aborted tail, which leaves
    // only if its start already has.
    if (port_reset) begin
      unique case (state)
        S_ROUTE, S_COMMAND, S_RESERVE, S_PAYLOAD, S_CRC: events.reset_drop = 1'b1;
        S_HEADER: events.reset_drop = header_ok || (resume_next != S_HUNT);
        S_RESPOND: events.reset_drop = (resume != S_HUNT);
        default: ;
      endcase

      if (state != S_CHECK) begin
        store_write = 1'b0;
        store_last = 1'b0;
        store_commit = 1'b0;
        store_rollback = 1'b1;
        if (cut_through_started) begin
          store_rollback = 1'b0;
          store_write = 1'b1;
          store_last = 1'b1;
          store_verdict = VERDICT_ABORTED;
          store_commit = 1'b1;
        end
      end

      release_now = 1'b0;
      respond_load = 1'b0;
      respond_direct = 1'b0;
      header_load = 1'b0;
      reexamine = 1'b0;
      resume_next = S_HUNT;
      state_next = S_HUNT;
    end
  end

  // PACKET REGISTERS
  always_ff @(posedge clk) begin
    if (rst) begin
      state <= S_HUNT;
      resume <= S_HUNT;
      seed_init <= 1'b0;
      scan <= 1'b0;
      keep <= 1'b0;
      open <= 1'b0;
      words <= ERROR_WORDS;
      respond_reserve <= 1'b0;
      expected_seq <= '0;
      previous_valid <= 1'b0;
      idle_count <= '0;
    end else begin
      state <= state_next;
      resume <= resume_next;
      seed_init <= (state_next == S_COMMAND);

      // Header words
      if (accept && (state == S_ROUTE)) begin
        keep <= 1'b1;
        open <= 1'b0;
        scan <= 1'b0;
      end
      if (header_load) begin
        scan  <= scan_data;
        keep  <= !(scan_data && !(seq_ok && address_ok));
        words <= reserve_words;
      end

      // Cut-through start and tail
      if ((state == S_RESERVE) && reserve.grant && !port_reset) begin
        open <= scan && keep;
      end
      if (store_write && store_last) begin
        open <= 1'b0;
      end

      // Responses
      if (respond_load) begin
        respond_reserve <= respond_needs_reserve;
        if (respond_needs_reserve) begin
          words <= ERROR_WORDS;
        end
      end else if (((state == S_RESPOND) && reserve.grant) || port_reset) begin
        respond_reserve <= 1'b0;
      end

      // Sequence
      if (port_reset) begin
        expected_seq   <= '0;
        previous_valid <= 1'b0;
      end else if (events.accepted) begin
        expected_seq   <= expected_seq + 1'b1;
        previous_valid <= 1'b1;
      end

      // Idle gap
      if (!counting || accept) begin
        idle_count <= '0;
      end else if (idle && (idle_count != '1)) begin
        idle_count <= idle_count + 1'b1;
      end
    end
  end

  // Data registers carry no reset: each is loaded before the state that reads it.
  always_ff @(posedge clk) begin
    if (accept && (state == S_ROUTE)) begin
      route <= route_t'(word_in.data);
    end else if (reexamine) begin
      route <= route_t'(command);
    end
    if (accept && (state == S_COMMAND)) begin
      command <= command_t'(word_in.data);
    end
    if (accept && ((state == S_COMMAND) || (state == S_PAYLOAD))) begin
      crc <= crc_step;
    end else if (accept && (state == S_CRC)) begin
      crc <= crc_step ^ ~word_in.data;
    end
    if (accept && ((state == S_ROUTE) || (state == S_COMMAND) || (state == S_PAYLOAD))) begin
      staged <= word_in.data;
    end else if (reexamine) begin
      staged <= word_t'(command);
    end
    if (header_load) begin
      remaining <= command.length;
      seq_ok_held <= seq_ok;
      duplicate_held <= duplicate;
      address_ok_held <= address_ok;
    end else if (accept && (state == S_PAYLOAD)) begin
      remaining <= remaining - 1'b1;
    end
    if (respond_load) begin
      respond_error <= respond_next;
    end
  end

  // RESERVATIONS
  assign reserve.request = ((state == S_RESERVE) || ((state == S_RESPOND) && respond_reserve)) &&
      !port_reset;
  assign reserve.words = words;

  always_ff @(posedge clk) begin
    if (rst) begin
      release_valid <= 1'b0;
    end else begin
      release_valid <= release_now;
    end
  end

  always_ff @(posedge clk) begin
    if (release_now) begin
      release_words <= release_amount;
    end
  end

  assign reserve.release_valid = release_valid;
  assign reserve.release_words = release_words;

  // ERROR RESPONSES
  // Two responses wait here, the one being sent and one behind it. A port reset drops them,
  // except one whose route word has already gone, because the egress takes and drops the rest of
  // a response it has started.
  // A response that needs a reservation is queued in the clock of its grant.
  assign error_full = sending_valid && waiting_valid;
  assign respond_now = (!respond_reserve || reserve.grant) && !error_full;
  assign error_push = ((state == S_RESPOND) && respond_now) || respond_direct;
  assign error_in = (state == S_RESPOND) ? respond_error : respond_next;
  assign error_done = error_out.valid && error_out.ready && error_phase;

  always_ff @(posedge clk) begin
    if (rst) begin
      sending_valid <= 1'b0;
      waiting_valid <= 1'b0;
      error_phase   <= 1'b0;
    end else if (port_reset) begin
      sending_valid <= sending_valid && error_phase;
      waiting_valid <= 1'b0;
      error_phase   <= sending_valid && error_phase;
    end else begin
      if (error_out.valid && error_out.ready) begin
        error_phase <= !error_phase;
      end
      if (error_done || !sending_valid) begin
        sending_valid <= waiting_valid || error_push;
        waiting_valid <= waiting_valid && error_push;
      end else if (error_push) begin
        waiting_valid <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (error_done || !sending_valid) begin
      sending <= waiting_valid ? waiting : error_in;
      waiting <= error_in;
    end else if (error_push) begin
      waiting <= error_in;
    end
  end

  assign error_command = '{
          opcode: sending.opcode | RESPONSE_BIT,
          length: '0,
          seq: sending.seq,
          reserved: '0,
          status: sending.status
      };
  assign error_out.valid = sending_valid && !port_reset;
  assign error_out.flit = '{
          first: !error_phase,
          last: error_phase,
          port: PORT,
          epoch: '0,
          verdict: VERDICT_NONE,
          data: error_phase ? word_t'(error_command) : word_t'(ROOT_ROUTE)
      };

  // COUNTERS
  function automatic logic [COUNTER_BITS-1:0] saturate(logic [COUNTER_BITS-1:0] count,
                                                       logic [1:0] increment);
    logic [COUNTER_BITS:0] sum;
    sum = {1'b0, count} + (COUNTER_BITS + 1)'(increment);
    return sum[COUNTER_BITS] ? '1 : sum[COUNTER_BITS-1:0];
  endfunction

  always_ff @(posedge clk) begin
    if (rst) begin
      events_held <= '0;
      counters <= '0;
    end else begin
      events_held <= events;
      counters.accepted <= saturate(counters.accepted, {1'b0, events_held.accepted});
      counters.hunt_discards <= saturate(counters.hunt_discards, events_held.discards);
      counters.crc_errors <= saturate(counters.crc_errors, {1'b0, events_held.crc_error});
      counters.header_errors <= saturate(counters.header_errors, {1'b0, events_held.header_error});
      counters.seq_errors <= saturate(counters.seq_errors, {1'b0, events_held.seq_error});
      counters.duplicates <= saturate(counters.duplicates, {1'b0, events_held.duplicate});
      counters.addr_errors <= saturate(counters.addr_errors, {1'b0, events_held.addr_error});
      counters.timeouts <= saturate(counters.timeouts, {1'b0, events_held.timeout});
      counters.reset_drops <= saturate(counters.reset_drops, {1'b0, events_held.reset_drop});
    end
  end

endmodule
