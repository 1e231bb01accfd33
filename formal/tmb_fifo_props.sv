module tmb_fifo_props #(
    parameter int WIDTH = 4,
    parameter int DEPTH = 4
) (
    input logic             clk,
    input logic             rst,
    input logic             flush,
    input logic             push,
    input logic [WIDTH-1:0] push_data,
    input logic             pop
);

  localparam int COUNT_BITS = $clog2(DEPTH + 1);
  localparam int SERIAL_BITS = COUNT_BITS + 2;

  logic                  full;
  logic                  empty;
  logic [     WIDTH-1:0] pop_data;
  logic [COUNT_BITS-1:0] count;

  tmb_fifo #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH)
  ) dut (
      .clk      (clk),
      .rst      (rst),
      .flush    (flush),
      .push     (push),
      .push_data(push_data),
      .full     (full),
      .pop      (pop),
      .pop_data (pop_data),
      .empty    (empty),
      .count    (count)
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

  // TRACKED WORD
  // The tracked word is the one accepted at an arbitrary push number. Push and pop numbers
  // count accepted transfers since the last reset or flush and wrap, which is safe because the
  // queue never holds more than DEPTH words.
  logic [SERIAL_BITS-1:0] tracked_serial;
  logic [SERIAL_BITS-1:0] pushes;
  logic [SERIAL_BITS-1:0] pops;
  logic [SERIAL_BITS-1:0] tracked_age;
  logic [      WIDTH-1:0] tracked_data;
  logic                   tracked_in;
  logic                   tracked_out;
  logic                   do_push;
  logic                   do_pop;

  // Never reset or written, so the solver picks its value once
  always_ff @(posedge clk) begin
    tracked_serial <= tracked_serial;
  end

  assign do_push = push && !full;
  assign do_pop = pop && !empty;
  assign tracked_age = tracked_serial - pops;

  always_ff @(posedge clk) begin
    if (rst || flush) begin
      pushes <= '0;
      pops <= '0;
      tracked_in <= 1'b0;
      tracked_out <= 1'b0;
    end else begin
      if (do_push) begin
        pushes <= pushes + 1'b1;
      end
      if (do_pop) begin
        pops <= pops + 1'b1;
      end
      if (do_push && pushes == tracked_serial && !tracked_in) begin
        tracked_in   <= 1'b1;
        tracked_data <= push_data;
      end
      if (do_pop && pops == tracked_serial && tracked_in) begin
        tracked_out <= 1'b1;
      end
    end
  end

  // PROPERTIES
  always_ff @(posedge clk) begin
    if (started && !rst) begin
      assert (count <= COUNT_BITS'(DEPTH));
      assert (SERIAL_BITS'(count) == pushes - pops);
      assert (full == (count == COUNT_BITS'(DEPTH)));
      assert (empty == (count == '0));
      if (tracked_in && !tracked_out) begin
        assert (tracked_age < SERIAL_BITS'(count));
        if (tracked_age == '0) begin
          assert (pop_data == tracked_data);
        end
      end
    end
  end

endmodule
