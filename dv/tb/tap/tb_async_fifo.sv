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
  logic [$clog2(DEPTH):0] write_count;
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
      .write_count(write_count),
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

  bit replaying = 1'b0;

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
    if (!replaying) begin
      write_valid <= ($urandom_range(3, 0) != 0);
    end
    write_data <= next_value;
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
    if (!replaying) begin
      read_ready <= ($urandom_range(2, 0) != 0);
    end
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

  // RANDOM EVENTS
  task automatic run_events();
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
  endtask

  // DIRECTED PHASES
  // One side starts a clear with a flush, and when its handshake reaches the chosen phase one of
  // the two sides is reset or flushed. Both sides must then run again and every later word must
  // arrive. In half the cases the starting side is flushed again in its first clock of running, while
  // values of the earlier handshake may still be in flight. Each case runs with a fast and a slow
  // peer in both directions.
  localparam int PHASES = 5;
  localparam int unsigned FAST_PERIOD = 2000;
  localparam int unsigned SLOW_PERIOD = 38000;
  localparam longint SETTLE_TIME = 64'd4_000_000;  // 100 slow clocks

  int unsigned phase_cases = 0;
  int unsigned phase_hits = 0;

  function automatic int side_state(bit read_side);
    return read_side ? int'(dut.read_state) : int'(dut.write_state);
  endfunction

  task automatic wait_side_edge(bit read_side);
    if (read_side) begin
      @(posedge read_clk);
    end else begin
      @(posedge write_clk);
    end
  endtask

  task automatic start_clear(bit read_side);
    if (read_side) begin
      read_flush_pulse();
    end else begin
      write_flush_pulse();
    end
  endtask

  // Starts at once, not at the victim's next edge, so that it lands in the phase just seen
  task automatic clear_now(bit read_side, bit flush);
    #1;
    if (read_side && flush) begin
      read_flush = 1'b1;
    end else if (read_side) begin
      read_rst = 1'b1;
    end else if (flush) begin
      write_flush = 1'b1;
    end else begin
      write_rst = 1'b1;
    end
    wait_side_edge(read_side);
    record_clear();
    wait_side_edge(read_side);
    #1;
    read_flush  = 1'b0;
    read_rst    = 1'b0;
    write_flush = 1'b0;
    write_rst   = 1'b0;
  endtask

  function automatic bit side_active(bit read_side);
    return read_side ? read_active : write_active;
  endfunction

  task automatic phase_case(bit starter, int phase, bit victim, bit flush, bit again);
    bit reached = 1'b0;
    longint waited = 0;
    phase_cases++;
    start_clear(starter);
    while (!reached && waited < 400) begin
      if (side_state(starter) == phase) begin
        reached = 1'b1;
      end else begin
        wait_side_edge(starter);
        waited++;
      end
    end
    if (reached) begin
      phase_hits++;
      clear_now(victim, flush);
    end
    waited = 0;
    while (again && !side_active(
        starter
    ) && waited < 400) begin
      wait_side_edge(starter);
      waited++;
    end
    if (again) begin
      clear_now(starter, 1'b1);
    end
    #(SETTLE_TIME);
    check(write_active && read_active, $sformatf(
          "no run after a %s of the %s side in phase %0d of a %s clear",
          flush ? "flush" : "reset",
          victim ? "read" : "write",
          phase,
          starter ? "read" : "write"
          ));
  endtask

  task automatic run_phases();
    for (int ratio = 0; ratio < 2; ratio++) begin
      write_period = ratio == 0 ? FAST_PERIOD : SLOW_PERIOD;
      read_period  = ratio == 0 ? SLOW_PERIOD : FAST_PERIOD;
      for (int starter = 0; starter < 2; starter++) begin
        for (int phase = 0; phase < PHASES; phase++) begin
          for (int victim = 0; victim < 2; victim++) begin
            for (int flush = 0; flush < 2; flush++) begin
              for (int again = 0; again < 2; again++) begin
                phase_case(starter[0], phase, victim[0], flush[0], again[0]);
              end
            end
          end
        end
      end
    end
    check(phase_hits == phase_cases, $sformatf("%0d of %0d phases reached", phase_hits, phase_cases
          ));
  endtask

  // PROOF TRACE
  // A counterexample of the clearing proof against the three-phase handshake, one row of inputs
  // per step: write_clk, read_clk, write_rst, read_rst, write_flush, read_flush, write_valid and
  // read_ready. The read side ran on an acknowledge that the write side had sent before the read
  // side's last clear began, and read a word that was never written.
  localparam int TRACE_STEPS = 35;
  localparam time TRACE_STEP_TIME = 10000;
  localparam logic [7:0] TRACE[TRACE_STEPS] = '{
      8'b00110000,
      8'b11110000,
      8'b10100000,
      8'b01010000,
      8'b10110000,
      8'b01010000,
      8'b10101000,
      8'b01010000,
      8'b10100000,
      8'b01110000,
      8'b10100000,
      8'b01010000,
      8'b10100000,
      8'b01011000,
      8'b10101010,
      8'b11001010,
      8'b10101010,
      8'b01010110,
      8'b10001110,
      8'b00001110,
      8'b11100010,
      8'b00100010,
      8'b01000000,
      8'b10101110,
      8'b00010010,
      8'b10000010,
      8'b01000010,
      8'b10000010,
      8'b11010010,
      8'b00001011,
      8'b01010010,
      8'b10001011,
      8'b01011000,
      8'b10000001,
      8'b01000000
  };

  task automatic run_trace();
    replaying = 1'b1;
    write_stopped = 1'b1;
    read_stopped = 1'b1;
    #(TRACE_STEP_TIME);
    write_clk = 1'b0;
    read_clk  = 1'b0;
    for (int step = 0; step < TRACE_STEPS; step++) begin
      {write_clk, read_clk} = TRACE[step][7:6];
      #1;
      {write_rst, read_rst, write_flush, read_flush, write_valid, read_ready} = TRACE[step][5:0];
      if (TRACE[step][5:2] != '0) begin
        record_clear();
      end
      #(TRACE_STEP_TIME - 1);
    end
    write_rst = 1'b0;
    read_rst = 1'b0;
    write_flush = 1'b0;
    read_flush = 1'b0;
    write_clk = 1'b0;
    read_clk = 1'b0;
    replaying = 1'b0;
    write_period = FAST_PERIOD * 2;
    read_period = FAST_PERIOD * 3;
    write_stopped = 1'b0;
    read_stopped = 1'b0;
    #(SETTLE_TIME);
    check(write_active && read_active, "no run after the proof trace");
  endtask

  // MAIN
  int unsigned seed;
  string test_name;

  initial begin
    if (!$value$plusargs("seed=%d", seed)) begin
      seed = 1;
    end
    if (!$value$plusargs("test=%s", test_name)) begin
      test_name = "fifo";
    end
    void'($urandom(seed));
    write_period = 2 * $urandom_range(20000, 1000);
    read_period  = 2 * $urandom_range(20000, 1000);
    $display("test %s, seed %0d, periods %0d ps and %0d ps", test_name, seed, write_period,
             read_period);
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
    if (test_name == "phases") begin
      run_phases();
    end else if (test_name == "trace") begin
      run_trace();
    end else begin
      run_events();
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
