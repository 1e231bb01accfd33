// Pointer, handshake and clearing properties of tmb_async_fifo, checked on each side's clock.

// Checkers read only the fields they check, so unused bits are waived for the whole module.
/* verilator lint_off UNUSEDSIGNAL */
module tmb_async_fifo_checker #(
    parameter int WIDTH = 32,
    parameter int DEPTH = 8,
    localparam int POINTER_BITS = $clog2(DEPTH) + 1,
    localparam int CROSSING_BITS = POINTER_BITS + 3
) (
    input logic                     write_clk,
    input logic                     write_clear,
    input logic [              2:0] write_state,
    input logic [CROSSING_BITS-1:0] write_out,
    input logic [CROSSING_BITS-1:0] read_seen,
    input logic [ POINTER_BITS-1:0] write_pointer,
    input logic                     write_push,
    input logic [        WIDTH-1:0] write_data,
    input logic                     write_zero,
    input logic                     write_full,
    input logic                     write_open,
    input logic                     write_respond,
    input logic [ POINTER_BITS-1:0] write_count,
    input logic                     read_clk,
    input logic                     read_clear,
    input logic [              2:0] read_state,
    input logic [CROSSING_BITS-1:0] read_out,
    input logic [CROSSING_BITS-1:0] write_seen,
    input logic [ POINTER_BITS-1:0] read_pointer,
    input logic                     read_pop,
    input logic                     read_zero,
    input logic                     read_empty,
    input logic                     read_open,
    input logic                     read_respond,
    input logic                     read_valid,
    input logic                     read_ready,
    input logic [        WIDTH-1:0] read_data
);

  localparam logic [2:0] SIDE_START = 3'd0;
  localparam logic [2:0] SIDE_RAISE = 3'd1;
  localparam logic [2:0] SIDE_RAISE_AGAIN = 3'd3;
  localparam logic [2:0] SIDE_LOWER_AGAIN = 3'd4;
  localparam logic [2:0] SIDE_RUN = 3'd5;
  localparam int REQUEST = POINTER_BITS + 2;
  localparam int ACKNOWLEDGE = POINTER_BITS + 1;
  localparam int DOWN = POINTER_BITS;

  function automatic logic [POINTER_BITS-1:0] to_binary(logic [POINTER_BITS-1:0] gray);
    logic [POINTER_BITS-1:0] binary;
    binary[POINTER_BITS-1] = gray[POINTER_BITS-1];
    for (int i = POINTER_BITS - 2; i >= 0; i--) begin
      binary[i] = binary[i+1] ^ gray[i];
    end
    return binary;
  endfunction

  function automatic logic [POINTER_BITS-1:0] to_gray(logic [POINTER_BITS-1:0] binary);
    return binary ^ (binary >> 1);
  endfunction

  // WRITE SIDE
  assert property (@(posedge write_clk) disable iff (write_clear) write_push |-> !write_full)
  else $error("tmb_async_fifo: push while full");

  assert property (@(posedge write_clk) disable iff (write_clear)
      write_open |-> (POINTER_BITS'(write_pointer - to_binary(
      read_seen[POINTER_BITS-1:0]
  )) <= POINTER_BITS'(DEPTH)))
  else $error("tmb_async_fifo: write side sees more than DEPTH words");

  // The count and the full flag come from the same copy of the read pointer, one in binary and
  // one in gray, so they must agree
  assert property (@(posedge write_clk) disable iff (write_clear)
      write_open |-> (write_count == POINTER_BITS'(DEPTH)) == write_full)
  else $error("tmb_async_fifo: write count disagrees with the full flag");

  assert property (@(posedge write_clk) !write_open |-> write_count == '0)
  else $error("tmb_async_fifo: write count not zero while the FIFO is cleared");

  assert property (@(posedge write_clk) disable iff (write_clear)
      (write_out[REQUEST] == (write_state == SIDE_RAISE || write_state == SIDE_RAISE_AGAIN)) &&
      (write_out[DOWN] == (write_state != SIDE_RUN)))
  else $error("tmb_async_fifo: write side flags disagree with its state");

  // Phases only move forward, one at a time, until a clear restarts them
  logic [2:0] write_state_last;
  logic write_clear_last;

  always_ff @(posedge write_clk) begin
    write_state_last <= write_state;
    write_clear_last <= write_clear;
  end

  assert property (@(posedge write_clk) disable iff (write_clear)
      write_state <= SIDE_RUN && (write_clear_last ? write_state == SIDE_START :
      write_state - write_state_last <= 3'd1))
  else $error("tmb_async_fifo: write side skipped a phase of its clear");

  // The second acknowledge comes from a peer that zeroed its pointer after this clear began, so the
  // peer holds no word when this side starts to run. The copy of the peer's pointer is checked a
  // clock later, because the acknowledge sample before it may have caught the zeroing in flight.
  assert property (@(posedge write_clk) disable iff (write_clear)
      write_state == SIDE_LOWER_AGAIN && !read_seen[ACKNOWLEDGE] |->
      read_pointer == '0 && read_out[POINTER_BITS-1:0] == '0 ##1
      read_seen[POINTER_BITS-1:0] == '0)
  else $error("tmb_async_fifo: write side runs before the read side has cleared");

  assert property (@(posedge write_clk) disable iff (write_clear)
      write_state == SIDE_RUN |-> write_out[POINTER_BITS-1:0] == to_gray(
      write_pointer
  ))
  else $error("tmb_async_fifo: write gray pointer out of step while running");

  assert property (@(posedge write_clk) disable iff (write_clear) $past(
      write_state == SIDE_RUN && !write_respond
  ) && write_state == SIDE_RUN |-> $countones(
      write_out[POINTER_BITS-1:0] ^ $past(write_out[POINTER_BITS-1:0])
  ) <= 1)
  else $error("tmb_async_fifo: write gray pointer moved by more than one bit");

  // READ SIDE
  assert property (@(posedge read_clk) disable iff (read_clear) read_pop |-> !read_empty)
  else $error("tmb_async_fifo: pop while empty");

  assert property (@(posedge read_clk) disable iff (read_clear)
      read_open |-> (POINTER_BITS'(to_binary(
      write_seen[POINTER_BITS-1:0]
  ) - read_pointer) <= POINTER_BITS'(DEPTH)))
  else $error("tmb_async_fifo: read side sees more than DEPTH words");

  assert property (@(posedge read_clk) disable iff (read_clear)
      (read_out[REQUEST] == (read_state == SIDE_RAISE || read_state == SIDE_RAISE_AGAIN)) &&
      (read_out[DOWN] == (read_state != SIDE_RUN)))
  else $error("tmb_async_fifo: read side flags disagree with its state");

  // Phases only move forward, one at a time, until a clear restarts them
  logic [2:0] read_state_last;
  logic read_clear_last;

  always_ff @(posedge read_clk) begin
    read_state_last <= read_state;
    read_clear_last <= read_clear;
  end

  assert property (@(posedge read_clk) disable iff (read_clear)
      read_state <= SIDE_RUN && (read_clear_last ? read_state == SIDE_START :
      read_state - read_state_last <= 3'd1))
  else $error("tmb_async_fifo: read side skipped a phase of its clear");

  // The second acknowledge comes from a peer that zeroed its pointer after this clear began, so the
  // peer holds no word when this side starts to run. The copy of the peer's pointer is checked a
  // clock later, because the acknowledge sample before it may have caught the zeroing in flight.
  assert property (@(posedge read_clk) disable iff (read_clear)
      read_state == SIDE_LOWER_AGAIN && !write_seen[ACKNOWLEDGE] |->
      write_pointer == '0 && write_out[POINTER_BITS-1:0] == '0 ##1
      write_seen[POINTER_BITS-1:0] == '0)
  else $error("tmb_async_fifo: read side runs before the write side has cleared");

  assert property (@(posedge read_clk) disable iff (read_clear)
      read_state == SIDE_RUN |-> read_out[POINTER_BITS-1:0] == to_gray(
      read_pointer
  ))
  else $error("tmb_async_fifo: read gray pointer out of step while running");

  assert property (@(posedge read_clk) disable iff (read_clear) $past(
      read_state == SIDE_RUN && !read_respond
  ) && read_state == SIDE_RUN |-> $countones(
      read_out[POINTER_BITS-1:0] ^ $past(read_out[POINTER_BITS-1:0])
  ) <= 1)
  else $error("tmb_async_fifo: read gray pointer moved by more than one bit");

  // A head word stays until it is taken, unless the FIFO is being cleared
  assert property (@(posedge read_clk) disable iff (read_clear)
      read_valid && !read_ready ##1 read_open |-> read_valid && $stable(
      read_data
  ))
  else $error("tmb_async_fifo: head word changed before it was taken");

  // ORDER ACROSS THE CLOCKS
  // Every pushed word gets a serial in a model of its own, and the read side must show the words in
  // serial order. Each time the write side zeroes its pointer, the next serial starts a new
  // pointer count. The read side zeroes its pointer to the start of that count, and until it zeroes
  // it may still read the words before it. The serials wrap and need no reset of their own, because
  // only their difference is used, so a reset of one side cannot disturb words the other still
  // reads.
  logic [WIDTH-1:0] model[2*DEPTH];
  logic [31:0] pushed;
  logic [31:0] count_start;
  logic [31:0] taken;

  always_ff @(posedge write_clk) begin
    if (write_clear && $isunknown(pushed)) begin
      pushed <= '0;
      count_start <= '0;
    end else begin
      if (write_clear || write_zero) begin
        count_start <= pushed;
      end
      if (write_push) begin
        model[pushed[POINTER_BITS-1:0]] <= write_data;
        pushed <= pushed + 1'b1;
      end
    end
  end

  always_ff @(posedge read_clk) begin
    if (read_clear || read_zero) begin
      taken <= count_start;
    end else if (read_pop) begin
      taken <= taken + 1'b1;
    end
  end

  assert property (@(posedge read_clk) disable iff (read_clear)
      read_valid |-> pushed - taken != '0 && pushed - taken <= 32'(DEPTH) &&
      read_data == model[taken[POINTER_BITS-1:0]])
  else $error("tmb_async_fifo: word read out of order, twice or changed");

endmodule
/* verilator lint_on UNUSEDSIGNAL */

bind tmb_async_fifo tmb_async_fifo_checker #(
    .WIDTH(WIDTH),
    .DEPTH(DEPTH)
) async_fifo_checker (
    .write_clk(write_clk),
    .write_clear(write_clear),
    .write_state(write_state),
    .write_out(write_out),
    .read_seen(read_seen),
    .write_pointer(write_pointer),
    .write_push(write_push),
    .write_data(write_data),
    .write_zero(write_zero),
    .write_full(write_full),
    .write_open(write_open),
    .write_respond(write_respond),
    .write_count(write_count),
    .read_clk(read_clk),
    .read_clear(read_clear),
    .read_state(read_state),
    .read_out(read_out),
    .write_seen(write_seen),
    .read_pointer(read_pointer),
    .read_pop(read_pop),
    .read_zero(read_zero),
    .read_empty(read_empty),
    .read_open(read_open),
    .read_respond(read_respond),
    .read_valid(read_valid),
    .read_ready(read_ready),
    .read_data(read_data)
);
