module tb_scan;
  import tmb_pkg::*;
  import tmb_build_pkg::*;

  localparam int NODE_ID = (NODES > 4) ? 6 : 2;  // not in word 0 byte 0 of a vector
  localparam int NODE_WORD = (NODE_ID * CHAINS_PER_NODE) / 32;
  localparam int NODE_SHIFT = (NODE_ID * CHAINS_PER_NODE) % 32;
  localparam int CELLS = 5;  // cells of every modelled chain
  localparam logic [31:0] POLY = 32'h0040_0007;  // x^32 + x^22 + x^2 + x + 1 without x^32
  localparam longint WATCHDOG = 2_000_000;

  // CLOCK AND RESET
  logic clk;
  logic rst;

  initial clk = 1'b0;
  always #5 clk = ~clk;

  longint cycle;
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG) begin
      $display("FAIL watchdog at cycle %0d", cycle);
      $finish;
    end
  end

  // DEVICE UNDER TEST
  tmb_stream_if scan_flits ();

  logic config_write;
  logic [15:0] config_chain_length;
  logic [3:0] config_capture_count;
  logic config_compare;
  logic [7:0] config_compare_mask;
  logic capture_strobe;
  logic scan_idle;
  word_t [3:0] report;
  logic scan_clk;
  logic scan_enable;
  logic [7:0] scan_in;
  logic [7:0] scan_out;

  tmb_scan_node #(
      .NODE_ID(NODE_ID)
  ) dut (
      .clk                 (clk),
      .rst                 (rst),
      .scan_flits          (scan_flits),
      .config_write        (config_write),
      .config_chain_length (config_chain_length),
      .config_capture_count(config_capture_count),
      .config_compare      (config_compare),
      .config_compare_mask (config_compare_mask),
      .capture_strobe      (capture_strobe),
      .scan_idle           (scan_idle),
      .report              (report),
      .scan_clk            (scan_clk),
      .scan_enable         (scan_enable),
      .scan_in             (scan_in),
      .scan_out            (scan_out)
  );

  // CHAIN MODELS
  // Cell CELLS-1 drives the chain output. A capture pulse inverts every cell and flips cell 0
  // once more on odd chains, so every chain captures a different pattern.
  logic [CELLS-1:0] chain[8];
  int errors;
  int shifts_seen;
  int captures_seen;

  for (genvar c = 0; c < 8; c++) begin : g_out
    assign scan_out[c] = chain[c][CELLS-1];
  end

  // Expected events in order: a shift with its data (0 .. 255), or a capture pulse (-1)
  int expected_events[$];

  // Reference unload state
  int ref_unload_left;
  int ref_unload_index;
  logic [31:0] ref_misr;
  int ref_fail_count;
  int ref_first_fail;
  bit ref_fail_seen;
  logic [7:0] ref_fail_chains;
  bit ref_compare;
  int ref_chain_length;
  logic [7:0] ref_mask;
  int ref_pulses_left;
  int ref_capture_count;
  int expected_for_shift[$];  // expected byte per compare-mode shift, -1 for none
  longint first_shift_cycle[$];

  function automatic logic [31:0] misr_bit(logic [31:0] state, logic data);
    logic feedback;
    feedback = state[31] ^ data;
    state = state << 1;
    if (feedback) state = state ^ POLY;
    return state;
  endfunction

  always @(posedge scan_clk) begin
    if (rst === 1'b0) chain_edge();
  end

  task automatic chain_edge();
    logic [7:0] leaving;
    int expected;
    for (int c = 0; c < 8; c++) leaving[c] = chain[c][CELLS-1];
    if (scan_enable) begin
      shifts_seen++;
      if (expected_events.size() == 0) begin
        errors++;
        $display("ERROR cycle %0d: unexpected shift of %02h", cycle, scan_in);
      end else begin
        expected = expected_events.pop_front();
        if (expected != int'(scan_in)) begin
          errors++;
          $display("ERROR cycle %0d: shift of %02h where %0d was expected", cycle, scan_in,
                   expected);
        end
      end

      // Unload reference
      if (ref_unload_left > 0) begin
        ref_unload_left--;
        if (!ref_compare) begin
          for (int c = 0; c < 8; c++) ref_misr = misr_bit(ref_misr, leaving[c]);
        end else begin
          int want;
          want = (expected_for_shift.size() > 0) ? expected_for_shift.pop_front() : -1;
          if (want >= 0 && ((leaving ^ 8'(want)) & ref_mask) != 0) begin
            if (ref_fail_count < 65535) ref_fail_count++;
            if (!ref_fail_seen) begin
              ref_fail_seen  = 1;
              ref_first_fail = ref_unload_index;
            end
            ref_fail_chains |= (leaving ^ 8'(want)) & ref_mask;
          end
        end
        if (ref_unload_index < 65535) ref_unload_index++;
      end else if (ref_compare && expected_for_shift.size() > 0) begin
        void'(expected_for_shift.pop_front());
      end

      for (int c = 0; c < 8; c++) chain[c] <= {chain[c][CELLS-2:0], scan_in[c]};
    end else begin
      captures_seen++;
      if (expected_events.size() == 0 || expected_events[0] != -1) begin
        errors++;
        $display("ERROR cycle %0d: unexpected capture pulse", cycle);
      end else begin
        void'(expected_events.pop_front());
      end
      for (int c = 0; c < 8; c++) chain[c] <= ~chain[c] ^ CELLS'(c % 2);
      ref_pulses_left--;
      if (ref_pulses_left == 0) begin
        ref_unload_left = ref_chain_length;
      end
    end
  endtask

  // FLIT DRIVER
  typedef struct {
    flit_t flit;
    int    gap_before;  // idle clocks ahead of this flit
  } queued_flit_t;

  queued_flit_t flit_queue[$];
  int stall_percent;
  int gap_done;

  always @(posedge clk) begin
    if (rst) begin
      scan_flits.valid <= 1'b0;
      gap_done = 0;
    end else begin
      if (scan_flits.valid && scan_flits.ready) begin
        void'(flit_queue.pop_front());
        gap_done = 0;
      end
      if (scan_flits.valid && !scan_flits.ready) begin
        // Held until taken
      end else if (flit_queue.size() == 0 || $urandom_range(99) < stall_percent) begin
        scan_flits.valid <= 1'b0;
      end else if (gap_done < flit_queue[0].gap_before) begin
        scan_flits.valid <= 1'b0;
        gap_done++;
      end else begin
        scan_flits.valid <= 1'b1;
        scan_flits.flit  <= flit_queue[0].flit;
      end
    end
  end

  // Capture epoch that the injection tags the next packets with
  epoch_t packet_epoch;
  int captures_given;

  function automatic void queue_flit(logic first, logic last, verdict_e verdict, word_t data,
                                     int gap);
    queued_flit_t entry;
    entry.flit = '{
        first: first,
        last: last,
        port: PORT_PARALLEL,
        epoch: packet_epoch,
        verdict: verdict,
        data: data
    };
    entry.gap_before = gap;
    flit_queue.push_back(entry);
  endfunction

  task automatic drain();
    while (flit_queue.size() != 0) @(posedge clk);
  endtask

  // Payload of whole vectors with this node's slices taken from the bench's random stream
  function automatic logic [7:0] slice_of(word_t words[$], int vector);
    return words[vector*VECTOR_WORDS+NODE_WORD][NODE_SHIFT+:8];
  endfunction

  // Queues a packet as the framer sends it. Pass and CRC-fail verdicts ride on the last payload
  // word, and an aborted packet stops after cut_at words and ends with a tail of its own.
  function automatic void queue_packet(word_t words[$], verdict_e verdict, int cut_at, int gap);
    queue_flit(1'b1, 1'b0, VERDICT_NONE, $urandom(), gap);
    queue_flit(1'b0, 1'b0, VERDICT_NONE, {OP_SCAN_DATA, 9'(words.size()), 15'd0}, 0);
    if (verdict == VERDICT_ABORTED) begin
      for (int i = 0; i < cut_at; i++) queue_flit(1'b0, 1'b0, VERDICT_NONE, words[i], 0);
      queue_flit(1'b0, 1'b1, verdict, $urandom(), 0);
    end else begin
      for (int i = 0; i < words.size(); i++) begin
        queue_flit(1'b0, i == words.size() - 1, (i == words.size() - 1) ? verdict : VERDICT_NONE,
                   words[i], 0);
      end
    end
  endfunction

  task automatic send_packet(word_t words[$], verdict_e verdict, int cut_at);
    queue_packet(words, verdict, cut_at, 0);
    drain();
  endtask

  function automatic void expect_packet(word_t words[$]);
    int vectors;
    vectors = words.size() / VECTOR_WORDS;
    if (!ref_compare) begin
      for (int v = 0; v < vectors; v++) expected_events.push_back(int'(slice_of(words, v)));
    end else begin
      for (int v = 0; v < vectors; v += 2) begin
        expected_events.push_back(int'(slice_of(words, v)));
        expected_for_shift.push_back((v + 1 < vectors) ? int'(slice_of(words, v + 1)) : -1);
      end
    end
  endfunction

  function automatic void expect_capture();
    for (int p = 0; p < ref_capture_count; p++) expected_events.push_back(-1);
  endfunction

  function automatic word_t random_words(int vectors, output word_t words[$]);
    words = {};
    for (int i = 0; i < vectors * VECTOR_WORDS; i++) words.push_back($urandom());
    return '0;
  endfunction

  // CONTROL
  task automatic configure(int length, int pulses, bit compare, logic [7:0] mask);
    @(posedge clk);
    config_write <= 1'b1;
    config_chain_length <= 16'(length);
    config_capture_count <= 4'(pulses);
    config_compare <= compare;
    config_compare_mask <= mask;
    @(posedge clk);
    config_write <= 1'b0;
    ref_compare = compare;
    ref_chain_length = length;
    ref_capture_count = pulses;
    ref_mask = mask;
    ref_unload_left = 0;
    ref_unload_index = 0;
    ref_misr = '0;
    ref_fail_count = 0;
    ref_first_fail = 0;
    ref_fail_seen = 0;
    ref_fail_chains = '0;
    expected_for_shift = {};
  endtask

  task automatic wait_idle(int limit);
    int waited;
    waited = 0;
    // The flag is sampled twice, a clock apart, as the root's settling does
    while (!(scan_idle && expected_events.size() == 0)) begin
      @(posedge clk);
      waited++;
      if (waited > limit) begin
        errors++;
        $display("ERROR cycle %0d: no idle within %0d clocks, %0d events left", cycle, limit,
                 expected_events.size());
        return;
      end
    end
  endtask

  // Packets queued from here on were injected after this capture, as far as the node can tell
  task automatic capture();
    ref_pulses_left = ref_capture_count;
    expect_capture();
    captures_given++;
    packet_epoch = epoch_t'(captures_given);
    @(posedge clk);
    capture_strobe <= 1'b1;
    @(posedge clk);
    capture_strobe <= 1'b0;
  endtask

  task automatic check_report(string what);
    logic [31:0] want[4];
    want[0] = ref_misr;
    want[1] = 32'(ref_fail_count);
    want[2] = {ref_fail_seen, 15'd0, 16'(ref_first_fail)};
    want[3] = 32'(ref_fail_chains);
    for (int w = 0; w < 4; w++) begin
      if (report[w] !== want[w]) begin
        errors++;
        $display("ERROR %s: report word %0d is %08h, reference %08h", what, w, report[w], want[w]);
      end
    end
    $display("%s: report %08h %08h %08h %08h", what, report[0], report[1], report[2], report[3]);
  endtask

  task automatic reset_dut();
    rst <= 1'b1;
    scan_flits.flit <= '0;
    flit_queue = {};
    config_write <= 1'b0;
    config_chain_length <= '0;
    config_capture_count <= '0;
    config_compare <= 1'b0;
    config_compare_mask <= '0;
    capture_strobe <= 1'b0;
    packet_epoch   = '0;
    captures_given = 0;
    repeat (4) @(posedge clk);
    rst <= 1'b0;
    @(posedge clk);
  endtask

  // TESTS
  // Pass, CRC-fail and aborted packets with stalls, two patterns and their MISR
  task automatic test_verdicts();
    word_t words[$];
    stall_percent = 20;
    configure(CELLS, 2, 1'b0, 8'hFF);
    for (int pattern = 0; pattern < 3; pattern++) begin
      for (int p = 0; p < 6; p++) begin
        int kind;
        int vectors;
        vectors = 1 + $urandom_range(7);
        void'(random_words(vectors, words));
        kind = $urandom_range(2);
        if (kind == 0) begin
          expect_packet(words);
          send_packet(words, VERDICT_PASS, 0);
        end else begin
          send_packet(words, (kind == 1) ? VERDICT_CRC : VERDICT_ABORTED, $urandom_range(
                      words.size()));
        end
      end
      wait_idle(20000);
      capture();
      wait_idle(2000);
    end
    // Unload the last capture through one more load
    void'(random_words(CELLS, words));
    expect_packet(words);
    send_packet(words, VERDICT_PASS, 0);
    wait_idle(20000);
    check_report("verdicts");
  endtask

  // Back-to-back packets with no gap, a failed one between them
  task automatic test_back_to_back();
    word_t words[$];
    stall_percent = 0;
    configure(CELLS, 1, 1'b0, 8'hFF);
    void'(random_words(CELLS, words));
    expect_packet(words);
    send_packet(words, VERDICT_PASS, 0);
    wait_idle(20000);
    capture();
    for (int p = 0; p < 12; p++) begin
      void'(random_words(4 + $urandom_range(12), words));
      if (p % 5 == 3) begin
        send_packet(words, VERDICT_ABORTED, words.size() / 2);
      end else begin
        expect_packet(words);
        send_packet(words, VERDICT_PASS, 0);
      end
    end
    wait_idle(50000);
    check_report("back_to_back");
  endtask

  // Packets of the next pattern, tagged one capture ahead, arrive before the strobe. They are
  // staged but never shifted before it, leave the idle flag set, and a head that finds both halves
  // taken is held. Six rounds take the epoch tag round its wrap.
  task automatic test_staging();
    word_t current[$];
    word_t next[4][$];
    int shifts_before;
    int head_stalls;
    int rounds;
    rounds = 6;
    stall_percent = 10;
    configure(CELLS, 3, 1'b0, 8'hFF);
    void'(random_words(6, current));
    expect_packet(current);
    queue_packet(current, VERDICT_PASS, 0, 0);

    for (int round = 0; round < rounds; round++) begin
      // Four packets of the next pattern, the third aborted on odd rounds
      packet_epoch = packet_epoch + 1'b1;
      for (int p = 0; p < 4; p++) begin
        void'(random_words(2 + $urandom_range(6), next[p]));
        if (p == 2 && round % 2 == 1) begin
          queue_packet(next[p], VERDICT_ABORTED, next[p].size() / 2, 0);
        end else begin
          queue_packet(next[p], VERDICT_PASS, 0, 0);
        end
      end

      // The current pattern shifts whole, then the node must report idle with the next one staged
      head_stalls = 0;
      for (int waited = 0; !(scan_idle && expected_events.size() == 0); waited++) begin
        @(posedge clk);
        if (scan_idle && expected_events.size() != 0) begin
          errors++;
          $display("ERROR cycle %0d: idle with %0d shifts of the current pattern left", cycle,
                   expected_events.size());
        end
        if (waited > 20000) begin
          errors++;
          $display("ERROR cycle %0d: no idle with the next pattern staged", cycle);
          break;
        end
      end

      // Nothing shifts before the strobe, and the head of a packet with both halves taken waits
      shifts_before = shifts_seen;
      repeat (300) begin
        @(posedge clk);
        if (scan_flits.valid && scan_flits.flit.first && !scan_flits.ready) head_stalls++;
        if (!scan_idle) begin
          errors++;
          $display("ERROR cycle %0d: idle dropped by a packet of the next pattern", cycle);
        end
      end
      if (shifts_seen != shifts_before) begin
        errors++;
        $display("ERROR round %0d: %0d shifts of the next pattern before its strobe", round,
                 shifts_seen - shifts_before);
      end
      if (head_stalls == 0 || dut.slot_state[0] != 2'd2 || dut.slot_state[1] != 2'd2) begin
        errors++;
        $display("ERROR round %0d: both halves not staged with a head held (%0d stalled clocks)",
                 round, head_stalls);
      end

      capture();
      for (int p = 0; p < 4; p++) begin
        if (!(p == 2 && round % 2 == 1)) expect_packet(next[p]);
      end
    end

    wait_idle(40000);
    check_report("staging");
  endtask

  // Compare mode: expected vectors with planted mismatches and a chain mask
  task automatic test_compare();
    word_t words[$];
    logic [CELLS-1:0] snapshot[8];
    logic [7:0] mask;
    mask = 8'b1011_0111;
    stall_percent = 10;
    configure(CELLS, 1, 1'b1, mask);
    void'(random_words(2 * CELLS, words));
    expect_packet(words);
    send_packet(words, VERDICT_PASS, 0);
    wait_idle(20000);
    for (int c = 0; c < 8; c++) snapshot[c] = ~chain[c] ^ CELLS'(c % 2);
    capture();
    wait_idle(2000);
    // Expected vectors from the captured cells, with every third vector disturbed
    void'(random_words(2 * CELLS, words));
    for (int v = 0; v < CELLS; v++) begin
      logic [7:0] predicted;
      for (int c = 0; c < 8; c++) predicted[c] = snapshot[c][CELLS-1-v];
      if (v % 3 == 1) predicted ^= 8'(1 << $urandom_range(7));
      // Chains outside the mask always differ, and must never count
      predicted ^= ~mask;
      words[(2*v+1)*VECTOR_WORDS+NODE_WORD][NODE_SHIFT+:8] = predicted;
    end
    expect_packet(words);
    send_packet(words, VERDICT_PASS, 0);
    wait_idle(20000);
    check_report("compare");
    if (ref_fail_count == 0) begin
      errors++;
      $display("ERROR: the compare test planted no counted mismatch");
    end
  endtask

  // Bus efficiency over back-to-back 256-word packets, two idle clocks per packet for the sync
  // and CRC words that the ring does not carry
  task automatic test_efficiency();
    word_t words[$];
    int packets;
    longint window;
    longint start;
    real efficiency;
    packets = 8;
    stall_percent = 0;
    configure(CELLS, 1, 1'b0, 8'hFF);
    first_shift_cycle = {};
    for (int p = 0; p < packets; p++) begin
      void'(random_words(MAX_SCAN_PAYLOAD / VECTOR_WORDS, words));
      expect_packet(words);
      queue_packet(words, VERDICT_PASS, 0, 2);
    end
    start = cycle;

    // Steady state runs from the first shift of the first packet to that of the last
    while (first_shift_cycle.size() < packets) begin
      @(posedge clk);
      if (dut.engine_state == 2'd1 && dut.phase == 2'd0 && dut.shift_index == '0) begin
        first_shift_cycle.push_back(cycle);
      end
    end
    wait_idle(400000);
    window = first_shift_cycle[packets-1] - first_shift_cycle[0];
    efficiency = real'((packets - 1) * MAX_SCAN_PAYLOAD) / real'(window);
    $display("efficiency: %0d payload words shifted in %0d bus clocks, %.2f%% of the bus",
             (packets - 1) * MAX_SCAN_PAYLOAD, window, 100.0 * efficiency);
    $display("whole run: %0d payload words from the first flit to the last shift in %0d clocks",
             packets * MAX_SCAN_PAYLOAD, cycle - start);
    if (VECTOR_WORDS == 4 && efficiency < 0.95) begin
      errors++;
      $display("ERROR: scan load below 95%% of the bus");
    end
  endtask

  // MAIN
  initial begin
    string test;
    int seed;
    cycle = 0;
    errors = 0;
    shifts_seen = 0;
    captures_seen = 0;
    if (!$value$plusargs("test=%s", test)) test = "verdicts";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    for (int c = 0; c < 8; c++) chain[c] = CELLS'($urandom());
    reset_dut();

    case (test)
      "verdicts": test_verdicts();
      "back_to_back": test_back_to_back();
      "staging": test_staging();
      "compare": test_compare();
      "efficiency": test_efficiency();
      default: begin
        errors++;
        $display("ERROR: unknown test %s", test);
      end
    endcase

    if (expected_events.size() != 0) begin
      errors++;
      $display("ERROR: %0d expected chain events never happened", expected_events.size());
    end
    if (shifts_seen == 0) begin
      errors++;
      $display("ERROR: no shift seen");
    end
    $display("%s seed %0d: %0d shifts, %0d capture pulses, %0d errors", test, seed, shifts_seen,
             captures_seen, errors);
    if (errors == 0) $display("PASS");
    else $display("FAIL");
    $finish;
  end

endmodule
