// Proof wrapper for tmb_async_fifo that follows one arbitrary word across the two clocks.
module tmb_async_fifo_props #(
    parameter int WIDTH = 2,
    parameter int DEPTH = 4
) (
    input logic             write_clk,
    input logic             read_clk,
    input logic             write_rst,
    input logic             read_rst,
    input logic             write_valid,
    input logic [WIDTH-1:0] write_data,
    input logic             read_ready
);

  localparam int SERIAL_BITS = $clog2(DEPTH) + 3;

  logic             write_ready;
  logic             write_active;
  logic             read_valid;
  logic [WIDTH-1:0] read_data;
  logic             read_active;

  tmb_async_fifo #(
      .WIDTH (WIDTH),
      .DEPTH (DEPTH),
      .STAGES(2)
  ) dut (
      .write_clk   (write_clk),
      .write_rst   (write_rst),
      .write_flush (1'b0),
      .write_valid (write_valid),
      .write_ready (write_ready),
      .write_data  (write_data),
      .write_active(write_active),
      .read_clk    (read_clk),
      .read_rst    (read_rst),
      .read_flush  (1'b0),
      .read_valid  (read_valid),
      .read_ready  (read_ready),
      .read_data   (read_data),
      .read_active (read_active)
  );

  // RESET AT START
  // Both sides are held in reset until each has seen a clock edge, then run without reset.
  logic write_started = 1'b0;
  logic read_started = 1'b0;

  always_ff @(posedge write_clk) begin
    write_started <= 1'b1;
  end

  always_ff @(posedge read_clk) begin
    read_started <= 1'b1;
  end

  always_comb begin
    if (!write_started || !read_started) begin
      assume (write_rst && read_rst);
    end else begin
      assume (!write_rst && !read_rst);
    end
  end

  // TRACKED WORD
  logic [SERIAL_BITS-1:0] tracked_serial;
  logic [SERIAL_BITS-1:0] pushes;
  logic [SERIAL_BITS-1:0] pops;
  logic [      WIDTH-1:0] tracked_data;
  logic                   tracked_in;
  logic                   tracked_out;
  logic                   write_push;
  logic                   read_pop;

  // Never reset or written, so the solver picks its value once
  always_ff @(posedge write_clk) begin
    tracked_serial <= tracked_serial;
  end

  assign write_push = write_valid && write_ready;
  assign read_pop   = read_valid && read_ready;

  always_ff @(posedge write_clk) begin
    if (write_rst) begin
      pushes <= '0;
      tracked_in <= 1'b0;
    end else if (write_push) begin
      pushes <= pushes + 1'b1;
      if (pushes == tracked_serial && !tracked_in) begin
        tracked_in   <= 1'b1;
        tracked_data <= write_data;
      end
    end
  end

  always_ff @(posedge read_clk) begin
    if (read_rst) begin
      pops <= '0;
      tracked_out <= 1'b0;
    end else if (read_pop) begin
      pops <= pops + 1'b1;
      if (pops == tracked_serial && tracked_in) begin
        tracked_out <= 1'b1;
      end
    end
  end

  // Serials wrap, so the tracked word is the first one pushed with its serial
  always_comb begin
    if (write_started && read_started) begin
      assume (!(tracked_in && write_push && pushes == tracked_serial));
    end
  end

  // REACH
  always_ff @(posedge read_clk) begin
    if (write_started && read_started && !read_rst) begin
      cover (tracked_out && pops == tracked_serial + SERIAL_BITS'(2));
    end
  end

  // PROPERTIES
  always_ff @(posedge read_clk) begin
    if (write_started && read_started && !read_rst) begin
      assert (pushes - pops <= SERIAL_BITS'(DEPTH));
      if (read_valid) begin
        assert (pushes != pops);
        if (pops == tracked_serial && !tracked_out) begin
          assert (tracked_in);
          assert (read_data == tracked_data);
        end
      end
    end
  end

endmodule
