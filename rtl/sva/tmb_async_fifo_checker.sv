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
    input logic                     write_rst,
    input logic [              1:0] write_state,
    input logic [CROSSING_BITS-1:0] write_out,
    input logic [CROSSING_BITS-1:0] read_seen,
    input logic [ POINTER_BITS-1:0] write_pointer,
    input logic                     write_push,
    input logic                     write_full,
    input logic                     write_open,
    input logic                     write_respond,
    input logic                     read_clk,
    input logic                     read_rst,
    input logic [              1:0] read_state,
    input logic [CROSSING_BITS-1:0] read_out,
    input logic [CROSSING_BITS-1:0] write_seen,
    input logic [ POINTER_BITS-1:0] read_pointer,
    input logic                     read_pop,
    input logic                     read_empty,
    input logic                     read_open,
    input logic                     read_respond,
    input logic                     read_valid,
    input logic                     read_ready,
    input logic [        WIDTH-1:0] read_data
);

  localparam logic [1:0] SIDE_RAISE = 2'd1;
  localparam logic [1:0] SIDE_RUN = 2'd3;
  localparam int REQUEST = POINTER_BITS + 2;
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
  assert property (@(posedge write_clk) disable iff (write_rst) write_push |-> !write_full)
  else $error("tmb_async_fifo: push while full");

  assert property (@(posedge write_clk) disable iff (write_rst)
      write_open |-> (POINTER_BITS'(write_pointer - to_binary(
      read_seen[POINTER_BITS-1:0]
  )) <= POINTER_BITS'(DEPTH)))
  else $error("tmb_async_fifo: write side sees more than DEPTH words");

  assert property (@(posedge write_clk) disable iff (write_rst)
      (write_out[REQUEST] == (write_state == SIDE_RAISE)) &&
      (write_out[DOWN] == (write_state != SIDE_RUN)))
  else $error("tmb_async_fifo: write side flags disagree with its state");

  assert property (@(posedge write_clk) disable iff (write_rst)
      write_state == SIDE_RUN |-> write_out[POINTER_BITS-1:0] == to_gray(
      write_pointer
  ))
  else $error("tmb_async_fifo: write gray pointer out of step while running");

  assert property (@(posedge write_clk) disable iff (write_rst) $past(
      write_state == SIDE_RUN && !write_respond
  ) && write_state == SIDE_RUN |-> $countones(
      write_out[POINTER_BITS-1:0] ^ $past(write_out[POINTER_BITS-1:0])
  ) <= 1)
  else $error("tmb_async_fifo: write gray pointer moved by more than one bit");

  // READ SIDE
  assert property (@(posedge read_clk) disable iff (read_rst) read_pop |-> !read_empty)
  else $error("tmb_async_fifo: pop while empty");

  assert property (@(posedge read_clk) disable iff (read_rst)
      read_open |-> (POINTER_BITS'(to_binary(
      write_seen[POINTER_BITS-1:0]
  ) - read_pointer) <= POINTER_BITS'(DEPTH)))
  else $error("tmb_async_fifo: read side sees more than DEPTH words");

  assert property (@(posedge read_clk) disable iff (read_rst)
      (read_out[REQUEST] == (read_state == SIDE_RAISE)) &&
      (read_out[DOWN] == (read_state != SIDE_RUN)))
  else $error("tmb_async_fifo: read side flags disagree with its state");

  assert property (@(posedge read_clk) disable iff (read_rst)
      read_state == SIDE_RUN |-> read_out[POINTER_BITS-1:0] == to_gray(
      read_pointer
  ))
  else $error("tmb_async_fifo: read gray pointer out of step while running");

  assert property (@(posedge read_clk) disable iff (read_rst) $past(
      read_state == SIDE_RUN && !read_respond
  ) && read_state == SIDE_RUN |-> $countones(
      read_out[POINTER_BITS-1:0] ^ $past(read_out[POINTER_BITS-1:0])
  ) <= 1)
  else $error("tmb_async_fifo: read gray pointer moved by more than one bit");

  // A head word stays until it is taken, unless the FIFO is being cleared
  assert property (@(posedge read_clk) disable iff (read_rst)
      read_valid && !read_ready ##1 read_open |-> read_valid && $stable(
      read_data
  ))
  else $error("tmb_async_fifo: head word changed before it was taken");

endmodule
/* verilator lint_on UNUSEDSIGNAL */

bind tmb_async_fifo tmb_async_fifo_checker #(
    .WIDTH(WIDTH),
    .DEPTH(DEPTH)
) async_fifo_checker (
    .write_clk(write_clk),
    .write_rst(write_rst),
    .write_state(write_state),
    .write_out(write_out),
    .read_seen(read_seen),
    .write_pointer(write_pointer),
    .write_push(write_push),
    .write_full(write_full),
    .write_open(write_open),
    .write_respond(write_respond),
    .read_clk(read_clk),
    .read_rst(read_rst),
    .read_state(read_state),
    .read_out(read_out),
    .write_seen(write_seen),
    .read_pointer(read_pointer),
    .read_pop(read_pop),
    .read_empty(read_empty),
    .read_open(read_open),
    .read_respond(read_respond),
    .read_valid(read_valid),
    .read_ready(read_ready),
    .read_data(read_data)
);
