module tmb_async_fifo_props #(
    parameter int WIDTH = 2,
    parameter int DEPTH = 4
) (
    input logic                     write_clk,
    input logic                     read_clk,
    input logic                     write_rst,
    input logic                     read_rst,
    input logic                     write_valid,
    input logic [        WIDTH-1:0] write_data,
    input logic                     read_ready,
    input logic [$clog2(DEPTH)+2:0] pick_serial
);

  localparam int INDEX_BITS = $clog2(DEPTH);
  localparam int POINTER_BITS = INDEX_BITS + 1;
  localparam int SERIAL_BITS = INDEX_BITS + 3;

  logic             write_ready;
  logic             write_active;
  logic [POINTER_BITS-1:0] write_count;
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
      .write_count(write_count),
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

  // The solver picks the serial while the write side is in reset
  always_ff @(posedge write_clk) begin
    if (write_rst) begin
      tracked_serial <= pick_serial;
    end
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

  // WRITE COUNT
  // The write side's count covers every word not yet read, and never more than DEPTH
  always_comb begin
    if (write_started && read_started && dut.write_open) begin
      assert (write_count <= POINTER_BITS'(DEPTH));
      assert (write_count >= POINTER_BITS'(dut.write_pointer - dut.read_pointer));
    end
  end

  // REACH
  always_ff @(posedge read_clk) begin
    if (write_started && read_started && !read_rst) begin
      cover (tracked_out && pops == tracked_serial + SERIAL_BITS'(2));
    end
  end

  // INVARIANTS
  // These make the order proof inductive. Each side's copies of the other side's gray pointer are
  // older values of it, so in binary they trail it in order, and the write pointer leads the oldest
  // copy of the read pointer by at most DEPTH. The tracked word stays in its slot until it is read.
  typedef logic [POINTER_BITS-1:0] pointer_t;

  function automatic pointer_t to_binary(pointer_t gray);
    pointer_t binary;
    binary[POINTER_BITS-1] = gray[POINTER_BITS-1];
    for (int i = POINTER_BITS - 2; i >= 0; i--) begin
      binary[i] = binary[i+1] ^ gray[i];
    end
    return binary;
  endfunction

  function automatic pointer_t to_gray(pointer_t binary);
    return binary ^ (binary >> 1);
  endfunction

  pointer_t read_copy_late;  // write domain, oldest
  pointer_t read_copy_1;
  pointer_t read_copy_0;
  pointer_t write_copy_late;  // read domain, oldest
  pointer_t write_copy_1;
  pointer_t write_copy_0;
  pointer_t lead[8];  // each pointer and copy ahead of the oldest read copy

  assign read_copy_late  = to_binary(dut.read_gray_late);
  assign read_copy_1     = to_binary(dut.write_sync.stage[1][POINTER_BITS-1:0]);
  assign read_copy_0     = to_binary(dut.write_sync.stage[0][POINTER_BITS-1:0]);
  assign write_copy_late = to_binary(dut.write_gray_late);
  assign write_copy_1    = to_binary(dut.read_sync.stage[1][POINTER_BITS-1:0]);
  assign write_copy_0    = to_binary(dut.read_sync.stage[0][POINTER_BITS-1:0]);

  assign lead[0]         = '0;
  assign lead[1]         = read_copy_1 - read_copy_late;
  assign lead[2]         = read_copy_0 - read_copy_late;
  assign lead[3]         = dut.read_pointer - read_copy_late;
  assign lead[4]         = write_copy_late - read_copy_late;
  assign lead[5]         = write_copy_1 - read_copy_late;
  assign lead[6]         = write_copy_0 - read_copy_late;
  assign lead[7]         = dut.write_pointer - read_copy_late;

  // Once a word has moved, both sides run, no request or acknowledge is in flight, and a down
  // flag still in flight carries a zero pointer from before the side ran.
  localparam int REQUEST = POINTER_BITS + 2;
  localparam int ACKNOWLEDGE = POINTER_BITS + 1;
  localparam int DOWN = POINTER_BITS;
  localparam logic [2:0] SIDE_START = 3'd0;
  localparam logic [2:0] SIDE_RAISE = 3'd1;
  localparam logic [2:0] SIDE_RAISE_AGAIN = 3'd3;
  localparam logic [2:0] SIDE_RUN = 3'd5;

  logic [POINTER_BITS+2:0] crossing[6];
  logic busy;

  assign crossing[0] = dut.write_out;
  assign crossing[1] = dut.read_sync.stage[0];
  assign crossing[2] = dut.read_sync.stage[1];
  assign crossing[3] = dut.read_out;
  assign crossing[4] = dut.write_sync.stage[0];
  assign crossing[5] = dut.write_sync.stage[1];

  assign busy = pushes != '0 || pops != '0 || tracked_in;

  // A side that has started while the other has not is still held in reset
  localparam logic [POINTER_BITS+2:0] CROSSING_RESET = {3'b011, POINTER_BITS'(0)};

  always_comb begin
    if (write_started && !read_started) begin
      assert (dut.write_state == '0);
      assert (dut.write_out == CROSSING_RESET);
      assert (dut.write_sync.stage[0] == CROSSING_RESET);
      assert (dut.write_sync.stage[1] == CROSSING_RESET);
      assert (dut.read_down_late && dut.read_gray_late == '0);
      assert (dut.write_pointer == '0);
      assert (pushes == '0 && !tracked_in);
    end
    if (read_started && !write_started) begin
      assert (dut.read_state == '0);
      assert (dut.read_out == CROSSING_RESET);
      assert (dut.read_sync.stage[0] == CROSSING_RESET);
      assert (dut.read_sync.stage[1] == CROSSING_RESET);
      assert (dut.write_down_late && dut.write_gray_late == '0);
      assert (dut.read_pointer == '0);
      assert (pops == '0 && !tracked_out);
    end
  end

  always_comb begin
    if (write_started && read_started) begin
      for (int i = 0; i < 6; i++) begin
        if (crossing[i][DOWN] || !busy) begin
          assert (crossing[i][POINTER_BITS-1:0] == '0);
        end
        if (crossing[i][REQUEST]) begin
          assert (crossing[i][DOWN]);
        end
      end
      if (!busy) begin
        assert (dut.write_gray_late == '0 && dut.read_gray_late == '0);
      end
      assert (dut.write_out.request == (dut.write_state == SIDE_RAISE ||
                                         dut.write_state == SIDE_RAISE_AGAIN));
      assert (dut.write_out.down == (dut.write_state != SIDE_RUN));
      assert (dut.read_out.request == (dut.read_state == SIDE_RAISE ||
                                         dut.read_state == SIDE_RAISE_AGAIN));
      assert (dut.read_out.down == (dut.read_state != SIDE_RUN));
      // Each copy is an older value of its sender's word, and a side's phases only move forward
      assert (!(!dut.write_down_late && crossing[2][DOWN]));
      assert (!(!crossing[2][DOWN] && crossing[1][DOWN]));
      assert (!(!crossing[1][DOWN] && crossing[0][DOWN]));
      assert (!(!dut.read_down_late && crossing[5][DOWN]));
      assert (!(!crossing[5][DOWN] && crossing[4][DOWN]));
      assert (!(!crossing[4][DOWN] && crossing[3][DOWN]));
      if (dut.write_state == SIDE_START) begin
        assert (!crossing[1][REQUEST] && !crossing[2][REQUEST]);
      end
      if (dut.read_state == SIDE_START) begin
        assert (!crossing[4][REQUEST] && !crossing[5][REQUEST]);
      end
      if (dut.write_state == SIDE_RUN) begin
        assert (!crossing[1][REQUEST] && !crossing[2][REQUEST]);
      end
      if (dut.read_state == SIDE_RUN) begin
        assert (!crossing[4][REQUEST] && !crossing[5][REQUEST]);
      end
      if (dut.write_state == SIDE_RUN) begin
        assert (!crossing[3][ACKNOWLEDGE] && !crossing[4][ACKNOWLEDGE] && !crossing[5][ACKNOWLEDGE]);
      end
      if (dut.read_state == SIDE_RUN) begin
        assert (!crossing[0][ACKNOWLEDGE] && !crossing[1][ACKNOWLEDGE] && !crossing[2][ACKNOWLEDGE]);
      end
      if (dut.write_down_late) begin
        assert (dut.write_gray_late == '0);
      end
      if (dut.read_down_late) begin
        assert (dut.read_gray_late == '0);
      end
      if (busy) begin
        assert (dut.write_state == SIDE_RUN);
        assert (dut.read_state == SIDE_RUN);
        for (int i = 0; i < 6; i++) begin
          assert (!crossing[i][REQUEST]);
          assert (!crossing[i][ACKNOWLEDGE]);
        end
      end
    end
  end

  always_comb begin
    if (write_started && read_started) begin
      assert (dut.write_out.gray == to_gray(dut.write_pointer));
      assert (dut.read_out.gray == to_gray(dut.read_pointer));
      assert (pushes[POINTER_BITS-1:0] == dut.write_pointer);
      assert (pops[POINTER_BITS-1:0] == dut.read_pointer);
      assert (pushes - pops <= SERIAL_BITS'(DEPTH));
      for (int i = 1; i < 8; i++) begin
        assert (lead[i-1] <= lead[i]);
      end
      assert (lead[7] <= POINTER_BITS'(DEPTH));
      if (tracked_in && !tracked_out) begin
        assert (SERIAL_BITS'(tracked_serial - pops) < SERIAL_BITS'(pushes - pops));
        assert (dut.storage[tracked_serial[INDEX_BITS-1:0]] == tracked_data);
      end
      if (!tracked_in) begin
        assert (pops <= pushes && pushes <= tracked_serial);
        assert (!tracked_out);
      end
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
