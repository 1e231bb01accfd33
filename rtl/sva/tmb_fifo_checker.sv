// Handshake and occupancy properties of tmb_fifo.
module tmb_fifo_checker #(
    parameter int DEPTH = 4,
    localparam int COUNT_BITS = $clog2(DEPTH + 1)
) (
    input logic                  clk,
    input logic                  rst,
    input logic                  flush,
    input logic                  push,
    input logic                  full,
    input logic                  pop,
    input logic                  empty,
    input logic [COUNT_BITS-1:0] count
);

  // USAGE
  assert property (@(posedge clk) disable iff (rst || flush) push |-> !full)
  else $error("tmb_fifo: push while full");

  assert property (@(posedge clk) disable iff (rst || flush) pop |-> !empty)
  else $error("tmb_fifo: pop while empty");

  // OCCUPANCY
  assert property (@(posedge clk) disable iff (rst) count <= COUNT_BITS'(DEPTH))
  else $error("tmb_fifo: count above depth");

endmodule

bind tmb_fifo tmb_fifo_checker #(
    .DEPTH(DEPTH)
) fifo_checker (
    .clk(clk),
    .rst(rst),
    .flush(flush),
    .push(push),
    .full(full),
    .pop(pop),
    .empty(empty),
    .count(count)
);
