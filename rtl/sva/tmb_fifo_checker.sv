// Handshake, occupancy and order properties of tmb_fifo.
module tmb_fifo_checker #(
    parameter int WIDTH = 32,
    parameter int DEPTH = 4,
    localparam int COUNT_BITS = $clog2(DEPTH + 1)
) (
    input logic                  clk,
    input logic                  rst,
    input logic                  flush,
    input logic                  push,
    input logic [     WIDTH-1:0] push_data,
    input logic                  full,
    input logic                  pop,
    input logic [     WIDTH-1:0] pop_data,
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

  // ORDER
  // A queue model of its own takes every accepted word, and the head must match it.
  logic [WIDTH-1:0] model[DEPTH];
  int model_head;
  int model_count;

  always_ff @(posedge clk) begin
    if (rst || flush) begin
      model_head  <= 0;
      model_count <= 0;
    end else begin
      if (push && !full) begin
        model[(model_head+model_count)%DEPTH] <= push_data;
      end
      if (pop && !empty) begin
        model_head <= (model_head + 1) % DEPTH;
      end
      model_count <= model_count + int'(push && !full) - int'(pop && !empty);
    end
  end

  assert property (@(posedge clk) disable iff (rst || flush) int'(count) == model_count)
  else $error("tmb_fifo: %0d words held, %0d accepted and not taken", count, model_count);

  assert property (@(posedge clk) disable iff (rst || flush) !empty |-> pop_data == model[model_head])
  else $error("tmb_fifo: head word out of order or changed");

endmodule

bind tmb_fifo tmb_fifo_checker #(
    .WIDTH(WIDTH),
    .DEPTH(DEPTH)
) fifo_checker (
    .clk(clk),
    .rst(rst),
    .flush(flush),
    .push(push),
    .push_data(push_data),
    .full(full),
    .pop(pop),
    .pop_data(pop_data),
    .empty(empty),
    .count(count)
);
