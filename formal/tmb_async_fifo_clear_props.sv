module tmb_async_fifo_clear_props #(
    parameter int DEPTH = 4,
    parameter int CHECK = 0   // 0 words and the peer's pointer at a run, 1 acknowledge tags
) (
    input logic       write_clk,
    input logic       read_clk,
    input logic       write_rst,
    input logic       read_rst,
    input logic       write_flush,
    input logic       read_flush,
    input logic       write_valid,
    input logic [2:0] write_data,
    input logic       read_ready,
    input logic       pick
);

  // Bit 2 marks a written word, bits 1:0 hold its label
  localparam int WIDTH = 3;
  localparam logic [1:0] BEFORE = 2'd0;  // pushed before the tracked word
  localparam logic [1:0] TRACKED = 2'd1;
  localparam logic [1:0] AFTER = 2'd2;  // pushed after it, with no clear in between
  localparam logic [1:0] CLEARED = 2'd3;  // pushed after a clear that followed it

  logic             write_ready;
  logic             write_active;
  logic [$clog2(DEPTH):0] write_count;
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
      .write_flush (write_flush),
      .write_valid (write_valid),
      .write_ready (write_ready),
      .write_data  (write_data),
      .write_active(write_active),
      .write_count(write_count),
      .read_clk    (read_clk),
      .read_rst    (read_rst),
      .read_flush  (read_flush),
      .read_valid  (read_valid),
      .read_ready  (read_ready),
      .read_data   (read_data),
      .read_active (read_active)
  );

  // RESET AT START
  // Both sides are held in reset until each has seen a clock edge. After that either side can reset
  // or flush at any clock, for any number of clocks.
  logic write_started = 1'b0;
  logic read_started = 1'b0;
  logic started;

  always_ff @(posedge write_clk) begin
    write_started <= 1'b1;
  end

  always_ff @(posedge read_clk) begin
    read_started <= 1'b1;
  end

  assign started = write_started && read_started;

  always_comb begin
    if (!started) begin
      assume (write_rst && read_rst);
      for (int i = 0; i < DEPTH; i++) begin
        assume (!dut.storage[i][2]);
      end
    end
  end

  // LABELS
  logic write_push;
  logic read_pop;
  logic clear;
  logic [1:0] label;

  // The ghost state is never reset, so it spans resets of the side it runs on
  logic tracked_pushed = 1'b0;
  logic tracked_popped = 1'b0;
  logic write_saw_clear = 1'b0;
  logic read_saw_clear = 1'b0;
  logic tracked_cleared;  // a clear came after the tracked push
  logic tracked_guarded = 1'b0;  // pushed while the read side had no clear pending
  logic read_clear_pending = 1'b1;
  logic [1:0] last_label = BEFORE;
  logic popped_any = 1'b0;

  assign write_push = write_valid && write_ready;
  assign read_pop = read_valid && read_ready;
  assign clear = write_rst || write_flush || read_rst || read_flush;

  always_comb begin
    if (!tracked_pushed) begin
      label = pick ? TRACKED : BEFORE;
    end else if (tracked_cleared) begin
      label = CLEARED;
    end else begin
      label = AFTER;
    end
    assume (write_data == {1'b1, label});
  end

  always_ff @(posedge read_clk) begin
    if (read_rst || read_flush) begin
      read_clear_pending <= 1'b1;
    end else if (read_active) begin
      read_clear_pending <= 1'b0;
    end
  end

  always_ff @(posedge write_clk) begin
    if (started && !write_rst && write_push && label == TRACKED) begin
      tracked_pushed  <= 1'b1;
      tracked_guarded <= !read_clear_pending && !read_rst && !read_flush;
    end
  end

  // Clears are sampled on both clocks, so one held between edges of one side is still seen
  always_ff @(posedge write_clk) begin
    if (started && tracked_pushed && clear) begin
      write_saw_clear <= 1'b1;
    end
  end

  always_ff @(posedge read_clk) begin
    if (started && tracked_pushed && clear) begin
      read_saw_clear <= 1'b1;
    end
  end

  assign tracked_cleared = write_saw_clear || read_saw_clear;

  always_ff @(posedge read_clk) begin
    if (started && !read_rst && read_pop) begin
      last_label <= read_data[1:0];
      popped_any <= 1'b1;
      if (read_data[1:0] == TRACKED) begin
        tracked_popped <= 1'b1;
      end
    end
  end

  // PROPERTIES
  // Every word read was written, no word comes out twice or out of order, and the tracked word is
  // never skipped unless a clear came after its push or the read side was clearing when it was
  // pushed.
  always_ff @(posedge read_clk) begin
    if (CHECK == 0 && started && !read_rst && read_pop) begin
      assert (read_data[2]);
      assert (!popped_any || read_data[1:0] >= last_label);
      assert (!(popped_any && last_label == TRACKED && read_data[1:0] == TRACKED));
      if (tracked_pushed && tracked_guarded && !tracked_cleared && !tracked_popped) begin
        assert (read_data[1:0] != AFTER && read_data[1:0] != CLEARED);
      end
    end
  end

  // A side starts to run only when the peer has zeroed its pointer
  localparam logic [2:0] SIDE_LOWER_AGAIN = 3'd4;

  always_ff @(posedge write_clk) begin
    if (CHECK == 0 && started && !write_rst && !write_flush) begin
      if (dut.write_state == SIDE_LOWER_AGAIN && !dut.read_seen.acknowledge) begin
        assert (dut.read_pointer == '0 && dut.read_out.gray == '0);
      end
    end
  end

  always_ff @(posedge read_clk) begin
    if (CHECK == 0 && started && !read_rst && !read_flush) begin
      if (dut.read_state == SIDE_LOWER_AGAIN && !dut.write_seen.acknowledge) begin
        assert (dut.write_pointer == '0 && dut.write_out.gray == '0);
      end
    end
  end

  // HANDSHAKE
  // Each side counts its clears, and a ghost copy of the count follows every value of the side's
  // flags through the peer's synchronizer and acknowledge flop and back. An acknowledge that ends the
  // second request or lets a side run must carry the current count, so it answers a request seen
  // after the latest clear began. A clear of the peer marks its flops as current, because it zeroes
  // the peer's pointer too, and a clear of the side marks its own synchronizer stale. Counts are 4
  // bits and wrap.
  if (CHECK == 1) begin : gen_tags
    localparam int EPOCH_BITS = 4;
    localparam logic [2:0] SIDE_RAISE_AGAIN = 3'd3;

    typedef logic [EPOCH_BITS-1:0] epoch_t;

    epoch_t write_epoch = '0;
    epoch_t read_epoch = '0;
    epoch_t write_tag_stage[2];  // read domain, tags of the write side's flags
    epoch_t write_tag_answer;  // read domain, tag of the read side's acknowledge
    epoch_t write_tag_back[2];  // write domain
    epoch_t read_tag_stage[2];
    epoch_t read_tag_answer;
    epoch_t read_tag_back[2];

    always_ff @(posedge write_clk) begin
      if (write_rst || write_flush) begin
        write_epoch <= write_epoch + 1'b1;
        write_tag_back[0] <= write_epoch;
        write_tag_back[1] <= write_epoch;
        read_tag_stage[0] <= read_epoch;
        read_tag_stage[1] <= read_epoch;
        read_tag_answer <= read_epoch;
      end else begin
        write_tag_back[0] <= write_tag_answer;
        write_tag_back[1] <= write_tag_back[0];
        read_tag_stage[0] <= read_epoch;
        read_tag_stage[1] <= read_tag_stage[0];
        read_tag_answer   <= read_tag_stage[1];
      end
    end

    always_ff @(posedge read_clk) begin
      if (read_rst || read_flush) begin
        read_epoch <= read_epoch + 1'b1;
        read_tag_back[0] <= read_epoch;
        read_tag_back[1] <= read_epoch;
        write_tag_stage[0] <= write_epoch;
        write_tag_stage[1] <= write_epoch;
        write_tag_answer <= write_epoch;
      end else begin
        read_tag_back[0]   <= read_tag_answer;
        read_tag_back[1]   <= read_tag_back[0];
        write_tag_stage[0] <= write_epoch;
        write_tag_stage[1] <= write_tag_stage[0];
        write_tag_answer   <= write_tag_stage[1];
      end
    end

    always_ff @(posedge write_clk) begin
      if (started && !write_rst && !write_flush) begin
        if ((dut.write_state == SIDE_RAISE_AGAIN && dut.read_seen.acknowledge) ||
            (dut.write_state == SIDE_LOWER_AGAIN && !dut.read_seen.acknowledge)) begin
          assert (write_tag_back[1] == write_epoch);
        end
      end
    end

    always_ff @(posedge read_clk) begin
      if (started && !read_rst && !read_flush) begin
        if ((dut.read_state == SIDE_RAISE_AGAIN && dut.write_seen.acknowledge) ||
            (dut.read_state == SIDE_LOWER_AGAIN && !dut.write_seen.acknowledge)) begin
          assert (read_tag_back[1] == read_epoch);
        end
      end
    end
  end

  // REACH
  always_ff @(posedge read_clk) begin
    if (started && !read_rst) begin
      cover (CHECK == 0 && tracked_popped && tracked_cleared && read_pop &&
             read_data[1:0] == CLEARED);
    end
  end

endmodule
