// Stress test of tmb_async_fifo under random clocks, stopped clocks, resets and flushes.
`timescale 1ps / 1ps
module tb_async_fifo;

  localparam int DEPTH = 8;
  localparam int WIDTH = 32;
  localparam int EVENTS = 300;
  localparam int SYNC_EDGES = 4;  // edges a side needs to see a clear of the other side

  logic write_clk = 1'b0;
  logic read_clk = 1'b0;
  logic write_rst = 1'b1;
  logic read_rst = 1'b1;
  logic write_flush = 1'b0;
  logic read_flush = 1'b0;
  logic write_valid = 1'b0;
  logic write_ready;
  logic write_active;
  logic [WIDTH-1:0] write_data = '0;
  logic read_valid;
  logic read_ready = 1'b0;
  logic read_active;
  logic [WIDTH-1:0] read_data;
  int unsigned write_period;
  int unsigned read_period;
  bit write_stopped = 1'b0;
  bit read_stopped = 1'b0;

  tmb_async_fifo #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH)
  ) dut (
      .write_clk(write_clk),
      .write_rst(write_rst),
      .write_flush(write_flush),
      .write_valid(write_valid),
      .write_ready(write_ready),
      .write_data(write_data),
      .write_active(write_active),
      .read_clk(read_clk),
      .read_rst(read_rst),
      .read_flush(read_flush),
      .read_valid(read_valid),
      .read_ready(read_ready),
      .read_data(read_data),
      .read_active(read_active)
  );

  // CLOCKS
  initial begin
    forever begin
      #(write_period / 2);
      if (!write_stopped) begin
        write_clk = ~write_clk;
      end
    end
  end

  initial begin
    forever begin
      #(read_period / 2);
      if (!read_stopped) begin
        read_clk = ~read_clk;
      end
    end
  end

  longint write_edges = 0;
  longint read_edges = 0;

  always @(posedge write_clk) write_edges++;
  always @(posedge read_clk) read_edges++;

  // RESULTS
  int checks = 0;
  int errors = 0;

  function automatic void check(bit condition, string what);
    checks++;
    if (!condition) begin
      errors++;
      $display("ERROR %0t: %s", $time, what);
    end
  endfunction

  // SCOREBOARD
  // Words are consecutive numbers. Each clear is recorded with both sides' edge counts at the clock
  // edge where it takes effect.
  longint push_edge[int unsigned];
  longint push_time[int unsigned];
  longint clear_time[$];
  longint clear_write_edge[$];
  longint clear_read_edge[$];
  int unsigned next_value = 1;
  int unsigned last_popped = 0;
  int pushes = 0;
  int pops = 0;

  // A word may be lost only to a clear that took effect no earlier than a few write edges before
  // its push
  function automatic bit loss_explained(int unsigned value);
    foreach (clear_time[i]) begin
      if (clear_write_edge[i] + SYNC_EDGES >= push_edge[value]) begin
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  function automatic void record_clear();
    clear_time.push_back($time);
    clear_write_edge.push_back(write_edges);
    clear_read_edge.push_back(read_edges);
  endfunction

  always @(posedge write_clk) begin
    if (write_valid && write_ready && !write_rst) begin
      push_edge[write_data] = write_edges;
      push_time[write_data] = $time;
      pushes++;
      next_value++;
    end
    write_valid <= ($urandom_range(3, 0) != 0);
    write_data  <= next_value;
  end

  always @(posedge read_clk) begin
    if (read_valid && read_ready && !read_rst) begin
      pops++;
      if (!push_time.exists(read_data)) begin
        check(0, $sformatf("read %0d, never written", read_data));
      end else begin
        check(read_data > last_popped, $sformatf("read %0d after %0d", read_data, last_popped));
        for (int unsigned value = last_popped + 1; value < read_data; value++) begin
          if (push_time.exists(value)) begin
            check(loss_explained(value), $sformatf("%0d lost without a clear", value));
          end
        end
        // A word written before a clear never comes out once the clear has reached this side
        foreach (clear_time[i]) begin
          if (clear_time[i] > push_time[read_data]) begin
            check(read_edges <= clear_read_edge[i] + SYNC_EDGES, $sformatf(
                  "%0d came through a clear", read_data));
          end
        end
        last_popped = read_data;
      end
    end
    read_ready <= ($urandom_range(2, 0) != 0);
  end

  // EVENTS
  task automatic write_reset();
    @(posedge write_clk);
    #1 write_rst = 1'b1;
    @(posedge write_clk);
    record_clear();
    repeat ($urandom_range(3, 0)) @(posedge write_clk);
    #1 write_rst = 1'b0;
  endtask

  task automatic read_reset();
    @(posedge read_clk);
    #1 read_rst = 1'b1;
    @(posedge read_clk);
    record_clear();
    repeat ($urandom_range(3, 0)) @(posedge read_clk);
    #1 read_rst = 1'b0;
  endtask

  task automatic write_flush_pulse();
    @(posedge write_clk);
    #1 write_flush = 1'b1;
    @(posedge write_clk);
    record_clear();
    #1 write_flush = 1'b0;
  endtask

  task automatic read_flush_pulse();
    @(posedge read_clk);
    #1 read_flush = 1'b1;
    @(posedge read_clk);
    record_clear();
    #1 read_flush = 1'b0;
  endtask

  // MAIN
  int unsigned seed;

  initial begin
    if (!$value$plusargs("seed=%d", seed)) begin
      seed = 1;
    end
    void'($urandom(seed));
    write_period = 2 * $urandom_range(20000, 1000);
    read_period  = 2 * $urandom_range(20000, 1000);
    $display("seed %0d, periods %0d ps and %0d ps", seed, write_period, read_period);
    fork
      begin
        repeat (5) @(posedge write_clk);
        #1 write_rst = 1'b0;
      end
      begin
        repeat (5) @(posedge read_clk);
        #1 read_rst = 1'b0;
      end
    join
    for (int k = 0; k < EVENTS; k++) begin
      #($urandom_range(400, 0) * 1000);
      unique case ($urandom_range(
          9, 0
      ))
        0: write_reset();
        1: read_reset();
        2: write_flush_pulse();
        3: read_flush_pulse();
        4: begin
          write_stopped = 1'b1;
          #($urandom_range(200, 0) * 1000);
          write_stopped = 1'b0;
        end
        5: begin
          read_stopped = 1'b1;
          #($urandom_range(200, 0) * 1000);
          read_stopped = 1'b0;
        end
        6: write_period = 2 * $urandom_range(20000, 1000);
        7: read_period = 2 * $urandom_range(20000, 1000);
        8: begin
          fork
            write_reset();
            read_reset();
          join
        end
        default: begin
          fork
            write_flush_pulse();
            begin
              #($urandom_range(5000, 0));
              read_reset();
            end
          join
        end
      endcase
    end

    // With no more clears, every word written must come out
    #(2000 * 1000);
    force write_valid = 1'b0;
    #(1000 * 1000);
    check(last_popped + 1 == next_value, $sformatf(
          "drain ended at %0d, last written %0d", last_popped, next_value - 1));
    check(pops > 100, $sformatf("only %0d words read", pops));
    $display("%0d written, %0d read, %0d clears, %0d checks, %0d errors", pushes, pops,
             clear_time.size(), checks, errors);
    if (errors == 0) begin
      $display("PASS");
    end else begin
      $display("FAIL");
    end
    $finish;
  end

  // WATCHDOG
  initial begin
    #(64'd2_000_000_000);
    $display("ERROR: watchdog expired");
    $display("FAIL");
    $finish;
  end

endmodule
