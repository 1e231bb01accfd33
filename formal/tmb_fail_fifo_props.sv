module tmb_fail_fifo_props #(
    parameter int WIDTH = 4,
    parameter int DEPTH = 8
) (
    input logic                           clk,
    input logic                           rst,
    input logic                           flush,
    input logic [                    1:0] push_count,
    input logic [              WIDTH-1:0] push_first,
    input logic [              WIDTH-1:0] push_second,
    input logic [$clog2(DEPTH + 1) - 1:0] pop_count,
    input logic [    $clog2(DEPTH) - 1:0] read_offset
);

  localparam int COUNT_BITS = $clog2(DEPTH + 1);
  localparam int INDEX_BITS = $clog2(DEPTH);
  localparam int SERIAL_BITS = COUNT_BITS + 2;

  logic [     WIDTH-1:0] read_data;
  logic [COUNT_BITS-1:0] count;

  tmb_fail_fifo #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH)
  ) dut (
      .clk        (clk),
      .rst        (rst),
      .flush      (flush),
      .push_count (push_count),
      .push_first (push_first),
      .push_second(push_second),
      .pop_count  (pop_count),
      .read_offset(read_offset),
      .read_data  (read_data),
      .count      (count)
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

  // CALLER CONTRACT
  // The fail slot reserves room before it writes, so pushes never overrun the records that stay.
  always_comb begin
    if (started && !rst && !flush) begin
      assume (push_count != 2'd3);
      assume (pop_count <= count);
      assume (int'(count) - int'(pop_count) + int'(push_count) <= DEPTH);
    end
  end

  // TRACKED RECORD
  // The tracked record is the one written at an arbitrary push number, counted in records since
  // the last reset or flush.
  logic [SERIAL_BITS-1:0] tracked_serial;
  logic [SERIAL_BITS-1:0] pushes;
  logic [SERIAL_BITS-1:0] pops;
  logic [SERIAL_BITS-1:0] tracked_age;
  logic [      WIDTH-1:0] tracked_data;
  logic                   tracked_in;
  logic                   tracked_out;

  // Never reset or written, so the solver picks its value once
  always_ff @(posedge clk) begin
    tracked_serial <= tracked_serial;
  end

  assign tracked_age = tracked_serial - pops;

  always_ff @(posedge clk) begin
    if (rst || flush) begin
      pushes <= '0;
      pops <= '0;
      tracked_in <= 1'b0;
      tracked_out <= 1'b0;
    end else begin
      pushes <= pushes + SERIAL_BITS'(push_count);
      pops   <= pops + SERIAL_BITS'(pop_count);
      if (!tracked_in && push_count != 2'd0 && pushes == tracked_serial) begin
        tracked_in   <= 1'b1;
        tracked_data <= push_first;
      end
      if (!tracked_in && push_count == 2'd2 && pushes + 1'b1 == tracked_serial) begin
        tracked_in   <= 1'b1;
        tracked_data <= push_second;
      end
      if (tracked_in && !tracked_out && tracked_age < SERIAL_BITS'(pop_count)) begin
        tracked_out <= 1'b1;
      end
    end
  end

  // PROPERTIES
  always_ff @(posedge clk) begin
    if (started && !rst) begin
      assert (count <= COUNT_BITS'(DEPTH));
      assert (SERIAL_BITS'(count) == pushes - pops);
      if (tracked_in && !tracked_out) begin
        assert (tracked_age < SERIAL_BITS'(count));
        if (SERIAL_BITS'(read_offset) == tracked_age) begin
          assert (read_data == tracked_data);
        end
      end
    end
  end

endmodule
