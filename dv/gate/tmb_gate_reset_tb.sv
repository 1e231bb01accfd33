`timescale 1ns / 1ps
module tmb_gate_reset_tb;
  import tmb_pkg::*;
  import tmb_build_pkg::*;

  localparam real CLK_HALF = 1.1765;  // 425 MHz
  localparam real TCK_HALF = 10.0;  // 50 MHz
  localparam real START_DELAY = 25.0;  // both resets high, clocks running, before they fall
  localparam int RESET_CLOCKS = 64;
  localparam int BOOT_LIMIT = 20000;  // clocks from the release of rst_n, from the specification
  localparam int AFTER_BOOT_CLOCKS = 2000;
  localparam int ALL_DATA_BITS = ARRAYS * MAX_DATA_BITS;

  // CLOCKS
  logic clk = 1'b0;
  logic tck = 1'b0;

  always #(CLK_HALF) clk = ~clk;
  always #(TCK_HALF) tck = ~tck;

  // INPUTS
  logic rst_n = 1'b1;
  logic trst_n = 1'b1;
  logic tms = 1'b1;
  logic tdi = 1'b0;
  logic port_in_valid = 1'b0;
  logic [31:0] port_in_data = '0;
  logic port_out_ready = 1'b1;
  logic [ARRAYS-1:0] func_read = '0;
  logic [ARRAYS-1:0][ROW_BITS-1:0] func_read_addr = '0;
  logic [ARRAYS-1:0] func_write = '0;
  logic [ARRAYS-1:0][ROW_BITS-1:0] func_write_addr = '0;
  logic [ARRAYS-1:0][MAX_DATA_BITS-1:0] func_write_data = '0;
  logic [NODES-1:0][CHAINS_PER_NODE-1:0] scan_out = '0;

  // OUTPUTS
  logic tdo;
  logic tdo_enable;
  logic port_in_ready;
  logic port_out_valid;
  logic [31:0] port_out_data;
  logic [ARRAYS-1:0][MAX_DATA_BITS-1:0] func_read_data;
  logic [ARRAYS-1:0] test_active;
  logic [ARRAYS-1:0] func_read_corrected;
  logic [ARRAYS-1:0] func_read_uncorrectable;
  logic [NODES-1:0] scan_clk;
  logic [NODES-1:0] scan_enable;
  logic [NODES-1:0][CHAINS_PER_NODE-1:0] scan_in;
  logic fuse_clk;
  logic fuse_select;
  logic fuse_data_out;
  logic fuse_data_in;
  logic fuse_busy;
  logic boot_done;
  logic boot_error;
  logic irq_done;
  logic irq_fail;
  logic irq_ecc;

  tmb_top dut (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .tck                    (tck),
      .trst_n                 (trst_n),
      .tms                    (tms),
      .tdi                    (tdi),
      .tdo                    (tdo),
      .tdo_enable             (tdo_enable),
      .port_in_valid          (port_in_valid),
      .port_in_ready          (port_in_ready),
      .port_in_data           (port_in_data),
      .port_out_valid         (port_out_valid),
      .port_out_ready         (port_out_ready),
      .port_out_data          (port_out_data),
      .func_read              (func_read),
      .func_read_addr         (func_read_addr),
      .func_read_data         (func_read_data),
      .func_write             (func_write),
      .func_write_addr        (func_write_addr),
      .func_write_data        (func_write_data),
      .test_active            (test_active),
      .func_read_corrected    (func_read_corrected),
      .func_read_uncorrectable(func_read_uncorrectable),
      .scan_clk               (scan_clk),
      .scan_enable            (scan_enable),
      .scan_in                (scan_in),
      .scan_out               (scan_out),
      .fuse_clk               (fuse_clk),
      .fuse_select            (fuse_select),
      .fuse_data_out          (fuse_data_out),
      .fuse_data_in           (fuse_data_in),
      .fuse_busy              (fuse_busy),
      .boot_done              (boot_done),
      .boot_error             (boot_error),
      .irq_done               (irq_done),
      .irq_fail               (irq_fail),
      .irq_ecc                (irq_ecc)
  );

  // Blank fuses
  tmb_fuse_model fuse (
      .fuse_clk     (fuse_clk),
      .fuse_select  (fuse_select),
      .fuse_data_out(fuse_data_out),
      .fuse_data_in (fuse_data_in),
      .fuse_busy    (fuse_busy)
  );

  // CONTROL OUTPUTS
  // Every output that qualifies, enables or clocks something outside the block. Data outputs
  // (tdo, port_out_data, func_read_data, func_read_corrected, func_read_uncorrectable, scan_in,
  // fuse_data_out) are only counted, because they are read only while one of these says so.
  localparam int CONTROLS = 13;
  localparam string CONTROL_NAME[CONTROLS] = '{
      "tdo_enable",
      "port_in_ready",
      "port_out_valid",
      "test_active",
      "scan_clk",
      "scan_enable",
      "fuse_clk",
      "fuse_select",
      "boot_done",
      "boot_error",
      "irq_done",
      "irq_fail",
      "irq_ecc"
  };

  typedef logic [63:0] sample_t;

  function automatic sample_t control(int index);
    case (index)
      0: return sample_t'(tdo_enable);
      1: return sample_t'(port_in_ready);
      2: return sample_t'(port_out_valid);
      3: return sample_t'(test_active);
      4: return sample_t'(scan_clk);
      5: return sample_t'(scan_enable);
      6: return sample_t'(fuse_clk);
      7: return sample_t'(fuse_select);
      8: return sample_t'(boot_done);
      9: return sample_t'(boot_error);
      10: return sample_t'(irq_done);
      11: return sample_t'(irq_fail);
      default: return sample_t'(irq_ecc);
    endcase
  endfunction

  function automatic int unknown_bits(logic [ALL_DATA_BITS-1:0] value);
    int count = 0;
    for (int b = 0; b < $bits(value); b++) begin
      count += int'($isunknown(value[b]));
    end
    return count;
  endfunction

  // SAMPLING
  // Outputs are sampled a quarter period after both edges of clk, so that a gated clock is seen in
  // its high phase as well as its low one.
  bit checking = 1'b0;
  int cycle;  // rising edges of clk since the release of the resets
  int unknown_samples[CONTROLS];
  int first_unknown[CONTROLS];
  int last_unknown[CONTROLS];
  sample_t before_reset[CONTROLS];
  sample_t at_release[CONTROLS];
  int unknown_before_reset;
  int samples;

  always @(posedge clk) begin
    if (checking) begin
      cycle <= cycle + 1;
    end
  end

  always @(posedge clk or negedge clk) begin
    #(CLK_HALF / 2);
    if (checking) begin
      samples++;
      for (int c = 0; c < CONTROLS; c++) begin
        if ($isunknown(control(c))) begin
          if (unknown_samples[c] == 0) begin
            first_unknown[c] = cycle;
          end
          unknown_samples[c]++;
          last_unknown[c] = cycle;
        end
      end
    end
  end

  // SEQUENCE
  int boot_cycle;

  initial begin
    for (int c = 0; c < CONTROLS; c++) begin
      unknown_samples[c] = 0;
      first_unknown[c] = -1;
      last_unknown[c] = -1;
    end
    cycle = 0;
    samples = 0;
    boot_cycle = -1;

    // Both resets fall at once, are held, and rise together at a falling edge of clk
    #(START_DELAY);
    unknown_before_reset = 0;
    for (int c = 0; c < CONTROLS; c++) begin
      before_reset[c] = control(c);
      unknown_before_reset += int'($isunknown(before_reset[c]));
    end
    rst_n  = 1'b0;
    trst_n = 1'b0;
    repeat (RESET_CLOCKS) @(posedge clk);
    @(negedge clk);
    rst_n  = 1'b1;
    trst_n = 1'b1;
    for (int c = 0; c < CONTROLS; c++) begin
      at_release[c] = control(c);
    end
    checking = 1'b1;

    // Boot with blank fuses, then idle
    fork
      begin
        wait (boot_done === 1'b1);
        boot_cycle = cycle;
      end
      begin
        wait (cycle >= BOOT_LIMIT);
      end
    join_any
    disable fork;
    repeat (AFTER_BOOT_CLOCKS) @(posedge clk);
    @(negedge clk);
    checking = 1'b0;

    // REPORT
    $display("reset held for %0d clocks, %0d samples checked over %0d clocks after release",
             RESET_CLOCKS, samples, cycle);
    $display("%-15s %-13s %-10s %8s %8s %8s", "output", "before reset", "at release", "unknown",
             "first", "last");
    for (int c = 0; c < CONTROLS; c++) begin
      automatic string prior = $isunknown(before_reset[c]) ? "unknown" : "known";
      automatic string released = $isunknown(at_release[c]) ? "unknown" : "known";
      $display("%-15s %-13s %-10s %8d %8d %8d", CONTROL_NAME[c], prior, released,
               unknown_samples[c], first_unknown[c], last_unknown[c]);
    end
    $display("unknown data output bits at the end: tdo %0d, port_out_data %0d,", $isunknown(tdo),
             unknown_bits(ALL_DATA_BITS'(port_out_data)));
    $display("  func_read_data %0d, func_read_corrected %0d, func_read_uncorrectable %0d,",
             unknown_bits(func_read_data), unknown_bits(ALL_DATA_BITS'(func_read_corrected)),
             unknown_bits(ALL_DATA_BITS'(func_read_uncorrectable)));
    $display("  scan_in %0d, fuse_data_out %0d", unknown_bits(ALL_DATA_BITS'(scan_in)),
             $isunknown(fuse_data_out));

    // A netlist that was known before its reset did not start from X, and proves nothing
    if (unknown_before_reset == 0) begin
      $error("every control output was known before the resets fell");
    end
    if (boot_cycle < 0) begin
      $error("boot_done not high within %0d clocks of the release of rst_n", BOOT_LIMIT);
    end else begin
      $display("boot_done high %0d clocks after the release of rst_n, boot_error %b", boot_cycle,
               boot_error);
    end
    for (int c = 0; c < CONTROLS; c++) begin
      if (unknown_samples[c] != 0) begin
        $error("%s unknown in %0d samples after reset, first at clock %0d", CONTROL_NAME[c],
               unknown_samples[c], first_unknown[c]);
      end
    end
    $finish;
  end

endmodule
