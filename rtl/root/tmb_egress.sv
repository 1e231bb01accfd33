// Response buffers of the two test ports, with sync word, CRC and framer reservations.
module tmb_egress
  import tmb_pkg::*;
#(
    parameter  int BUFFER_WORDS   = 128,
    parameter  int TAP_FIFO_DEPTH = 8,
    localparam int COUNT_BITS     = $clog2(BUFFER_WORDS + 1),
    localparam int TAP_FIFO_BITS  = $clog2(TAP_FIFO_DEPTH) + 1,
    localparam int WAITING_BITS   = $clog2(BUFFER_WORDS + TAP_FIFO_DEPTH + 2)
) (
    input logic                       clk,
    input logic                       rst,
    input logic                       tap_reset,
    input logic [1:0][EPOCH_BITS-1:0] port_epoch,
    input logic                       tap_epoch_wait,

    // RESPONSE SOURCES
    tmb_stream_if.sink merge_response,
    tmb_stream_if.sink root_response,
    tmb_stream_if.sink parallel_error,
    tmb_stream_if.sink tap_error,

    // RESERVATIONS
    tmb_reserve_if.egress parallel_reserve,
    tmb_reserve_if.egress tap_reserve,

    // TEST PORTS
    tmb_word_if.source parallel_out,
    tmb_word_if.source tap_out,
    output logic tap_out_last,

    // TAP CROSSING
    input logic [TAP_FIFO_BITS-1:0] tap_fifo_words,
    input logic [TAP_FIFO_BITS-1:0] tap_fifo_answers,

    // TAP RESPONSES RETIRED
    output logic   tap_retire_valid,
    output epoch_t tap_retire_epoch,

    // STATUS
    output logic [1:0][COUNTER_BITS-1:0] stale_drops,
    output logic [WAITING_BITS-1:0] tap_words_waiting
);

  localparam int SOURCES = 4;
  localparam int SOURCE_BITS = 2;
  localparam logic [SOURCE_BITS-1:0] SOURCE_MERGE = 2'd0;
  localparam logic [SOURCE_BITS-1:0] SOURCE_ROOT = 2'd1;
  localparam logic [SOURCE_BITS-1:0] SOURCE_PARALLEL = 2'd2;
  localparam logic [SOURCE_BITS-1:0] SOURCE_TAP = 2'd3;
  localparam int PORTS = 2;
  localparam int RESERVE_BITS = COUNT_BITS + 1;
  localparam int SIZE_BITS = 7;
  localparam int RESPONSE_OVERHEAD = 4;  // sync, route, command and CRC words
  localparam int DROP_BITS = COUNT_BITS + 1;

  typedef enum logic [1:0] {
    WRITE_IDLE,
    WRITE_BODY,
    WRITE_CRC,
    WRITE_DROP
  } write_state_e;

  // SOURCES
  logic [SOURCES-1:0] source_valid;
  logic [SOURCES-1:0] source_ready;
  flit_t [SOURCES-1:0] source_flit;
  logic [PORTS-1:0][SOURCES-1:0] source_take;

  assign source_valid[SOURCE_MERGE] = merge_response.valid;
  assign source_valid[SOURCE_ROOT] = root_response.valid;
  assign source_valid[SOURCE_PARALLEL] = parallel_error.valid;
  assign source_valid[SOURCE_TAP] = tap_error.valid;
  assign source_flit[SOURCE_MERGE] = merge_response.flit;
  assign source_flit[SOURCE_ROOT] = root_response.flit;
  assign source_flit[SOURCE_PARALLEL] = parallel_error.flit;
  assign source_flit[SOURCE_TAP] = tap_error.flit;
  assign source_ready = source_take[0] | source_take[1];
  assign merge_response.ready = source_ready[SOURCE_MERGE];
  assign root_response.ready = source_ready[SOURCE_ROOT];
  assign parallel_error.ready = source_ready[SOURCE_PARALLEL];
  assign tap_error.ready = source_ready[SOURCE_TAP];

  // PORT SIDE
  logic [PORTS-1:0] port_flush;
  logic [PORTS-1:0] reserve_request;
  logic [PORTS-1:0][SIZE_BITS-1:0] reserve_words;
  logic [PORTS-1:0] reserve_grant;
  logic [PORTS-1:0] release_valid;
  logic [PORTS-1:0][SIZE_BITS-1:0] release_words;
  logic [PORTS-1:0] out_valid;
  logic [PORTS-1:0] out_ready;
  word_t [PORTS-1:0] out_data;

  assign port_flush[PORT_PARALLEL] = 1'b0;
  assign port_flush[PORT_TAP] = tap_reset;

  // While the TAP port waits for an earlier session's responses that carry its current epoch, it
  // has no packet of its own on the way, so every ring or root response for it is stale
  logic [PORTS-1:0] port_wait;

  assign port_wait[PORT_PARALLEL] = 1'b0;
  assign port_wait[PORT_TAP] = tap_epoch_wait;

  assign reserve_request = {tap_reserve.request, parallel_reserve.request};
  assign reserve_words = {tap_reserve.words, parallel_reserve.words};
  assign release_valid = {tap_reserve.release_valid, parallel_reserve.release_valid};
  assign release_words = {tap_reserve.release_words, parallel_reserve.release_words};
  assign parallel_reserve.grant = reserve_grant[PORT_PARALLEL];
  assign tap_reserve.grant = reserve_grant[PORT_TAP];

  assign parallel_out.valid = out_valid[PORT_PARALLEL];
  assign parallel_out.data = out_data[PORT_PARALLEL];
  assign tap_out.valid = out_valid[PORT_TAP];
  assign tap_out.data = out_data[PORT_TAP];
  assign out_ready = {tap_out.ready, parallel_out.ready};

  // Per-port writer and buffer signals
  write_state_e state[PORTS];
  logic [PORTS-1:0] fifo_push;
  word_t [PORTS-1:0] fifo_push_data;
  logic [PORTS-1:0] fifo_full;
  logic [PORTS-1:0][COUNT_BITS-1:0] fifo_count;
  logic [PORTS-1:0] start_write;
  logic [PORTS-1:0] start_drop;
  logic [PORTS-1:0] queue_release;
  logic [PORTS-1:0][RESERVE_BITS-1:0] release_size;
  logic [PORTS-1:0][RESERVE_BITS-1:0] reserved;
  logic [PORTS-1:0][RESERVE_BITS-1:0] reserved_up;
  logic [PORTS-1:0][RESERVE_BITS-1:0] reserved_down;

  for (genvar p = 0; p < PORTS; p++) begin : g_port

    // SOURCE ARBITRATION
    logic [SOURCE_BITS-1:0] source;
    logic [SOURCE_BITS-1:0] last_source;
    logic [SOURCES-1:0] candidate;
    logic [SOURCE_BITS-1:0] pick;
    logic pick_valid;
    logic pick_stale;
    logic flit_valid;

    // Field views of whole words, of which only a few fields are read
    /* verilator lint_off UNUSEDSIGNAL */
    flit_t flit;
    command_t flit_command;
    opcode_info_t flit_info;
    /* verilator lint_on UNUSEDSIGNAL */

    always_comb begin
      for (int s = 0; s < SOURCES; s++) begin
        candidate[s] = source_valid[s] && source_flit[s].first && (source_flit[s].port == p);
      end
    end

    // Round robin from the source after the last one served
    always_comb begin
      logic [SOURCE_BITS-1:0] index;
      pick = '0;
      pick_valid = 1'b0;
      for (int i = SOURCES; i >= 1; i--) begin
        index = last_source + SOURCE_BITS'(i);
        if (candidate[index]) begin
          pick = index;
          pick_valid = 1'b1;
        end
      end
    end

    // A framer's own error responses belong to its current session, because a port reset empties
    // the framer, so only ring and root responses are checked against the epoch and the wait.
    assign pick_stale = ((source_flit[pick].epoch != port_epoch[p]) || port_wait[p])
        && (pick != SOURCE_PARALLEL) && (pick != SOURCE_TAP);
    assign flit = source_flit[source];
    assign flit_valid = source_valid[source];

    // WRITER
    logic fifo_pop;
    word_t fifo_pop_data;
    logic fifo_empty;
    logic take;
    logic command_next;
    logic framer_withdraws;
    logic [31:0] crc;
    logic [31:0] crc_next;
    word_t crc_word;  // body word still to be folded into crc
    logic crc_pending;
    word_t crc_result;
    logic [RESERVE_BITS-1:0] command_size;

    assign flit_command = command_t'(flit.data);
    assign flit_info = opcode_info(flit_command.opcode & ~RESPONSE_BIT);

    always_comb begin
      // A framer keeps only four words of a reservation for its own error response and returns
      // the rest when it decides the error.
      if ((source == SOURCE_PARALLEL) || (source == SOURCE_TAP)
          || (flit_command.status == ST_HEADER_ERROR)) begin
        command_size = RESERVE_BITS'(RESPONSE_OVERHEAD);
      end else begin
        command_size = RESERVE_BITS'(flit_info.max_response) + RESERVE_BITS'(RESPONSE_OVERHEAD);
      end
    end

    always_comb begin
      fifo_push[p] = 1'b0;
      fifo_push_data[p] = SYNC_WORD;
      take = 1'b0;
      start_write[p] = 1'b0;
      start_drop[p] = 1'b0;
      queue_release[p] = 1'b0;
      if (!port_flush[p]) begin
        unique case (state[p])
          WRITE_IDLE: begin
            if (pick_valid && pick_stale) begin
              start_drop[p] = 1'b1;
            end else if (pick_valid && !fifo_full[p]) begin
              start_write[p] = 1'b1;
              fifo_push[p]   = 1'b1;
            end
          end
          WRITE_BODY: begin
            fifo_push_data[p] = flit.data;
            if (flit_valid && !fifo_full[p]) begin
              fifo_push[p] = 1'b1;
              take = 1'b1;
            end
          end
          WRITE_CRC: begin
            fifo_push_data[p] = crc_result;
            if (!crc_pending && !fifo_full[p]) begin
              fifo_push[p] = 1'b1;
              queue_release[p] = 1'b1;
            end
          end
          default: begin
            take = flit_valid;
          end
        endcase
      end
    end

    // A framer error response is a route word and a command word, so before the command word is
    // next no word of it has been taken
    assign framer_withdraws = (source == SOURCE_TAP) && !command_next;

    always_comb begin
      source_take[p] = '0;
      source_take[p][source] = take;
    end

    always_ff @(posedge clk) begin
      if (rst) begin
        state[p] <= WRITE_IDLE;
        source <= '0;
        last_source <= '0;
        command_next <= 1'b0;
      end else if (port_flush[p]) begin
        // A flush cuts off the packet being written. Its remaining flits are consumed unwritten,
        // except those of a TAP framer error response whose route word has not been taken: the
        // framer drops that response whole at the flush.
        if (state[p] == WRITE_BODY) begin
          state[p] <= framer_withdraws ? WRITE_IDLE : WRITE_DROP;
        end else if (state[p] == WRITE_CRC) begin
          state[p] <= WRITE_IDLE;
        end
      end else begin
        unique case (state[p])
          WRITE_IDLE: begin
            if (start_write[p] || start_drop[p]) begin
              source <= pick;
              last_source <= pick;
            end
            if (start_write[p]) begin
              state[p] <= WRITE_BODY;
              command_next <= 1'b0;
            end else if (start_drop[p]) begin
              state[p] <= WRITE_DROP;
            end
          end
          WRITE_BODY: begin
            if (take) begin
              command_next <= flit.first;
              if (flit.last) begin
                state[p] <= WRITE_CRC;
              end
            end
          end
          WRITE_CRC: begin
            if (queue_release[p]) begin
              state[p] <= WRITE_IDLE;
            end
          end
          default: begin
            if (take && flit.last) begin
              state[p] <= WRITE_IDLE;
            end
          end
        endcase
      end
    end

    // CRC
    // Each body word is folded in one clock after it is taken, so the source select and flush stay
    // off the CRC logic. The CRC word is registered once more and written in the clock after the last
    // fold, so the buffer's write data never passes through the fold.
    assign crc_next = crc_pending ? tmb_crc_pkg::crc32_word(crc, crc_word) : crc;

    always_ff @(posedge clk) begin
      if (rst) begin
        crc_pending <= 1'b0;
      end else begin
        crc_pending <= (state[p] == WRITE_BODY) && take;
      end
    end

    always_ff @(posedge clk) begin
      crc_word   <= flit.data;
      crc_result <= ~crc_next;
      if (start_write[p]) begin
        crc <= tmb_crc_pkg::CRC_INIT;
      end else begin
        crc <= crc_next;
      end
      if (state[p] == WRITE_BODY && take && command_next) begin
        release_size[p] <= command_size;
      end
    end

    // STALE RESPONSES
    // A response picked stale counts at its pick, and the responses cut off by a flush count in
    // the clock after it
    logic [ DROP_BITS-1:0] flush_drops;
    logic [COUNTER_BITS:0] stale_sum;

    assign stale_sum = (COUNTER_BITS + 1)'(stale_drops[p]) + (COUNTER_BITS + 1)'(flush_drops)
        + (COUNTER_BITS + 1)'(start_drop[p]);

    always_ff @(posedge clk) begin
      if (rst) begin
        stale_drops[p] <= '0;
      end else if (stale_sum[COUNTER_BITS]) begin
        stale_drops[p] <= '1;
      end else begin
        stale_drops[p] <= stale_sum[COUNTER_BITS-1:0];
      end
    end

    // BUFFER
    // The TAP buffer keeps a last-word flag beside each word, so that a flush can count the
    // responses it cuts off
    localparam int ENTRY_BITS = (p == PORT_TAP) ? WORD_BITS + 1 : WORD_BITS;
    logic [ENTRY_BITS-1:0] push_entry;
    logic [ENTRY_BITS-1:0] pop_entry;

    assign push_entry = ENTRY_BITS'({queue_release[p], fifo_push_data[p]});
    assign fifo_pop_data = pop_entry[WORD_BITS-1:0];

    tmb_fifo #(
        .WIDTH(ENTRY_BITS),
        .DEPTH(BUFFER_WORDS)
    ) buffer (
        .clk      (clk),
        .rst      (rst),
        .flush    (port_flush[p]),
        .push     (fifo_push[p]),
        .push_data(push_entry),
        .full     (fifo_full[p]),
        .pop      (fifo_pop),
        .pop_data (pop_entry),
        .empty    (fifo_empty),
        .count    (fifo_count[p])
    );

    assign fifo_pop = !fifo_empty && (!out_valid[p] || out_ready[p]);

    always_ff @(posedge clk) begin
      if (rst || port_flush[p]) begin
        out_valid[p] <= 1'b0;
      end else if (fifo_pop) begin
        out_valid[p] <= 1'b1;
      end else if (out_ready[p]) begin
        out_valid[p] <= 1'b0;
      end
    end

    always_ff @(posedge clk) begin
      if (fifo_pop) begin
        out_data[p] <= fifo_pop_data;
      end
    end

    // RESERVATIONS
    // A response's reservation is returned only after its CRC word is written, so words
    // already in the buffer are counted twice for a few cycles and never too few.
    logic [RESERVE_BITS:0] committed;

    assign committed = (RESERVE_BITS + 1)'(fifo_count[p]) + (RESERVE_BITS + 1)'(reserved[p])
        + (RESERVE_BITS + 1)'(reserve_words[p]);
    assign reserve_grant[p] = reserve_request[p] && !port_flush[p]
        && (committed <= (RESERVE_BITS + 1)'(BUFFER_WORDS));
    assign reserved_up[p] = reserve_grant[p] ? RESERVE_BITS'(reserve_words[p]) : '0;
    assign reserved_down[p] = (release_valid[p] ? RESERVE_BITS'(release_words[p]) : '0)
        + (queue_release[p] ? release_size[p] : '0);

    always_ff @(posedge clk) begin
      if (rst || port_flush[p]) begin
        reserved[p] <= '0;
      end else begin
        reserved[p] <= reserved[p] + reserved_up[p] - reserved_down[p];
      end
    end

    // TAP RESPONSES
    if (p == PORT_TAP) begin : g_tap
      logic out_last;
      logic [COUNT_BITS-1:0] open_answers;  // started, last word not yet in the crossing

      always_ff @(posedge clk) begin
        if (rst || port_flush[p]) begin
          out_last <= 1'b0;
        end else if (fifo_pop) begin
          out_last <= pop_entry[WORD_BITS];
        end
      end

      assign tap_out_last = out_last;

      always_ff @(posedge clk) begin
        if (rst || port_flush[p]) begin
          open_answers <= '0;
        end else begin
          open_answers <= open_answers + COUNT_BITS'(start_write[p])
              - COUNT_BITS'(out_valid[p] && out_ready[p] && out_last);
        end
      end

      // Every ring or root response picked, written or dropped, is retired from the count of
      // responses owed to its epoch
      always_ff @(posedge clk) begin
        if (rst) begin
          tap_retire_valid <= 1'b0;
        end else begin
          tap_retire_valid <= (start_write[p] || start_drop[p])
              && (pick != SOURCE_PARALLEL) && (pick != SOURCE_TAP);
        end
      end

      always_ff @(posedge clk) begin
        tap_retire_epoch <= source_flit[pick].epoch;
      end

      // Every response with a word still held here or in the crossing is cut off by the flush,
      // the one being written included
      always_ff @(posedge clk) begin
        if (rst || !port_flush[p]) begin
          flush_drops <= '0;
        end else begin
          flush_drops <= DROP_BITS'(open_answers) + DROP_BITS'(tap_fifo_answers);
        end
      end

      // Words waiting for the TAP, up to the host's fetch
      always_ff @(posedge clk) begin
        if (rst) begin
          tap_words_waiting <= '0;
        end else begin
          tap_words_waiting <= WAITING_BITS'(fifo_count[p]) + WAITING_BITS'(out_valid[p])
              + WAITING_BITS'(tap_fifo_words);
        end
      end
    end else begin : g_parallel
      // Only the TAP port is ever flushed
      assign flush_drops = '0;
    end

  end

endmodule
