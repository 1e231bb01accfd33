module tb_repair;
  import tmb_pkg::*;
  import tmb_build_pkg::*;

  localparam int CHAIN_BITS = ARRAYS * REPAIR_BITS;
  localparam int CODE_BITS = 39;
  localparam int WATCHDOG_CLOCKS = 2_000_000;
  localparam int BOOT_LIMIT = 20_000;

  logic clk = 1'b0;
  logic rst = 1'b1;

  always #5 clk = ~clk;

  // DEVICE UNDER TEST
  logic request = 1'b0;
  logic [OPCODE_BITS-1:0] request_opcode = '0;
  logic [5:0] request_address = '0;
  logic ready;
  logic response;
  logic [STATUS_BITS-1:0] response_status;
  word_t [1:0] response_data;
  logic boot_done;
  logic boot_error;
  logic chain_shift;
  logic chain_update;
  logic chain_capture;
  logic chain_send;
  logic chain_return;
  logic fuse_clk;
  logic fuse_select;
  logic fuse_data_out;
  logic fuse_data_in;
  logic fuse_busy;

  tmb_repair_ctrl dut (
      .clk            (clk),
      .rst            (rst),
      .request        (request),
      .request_opcode (request_opcode),
      .request_address(request_address),
      .ready          (ready),
      .response       (response),
      .response_status(response_status),
      .response_data  (response_data),
      .boot_done      (boot_done),
      .boot_error     (boot_error),
      .chain_shift    (chain_shift),
      .chain_update   (chain_update),
      .chain_capture  (chain_capture),
      .chain_out      (chain_send),
      .chain_in       (chain_return),
      .fuse_clk       (fuse_clk),
      .fuse_select    (fuse_select),
      .fuse_data_out  (fuse_data_out),
      .fuse_data_in   (fuse_data_in),
      .fuse_busy      (fuse_busy)
  );

  tmb_fuse_model fuse (
      .fuse_clk     (fuse_clk),
      .fuse_select  (fuse_select),
      .fuse_data_out(fuse_data_out),
      .fuse_data_in (fuse_data_in),
      .fuse_busy    (fuse_busy)
  );

  // CHAIN MODEL
  // Each node registers the controls and its incoming bit on entry, and its segments behave as
  // the wrapper's: capture before shift, update into the active register.
  logic [REPAIR_BITS-1:0] segment[ARRAYS];
  logic [REPAIR_BITS-1:0] active[ARRAYS];
  logic stage_shift[NODES];
  logic stage_update[NODES];
  logic stage_capture[NODES];
  logic stage_data[NODES];
  int shift_count;  // shifts seen by node 0
  int update_count;
  int damage_at;  // shift count at which segment 0 bit 1 is flipped, -1 for none
  bit damage_every_load;
  int stuck_segment;  // segment whose output reads zero, -1 for none

  function automatic logic segment_out(int a);
    if (a == stuck_segment) return 1'b0;
    return segment[a][REPAIR_BITS-1];
  endfunction

  assign chain_return = segment_out(ARRAYS - 1);

  always @(posedge clk) begin
    if (rst) begin
      for (int n = 0; n < NODES; n++) begin
        stage_shift[n]   <= 1'b0;
        stage_update[n]  <= 1'b0;
        stage_capture[n] <= 1'b0;
        stage_data[n]    <= 1'b0;
      end
      for (int a = 0; a < ARRAYS; a++) begin
        segment[a] <= '0;
        active[a]  <= '0;
      end
    end else begin
      for (int n = 0; n < NODES; n++) begin
        stage_shift[n]   <= (n == 0) ? chain_shift : stage_shift[n-1];
        stage_update[n]  <= (n == 0) ? chain_update : stage_update[n-1];
        stage_capture[n] <= (n == 0) ? chain_capture : stage_capture[n-1];
        stage_data[n]    <= (n == 0) ? chain_send : segment_out(n * SLOTS - 1);
      end
      for (int a = 0; a < ARRAYS; a++) begin
        int n;
        n = a / SLOTS;
        if (stage_capture[n]) segment[a] <= active[a];
        else if (stage_shift[n])
          segment[a] <= {
            segment[a][REPAIR_BITS-2:0], (a % SLOTS == 0) ? stage_data[n] : segment_out(a - 1)
          };
        if (stage_update[n]) active[a] <= segment[a];
      end
      if (stage_shift[0]) shift_count <= shift_count + 1;
      if (chain_update) update_count <= update_count + 1;
      if (stage_shift[0] && shift_count == damage_at) begin
        // Bit 1 receives bit 0 at this edge, so inverting bit 0 flips the bit that lands there
        segment[0][1] <= ~segment[0][0];
        if (damage_every_load) damage_at <= damage_at + 3 * CHAIN_BITS;
        else damage_at <= -1;
      end
    end
  end

  // REFERENCE CODE
  // Check bits 5:0 are the XOR of the positions of the set data bits, the syndrome form of the
  // Hamming code.
  function automatic logic [CODE_BITS-1:0] ref_encode(word_t data);
    logic [5:0] check;
    logic overall;
    int position;
    int d;
    check = '0;
    d = 0;
    for (position = 3; position <= 38; position++) begin
      if (position == 4 || position == 8 || position == 16 || position == 32) continue;
      if (data[d]) check = check ^ 6'(position);
      d++;
    end
    overall = ^data ^ ^check;
    return {overall, check, data};
  endfunction

  function automatic word_t [31:0] ref_signature(output int length, output bit fits);
    word_t [31:0] words;
    int entries;
    words = '0;
    entries = 0;
    fits = 1'b1;
    for (int a = 0; a < ARRAYS; a++) begin
      repair_t r;
      r = repair_t'(active[a]);
      if (r.row0.valid || r.row1.valid || r.col0.valid || r.col1.valid) begin
        if (entries == 15) begin
          fits = 1'b0;
        end else begin
          words[1+2*entries] = {6'(a), r.row1, r.row0};
          words[2+2*entries] = {14'd0, r.col1, r.col0};
          entries++;
        end
      end
    end
    words[0] = {8'hA5, 16'd0, 8'(entries)};
    length   = 1 + 2 * entries;
    return words;
  endfunction

  function automatic word_t ref_chain_crc();
    logic [31:0] crc;
    crc = 32'hFFFF_FFFF;
    for (int a = ARRAYS - 1; a >= 0; a--) begin
      for (int b = REPAIR_BITS - 1; b >= 0; b--) begin
        crc = (crc >> 1) ^ ((crc[0] ^ active[a][b]) ? 32'hEDB8_8320 : 32'h0);
      end
    end
    return ~crc;
  endfunction

  function automatic logic [REPAIR_BITS-1:0] random_repair(int a);
    repair_t r;
    r = '0;
    r.row0 = '{valid: 1'($urandom), row: ROW_BITS'($urandom % SLOT_DEPTH[a%SLOTS])};
    r.row1 = '{valid: 1'($urandom), row: ROW_BITS'($urandom % SLOT_DEPTH[a%SLOTS])};
    r.col0 = '{valid: 1'($urandom), col: COL_BITS'($urandom % SLOT_WIDTH[a%SLOTS])};
    r.col1 = '{valid: 1'($urandom), col: COL_BITS'($urandom % SLOT_WIDTH[a%SLOTS])};
    return r;
  endfunction

  // CHECKS
  int passes = 0;
  int failures = 0;

  task automatic expect_true(bit condition, string what);
    if (condition) begin
      passes++;
      $display("PASS %s", what);
    end else begin
      failures++;
      $display("FAIL %s", what);
    end
  endtask

  // DRIVERS
  task automatic core_reset();
    rst = 1'b1;
    repeat (4) @(posedge clk);
    rst <= 1'b0;
  endtask

  task automatic wait_boot(output int clocks);
    clocks = 0;
    while (!boot_done && clocks < 10 * BOOT_LIMIT) begin
      @(posedge clk);
      clocks++;
    end
  endtask

  task automatic command(logic [OPCODE_BITS-1:0] opcode, logic [5:0] address = '0);
    int clocks;
    while (!ready) @(posedge clk);
    request <= 1'b1;
    request_opcode <= opcode;
    request_address <= address;
    @(posedge clk);
    request <= 1'b0;
    clocks = 0;
    while (!response && clocks < 400_000) begin
      @(posedge clk);
      clocks++;
    end
    if (!response) $fatal(1, "no response to opcode %0h", opcode);
  endtask

  function automatic bit active_matches(logic [REPAIR_BITS-1:0] expected[ARRAYS]);
    for (int a = 0; a < ARRAYS; a++) begin
      if (active[a] !== expected[a]) begin
        $display("  array %0d active %011h expected %011h", a, active[a], expected[a]);
        return 1'b0;
      end
    end
    return 1'b1;
  endfunction

  // Sets the active registers directly, as WRITE_REPAIR would, and returns the image a boot restores
  task automatic set_repairs(int repaired, output logic [REPAIR_BITS-1:0] restored[ARRAYS]);
    for (int a = 0; a < ARRAYS; a++) begin
      active[a]   = (a < repaired) ? random_repair(a) : '0;
      restored[a] = active[a];
      if (!(restored[a][43] || restored[a][34] || restored[a][25] || restored[a][12])) begin
        restored[a] = '0;
      end
    end
  endtask

  function automatic bit fuses_hold(word_t [31:0] words, int length);
    for (int k = 0; k < 32; k++) begin
      logic [CODE_BITS-1:0] expected;
      expected = (k < length) ? ref_encode(words[k]) : '0;
      if (fuse.peek(k) !== expected || fuse.peek(32 + k) !== expected) begin
        $display("  fuse word %0d: A %010h B %010h expected %010h", k, fuse.peek(k), fuse.peek(
                 32 + k), expected);
        return 1'b0;
      end
    end
    return 1'b1;
  endfunction

  // SEQUENCE
  initial begin
    int clocks;
    int length;
    int seed;
    bit fits;
    word_t [31:0] words;
    logic [REPAIR_BITS-1:0] restored[ARRAYS];
    logic [REPAIR_BITS-1:0] zeros[ARRAYS];

    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    damage_at = -1;
    damage_every_load = 1'b0;
    stuck_segment = -1;
    shift_count = 0;
    update_count = 0;
    for (int a = 0; a < ARRAYS; a++) zeros[a] = '0;

    // Encoder self-check against the decoder's expectations: zero codes to zero
    expect_true(ref_encode('0) == '0, "reference code maps zero data to a blank word");

    // BLANK BOOT
    core_reset();
    wait_boot(clocks);
    $display("  blank boot took %0d clocks", clocks);
    expect_true(boot_done && !boot_error && clocks <= BOOT_LIMIT,
                "blank fuses boot within 20,000 clocks");
    expect_true(active_matches(zeros), "blank boot leaves every repair register empty");

    // FUSE READ OF A BLANK WORD
    command(OP_FUSE_READ, 6'd40);
    expect_true(response_status == ST_OK && response_data[0] == '0 && response_data[1] == '0,
                "FUSE_READ of a blank word");

    // CHAIN CAPTURE AND LOAD
    set_repairs(ARRAYS, restored);
    command(OP_CHAIN_CAPTURE);
    expect_true(response_status == ST_OK && response_data[0] == ref_chain_crc(),
                "CHAIN_CAPTURE returns the CRC of the active registers");
    for (int a = 0; a < ARRAYS; a++) restored[a] = active[a];
    for (int a = 0; a < ARRAYS; a++) active[a] = '0;
    update_count = 0;
    command(OP_CHAIN_LOAD);
    expect_true(response_status == ST_OK && active_matches(restored) && update_count == 1,
                "CHAIN_LOAD restores the captured registers with one update");
    expect_true(response_data[0] == ref_chain_crc(), "CHAIN_LOAD returns the chain CRC");

    // DAMAGED CHAIN BIT IN PASS 2
    for (int a = 0; a < ARRAYS; a++) active[a] = '0;
    shift_count = 0;
    update_count = 0;
    damage_at = 2 * CHAIN_BITS - 3;
    command(OP_CHAIN_LOAD);
    expect_true(response_status == ST_OK && active_matches(restored) && update_count == 2,
                "a chain bit damaged in pass 2 is caught by the capture check and reloaded");
    shift_count = 0;
    update_count = 0;
    damage_at = 2 * CHAIN_BITS - 3;
    damage_every_load = 1'b1;
    command(OP_CHAIN_LOAD);
    expect_true(response_status == ST_CHAIN_ERROR && update_count == 2,
                "damage on both attempts gives CHAIN_ERROR");
    damage_at = -1;
    damage_every_load = 1'b0;
    stuck_segment = ARRAYS / 2;
    update_count = 0;
    command(OP_CHAIN_LOAD);
    expect_true(response_status == ST_CHAIN_ERROR && update_count == 0,
                "a broken chain link fails the pass 2 check without update");
    stuck_segment = -1;

    // SIGNATURE THAT DOES NOT FIT
    // Small build: 16 repaired arrays need 33 words. Large build: all 64 arrays repaired.
    set_repairs(ARRAYS, restored);
    for (int a = 0; a < ARRAYS; a++) active[a][12] = 1'b1;
    command(OP_FUSE_PROGRAM);
    expect_true(response_status == ST_FUSE_ERROR && fuse.programs == 0,
                "a signature of more than 32 words is FUSE_ERROR and programs nothing");

    // PROGRAM, VERIFY AND BOOT
    set_repairs(7, restored);
    words = ref_signature(length, fits);
    command(OP_FUSE_PROGRAM);
    expect_true(response_status == ST_OK && response_data[0] == 32'(length), $sformatf(
                "FUSE_PROGRAM of %0d words", length));
    expect_true(fuses_hold(words, length), "both copies hold the reference code words");
    command(OP_FUSE_VERIFY);
    expect_true(response_status == ST_OK && response_data[0] == 32'(length), "FUSE_VERIFY passes");
    command(OP_FUSE_READ, 6'd33);
    expect_true(response_data[0] == words[1] && response_data[1] == 32'(ref_encode(words[1]) >> 32),
                "FUSE_READ of copy B word 1");

    core_reset();
    wait_boot(clocks);
    expect_true(boot_done && !boot_error && active_matches(restored), "boot restores the repairs");

    // SINGLE AND DOUBLE ERRORS
    fuse.flip_bit(3, 17);
    for (int a = 0; a < ARRAYS; a++) active[a] = '0;
    command(OP_FUSE_BOOT);
    expect_true(
        response_status == ST_OK && response_data[0] == {8'd0, 8'd0, 8'd1, 8'(length)} &&
                active_matches(
        restored), "single error in copy A is corrected");

    fuse.flip_bit(32 + 5, 36);
    command(OP_FUSE_BOOT);
    expect_true(
        response_status == ST_OK && response_data[0] == {8'd0, 8'd0, 8'd1, 8'(length)} &&
                active_matches(
        restored), "single error in copy B is not read");

    fuse.flip_bit(3, 2);
    command(OP_FUSE_BOOT);
    expect_true(
        response_status == ST_OK && response_data[0] == {8'd0, 8'd1, 8'd0, 8'(length)} &&
                active_matches(
        restored), "double error in copy A takes the word from copy B");

    fuse.flip_bit(0, 38);
    fuse.flip_bit(0, 0);
    fuse.flip_bit(32, 9);
    command(OP_FUSE_BOOT);
    expect_true(
        response_status == ST_OK && response_data[0] == {8'd0, 8'd2, 8'd1, 8'(length)} &&
                active_matches(
        restored), "double error in A with a single error in B");

    command(OP_FUSE_VERIFY);
    expect_true(response_status == ST_FUSE_ERROR, "FUSE_VERIFY reports damaged fuse words");

    // FLIPPED FUSE BIT AT BOOT
    core_reset();
    wait_boot(clocks);
    expect_true(boot_done && !boot_error && active_matches(restored),
                "boot after reset with flipped fuse bits restores the repairs");

    fuse.flip_bit(32 + 3, 20);
    fuse.flip_bit(32 + 3, 21);
    core_reset();
    wait_boot(clocks);
    expect_true(boot_done && boot_error && active_matches(zeros),
                "double errors in both copies end boot with boot_error");
    command(OP_FUSE_BOOT);
    expect_true(response_status == ST_FUSE_ERROR && boot_done && boot_error,
                "FUSE_BOOT answers FUSE_ERROR for an uncorrectable word");

    // INVALID HEADER
    fuse.clear();
    fuse.preload(0, ref_encode(32'h5A00_0001));
    core_reset();
    wait_boot(clocks);
    expect_true(boot_done && boot_error, "an invalid header ends boot with boot_error");
    fuse.clear();
    command(OP_FUSE_BOOT);
    expect_true(response_status == ST_OK && !boot_error && active_matches(zeros),
                "FUSE_BOOT on blank fuses clears boot_error");

    // CORE RESET IN MID-PROGRAM
    // The reset cuts the first word's program while the macro is busy, and boot must not begin
    // its first read until busy has fallen
    fuse.clear();
    set_repairs(7, restored);
    while (!ready) @(posedge clk);
    request <= 1'b1;
    request_opcode <= OP_FUSE_PROGRAM;
    request_address <= '0;
    @(posedge clk);
    request <= 1'b0;
    clocks = 0;
    while (!fuse_busy && clocks < 100_000) begin
      @(posedge clk);
      clocks++;
    end
    expect_true(fuse_busy, "a program reaches the macro's busy time");
    core_reset();
    wait_boot(clocks);
    expect_true(boot_done && fuse.cuts == 1 && fuse.protocol_errors == 0,
                "boot after a core reset in mid-program waits for the macro's busy to fall");

    expect_true(fuse.protocol_errors == 0 && fuse.cuts == 1, "fuse protocol followed");
    $display("%0d passed, %0d failed", passes, failures);
    $finish;
  end

  // WATCHDOG
  initial begin
    repeat (WATCHDOG_CLOCKS) @(posedge clk);
    $display("FAIL watchdog after %0d clocks", WATCHDOG_CLOCKS);
    $display("%0d passed, %0d failed", passes, failures + 1);
    $fatal(1, "watchdog");
  end

endmodule
