`timescale 1ns / 1ps
module tb_tap;
  import tmb_pkg::*;

  localparam logic [31:0] TEST_IDCODE = 32'h1234_5679;
  localparam real CLK_HALF = 1.1765;  // 425 MHz
  localparam int WATCHDOG_TCK = 400000;

  // Reference controller states, in the order of the standard's state diagram
  typedef enum int {
    S_RESET,
    S_IDLE,
    S_SELECT_DR,
    S_CAPTURE_DR,
    S_SHIFT_DR,
    S_EXIT1_DR,
    S_PAUSE_DR,
    S_EXIT2_DR,
    S_UPDATE_DR,
    S_SELECT_IR,
    S_CAPTURE_IR,
    S_SHIFT_IR,
    S_EXIT1_IR,
    S_PAUSE_IR,
    S_EXIT2_IR,
    S_UPDATE_IR
  } ref_state_e;

  // Successor for TMS 0 and TMS 1
  ref_state_e successor[16][2] = '{
      '{S_IDLE, S_RESET},
      '{S_IDLE, S_SELECT_DR},
      '{S_CAPTURE_DR, S_SELECT_IR},
      '{S_SHIFT_DR, S_EXIT1_DR},
      '{S_SHIFT_DR, S_EXIT1_DR},
      '{S_PAUSE_DR, S_UPDATE_DR},
      '{S_PAUSE_DR, S_EXIT2_DR},
      '{S_SHIFT_DR, S_UPDATE_DR},
      '{S_IDLE, S_SELECT_DR},
      '{S_CAPTURE_IR, S_RESET},
      '{S_SHIFT_IR, S_EXIT1_IR},
      '{S_SHIFT_IR, S_EXIT1_IR},
      '{S_PAUSE_IR, S_UPDATE_IR},
      '{S_PAUSE_IR, S_EXIT2_IR},
      '{S_SHIFT_IR, S_UPDATE_IR},
      '{S_IDLE, S_SELECT_DR}
  };

  // Usual 1149.1 state encoding, which the controller uses
  logic [3:0] encoding[16] = '{
      4'hF,
      4'hC,
      4'h7,
      4'h6,
      4'h2,
      4'h1,
      4'h3,
      4'h0,
      4'h5,
      4'h4,
      4'hE,
      4'hA,
      4'h9,
      4'hB,
      4'h8,
      4'hD
  };

  // CLOCKS AND RESETS
  logic clk = 1'b0;
  logic rst = 1'b1;
  logic tck = 1'b0;
  logic trst_n = 1'b0;
  logic tms = 1'b1;
  logic tdi = 1'b0;
  real tck_half;

  always #(CLK_HALF) clk = ~clk;

  // DUT
  logic  tdo;
  logic  tdo_enable;
  logic  tap_in_reset;
  logic  packet_in_ready;
  logic  packet_out_valid;
  word_t packet_out_data;
  logic  packet_write;
  word_t packet_write_data;
  logic  packet_read;
  word_t status_snapshot;
  logic  boot_done = 1'b0;
  word_t status = '0;
  logic  tap_reset;
  tmb_word_if to_framer ();
  tmb_word_if from_egress ();
  logic from_egress_last;
  logic [3:0] outbound_words;
  logic [3:0] outbound_answers;

  tmb_tap #(
      .IDCODE(TEST_IDCODE)
  ) tap (
      .tck(tck),
      .trst_n(trst_n),
      .tms(tms),
      .tdi(tdi),
      .tdo(tdo),
      .tdo_enable(tdo_enable),
      .tap_in_reset(tap_in_reset),
      .packet_in_ready(packet_in_ready),
      .packet_out_valid(packet_out_valid),
      .packet_out_data(packet_out_data),
      .packet_write(packet_write),
      .packet_write_data(packet_write_data),
      .packet_read(packet_read),
      .status(status_snapshot)
  );

  tmb_tap_bridge bridge (
      .tck(tck),
      .tap_in_reset(tap_in_reset),
      .packet_in_ready(packet_in_ready),
      .packet_out_valid(packet_out_valid),
      .packet_out_data(packet_out_data),
      .packet_write(packet_write),
      .packet_write_data(packet_write_data),
      .packet_read(packet_read),
      .status_snapshot(status_snapshot),
      .clk(clk),
      .rst(rst),
      .boot_done(boot_done),
      .status(status),
      .tap_reset(tap_reset),
      .to_framer(to_framer),
      .from_egress(from_egress),
      .from_egress_last(from_egress_last),
      .outbound_words(outbound_words),
      .outbound_answers(outbound_answers)
  );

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

  // PACKET SCOREBOARDS
  typedef struct {
    word_t data;
    bit    last;
    int    session;
    int    core_epoch;
  } entry_t;

  entry_t inbound_expected[$];
  entry_t outbound_expected[$];
  int core_epoch = 0;  // advanced by every core reset
  int inbound_sent = 0;
  int inbound_received = 0;
  int outbound_received = 0;
  int refused_scans = 0;
  realtime boot_rise = 0;

  // Expected inbound word of the scan in progress, entered at its Update-DR
  bit pending_armed = 1'b0;
  bit pending_in_valid;
  word_t pending_word;
  int shift_bits;
  int capture_epoch;
  logic first_bit;

  // CAPTURE RULES
  // The snapshot shown by a capture was taken after the twelfth rising edge of TCK before it, and
  // STATUS reads zero for at most 32 rising edges after a reset of either side ends.
  localparam int SNAPSHOT_AGE = 12;
  localparam int CLEAR_EDGES = 32;
  localparam int EDGE_RING = 256;
  localparam int HISTORY_BITS = 16;

  typedef struct {
    int unsigned cycle;
    realtime     taken;
    word_t       word;
    bit          in_reset;
  } sample_t;

  typedef struct {
    realtime at;
    int      edge_index;
    realtime age_start;      // the edge SNAPSHOT_AGE edges back
    bit      reset_recent;   // a reset of either side in effect within CLEAR_EDGES edges
    bit      reset_in_age;   // a core reset began after age_start
    bit      boot_seen;      // boot done sampled high by the core after age_start
    bit      boot_steady;    // boot done high since before age_start
    bit      inbound_empty;
    word_t   status_seen;    // STATUS as a capture at the same edge would show it
  } capture_t;

  realtime edge_times[EDGE_RING];
  int edge_count = 0;
  sample_t history[1 << HISTORY_BITS];
  bit status_timestamp = 1'b0;  // bits 31:8 of the core status count clk cycles
  int unsigned clk_cycle = 1;
  realtime boot_last_high = -1.0;
  realtime core_reset_start = -1.0;
  realtime core_reset_end = -1.0;
  realtime tap_reset_end = -1.0;
  capture_t captured;
  int oldest_age = 0;
  int longest_clear = 0;

  always @(posedge rst) core_reset_start = $realtime;
  always @(negedge rst) core_reset_end = $realtime;
  always @(negedge tap_in_reset) tap_reset_end = $realtime;

  // Every core status word by its cycle count, as the bridge must write it
  always @(posedge clk) begin
    if (boot_done) begin
      boot_last_high = $realtime;
    end
    if (status_timestamp) begin
      history[status[8+:HISTORY_BITS]] = '{
          cycle: 32'(status[31:8]),
          taken: $realtime,
          word: {status[31:3], 1'b0, status[1], boot_done},
          in_reset: rst
      };
      clk_cycle++;
      status <= {24'(clk_cycle), 8'($urandom)};
    end
  end

  // Time of the rising edge that came a number of edges before edge index
  function automatic realtime edge_back(int index, int edges);
    if (index < edges) begin
      return -1.0e30;
    end
    return edge_times[(index-edges)%EDGE_RING];
  endfunction

  // Rising edges of TCK from a moment up to and including the captured one
  function automatic int edges_since(realtime moment);
    for (int edges = 1; edges < EDGE_RING / 2; edges++) begin
      if (edge_back(captured.edge_index, edges) <= moment) begin
        return edges;
      end
    end
    return EDGE_RING / 2;
  endfunction

  function automatic void record_capture();
    realtime clear_start;
    clear_start = edge_back(edge_count, CLEAR_EDGES);
    captured.at = $realtime;
    captured.edge_index = edge_count;
    captured.age_start = edge_back(edge_count, SNAPSHOT_AGE);
    captured.reset_recent = rst || tap_in_reset || core_reset_end > clear_start ||
        tap_reset_end > clear_start;
    captured.reset_in_age = core_reset_start > captured.age_start;
    captured.boot_seen = boot_last_high > captured.age_start;
    captured.boot_steady = boot_done && boot_rise < captured.age_start;
    captured.inbound_empty = inbound_expected.size() == 0;
    captured.status_seen = status_snapshot;
  endfunction

  function automatic void check_status_capture(word_t value);
    sample_t sample;
    int age;
    check(!value[2] || value[0], $sformatf("STATUS %h shows PACKET ready without boot done", value
          ));
    check(value[2] || !value[0] || captured.reset_recent, $sformatf(
          "STATUS %h shows boot done and no PACKET ready long after any reset", value));

    // Zero while the crossing is cleared
    if ({value[31:3], value[1:0]} == '0) begin
      age = edges_since(core_reset_end > tap_reset_end ? core_reset_end : tap_reset_end);
      if (!rst && age > longest_clear) begin
        longest_clear = age;
      end
      check(captured.reset_recent, "STATUS reads zero with no reset in the last 32 TCK cycles");
      return;
    end

    // Otherwise the core's word of one clk cycle
    sample = history[value[8+:HISTORY_BITS]];
    if (sample.cycle != 32'(value[31:8])) begin
      check(0, $sformatf("STATUS %h is no word of the core", value));
      return;
    end
    age = edges_since(sample.taken);
    if (age > oldest_age) begin
      oldest_age = age;
    end
    check(sample.taken > captured.age_start, $sformatf(
          "STATUS %h shows a snapshot %0d TCK cycles old", value, age));
    check(!sample.in_reset, $sformatf("STATUS %h taken during a core reset", value));
    check({value[31:3], 1'b0, value[1:0]} == sample.word, $sformatf(
          "STATUS %h, core word of that cycle %h", value, sample.word));
  endfunction

  function automatic void check_packet_capture(bit in_ready, bit out_valid);
    check(!out_valid, "PACKET out_valid with no response sent");
    if (in_ready) begin
      check(captured.boot_seen, "PACKET ready with boot done low through the last 12 TCK cycles");
      check(captured.status_seen[2] && captured.status_seen[0], $sformatf(
            "PACKET ready while STATUS reads %h", captured.status_seen));
    end else begin
      check(!captured.boot_steady || captured.reset_recent || !captured.inbound_empty,
            "PACKET not ready with boot done steady and no reset");
    end
  endfunction

  // HOST SIDE
  ref_state_e model = S_RESET;
  int session = 0;  // advanced by every TAP reset
  bit [15:0] visited;
  bit [15:0] visited_tms[2];

  task automatic pulse_trst();
    #(tck_half / 3);
    trst_n = 1'b0;
    model  = S_RESET;
    session++;
    pending_armed = 1'b0;
    #(tck_half);
    check(tdo_enable == 1'b0 && tap.state == encoding[S_RESET], "trst_n did not reset the TAP");
    trst_n = 1'b1;
    #(tck_half / 3);
  endtask

  // One TCK period. TMS and TDI change while TCK is low, and TDO is sampled before the rising edge.
  task automatic tck_cycle(input logic tms_value, input logic tdi_value, output logic tdo_value);
    tms = tms_value;
    tdi = tdi_value;
    #(tck_half);
    tdo_value = tdo;
    check(tap.state == encoding[model], $sformatf("state %h, reference %s", tap.state, model.name()
          ));
    check(tdo_enable == (model == S_SHIFT_DR || model == S_SHIFT_IR), $sformatf(
          "tdo_enable %0b in %s", tdo_enable, model.name()));
    visited[model] = 1'b1;
    visited_tms[tms_value][model] = 1'b1;
    if (model == S_CAPTURE_DR) begin
      shift_bits = 0;
      capture_epoch = core_epoch;
      record_capture();
    end
    if (model == S_SHIFT_DR) begin
      if (shift_bits == 0) begin
        first_bit = tdo_value;
      end
      shift_bits++;
    end
    if (model == S_UPDATE_DR && pending_armed) begin
      if (first_bit && pending_in_valid && shift_bits >= PACKET_DR_BITS &&
          capture_epoch == core_epoch && !captured.reset_in_age) begin
        inbound_expected.push_back('{data: pending_word, last: 1'b0, session: session,
                                    core_epoch: core_epoch});
        inbound_sent++;
      end
      pending_armed = 1'b0;
    end
    edge_times[edge_count%EDGE_RING] = $realtime;
    edge_count++;
    tck   = 1'b1;
    model = successor[model][tms_value];
    if (model == S_RESET) begin
      session++;
    end
    #(tck_half);
    tck = 1'b0;
  endtask

  task automatic step(input logic tms_value);
    logic unused;
    tck_cycle(tms_value, $urandom_range(1, 0), unused);
  endtask

  task automatic goto_reset();
    repeat (5) step(1'b1);
    check(model == S_RESET, "five TMS ones did not reach Test-Logic-Reset");
  endtask

  task automatic goto_idle();
    if (model != S_IDLE) begin
      repeat (5) step(1'b1);
      step(1'b0);
    end
  endtask

  // From Run-Test/Idle through a whole scan back to Run-Test/Idle. A pause is taken at a random
  // point when allowed.
  task automatic scan(input bit is_ir, input logic bits_in[$], output logic bits_out[$],
                      input bit allow_pause = 1'b1);
    logic value;
    int   pause_at;
    bits_out.delete();
    pause_at = (allow_pause && $urandom_range(3, 0) == 0) ? $urandom_range(bits_in.size() - 1, 0) :
        -1;
    step(1'b1);
    if (is_ir) begin
      step(1'b1);
    end
    step(1'b0);
    step(1'b0);
    foreach (bits_in[i]) begin
      tck_cycle(i == bits_in.size() - 1 || i == pause_at, bits_in[i], value);
      bits_out.push_back(value);
      if (i == pause_at && i != bits_in.size() - 1) begin
        step(1'b0);
        repeat ($urandom_range(3, 0)) step(1'b0);
        step(1'b1);
        step(1'b0);
      end
    end
    step(1'b1);
    step(1'b0);
  endtask

  task automatic ir_scan(input logic [3:0] code, output logic [3:0] captured);
    logic bits_in [$];
    logic bits_out[$];
    for (int i = 0; i < 4; i++) begin
      bits_in.push_back(code[i]);
    end
    scan(1'b1, bits_in, bits_out);
    for (int i = 0; i < 4; i++) begin
      captured[i] = bits_out[i];
    end
  endtask

  task automatic dr_scan32(input word_t value_in, output word_t value_out);
    logic bits_in [$];
    logic bits_out[$];
    for (int i = 0; i < 32; i++) begin
      bits_in.push_back(value_in[i]);
    end
    scan(1'b0, bits_in, bits_out);
    for (int i = 0; i < 32; i++) begin
      value_out[i] = bits_out[i];
    end
  endtask

  task automatic select(input logic [3:0] code);
    logic [3:0] captured;
    ir_scan(code, captured);
    check(captured == 4'b0101, $sformatf("Capture-IR gave %b", captured));
  endtask

  // One PACKET scan of nbits bits (34 for a whole one)
  task automatic packet_scan(input bit in_valid, input word_t word, input int nbits,
                             output bit in_ready, output bit out_valid, output word_t out_word);
    logic bits_in[$];
    logic bits_out[$];
    logic [PACKET_DR_BITS-1:0] shifted;
    shifted = {word, in_valid, 1'b0};
    for (int i = 0; i < nbits; i++) begin
      bits_in.push_back(shifted[i]);
    end
    pending_armed = 1'b1;
    pending_in_valid = in_valid;
    pending_word = word;
    scan(1'b0, bits_in, bits_out);
    pending_armed = 1'b0;
    in_ready = bits_out[0];
    out_valid = (nbits > 1) ? bits_out[1] : 1'b0;
    out_word = '0;
    for (int i = 2; i < nbits; i++) begin
      out_word[i-2] = bits_out[i];
    end
    if (in_ready) begin
      check(boot_done && $realtime > boot_rise, "PACKET ready before boot was done");
    end else begin
      refused_scans++;
    end
    if (out_valid) begin
      reads_scored = reads_seen;
      if (outbound_expected.size() == 0) begin
        check(0, $sformatf("response %h with nothing sent", out_word));
      end else begin
        entry_t head;
        head = outbound_expected.pop_front();
        if (nbits == PACKET_DR_BITS) begin
          check(head.data == out_word, $sformatf("response %h, expected %h", out_word, head.data));
          outbound_received++;
        end
      end
    end
  endtask

  // CORE SIDE MODELS
  bit framer_stall = 1'b0;
  bit egress_enable = 1'b0;
  word_t egress_queue[$];
  bit egress_last_queue[$];
  int egress_next = 1;

  always @(posedge clk) begin
    if (rst) begin
      to_framer.ready <= 1'b0;
    end else begin
      to_framer.ready <= !framer_stall && ($urandom_range(3, 0) != 0);
    end
  end

  // Inbound words must arrive exactly as the host sent them
  always @(posedge clk) begin
    if (to_framer.valid && to_framer.ready) begin
      check(!rst, "word delivered during core reset");
      if (inbound_expected.size() == 0) begin
        check(0, $sformatf("framer received %h, nothing expected", to_framer.data));
      end else begin
        check(to_framer.data == inbound_expected[0].data, $sformatf(
              "framer received %h, expected %h", to_framer.data, inbound_expected[0].data));
        void'(inbound_expected.pop_front());
        inbound_received++;
      end
    end
  end

  // Egress words offered at random; each one the bridge takes must reach the host in order
  always @(posedge clk) begin
    if (rst) begin
      from_egress.valid <= 1'b0;
      from_egress_last <= 1'b0;
      egress_queue.delete();
      egress_last_queue.delete();
    end else begin
      if (from_egress.valid && from_egress.ready) begin
        outbound_expected.push_back('{data: from_egress.data, last: from_egress_last,
                                    session: session, core_epoch: core_epoch});
        void'(egress_queue.pop_front());
        void'(egress_last_queue.pop_front());
      end
      if (egress_enable && egress_queue.size() < 4 && $urandom_range(5, 0) == 0) begin
        egress_queue.push_back({8'hE0 ^ 8'(core_epoch), 24'(egress_next)});
        egress_last_queue.push_back($urandom_range(3, 0) == 0);
        egress_next++;
      end
      from_egress.valid <= (egress_queue.size() != 0) && ($urandom_range(2, 0) != 0);
      from_egress.data  <= (egress_queue.size() != 0) ? egress_queue[0] : '0;
      from_egress_last  <= (egress_last_queue.size() != 0) ? egress_last_queue[0] : 1'b0;
    end
  end

  // OUTBOUND COUNTS
  // The core learns of a fetch a few clocks after its Update-DR, so the counts are compared with
  // the scoreboard only when every fetch has been scored and the last one is 12 clocks old. Checks
  // run at the falling edge, after both the bridge and the scoreboard have taken the rising edge.
  localparam real COUNT_SETTLE = 12 * 2 * CLK_HALF;
  int reads_seen = 0;
  int reads_scored = 0;
  realtime last_read = -1.0e30;
  int count_checks = 0;
  int reset_count_checks = 0;

  always @(posedge tck) begin
    if (packet_read && !tap_in_reset) begin
      reads_seen++;
      last_read = $realtime;
    end
  end

  function automatic int expected_answers();
    int answers = 0;
    foreach (outbound_expected[i]) begin
      answers += int'(outbound_expected[i].last);
    end
    return answers;
  endfunction

  always @(negedge clk) begin
    if (!rst && reads_seen == reads_scored && $realtime - last_read > COUNT_SETTLE) begin
      if (bridge.outbound_write_active && !tap_reset) begin
        count_checks++;
        check(int'(outbound_words) == outbound_expected.size(), $sformatf(
              "outbound FIFO counted %0d words, holds %0d", outbound_words,
              outbound_expected.size()));
        check(int'(outbound_answers) == expected_answers(), $sformatf(
              "outbound FIFO counted %0d responses, holds %0d", outbound_answers,
              expected_answers()));
      end
      if (tap_reset) begin
        reset_count_checks++;
        check(int'(outbound_answers) == expected_answers(), $sformatf(
              "TAP reset with %0d responses counted, %0d held", outbound_answers,
              expected_answers()));
      end
    end
  end

  // A TAP reset drops what the old session left in the crossing, and the egress flushes its buffer
  int tap_reset_pulses = 0;
  always @(posedge clk) begin
    if (tap_reset) begin
      tap_reset_pulses++;
      while (inbound_expected.size() != 0 && inbound_expected[0].session < session) begin
        void'(inbound_expected.pop_front());
      end
      outbound_expected.delete();
      egress_queue.delete();
      egress_last_queue.delete();
    end
  end

  // Access in the first clock after a reset: nothing may be taken or offered
  logic rst_last = 1'b1;
  logic tap_reset_last = 1'b0;
  always @(posedge clk) begin
    if ((rst_last && !rst) || tap_reset_last) begin
      check(!to_framer.valid && !from_egress.ready,
            "crossing open in the first clock after a reset");
    end
    rst_last <= rst;
    tap_reset_last <= tap_reset;
  end

  task automatic core_reset(input int cycles);
    @(negedge clk);
    rst = 1'b1;
    core_epoch++;
    inbound_expected.delete();
    outbound_expected.delete();
    repeat (cycles) @(negedge clk);
    rst = 1'b0;
  endtask

  // Boot follows every core reset after a delay
  int boot_delay = 16;
  int boot_count = 0;
  bit boot_hold = 1'b0;

  always @(posedge clk) begin
    if (rst) begin
      boot_done <= 1'b0;
      boot_count = 0;
    end else if (!boot_done && !boot_hold) begin
      boot_count++;
      if (boot_count >= boot_delay) begin
        boot_done <= 1'b1;
        boot_rise = $realtime;
      end
    end
  end

  // TESTS
  task automatic test_walk();
    logic [3:0] captured;
    word_t value;
    logic bits_in[$];
    logic bits_out[$];

    // IDCODE straight after trst_n, without an IR scan
    pulse_trst();
    step(1'b0);
    dr_scan32('0, value);
    check(value == TEST_IDCODE, $sformatf("IDCODE after trst_n %h", value));

    // Random walk over every state and transition
    for (int i = 0; i < 4000; i++) begin
      step($urandom_range(1, 0));
    end
    check(visited == 16'hFFFF, $sformatf("states visited %h", visited));
    check(visited_tms[0] == 16'hFFFF && visited_tms[1] == 16'hFFFF, "some transition never taken");

    // IDCODE after a TMS reset, and as an instruction
    goto_reset();
    step(1'b0);
    dr_scan32(32'hFFFF_FFFF, value);
    check(value == TEST_IDCODE, $sformatf("IDCODE after TMS reset %h", value));
    select(IR_BYPASS);
    select(IR_IDCODE);
    dr_scan32('0, value);
    check(value == TEST_IDCODE, $sformatf("IDCODE instruction %h", value));

    // Every code other than IDCODE, PACKET and STATUS is BYPASS: one bit of delay, captured 0
    for (int code = 0; code < 16; code++) begin
      if (code == IR_IDCODE || code == IR_PACKET || code == IR_STATUS) begin
        continue;
      end
      select(4'(code));
      bits_in.delete();
      for (int i = 0; i < 40; i++) begin
        bits_in.push_back($urandom_range(1, 0));
      end
      scan(1'b0, bits_in, bits_out);
      check(bits_out[0] == 1'b0, $sformatf("BYPASS code %b captured 1", code));
      for (int i = 1; i < 40; i++) begin
        check(bits_out[i] == bits_in[i-1], $sformatf("BYPASS code %b bit %0d", code, i));
      end
    end

    // The instruction register reads back what was shifted through it
    select(IR_BYPASS);
    bits_in.delete();
    for (int i = 0; i < 12; i++) begin
      bits_in.push_back($urandom_range(1, 0));
    end
    scan(1'b1, bits_in, bits_out);
    check({bits_out[3], bits_out[2], bits_out[1], bits_out[0]} == 4'b0101, "Capture-IR value");
    for (int i = 4; i < 12; i++) begin
      check(bits_out[i] == bits_in[i-4], $sformatf("IR shift bit %0d", i));
    end
    goto_idle();
  endtask

  task automatic wait_ready(input int limit);
    bit in_ready;
    bit out_valid;
    word_t out_word;
    int tries = 0;
    do begin
      repeat (8) step(1'b0);
      packet_scan(1'b0, '0, PACKET_DR_BITS, in_ready, out_valid, out_word);
      tries++;
    end while (!in_ready && tries < limit);
    check(in_ready, "PACKET never became ready");
  endtask

  // Random PACKET traffic. Events: 0 none, 1 trst_n, 2 TMS reset, 3 core reset
  task automatic traffic(input int scans, input int event_kind);
    word_t value;
    bit in_ready;
    bit out_valid;
    word_t out_word;
    int nbits;
    for (int i = 0; i < scans; i++) begin
      nbits = ($urandom_range(15, 0) == 0) ? $urandom_range(PACKET_DR_BITS - 1, 2) : PACKET_DR_BITS;
      // Stalls last about ten scans, so the inbound FIFO fills now and then
      framer_stall = framer_stall ? ($urandom_range(9, 0) != 0) : ($urandom_range(19, 0) == 0);
      packet_scan($urandom_range(3, 0) != 0, $urandom, nbits, in_ready, out_valid, out_word);
      repeat ($urandom_range(3, 0)) step(1'b0);
      if (event_kind != 0 && $urandom_range(24, 0) == 0) begin
        unique case (event_kind)
          1: pulse_trst();
          2: goto_reset();
          default: begin
            if ($urandom_range(1, 0) == 0) begin
              core_reset($urandom_range(20, 1));
            end else begin
              // While the core is held in reset, PACKET finds no slot and no response, and
              // IDCODE still works
              fork
                core_reset(8000);
                begin
                  repeat (2) @(posedge clk);
                  packet_scan(1'b1, 32'hDEAD_0000 | i, PACKET_DR_BITS, in_ready, out_valid,
                              out_word);
                  check(!in_ready && !out_valid, "PACKET ready during a core reset");
                  select(IR_IDCODE);
                  dr_scan32('0, value);
                  check(value == TEST_IDCODE, "IDCODE during a core reset");
                  check(rst, "core reset ended before the TAP checks");
                end
              join
            end
          end
        endcase
        goto_idle();
        select(IR_PACKET);
        wait_ready(200);
      end
    end
    // Drain both directions
    framer_stall  = 1'b0;
    egress_enable = 1'b0;
    repeat (200) @(posedge clk);
    for (int i = 0; i < 40 && outbound_expected.size() != 0; i++) begin
      packet_scan(1'b0, '0, PACKET_DR_BITS, in_ready, out_valid, out_word);
    end
    repeat (200) @(posedge clk);
    check(inbound_expected.size() == 0, $sformatf("%0d inbound words lost", inbound_expected.size()
          ));
    check(outbound_expected.size() == 0, $sformatf(
          "%0d outbound words never read", outbound_expected.size()));
  endtask

  task automatic test_packet(input int event_kind);
    pulse_trst();
    goto_idle();
    select(IR_PACKET);
    // Before boot nothing is accepted
    begin
      bit in_ready;
      bit out_valid;
      word_t out_word;
      packet_scan(1'b1, 32'hBAD0_0001, PACKET_DR_BITS, in_ready, out_valid, out_word);
      check(!in_ready && !out_valid, "PACKET ready before boot");
    end
    boot_delay = 16;
    wait (boot_done);
    wait_ready(200);
    egress_enable = 1'b1;
    traffic(600, event_kind);
    check(inbound_received > 100, $sformatf("only %0d inbound words", inbound_received));
    check(outbound_received > 50, $sformatf("only %0d outbound words", outbound_received));
    check(refused_scans > 0, "no scan ever found the inbound FIFO full");
    check(count_checks > 1000, $sformatf("outbound counts checked only %0d times", count_checks));
    if (event_kind == 1 || event_kind == 2) begin
      check(tap_reset_pulses > 1, "no TAP reset pulse seen");
      check(reset_count_checks > 1, $sformatf(
            "responses counted at only %0d TAP resets", reset_count_checks));
    end
    $display("inbound %0d of %0d sent, outbound %0d, refused scans %0d, TAP resets %0d",
             inbound_received, inbound_sent, outbound_received, refused_scans, tap_reset_pulses);
  endtask

  task automatic test_status();
    word_t value;
    boot_delay = 16;
    pulse_trst();
    goto_idle();
    wait (boot_done);
    select(IR_STATUS);
    for (int i = 0; i < 20; i++) begin
      status = $urandom;
      repeat (10) step(1'b0);
      dr_scan32('0, value);
      check(value == {status[31:3], 1'b1, status[1], 1'b1}, $sformatf(
            "STATUS %h, core status %h", value, status));
    end
    // During a core reset the snapshot reads zero and PACKET is not ready
    fork
      core_reset(3000);
      begin
        repeat (20) step(1'b0);
        dr_scan32('0, value);
        check(value == '0, $sformatf("STATUS during core reset %h", value));
        select(IR_BYPASS);
        select(IR_IDCODE);
        dr_scan32('0, value);
        check(value == TEST_IDCODE, "IDCODE during core reset");
      end
    join
    select(IR_STATUS);
    wait (boot_done);
    repeat (10) step(1'b0);
    dr_scan32('0, value);
    check(value == {status[31:3], 1'b1, status[1], 1'b1}, "STATUS after core reset");
  endtask

  // CAPTURES AT EVERY OFFSET
  int offset_captures = 0;
  int ready_captures = 0;

  task automatic goto_capture();
    while (model != S_CAPTURE_DR) begin
      step(model == S_SELECT_DR || model == S_RESET ? 1'b0 : 1'b1);
    end
  endtask

  // One scan from Capture-DR with every bit shifted, ending in Exit1-DR
  task automatic offset_scan(input bit packet);
    logic value;
    logic [PACKET_DR_BITS-1:0] shifted;
    logic [PACKET_DR_BITS-1:0] seen;
    int bits;
    bits = packet ? PACKET_DR_BITS : STATUS_DR_BITS;
    shifted = {32'($urandom), 1'($urandom), 1'b0};
    seen = '0;
    if (packet) begin
      pending_armed = 1'b1;
      pending_in_valid = shifted[1];
      pending_word = shifted[PACKET_DR_BITS-1:2];
    end
    tck_cycle(1'b0, 1'b0, value);
    for (int i = 0; i < bits; i++) begin
      tck_cycle(i == bits - 1, shifted[i], value);
      seen[i] = value;
    end
    if (packet) begin
      check_packet_capture(seen[0], seen[1]);
      ready_captures += int'(seen[0]);
    end else begin
      check_status_capture(seen[31:0]);
      ready_captures += int'(seen[2]);
    end
    offset_captures++;
  endtask

  task automatic train(input bit packet, input int scans);
    repeat (scans) begin
      goto_capture();
      offset_scan(packet);
    end
  endtask

  task automatic start_core_reset();
    @(negedge clk);
    rst = 1'b1;
    core_epoch++;
    inbound_expected.delete();
    outbound_expected.delete();
  endtask

  task automatic end_core_reset();
    @(negedge clk);
    rst = 1'b0;
  endtask

  task automatic offsets_pass(input bit packet);
    int period;
    realtime start;
    period = (packet ? PACKET_DR_BITS : STATUS_DR_BITS) + 4;
    goto_idle();
    select(packet ? IR_PACKET : IR_STATUS);

    // Boot done rising at every quarter TCK period of one capture period
    for (int offset = 0; offset < 4 * period; offset++) begin
      boot_hold  = 1'b1;
      boot_delay = 1;
      core_reset($urandom_range(4, 1));
      train(packet, 2);
      fork
        begin
          #(offset * tck_half / 2);
          boot_hold = 1'b0;
        end
        train(packet, 3);
      join
    end

    // A core reset ending at every quarter TCK period, with boot in 1 to 60 clocks
    for (int offset = 0; offset < 4 * period; offset++) begin
      boot_delay = $urandom_range(60, 1);
      start = $realtime;
      fork
        begin
          #($urandom_range(31, 0) * tck_half / 2);
          start_core_reset();
          #(start + 16 * tck_half + offset * tck_half / 2 - $realtime);
          end_core_reset();
        end
        train(packet, 4);
      join
    end

    // TCK stopped in six states, with an event of each kind while it stands. The host goes straight
    // to Capture-DR when TCK restarts, so the first capture falls on the first to the fifth rising
    // edge: Capture-DR 1, Select-DR-Scan 2, Run-Test/Idle and Update-DR 3, Exit1-DR 4, Pause-DR 5.
    for (int round = 0; round < 60; round++) begin
      int stop_state;
      int event_kind;
      stop_state = round % 6;
      event_kind = (round / 6) % 5;
      boot_delay = $urandom_range(60, 1);
      if (event_kind == 1) begin
        boot_hold = 1'b1;
        core_reset($urandom_range(4, 1));
        train(packet, 2);
      end else begin
        train(packet, 1);
      end
      unique case (stop_state)
        0: begin
          step(1'b1);
          step(1'b0);
        end
        1: begin
          step(1'b1);
          step(1'b1);
        end
        2: begin
          step(1'b1);
          step(1'b1);
          step(1'b0);
        end
        3: step(1'b0);
        4: step(1'b1);
        default: ;  // left in Exit1-DR, where the scan ended
      endcase
      unique case (event_kind)
        0: repeat ($urandom_range(3000, 20)) @(posedge clk);
        1: begin
          repeat ($urandom_range(1000, 1)) @(posedge clk);
          boot_hold = 1'b0;
          repeat ($urandom_range(1000, 1)) @(posedge clk);
        end
        2: begin
          repeat ($urandom_range(1000, 1)) @(posedge clk);
          start_core_reset();
          repeat ($urandom_range(40, 1)) @(negedge clk);
          end_core_reset();
          repeat ($urandom_range(1000, 80)) @(posedge clk);
        end
        3: begin
          repeat ($urandom_range(1000, 1)) @(posedge clk);
          start_core_reset();
          repeat ($urandom_range(1000, 1)) @(negedge clk);
        end
        default: begin
          boot_hold = 1'b1;
          repeat ($urandom_range(1000, 1)) @(posedge clk);
          start_core_reset();
          repeat ($urandom_range(40, 1)) @(negedge clk);
          end_core_reset();
          repeat ($urandom_range(1000, 1)) @(posedge clk);
        end
      endcase
      fork
        begin
          #($urandom_range(80, 0) * tck_half / 2);
          if (rst) begin
            end_core_reset();
          end
          boot_hold = 1'b0;
        end
        train(packet, 4);
      join
    end

    // Captures straight after trst_n, with boot done rising at random around them
    for (int round = 0; round < 24; round++) begin
      train(packet, 1);
      if (round % 2 == 1) begin
        boot_hold  = 1'b1;
        boot_delay = 1;
        core_reset($urandom_range(8, 1));
      end
      pulse_trst();
      fork
        begin
          #($urandom_range(160, 0) * tck_half / 2);
          boot_hold = 1'b0;
        end
        begin
          step(1'b0);
          select(packet ? IR_PACKET : IR_STATUS);
          train(packet, 3);
        end
      join
    end

    // Every word of a scan that found its slot reaches the framer
    step(1'b1);
    step(1'b0);
    repeat (200) @(posedge clk);
    check(inbound_expected.size() == 0, $sformatf("%0d inbound words lost", inbound_expected.size()
          ));
  endtask

  task automatic test_status_offsets();
    framer_stall = 1'b0;
    egress_enable = 1'b0;
    status = {24'(clk_cycle), 8'h00};
    status_timestamp = 1'b1;
    boot_delay = 16;
    pulse_trst();
    goto_idle();
    wait (boot_done);
    offsets_pass(1'b0);
    offsets_pass(1'b1);
    check(ready_captures > offset_captures / 4 && ready_captures < offset_captures, $sformatf(
          "PACKET ready in %0d of %0d captures", ready_captures, offset_captures));
    check(inbound_received > 100, $sformatf("only %0d inbound words", inbound_received));
    $display("%0d captures, %0d ready, snapshot age up to %0d TCK cycles, zero up to %0d",
             offset_captures, ready_captures, oldest_age, longest_clear);
  endtask

  // MAIN
  string test_name;
  int unsigned seed;

  initial begin
    if (!$value$plusargs("test=%s", test_name)) begin
      test_name = "walk";
    end
    if (!$value$plusargs("seed=%d", seed)) begin
      seed = 1;
    end
    void'($urandom(seed));
    tck_half = 10.0 + real'($urandom_range(50, 0));
    boot_delay = 20000;
    to_framer.ready = 1'b0;
    from_egress.valid = 1'b0;
    from_egress.data = '0;
    from_egress_last = 1'b0;
    $display("test %s seed %0d, TCK half period %0.1f ns", test_name, seed, tck_half);
    repeat (10) @(posedge clk);
    rst = 1'b0;
    #(tck_half);
    trst_n = 1'b1;
    unique case (test_name)
      "walk": test_walk();
      "packet": test_packet(0);
      "trst": test_packet(1);
      "tms_reset": test_packet(2);
      "core_reset": test_packet(3);
      "status": test_status();
      "status_offsets": test_status_offsets();
      default: check(0, {"unknown test ", test_name});
    endcase
    $display("%0d checks, %0d errors", checks, errors);
    if (errors == 0 && checks > 0) begin
      $display("PASS");
    end else begin
      $display("FAIL");
    end
    $finish;
  end

  // WATCHDOG
  initial begin
    #(WATCHDOG_TCK * 2 * 60.0);
    $display("ERROR: watchdog expired");
    $display("FAIL");
    $finish;
  end

endmodule
