module tb;

  localparam int HARNESSES = 11;
  localparam longint CYCLE_LIMIT = 6_000_000;

  logic                   clk;
  int                     passed   [HARNESSES];
  int                     failed   [HARNESSES];
  bit     [HARNESSES-1:0] finished;
  longint                 cycles;

  initial clk = 1'b0;
  always #1 clk = ~clk;

  // SHAPES: ports, depth, width, latency
  slice_harness #(
      .TWO_PORT(1'b0),
      .DEPTH(64),
      .ADDR_BITS(6),
      .WIDTH(16),
      .LATENCY(1),
      .FAIL_SLOT(3),
      .RANDOM_RUNS(10),
      .SEED(64'd11)
  ) h_1p_64x16 (
      .clk(clk),
      .passed(passed[0]),
      .failed(failed[0]),
      .finished(finished[0])
  );

  slice_harness #(
      .TWO_PORT(1'b1),
      .DEPTH(64),
      .ADDR_BITS(6),
      .WIDTH(144),
      .LATENCY(2),
      .RANDOM_RUNS(10),
      .SEED(64'd12)
  ) h_1r1w_64x144 (
      .clk(clk),
      .passed(passed[1]),
      .failed(failed[1]),
      .finished(finished[1])
  );

  slice_harness #(
      .TWO_PORT(1'b0),
      .DEPTH(4096),
      .ADDR_BITS(12),
      .WIDTH(144),
      .LATENCY(2),
      .RANDOM_RUNS(3),
      .SEED(64'd13)
  ) h_1p_4096x144 (
      .clk(clk),
      .passed(passed[2]),
      .failed(failed[2]),
      .finished(finished[2])
  );

  slice_harness #(
      .TWO_PORT(1'b1),
      .DEPTH(4096),
      .ADDR_BITS(12),
      .WIDTH(16),
      .LATENCY(1),
      .RANDOM_RUNS(3),
      .SEED(64'd14)
  ) h_1r1w_4096x16 (
      .clk(clk),
      .passed(passed[3]),
      .failed(failed[3]),
      .finished(finished[3])
  );

  slice_harness #(
      .TWO_PORT(1'b1),
      .DEPTH(64),
      .ADDR_BITS(6),
      .WIDTH(64),
      .LATENCY(1),
      .FAIL_SLOT(0),
      .RANDOM_RUNS(8),
      .SEED(64'd15)
  ) h_1r1w_64x64 (
      .clk(clk),
      .passed(passed[4]),
      .failed(failed[4]),
      .finished(finished[4])
  );

  slice_harness #(
      .TWO_PORT(1'b0),
      .DEPTH(1024),
      .ADDR_BITS(10),
      .WIDTH(72),
      .LATENCY(2),
      .RANDOM_RUNS(4),
      .SEED(64'd16)
  ) h_1p_1024x72 (
      .clk(clk),
      .passed(passed[5]),
      .failed(failed[5]),
      .finished(finished[5])
  );

  slice_harness #(
      .TWO_PORT(1'b1),
      .DEPTH(128),
      .ADDR_BITS(7),
      .WIDTH(16),
      .LATENCY(2),
      .RANDOM_RUNS(8),
      .SEED(64'd17)
  ) h_1r1w_128x16 (
      .clk(clk),
      .passed(passed[6]),
      .failed(failed[6]),
      .finished(finished[6])
  );

  // ECC shapes of both builds' slot 2, an ECC 1R1W latency-1 shape and a narrow plain
  // single-port latency-2 shape of width 144, which no build has
  slice_harness #(
      .TWO_PORT(1'b0),
      .DEPTH(4096),
      .ADDR_BITS(12),
      .WIDTH(144),
      .LATENCY(2),
      .ECC(1'b1),
      .FAIL_SLOT(2),
      .RANDOM_RUNS(3),
      .SEED(64'd18)
  ) h_1p_4096x144_ecc (
      .clk(clk),
      .passed(passed[7]),
      .failed(failed[7]),
      .finished(finished[7])
  );

  slice_harness #(
      .TWO_PORT(1'b0),
      .DEPTH(1024),
      .ADDR_BITS(10),
      .WIDTH(72),
      .LATENCY(2),
      .ECC(1'b1),
      .RANDOM_RUNS(4),
      .SEED(64'd19)
  ) h_1p_1024x72_ecc (
      .clk(clk),
      .passed(passed[8]),
      .failed(failed[8]),
      .finished(finished[8])
  );

  slice_harness #(
      .TWO_PORT(1'b1),
      .DEPTH(64),
      .ADDR_BITS(6),
      .WIDTH(72),
      .LATENCY(1),
      .ECC(1'b1),
      .RANDOM_RUNS(10),
      .SEED(64'd20)
  ) h_1r1w_64x72_ecc (
      .clk(clk),
      .passed(passed[9]),
      .failed(failed[9]),
      .finished(finished[9])
  );

  slice_harness #(
      .TWO_PORT(1'b0),
      .DEPTH(64),
      .ADDR_BITS(6),
      .WIDTH(144),
      .LATENCY(2),
      .RANDOM_RUNS(8),
      .SEED(64'd21)
  ) h_1p_64x144 (
      .clk(clk),
      .passed(passed[10]),
      .failed(failed[10]),
      .finished(finished[10])
  );

  // RESULT AND WATCHDOG
  initial begin
    int total_passed;
    int total_failed;
    cycles = 0;
    while (finished != '1 && cycles < CYCLE_LIMIT) begin
      @(posedge clk);
      cycles++;
    end
    total_passed = 0;
    total_failed = 0;
    for (int i = 0; i < HARNESSES; i++) begin
      total_passed += passed[i];
      total_failed += failed[i];
      if (!finished[i]) begin
        $display("FAIL harness %0d did not finish within %0d cycles", i, CYCLE_LIMIT);
        total_failed++;
      end
    end
    $display("slice bench ran %0d cycles", cycles);
    $display("%0d passed, %0d failed", total_passed, total_failed);
    if (total_failed != 0) $fatal(1, "array-slice bench failed");
    $finish;
  end

endmodule
