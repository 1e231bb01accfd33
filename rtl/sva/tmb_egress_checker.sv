// Handshake and reservation properties of tmb_egress.
module tmb_egress_checker
  import tmb_pkg::*;
#(
    parameter int BUFFER_WORDS = 128,
    parameter int TAP_FIFO_DEPTH = 8,
    localparam int COUNT_BITS = $clog2(BUFFER_WORDS + 1),
    localparam int TAP_FIFO_BITS = $clog2(TAP_FIFO_DEPTH) + 1,
    localparam int WAITING_BITS = $clog2(BUFFER_WORDS + TAP_FIFO_DEPTH + 2),
    localparam int RESERVE_BITS = COUNT_BITS + 1,
    localparam int SOURCES = 4,
    localparam int SOURCE_BITS = $clog2(SOURCES),
    localparam int PORTS = 2,
    localparam int SIZE_BITS = 7
) (
    input logic                                        clk,
    input logic                                        rst,
    input logic                                        tap_reset,
    input logic  [      SOURCES-1:0]                   source_valid,
    input logic  [      SOURCES-1:0]                   source_ready,
    input flit_t [      SOURCES-1:0]                   source_flit,
    input logic  [        PORTS-1:0]                   port_flush,
    input logic  [        PORTS-1:0]                   reserve_request,
    input logic  [        PORTS-1:0][   SIZE_BITS-1:0] reserve_words,
    input logic  [        PORTS-1:0]                   reserve_grant,
    input logic  [        PORTS-1:0]                   release_valid,
    input logic  [        PORTS-1:0][   SIZE_BITS-1:0] release_words,
    input logic  [        PORTS-1:0]                   out_valid,
    input logic  [        PORTS-1:0]                   out_ready,
    input word_t [        PORTS-1:0]                   out_data,
    input logic  [        PORTS-1:0]                   fifo_push,
    input word_t [        PORTS-1:0]                   fifo_push_data,
    input logic  [        PORTS-1:0]                   fifo_full,
    input logic  [        PORTS-1:0][  COUNT_BITS-1:0] fifo_count,
    input logic  [        PORTS-1:0]                   start_write,
    input logic  [        PORTS-1:0]                   start_drop,
    input logic  [        PORTS-1:0]                   writing,
    input logic  [        PORTS-1:0]                   dropping,
    input logic  [        PORTS-1:0][ SOURCE_BITS-1:0] write_source,
    input logic  [        PORTS-1:0]                   queue_release,
    input logic  [        PORTS-1:0][RESERVE_BITS-1:0] release_size,
    input logic  [        PORTS-1:0][RESERVE_BITS-1:0] reserved,
    input logic  [        PORTS-1:0][RESERVE_BITS-1:0] reserved_up,
    input logic  [        PORTS-1:0][RESERVE_BITS-1:0] reserved_down,
    input logic                                        tap_out_last,
    input logic  [TAP_FIFO_BITS-1:0]                   tap_fifo_words,
    input logic  [TAP_FIFO_BITS-1:0]                   tap_fifo_answers,
    input logic  [        PORTS-1:0][COUNTER_BITS-1:0] stale_drops,
    input logic  [ WAITING_BITS-1:0]                   tap_words_waiting
);

  // SOURCE HANDSHAKES
  logic [SOURCES-1:0] source_open;  // first flit taken, last flit not yet

  for (genvar s = 0; s < SOURCES; s++) begin : g_source
    logic flush;
    logic open;

    // The TAP framer may withdraw its error response in the clock its port is reset.
    assign flush = (s == SOURCES - 1) && tap_reset;

    assert property (@(posedge clk) disable iff (rst)
        source_valid[s] && !source_ready[s] && !flush |=> flush || source_valid[s]
        && $stable(
        source_flit[s]
    ))
    else $error("tmb_egress: source %0d dropped or changed a waiting flit", s);

    always_ff @(posedge clk) begin
      if (rst) begin
        open <= 1'b0;
      end else if (source_valid[s] && source_ready[s]) begin
        open <= !source_flit[s].last;
      end
    end

    assert property (@(posedge clk) disable iff (rst)
        source_valid[s] && source_ready[s] |-> (source_flit[s].first == !open)
        && !(source_flit[s].first && source_flit[s].last))
    else $error("tmb_egress: source %0d broke packet framing", s);

    assign source_open[s] = open;
  end

  assert property (@(posedge clk) disable iff (rst)
      source_valid[2] |-> source_flit[2].port == PORT_PARALLEL)
  else $error("tmb_egress: parallel framer response tagged for the TAP");

  assert property (@(posedge clk) disable iff (rst)
      source_valid[3] |-> source_flit[3].port == PORT_TAP)
  else $error("tmb_egress: TAP framer response tagged for the parallel port");

  for (genvar p = 0; p < PORTS; p++) begin : g_port

    // OUTPUT STREAM
    assert property (@(posedge clk) disable iff (rst)
        out_valid[p] && !out_ready[p] && !port_flush[p] |=> port_flush[p] || out_valid[p]
        && $stable(
        out_data[p]
    ))
    else $error("tmb_egress: port %0d output word dropped or changed while waiting", p);

    // RESERVATION REQUESTS
    // The framer drops its request in the clock the port reset reaches both, so a flush in the
    // following clock ends the hold as well
    assert property (@(posedge clk) disable iff (rst)
        reserve_request[p] && !reserve_grant[p] && !port_flush[p] |=> port_flush[p] || reserve_request[p]
        && $stable(
        reserve_words[p]
    ))
    else $error("tmb_egress: port %0d reservation request withdrawn before its grant", p);

    assert property (@(posedge clk) disable iff (rst)
        release_valid[p] && !port_flush[p] |-> RESERVE_BITS'(release_words[p]) <= reserved[p])
    else $error("tmb_egress: port %0d framer released more than it reserved", p);

    // RESERVATION COUNT
    assert property (@(posedge clk) disable iff (rst) reserved[p] <= RESERVE_BITS'(BUFFER_WORDS))
    else $error("tmb_egress: port %0d reservations above the buffer size", p);

    assert property (@(posedge clk) disable iff (rst)
        !port_flush[p] |-> (RESERVE_BITS + 1)'(reserved_down[p])
        <= (RESERVE_BITS + 1)'(reserved[p]) + (RESERVE_BITS + 1)'(reserved_up[p]))
    else $error("tmb_egress: port %0d reservation count below zero", p);

    // RESPONSE SIZE
    // Words of the response being written, from its sync word on
    logic open;
    logic [RESERVE_BITS:0] written;

    always_ff @(posedge clk) begin
      if (rst || port_flush[p]) begin
        open <= 1'b0;
        written <= '0;
      end else if (start_write[p]) begin
        open <= 1'b1;
        written <= (RESERVE_BITS + 1)'(1);
      end else if (queue_release[p]) begin
        open <= 1'b0;
        written <= '0;
      end else if (fifo_push[p]) begin
        written <= written + 1'b1;
      end
    end

    assert property (@(posedge clk) disable iff (rst)
        queue_release[p] |-> written + 1'b1 <= (RESERVE_BITS + 1)'(release_size[p]))
    else $error("tmb_egress: port %0d response longer than its reservation", p);

    assert property (@(posedge clk) disable iff (rst)
        queue_release[p] |-> release_size[p] <= reserved[p])
    else $error("tmb_egress: port %0d response queued without a reservation", p);

    assert property (@(posedge clk) disable iff (rst)
        !port_flush[p] |-> (RESERVE_BITS + 1)'(fifo_count[p]) + (RESERVE_BITS + 1)'(reserved[p]) - written
        <= (RESERVE_BITS + 1)'(BUFFER_WORDS))
    else $error("tmb_egress: port %0d buffer and reservations exceed its size", p);

    assert property (@(posedge clk) disable iff (rst) open |-> !fifo_full[p])
    else $error("tmb_egress: port %0d response stalled on a full buffer", p);

    // CRC WORD
    // Folded from the words as they are written, so a CRC word written before its last body word
    // is folded does not match
    logic [31:0] written_crc;

    always_ff @(posedge clk) begin
      if (start_write[p]) begin
        written_crc <= tmb_crc_pkg::CRC_INIT;
      end else if (open && fifo_push[p] && !queue_release[p]) begin
        written_crc <= tmb_crc_pkg::crc32_word(written_crc, fifo_push_data[p]);
      end
    end

    assert property (@(posedge clk) disable iff (rst)
        open && queue_release[p] |-> fifo_push_data[p] == ~written_crc)
    else $error("tmb_egress: port %0d CRC word does not match the words written", p);

    // WRITER SOURCE
    // The writer may take a first flit only from the response it picked, while that response is
    // still offered. The TAP framer withdraws a response at a flush unless its route word is gone,
    // so a flush ends the offer of a picked framer response.
    logic take_first;
    logic offered;

    always_comb begin
      take_first = 1'b0;
      for (int s = 0; s < SOURCES; s++) begin
        take_first |= source_valid[s] && source_ready[s] && source_flit[s].first
            && (source_flit[s].port == p);
      end
    end

    always_ff @(posedge clk) begin
      if (rst) begin
        offered <= 1'b0;
      end else if (start_write[p] || start_drop[p]) begin
        offered <= 1'b1;
      end else if (take_first || !source_valid[write_source[p]]
          || (port_flush[p] && (write_source[p] == SOURCE_BITS'(SOURCES - 1)))) begin
        offered <= 1'b0;
      end
    end

    assert property (@(posedge clk) disable iff (rst) take_first |-> offered)
    else $error("tmb_egress: port %0d writer took the first flit of a response it did not pick", p);

    assert property (@(posedge clk) disable iff (rst)
        writing[p] || dropping[p] |-> source_open[write_source[p]] || offered)
    else
      $error(
          "tmb_egress: port %0d writer waits on source %0d, which has no response in progress",
          p,
          write_source[p]
      );

    // COVERAGE
    cover property (@(posedge clk) disable iff (rst) reserve_request[p] && !reserve_grant[p]);
    cover property (@(posedge clk) disable iff (rst) out_valid[p] && !out_ready[p]);
  end

  // TAP RESPONSE FRAMING
  // The checker finds the last word of each TAP response from the length in its command word, as
  // the words leave for the crossing, and checks the egress's last-word flag against it
  localparam int TAP = 1;
  localparam int DROP_BITS = COUNT_BITS + 1;

  logic tap_handshake;
  logic tap_last;
  logic [RESERVE_BITS:0] tap_position;
  logic [RESERVE_BITS:0] tap_length;
  logic [COUNT_BITS:0] tap_open;  // responses started, last word not yet in the crossing

  // Field view of a whole word, of which only the length is read
  /* verilator lint_off UNUSEDSIGNAL */
  command_t tap_command;
  /* verilator lint_on UNUSEDSIGNAL */

  assign tap_command = command_t'(out_data[TAP]);

  assign tap_handshake = out_valid[TAP] && out_ready[TAP];
  assign tap_last = (tap_position > (RESERVE_BITS + 1)'(2))
      && (tap_position == tap_length + (RESERVE_BITS + 1)'(3));

  always_ff @(posedge clk) begin
    if (rst || port_flush[TAP]) begin
      tap_position <= '0;
      tap_length   <= '0;
    end else if (tap_handshake) begin
      tap_position <= tap_last ? '0 : tap_position + 1'b1;
      if (tap_position == (RESERVE_BITS + 1)'(2)) begin
        tap_length <= (RESERVE_BITS + 1)'(tap_command.length);
      end
    end
  end

  assert property (@(posedge clk) disable iff (rst) tap_handshake |-> tap_out_last == tap_last)
  else $error("tmb_egress: TAP last-word flag disagrees with the response length");

  always_ff @(posedge clk) begin
    if (rst || port_flush[TAP]) begin
      tap_open <= '0;
    end else begin
      tap_open <= tap_open + (COUNT_BITS + 1)'(start_write[TAP])
          - (COUNT_BITS + 1)'(tap_handshake && tap_last);
    end
  end

  // Four words is the shortest response, and at most one response is partly written
  assert property (@(posedge clk) disable iff (rst)
      tap_open <= (COUNT_BITS + 1)'(BUFFER_WORDS / 4 + 2))
  else $error("tmb_egress: more TAP responses open than the buffer can hold");

  // WAITING WORDS
  // Checked against the parts of the clock before, from the second clock after a reset
  logic [WAITING_BITS-1:0] parts_last;
  logic [1:0] running;

  always_ff @(posedge clk) begin
    if (rst) begin
      parts_last <= '0;
      running <= '0;
    end else begin
      parts_last <= WAITING_BITS'(fifo_count[TAP]) + WAITING_BITS'(out_valid[TAP])
          + WAITING_BITS'(tap_fifo_words);
      running <= {running[0], 1'b1};
    end
  end

  assert property (@(posedge clk) disable iff (rst)
      tap_fifo_answers <= tap_fifo_words || tap_fifo_words == '0)
  else $error("tmb_egress: crossing reports more responses than words");

  assert property (@(posedge clk) disable iff (rst || !running[0]) tap_words_waiting == parts_last)
  else $error("tmb_egress: TAP words waiting leave out buffer, output or crossing words");

  assert property (@(posedge clk) disable iff (rst)
      tap_words_waiting <= WAITING_BITS'(BUFFER_WORDS + 1 + TAP_FIFO_DEPTH))
  else $error("tmb_egress: more TAP words waiting than buffer, output and crossing hold");

  // STALE DROPS
  // A flush cuts off every response open at the egress and every one whose last word the crossing
  // holds, and they count two clocks after the flush. A stale pick counts in the clock after it.
  logic [DROP_BITS-1:0] cut_off;
  logic [DROP_BITS-1:0] cut_off_1;
  logic [DROP_BITS-1:0] cut_off_2;
  logic [PORTS-1:0] picked_stale;
  logic [PORTS-1:0][COUNTER_BITS-1:0] stale_last;

  assign cut_off = port_flush[TAP] ? DROP_BITS'(tap_open) + DROP_BITS'(tap_fifo_answers) : '0;

  always_ff @(posedge clk) begin
    if (rst) begin
      cut_off_1 <= '0;
      cut_off_2 <= '0;
      picked_stale <= '0;
      stale_last <= '0;
    end else begin
      cut_off_1 <= cut_off;
      cut_off_2 <= cut_off_1;
      picked_stale <= start_drop;
      stale_last <= stale_drops;
    end
  end

  for (genvar p = 0; p < PORTS; p++) begin : g_stale
    localparam int SUM_BITS = COUNTER_BITS + DROP_BITS + 1;
    logic [SUM_BITS-1:0] expected;
    logic [COUNTER_BITS-1:0] expected_saturated;

    assign expected = SUM_BITS'(stale_last[p]) + SUM_BITS'(picked_stale[p])
        + ((p == TAP) ? SUM_BITS'(cut_off_2) : '0);
    assign expected_saturated = (expected > SUM_BITS'({COUNTER_BITS{1'b1}})) ?
        {COUNTER_BITS{1'b1}} : COUNTER_BITS'(expected);

    assert property (@(posedge clk) disable iff (rst || !running[1])
        stale_drops[p] == expected_saturated)
    else $error("tmb_egress: port %0d stale_drops did not rise by the responses dropped", p);
  end

  cover property (@(posedge clk) disable iff (rst) port_flush[TAP] && tap_open != '0);
  cover property (@(posedge clk) disable iff (rst) port_flush[TAP] && tap_fifo_answers != '0);

endmodule

bind tmb_egress tmb_egress_checker #(
    .BUFFER_WORDS  (BUFFER_WORDS),
    .TAP_FIFO_DEPTH(TAP_FIFO_DEPTH)
) egress_checker (
    .clk              (clk),
    .rst              (rst),
    .tap_reset        (tap_reset),
    .source_valid     (source_valid),
    .source_ready     (source_ready),
    .source_flit      (source_flit),
    .port_flush       (port_flush),
    .reserve_request  (reserve_request),
    .reserve_words    (reserve_words),
    .reserve_grant    (reserve_grant),
    .release_valid    (release_valid),
    .release_words    (release_words),
    .out_valid        (out_valid),
    .out_ready        (out_ready),
    .out_data         (out_data),
    .fifo_push        (fifo_push),
    .fifo_push_data   (fifo_push_data),
    .fifo_full        (fifo_full),
    .fifo_count       (fifo_count),
    .start_write      (start_write),
    .start_drop       (start_drop),
    .writing          ({state[1] == WRITE_BODY, state[0] == WRITE_BODY}),
    .dropping         ({state[1] == WRITE_DROP, state[0] == WRITE_DROP}),
    .write_source     ({g_port[1].source, g_port[0].source}),
    .queue_release    (queue_release),
    .release_size     (release_size),
    .reserved         (reserved),
    .reserved_up      (reserved_up),
    .reserved_down    (reserved_down),
    .tap_out_last     (tap_out_last),
    .tap_fifo_words   (tap_fifo_words),
    .tap_fifo_answers (tap_fifo_answers),
    .stale_drops      (stale_drops),
    .tap_words_waiting(tap_words_waiting)
);
