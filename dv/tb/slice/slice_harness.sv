module slice_harness
  import tmb_pkg::*;
  import slice_pkg::*;
#(
    parameter bit TWO_PORT = 1'b0,
    parameter int DEPTH = 64,
    parameter int ADDR_BITS = 6,
    parameter int WIDTH = 16,
    parameter int LATENCY = 1,
    parameter bit ECC = 1'b0,
    parameter int FAIL_SLOT = -1,  // build slot of the same shape, for the fail slot
    parameter int RANDOM_RUNS = 4,
    parameter longint unsigned SEED = 1
) (
    input  logic clk,
    output int   passed,
    output int   failed,
    output bit   finished
);

  localparam int PHYS_BITS = WIDTH + 2;
  localparam int CODE_WORDS = ECC ? WIDTH / ECC_CODE_BITS : 0;
  localparam int DATA_BITS = ECC ? CODE_WORDS * ECC_DATA_BITS : WIDTH;
  // Functional read data leaves a register one clock after the RAM on an ECC array
  localparam int READ_DELAY = LATENCY + (ECC ? 1 : 0);
  localparam int BIG = DEPTH >= 1024;
  localparam int MARCH_C_OPS = 10 * DEPTH;

  // Issue to compare result in the cycle budget: request register, read latency, two compare stages
  localparam int ISSUE_TO_RESULT = 1 + LATENCY + 2;
  // Compare result to DONE or STOPPED: the fail capture's halt, then the state
  localparam int RESULT_TO_DONE = 2;
  localparam string RAM_SCOPE = TWO_PORT ? "g_two_port" : "g_single_port";

  // DESIGN UNDER TEST
  logic                     rst;
  logic                     chain_shift;
  logic                     chain_update;
  logic                     chain_capture;
  logic                     chain_in;
  logic                     chain_out;
  logic                     func_read;
  logic [     ROW_BITS-1:0] func_read_addr;
  logic [MAX_DATA_BITS-1:0] func_read_data;
  logic                     func_read_corrected;
  logic                     func_read_uncorrectable;
  logic                     func_write;
  logic [     ROW_BITS-1:0] func_write_addr;
  logic [MAX_DATA_BITS-1:0] func_write_data;
  logic                     test_active;

  tmb_seq_ctrl_if ctrl ();
  tmb_test_if test ();
  tmb_cmp_if cmp ();
  tmb_fail_fb_if fail_fb ();
  tmb_wrap_ctrl_if wrap_ctrl ();
  tmb_ecc_if ecc_port ();

  tmb_march_seq #(
      .TWO_PORT(TWO_PORT),
      .DEPTH(DEPTH),
      .ADDR_BITS(ADDR_BITS),
      .WIDTH(WIDTH),
      .LATENCY(LATENCY)
  ) seq (
      .clk(clk),
      .rst(rst),
      .ctrl(ctrl),
      .test(test),
      .fail_fb(fail_fb)
  );

  tmb_mem_wrap #(
      .TWO_PORT(TWO_PORT),
      .DEPTH(DEPTH),
      .ADDR_BITS(ADDR_BITS),
      .WIDTH(WIDTH),
      .LATENCY(LATENCY),
      .ECC(ECC)
  ) wrap (
      .clk(clk),
      .rst(rst),
      .test(test),
      .cmp(cmp),
      .ctrl(wrap_ctrl),
      .ecc(ecc_port),
      .chain_shift(chain_shift),
      .chain_update(chain_update),
      .chain_capture(chain_capture),
      .chain_in(chain_in),
      .chain_out(chain_out),
      .func_read(func_read),
      .func_read_addr(func_read_addr),
      .func_read_data(func_read_data),
      .func_read_corrected(func_read_corrected),
      .func_read_uncorrectable(func_read_uncorrectable),
      .func_write(func_write),
      .func_write_addr(func_write_addr),
      .func_write_data(func_write_data),
      .test_active(test_active)
  );

  // BENCH STATE
  slice_random random;
  slice_reference reference;
  fault_set main_faults;
  fault_set spare_faults;
  string test_name;
  int errors;
  longint cycle;
  repair_t repair_now;

  // Run knobs
  march_element_t algorithm[$];
  int stride;
  bit knob_raw;
  bit knob_ecc;  // ECC view
  ecc_inject_t knob_inject;  // injection setting at the start of the run
  bit knob_diagnosis;
  bit knob_stop_on_fail;
  background_e knob_background;
  word_t knob_word;
  int knob_grant_delay;
  bit knob_hold_grant;
  int knob_release_delay;
  int knob_drain_period;
  bit knob_check_gaps;
  int knob_arm_at;  // issued operations before the breakpoints below are armed
  logic [BREAKPOINTS-1:0] arm_valid;
  logic [BREAKPOINTS-1:0][ROW_BITS-1:0] arm_row;
  logic [BREAKPOINTS-1:0][ROW_BITS-1:0] arm_mask;
  logic [BREAKPOINTS-1:0] arm_data;
  data_word_t bp_value[BREAKPOINTS];
  data_word_t bp_mask[BREAKPOINTS];

  function automatic void error(string message);
    errors++;
    if (errors <= 8) begin
      $display("ERROR %m [%0s] cycle %0d: %0s", test_name, cycle, message);
    end
  endfunction

  always @(posedge clk) cycle <= cycle + 1;

  // INJECTION SETTING
  // The bench holds the setting as the node's log would. A next-write setting reads as off from
  // the clock after a write takes it, until the bench writes a new setting.
  ecc_inject_t inject_setting;  // written by the tests
  int          inject_epoch = 0;  // advanced with every new setting
  int          inject_used_epoch = -1;
  ecc_inject_t inject_now;  // the setting in force
  int          inject_taken_total = 0;

  function automatic ecc_inject_t inject_effective(ecc_inject_t setting, bit used, bit reset);
    ecc_inject_t value;
    value = setting;
    if (reset || (setting.mode == INJECT_ONCE && used)) value.mode = INJECT_OFF;
    return value;
  endfunction

  // The tests read the setting through the function, because this net settles only after the
  // statement that changed it
  assign inject_now = inject_effective(inject_setting, inject_used_epoch == inject_epoch, rst);
  assign ecc_port.inject = inject_now;
  assign ecc_port.events_enable = 1'b1;

  always @(posedge clk) begin
    if (!rst && ecc_port.inject_taken) begin
      inject_taken_total <= inject_taken_total + 1;
      inject_used_epoch  <= inject_epoch;
    end
  end

  function automatic void set_inject(ecc_inject_t value);
    inject_setting = value;
    inject_epoch++;
  endfunction

  // SYNDROME EVENT MONITOR
  // Events arrive in read order, each by the third clock after its read's data has appeared.
  ecc_event_t event_expected[$];
  longint     event_due     [$];

  function automatic string event_text(ecc_event_t value);
    return $sformatf(
        "row %0d %0s spare %0d code %0d/%02h %0d/%02h",
        value.row,
        value.source == ECC_SOURCE_TEST ? "test" : "functional",
        value.spare,
        value.code[0].result,
        value.code[0].syndrome,
        value.code[1].result,
        value.code[1].syndrome
    );
  endfunction

  always @(posedge clk) begin
    if (!rst && ecc_port.event_valid) begin
      if (event_expected.size() == 0) begin
        error($sformatf("unexpected event: %0s", event_text(ecc_port.event_data)));
      end else begin
        if (ecc_port.event_data != event_expected[0]) begin
          error($sformatf(
                "event: got %0s, expected %0s",
                event_text(
                    ecc_port.event_data
                ),
                event_text(
                    event_expected[0]
                )
                ));
        end
        if (cycle > event_due[0]) error($sformatf("event %0d clocks late", cycle - event_due[0]));
        void'(event_expected.pop_front());
        void'(event_due.pop_front());
      end
    end
  end

  function automatic void expect_event(ecc_event_t value, longint due);
    event_expected.push_back(value);
    event_due.push_back(due);
  endfunction

  task automatic check_events_done();
    idle_cycles(READ_DELAY + 4);
    if (event_expected.size() != 0) begin
      error($sformatf(
            "%0d events missing, first %0s", event_expected.size(), event_text(event_expected[0])));
      event_expected.delete();
      event_due.delete();
    end
  endtask

  // POWER GRANT MODEL
  bit     grant_given;
  int     grant_wait;
  longint grant_cycle;

  always @(posedge clk) begin
    ctrl.grant <= 1'b0;
    if (rst || !ctrl.power_request) begin
      grant_given <= 1'b0;
      grant_wait  <= 0;
    end else if (!grant_given && !knob_hold_grant) begin
      if (grant_wait >= knob_grant_delay) begin
        ctrl.grant  <= 1'b1;
        grant_given <= 1'b1;
      end else begin
        grant_wait <= grant_wait + 1;
      end
    end
  end

  // FAIL CAPTURE MODEL
  // Diagnosis slots are reserved at issue, held by fail records and freed by passes and drains
  int     reserved_outstanding;
  int     records;
  longint release_due          [$];
  int     drain_timer;
  int     compares_seen;
  int     halt_compare;

  always @(posedge clk) begin
    int results;
    int fails;
    int passes;
    int free;
    bit fail;
    logic [BREAKPOINTS-1:0] data_hit;
    fail_fb.halt <= 1'b0;
    if (rst) begin
      reserved_outstanding = 0;
      records = 0;
      release_due.delete();
      drain_timer = 0;
      compares_seen <= 0;
      fail_fb.free_slots <= 4'd8;
      fail_fb.halt_cause <= STOP_NONE;
    end else begin
      results = 0;
      fails   = 0;
      if (cmp.valid) begin
        fail = cmp.main_fail || (cmp.spare_valid && cmp.spare_fail);
        results = cmp.spare_valid ? 2 : 1;
        fails = int'(cmp.main_fail) + int'(cmp.spare_valid && cmp.spare_fail);
        for (int i = 0; i < BREAKPOINTS; i++) begin
          data_hit[i] = cmp.bp_pending[i] && (((cmp.read_data ^ bp_value[i]) & bp_mask[i]) == '0);
        end
        if (knob_stop_on_fail && fail) begin
          fail_fb.halt <= 1'b1;
          fail_fb.halt_cause <= STOP_FAIL;
        end else if (data_hit != '0) begin
          fail_fb.halt <= 1'b1;
          fail_fb.halt_cause <= data_hit[0] ? STOP_BREAKPOINT0 : STOP_BREAKPOINT1;
        end
        halt_compare  <= compares_seen;
        compares_seen <= compares_seen + 1;
      end
      if (knob_diagnosis) begin
        if (results > reserved_outstanding) begin
          error($sformatf(
                "compare result without a reserved slot (%0d results, %0d reserved)",
                results,
                reserved_outstanding
                ));
        end
        reserved_outstanding = reserved_outstanding + int'(fail_fb.reserve) - results;
        passes = results - fails;
        records = records + fails;
        for (int i = 0; i < passes; i++) release_due.push_back(cycle + knob_release_delay);
        while (release_due.size() > 0 && release_due[0] <= cycle) void'(release_due.pop_front());
        if (records > 0) begin
          if (drain_timer >= knob_drain_period) begin
            records--;
            drain_timer = 0;
          end else begin
            drain_timer++;
          end
        end
        free = FAIL_FIFO_DEPTH - reserved_outstanding - records - release_due.size();
        if (free < 0) error("fail FIFO overrun in diagnosis mode");
        fail_fb.free_slots <= (free < 0) ? 4'd0 : 4'(free);
      end else begin
        // Production runs must not look at the slots, so the model offers none
        reserved_outstanding = 0;
        records = 0;
        fail_fb.free_slots <= 4'd0;
      end
    end
  end

  // ISSUE MONITOR
  int                       issue_index;  // next entry never issued
  int                       issued_ops;
  longint                   first_issue_cycle;
  longint                   last_issue_cycle;
  logic   [BREAKPOINTS-1:0] bp_expected                             [$];

  function automatic logic [BREAKPOINTS-1:0] row_matches(int row);
    logic [BREAKPOINTS-1:0] match;
    for (int i = 0; i < BREAKPOINTS; i++) begin
      match[i] = ctrl.bp_valid[i] &&
          (((ROW_BITS'(row) ^ ctrl.bp_row[i]) & ctrl.bp_row_mask[i]) == '0);
    end
    return match;
  endfunction

  always @(posedge clk) begin
    int gap;
    entry_t entry;
    logic [BREAKPOINTS-1:0] match;
    if (!rst && test.valid) begin
      gap = 1;
      while (issue_index < reference.entries.size() && reference.entries[issue_index].pause) begin
        gap += (reference.entries[issue_index].pause_length == 0) ? 1 :
            reference.entries[issue_index].pause_length;
        issue_index++;
      end
      if (issue_index >= reference.entries.size()) begin
        error("operation issued after the last one");
      end else begin
        entry = reference.entries[issue_index];
        if (int'(test.element) != entry.element || int'(test.op) != entry.op ||
            int'(test.row) != entry.row || int'(test.kind) != entry.kind ||
            test.polarity != entry.polarity || test.last != entry.last) begin
          error($sformatf(
                "issue %0d: got %0s, expected %0s",
                issued_ops,
                op_text(
                    int'(test.element),
                    int'(test.op),
                    int'(test.row),
                    int'(test.kind),
                    test.polarity,
                    test.last
                ),
                op_text(
                    entry.element, entry.op, entry.row, entry.kind, entry.polarity, entry.last
                )
                ));
        end
        if (knob_check_gaps && issued_ops > 0 && cycle - last_issue_cycle != longint'(gap)) begin
          error($sformatf(
                "issue %0d came %0d cycles after the previous one, expected %0d",
                issued_ops,
                cycle - last_issue_cycle,
                gap
                ));
        end
        match = row_matches(entry.row);
        if (test.bp_pending != (match & ctrl.bp_data)) begin
          error($sformatf(
                "issue %0d: bp_pending %b, expected %b",
                issued_ops,
                test.bp_pending,
                match & ctrl.bp_data
                ));
        end
        if (entry.kind != int'(OP_KIND_WRITE)) bp_expected.push_back(match & ctrl.bp_data);
        if (issued_ops == 0) first_issue_cycle = cycle;
        last_issue_cycle = cycle;
        issued_ops++;
        issue_index++;
      end
    end
  end

  // COMPARE MONITOR
  int result_index;

  function automatic string op_text(int element, int op, int row, int kind, bit polarity, bit last);
    return $sformatf("e%0d o%0d row %0d kind %0d p%0d last %0d", element, op, row, kind, polarity,
                     last);
  endfunction

  function automatic string result_text(result_t result);
    return $sformatf(
        {
          "e%0d o%0d row %0d hit %0d last %0d fail %0d/%0d syndrome %h/%h data %h",
          " ecc %0d %0d/%02h %0d/%02h"
        },
        result.element,
        result.op,
        result.row,
        result.spare_hit,
        result.last,
        result.main_fail,
        result.spare_fail,
        result.main_syndrome,
        result.spare_syndrome,
        result.read_data,
        result.ecc_view,
        result.ecc_code[0].result,
        result.ecc_code[0].syndrome,
        result.ecc_code[1].result,
        result.ecc_code[1].syndrome
    );
  endfunction

  always @(posedge clk) begin
    result_t expected;
    result_t observed;
    logic [BREAKPOINTS-1:0] bp;
    if (!rst && cmp.valid) begin
      observed = '{
          element: int'(cmp.element),
          op: int'(cmp.op),
          row: int'(cmp.row),
          spare_hit: cmp.spare_hit,
          last: cmp.last,
          main_fail: cmp.main_fail,
          main_syndrome: cmp.main_syndrome,
          spare_valid: cmp.spare_valid,
          spare_fail: cmp.spare_fail,
          spare_syndrome: cmp.spare_syndrome,
          read_data: cmp.read_data,
          ecc_view: cmp.ecc_view,
          ecc_code: cmp.ecc_code
      };
      if (result_index >= reference.results.size()) begin
        error("compare result after the last read");
      end else begin
        expected = reference.results[result_index];
        if (observed != expected) begin
          error($sformatf(
                "result %0d: got %0s, expected %0s",
                result_index,
                result_text(
                    observed
                ),
                result_text(
                    expected
                )
                ));
        end
        if (bp_expected.size() == 0) begin
          error("compare result without an issued read");
        end else begin
          bp = bp_expected.pop_front();
          if (cmp.bp_pending != bp) error("bp_pending changed on its way to the compare");
        end
      end
      result_index++;
    end
  end

  // FAIL SLOT
  // On a shape of a build slot, that slot's fail slot takes every compare result in production
  // mode. Its records are read back through the record port as READ_FAIL reads them, up to two per
  // clock, so it never fills, and compared with records formed from the reference's results.
  typedef word_t record_words_t[RECORD_WORDS];

  tmb_fail_fb_if slot_feedback ();
  logic                                  slot_clear;
  logic                                  slot_pop;
  logic          [RECORD_COUNT_BITS-1:0] slot_pop_count;
  logic          [RECORD_INDEX_BITS-1:0] slot_read_record;
  logic          [ RECORD_WORD_BITS-1:0] slot_read_word;
  word_t                                 slot_read_data;
  logic          [RECORD_COUNT_BITS-1:0] slot_occupancy;
  logic          [FAIL_COUNTER_BITS-1:0] slot_fail_reads;
  logic          [FAIL_COUNTER_BITS-1:0] slot_fail_rows;
  logic          [FAIL_COUNTER_BITS-1:0] slot_fail_cols;
  logic          [FAIL_COUNTER_BITS-1:0] slot_dropped;
  record_words_t                         record_expected     [$];
  bit                                    record_check;
  int                                    expected_fail_reads;
  int                                    expected_fail_rows;
  int                                    expected_fail_cols;

  assign slot_feedback.reserve = '0;
  assign slot_clear = ctrl.start || ctrl.clear;

  if (FAIL_SLOT >= 0) begin : g_fail_slot
    if (tmb_build_pkg::SLOT_WIDTH[FAIL_SLOT] != WIDTH || tmb_build_pkg::SLOT_ECC[FAIL_SLOT] != ECC)
    begin : g_bad_slot
      $error("slice_harness: FAIL_SLOT names a slot of another shape");
    end

    tmb_fail_slot #(
        .SLOT   (FAIL_SLOT),
        .NODE_ID(0)
    ) slot (
        .clk          (clk),
        .rst          (rst),
        .cmp          (cmp),
        .feedback     (slot_feedback),
        .diagnosis    (1'b0),
        .stop_on_fail (1'b0),
        .clear        (slot_clear),
        .bp_select    ('0),
        .bp_data_value('0),
        .bp_data_mask ('0),
        .pop          (slot_pop),
        .pop_count    (slot_pop_count),
        .read_record  (slot_read_record),
        .read_word    (slot_read_word),
        .read_data    (slot_read_data),
        .occupancy    (slot_occupancy),
        .fail_reads   (slot_fail_reads),
        .fail_rows    (slot_fail_rows),
        .fail_cols    (slot_fail_cols),
        .dropped      (slot_dropped)
    );
  end else begin : g_no_fail_slot
    assign slot_read_data  = '0;
    assign slot_occupancy  = '0;
    assign slot_fail_reads = '0;
    assign slot_fail_rows  = '0;
    assign slot_fail_cols  = '0;
    assign slot_dropped    = '0;
  end

  // Record words by the specification's layout
  function automatic record_words_t record_of(result_t result, bit spare_record);
    record_words_t words;
    phys_word_t syndrome;
    int row;
    bit register_file;
    int elements_per_lane;
    int lanes;
    elements_per_lane = tmb_build_pkg::RF_ELEMENTS_PER_LANE;
    lanes = tmb_build_pkg::RF_LANES;
    register_file = !spare_record && tmb_build_pkg::SLOT_RF[FAIL_SLOT<0?0 : FAIL_SLOT];
    row = spare_record ? result.row % 2 : result.row;
    syndrome = spare_record ? result.spare_syndrome : result.main_syndrome;
    foreach (words[w]) words[w] = '0;
    words[0][31:30] = 2'(FAIL_SLOT);
    words[0][29:26] = 4'(result.element);
    words[0][25:23] = 3'(result.op);
    words[0][22] = spare_record || result.spare_hit;
    words[0][21] = register_file;
    if (result.ecc_view) begin
      words[0][13:12] = result.ecc_code[0].result;
      words[0][15:14] = result.ecc_code[1].result;
    end
    words[0][11:0] = 12'(row);
    if (register_file) begin
      // Element e of register v sits in lane e mod K, row (v div 2) x E_L + (e div K)
      words[1][15:8] = 8'((row / elements_per_lane) * 2 +
                          tmb_build_pkg::SLOT_RF_BANK[FAIL_SLOT < 0 ? 0 : FAIL_SLOT]);
      words[1][7:0] = 8'((row % elements_per_lane) * lanes);
    end
    for (int w = 0; w < SYNDROME_WORDS; w++) words[2+w] = syndrome[w*WORD_BITS+:WORD_BITS];
    // The code word syndromes of an ECC-view record. Other views keep syndrome bits 128 and up in
    // word 6, and an ECC-view syndrome ends below data bit 128.
    if (result.ecc_view) begin
      words[6][7:0]  = result.ecc_code[0].syndrome;
      words[6][15:8] = result.ecc_code[1].syndrome;
    end
    return words;
  endfunction

  // Records and counters of the reference's uncut stream
  function automatic void expect_records();
    phys_word_t column_map;
    bit seen[string];
    record_expected.delete();
    record_check = FAIL_SLOT >= 0;
    expected_fail_reads = 0;
    column_map = '0;
    foreach (reference.results[i]) begin
      if (reference.results[i].main_fail) begin
        record_expected.push_back(record_of(reference.results[i], 1'b0));
        column_map = column_map | reference.results[i].main_syndrome;
        seen[$sformatf("m%0d_%0d", reference.results[i].element, reference.results[i].row)] = 1'b1;
      end
      if (reference.results[i].spare_valid && reference.results[i].spare_fail) begin
        record_expected.push_back(record_of(reference.results[i], 1'b1));
        column_map = column_map | reference.results[i].spare_syndrome;
        seen[$sformatf("s%0d_%0d", reference.results[i].element, reference.results[i].row)] = 1'b1;
      end
      if (reference.results[i].main_fail ||
          (reference.results[i].spare_valid && reference.results[i].spare_fail)) begin
        expected_fail_reads++;
      end
    end
    // The counters saturate at 16 bits
    if (expected_fail_reads > 65535) expected_fail_reads = 65535;
    expected_fail_rows = (seen.num() > 65535) ? 65535 : seen.num();
    expected_fail_cols = $countones(column_map);
  endfunction

  always @(negedge clk) begin
    int count;
    record_words_t words;
    slot_pop = 1'b0;
    slot_pop_count = '0;
    if (FAIL_SLOT >= 0 && !rst && !slot_clear) begin
      count = (int'(slot_occupancy) > 2) ? 2 : int'(slot_occupancy);
      for (int r = 0; r < count; r++) begin
        for (int w = 0; w < RECORD_WORDS; w++) begin
          slot_read_record = RECORD_INDEX_BITS'(r);
          slot_read_word   = RECORD_WORD_BITS'(w);
          #0.01;
          words[w] = slot_read_data;
        end
        if (record_check) begin
          if (record_expected.size() == 0) begin
            error($sformatf("fail record not expected: %p", words));
          end else begin
            if (words != record_expected[0]) begin
              error($sformatf("fail record: got %p, expected %p", words, record_expected[0]));
            end
            void'(record_expected.pop_front());
          end
        end
      end
      slot_pop = count != 0;
      slot_pop_count = RECORD_COUNT_BITS'(count);
    end
  end

  task automatic check_records();
    if (!record_check) return;
    idle_cycles(4);
    if (record_expected.size() != 0) begin
      error($sformatf("%0d fail records missing", record_expected.size()));
    end
    if (int'(slot_fail_reads) != expected_fail_reads ||
        int'(slot_fail_rows) != expected_fail_rows || int'(slot_fail_cols) != expected_fail_cols ||
        slot_dropped != '0) begin
      error($sformatf(
            "fail slot counts reads %0d rows %0d columns %0d dropped %0d, expected %0d %0d %0d 0",
            slot_fail_reads,
            slot_fail_rows,
            slot_fail_cols,
            slot_dropped,
            expected_fail_reads,
            expected_fail_rows,
            expected_fail_cols
            ));
    end
    record_check = 1'b0;
    record_expected.delete();
  endtask

  // STATE MONITOR AND STOP CAUSE TRACKER
  longint      start_cycle;
  bit          request_at_start;
  longint      done_cycle;
  bit          done_seen;
  stop_cause_e expected_cause;
  bit          cause_locked;
  bit          address_locked;  // an address hit may still give way to a fail
  bit          address_stopped;
  bit          request_in_running;
  int          hit_index;
  int          stop_count;
  int          reads_issued;
  int          hit_read;  // read index of an address hit, -1 for a write
  int          bp0_taken_over;
  int          bp0_left_alone;

  always @(posedge clk) begin
    array_state_e state;
    logic [BREAKPOINTS-1:0] hit;
    state = ctrl.state;
    if (rst) begin
      done_seen = 1'b0;
      reads_issued = 0;
    end else begin
      if (ctrl.grant) grant_cycle = cycle;
      if (ctrl.start && (state == ARRAY_IDLE || state == ARRAY_DONE)) begin
        start_cycle = cycle;
        request_at_start = ctrl.power_request;
        done_seen = 1'b0;
        cause_locked = 1'b0;
        expected_cause = STOP_NONE;
        address_locked = 1'b0;
        address_stopped = 1'b0;
        request_in_running = 1'b0;
      end else if (ctrl.resume && state == ARRAY_STOPPED) begin
        cause_locked = 1'b0;
        address_locked = 1'b0;
        address_stopped = 1'b0;
        request_in_running = 1'b0;
      end else begin
        if (state == ARRAY_DONE && fail_fb.halt) error("halt reached a DONE array");
        if (!cause_locked && (state == ARRAY_RUNNING || state == ARRAY_WAITING) &&
            (ctrl.stop || fail_fb.halt)) begin
          cause_locked = 1'b1;
          expected_cause = fail_fb.halt ? fail_fb.halt_cause : STOP_COMMAND;
          request_in_running = state == ARRAY_RUNNING;
        end else if (!cause_locked && state == ARRAY_RUNNING && test.valid) begin
          hit = row_matches(int'(test.row)) & ~ctrl.bp_data;
          if (hit != '0) begin
            cause_locked = 1'b1;
            expected_cause = hit[0] ? STOP_BREAKPOINT0 : STOP_BREAKPOINT1;
            hit_index = hit[0] ? 0 : 1;
            hit_read = (test.kind != OP_KIND_WRITE) ? reads_issued : -1;
            address_locked = 1'b1;
            address_stopped = 1'b1;
          end
        end
        // Breakpoint 0 is the cause of two breakpoints on one read, whatever their forms
        if (address_locked && fail_fb.halt && fail_fb.halt_cause == STOP_FAIL) begin
          expected_cause = STOP_FAIL;
          address_locked = 1'b0;
        end else if (address_locked && expected_cause == STOP_BREAKPOINT1 && fail_fb.halt &&
                     fail_fb.halt_cause == STOP_BREAKPOINT0) begin
          if (halt_compare == hit_read) begin
            expected_cause = STOP_BREAKPOINT0;
            address_locked = 1'b0;
            bp0_taken_over++;
          end else begin
            bp0_left_alone++;
          end
        end
      end
      if (test.valid && test.kind != OP_KIND_WRITE) reads_issued++;
      if (state == ARRAY_DONE && !done_seen) begin
        done_seen  = 1'b1;
        done_cycle = cycle;
      end
    end
  end

  // STATUS WATCH
  // While a test sets watch_status, the status is sampled every clock as a READ_STATUS would take
  // it. From the first DONE clock on, the stop cause must be the expected one and the cause and
  // point must never change.
  bit                              watch_status;
  stop_cause_e                     watch_expected;
  bit                              watch_done;
  int                              watch_done_clocks;
  stop_cause_e                     watch_cause;
  logic        [ ELEMENT_BITS-1:0] watch_element;
  logic        [OP_INDEX_BITS-1:0] watch_op;
  logic        [     ROW_BITS-1:0] watch_row;

  always @(posedge clk) begin
    if (watch_status && !rst && ctrl.state == ARRAY_DONE) begin
      if (!watch_done) begin
        watch_done = 1'b1;
        watch_cause = ctrl.stop_cause;
        watch_element = ctrl.stop_element;
        watch_op = ctrl.stop_op;
        watch_row = ctrl.stop_row;
        if (ctrl.stop_cause != watch_expected) begin
          error($sformatf(
                "first DONE clock shows stop cause %s, expected %s",
                ctrl.stop_cause.name(),
                watch_expected.name()
                ));
        end
      end else if (ctrl.stop_cause != watch_cause || ctrl.stop_element != watch_element ||
                   ctrl.stop_op != watch_op || ctrl.stop_row != watch_row) begin
        error($sformatf(
              "status changed %0d clocks into DONE: cause %s, was %s",
              watch_done_clocks,
              ctrl.stop_cause.name(),
              watch_cause.name()
              ));
      end
      watch_done_clocks++;
    end
  end

  // DRIVER HELPERS
  task automatic idle_cycles(int count);
    repeat (count) @(negedge clk);
  endtask

  task automatic pulse(ref logic signal);
    signal = 1'b1;
    @(negedge clk);
    signal = 1'b0;
  endtask

  task automatic clear_bench_inputs();
    ctrl.start = 1'b0;
    ctrl.stop = 1'b0;
    ctrl.resume = 1'b0;
    ctrl.clear = 1'b0;
    ctrl.flags = '0;
    ctrl.background_word = '0;
    ctrl.elements = '0;
    ctrl.element_count = '0;
    ctrl.stride_log2 = '0;
    ctrl.bp_valid = '0;
    ctrl.bp_row = '0;
    ctrl.bp_row_mask = '0;
    ctrl.bp_data = '0;
    wrap_ctrl.repair_write = 1'b0;
    wrap_ctrl.repair_value = '0;
    chain_shift = 1'b0;
    chain_update = 1'b0;
    chain_capture = 1'b0;
    chain_in = 1'b0;
    func_read = 1'b0;
    func_read_addr = '0;
    func_write = 1'b0;
    func_write_addr = '0;
    func_write_data = '0;
  endtask

  task automatic reset_design();
    rst = 1'b1;
    clear_bench_inputs();
    set_inject('0);
    idle_cycles(3);
    rst = 1'b0;
    repair_now = '0;
  endtask

  task automatic set_repair(repair_t value);
    wrap_ctrl.repair_value = value;
    pulse(wrap_ctrl.repair_write);
    repair_now = value;
    if (wrap_ctrl.repair_active != value) error("repair register did not take the written value");
  endtask

  function automatic repair_t random_repair();
    repair_t value;
    value = '0;
    value.row0.valid = random.chance(70);
    value.row0.row = ROW_BITS'(random.range(0, DEPTH - 1));
    value.row1.valid = random.chance(70);
    value.row1.row = random.chance(20) ? value.row0.row : ROW_BITS'(random.range(0, DEPTH - 1));
    value.col0.valid = random.chance(70);
    value.col0.col = COL_BITS'(random.range(0, WIDTH - 1));
    value.col1.valid = random.chance(70);
    value.col1.col = random.chance(20) ? value.col0.col : COL_BITS'(random.range(0, WIDTH - 1));
    return value;
  endfunction

  task automatic clear_faults();
    main_faults.clear();
    spare_faults.clear();
  endtask

  task automatic random_faults(int count);
    for (int i = 0; i < count; i++) begin
      if (random.chance(25)) begin
        spare_faults.add(random.range(0, 1), random.range(0, PHYS_BITS - 1), random.chance(50));
      end else begin
        main_faults.add(random.range(0, DEPTH - 1), random.range(0, PHYS_BITS - 1), random.chance(50
                        ));
      end
    end
  endtask

  function automatic void set_knobs_default();
    knob_raw = 1'b0;
    knob_ecc = 1'b0;
    knob_inject = '0;
    knob_diagnosis = 1'b0;
    knob_stop_on_fail = 1'b0;
    knob_background = BG_SOLID;
    knob_word = '0;
    knob_grant_delay = 6;
    knob_hold_grant = 1'b0;
    knob_release_delay = 0;
    knob_drain_period = 0;
    knob_check_gaps = 1'b1;
    knob_arm_at = -1;
    arm_valid = '0;
    arm_row = '0;
    arm_mask = '0;
    arm_data = '0;
    stride = 0;
    for (int i = 0; i < BREAKPOINTS; i++) begin
      bp_value[i] = '0;
      bp_mask[i]  = '0;
    end
  endfunction

  // ALGORITHMS
  function automatic void march_c_minus();
    int kinds[8];
    bit polarities[8];
    algorithm.delete();
    kinds = '{default: int'(OP_KIND_WRITE)};
    polarities = '{default: 1'b0};
    algorithm.push_back(march_element(ORDER_UP, 1, kinds, polarities));
    kinds[0] = int'(OP_KIND_READ);
    kinds[1] = int'(OP_KIND_WRITE);
    polarities[0] = 1'b0;
    polarities[1] = 1'b1;
    algorithm.push_back(march_element(ORDER_UP, 2, kinds, polarities));
    polarities[0] = 1'b1;
    polarities[1] = 1'b0;
    algorithm.push_back(march_element(ORDER_UP, 2, kinds, polarities));
    polarities[0] = 1'b0;
    polarities[1] = 1'b1;
    algorithm.push_back(march_element(ORDER_DOWN, 2, kinds, polarities));
    polarities[0] = 1'b1;
    polarities[1] = 1'b0;
    algorithm.push_back(march_element(ORDER_DOWN, 2, kinds, polarities));
    kinds[0] = int'(OP_KIND_READ);
    polarities[0] = 1'b0;
    algorithm.push_back(march_element(ORDER_UP, 1, kinds, polarities));
    stride = 0;
  endfunction

  // The first operation writes, so no read sees a cell this run has not written
  function automatic void random_algorithm(bit allow_pauses);
    int kinds[8];
    bit polarities[8];
    int count;
    int ops;
    bit previous_pause;
    int max_elements;
    int max_ops;
    max_elements = BIG ? 4 : 10;
    max_ops = BIG ? 3 : 8;
    algorithm.delete();
    count = random.range(2, max_elements);
    previous_pause = 1'b0;
    for (int e = 0; e < count; e++) begin
      if (e > 0 && allow_pauses && !previous_pause && random.chance(20)) begin
        algorithm.push_back(pause_element(random.chance(15) ? 0 : random.range(1, 40)));
        previous_pause = 1'b1;
        continue;
      end
      previous_pause = 1'b0;
      ops = random.range(1, max_ops);
      for (int o = 0; o < 8; o++) begin
        unique case (random.range(
            0, TWO_PORT ? 2 : 1
        ))
          0: kinds[o] = int'(OP_KIND_READ);
          1: kinds[o] = int'(OP_KIND_WRITE);
          default: kinds[o] = int'(OP_KIND_RDW);
        endcase
        polarities[o] = random.chance(50);
      end
      if (e == 0) kinds[0] = int'(OP_KIND_WRITE);
      algorithm.push_back(march_element(addr_order_e'(random.range(0, 3)), ops, kinds, polarities));
    end
    stride = random.range(0, ADDR_BITS - 1);
  endfunction

  // RUN ONE ALGORITHM
  // Starts the array, injects the planned stops, checks each stop point and cause, waits for DONE
  task automatic run_algorithm(int planned_stops, bit check_budget);
    longint deadline;
    longint next_stop;
    int stops_left;
    int budget;
    int slowdown;
    int pauses;
    int expected_index;
    entry_t entry;
    bit any_fail;
    array_state_e state;
    int issue_to_result;
    int taken_base;

    // Microcode and settings
    ctrl.elements = '0;
    foreach (algorithm[e]) ctrl.elements[e] = algorithm[e];
    ctrl.element_count = 5'(algorithm.size());
    ctrl.stride_log2 = STRIDE_BITS'(stride);
    ctrl.flags = '0;
    ctrl.flags.raw_view = knob_raw;
    ctrl.flags.ecc_view = knob_ecc;
    ctrl.flags.diagnosis = knob_diagnosis;
    ctrl.flags.stop_on_fail = knob_stop_on_fail;
    ctrl.flags.background = knob_background;
    ctrl.background_word = knob_word;

    // Reference stream
    reference.repair = repair_now;
    reference.build(algorithm, stride);
    reference.test_inject = knob_inject;
    reference.run(knob_raw, knob_ecc, knob_background, knob_word);
    set_inject(knob_inject);
    taken_base = inject_taken_total;
    issue_to_result = ISSUE_TO_RESULT + (knob_ecc ? 1 : 0);
    any_fail = 1'b0;
    foreach (reference.results[i]) begin
      if (reference.results[i].main_fail || reference.results[i].spare_fail) any_fail = 1'b1;
    end
    pauses = 0;
    foreach (reference.entries[i]) pauses += reference.entries[i].pause_length + 1;

    // Fail records hold diagnosis slots, so only a run without fails keeps its full rate
    if (knob_diagnosis && any_fail) knob_check_gaps = 1'b0;

    issue_index  = 0;
    issued_ops   = 0;
    result_index = 0;
    bp_expected.delete();
    stop_count = 0;

    slowdown = knob_diagnosis ? 2 + knob_release_delay + knob_drain_period : 1;
    budget = reference.op_count * slowdown + pauses + 4000 + planned_stops * 400;
    deadline = cycle + 2 * longint'(budget);
    foreach (reference.events[i]) expect_event(reference.events[i], deadline);
    expect_records();
    stops_left = planned_stops;
    next_stop  = cycle + longint'(random.range(1, (reference.op_count / (planned_stops + 1)) + 8));

    pulse(ctrl.start);
    forever begin
      @(negedge clk);
      state = ctrl.state;
      if (cycle > deadline) begin
        error($sformatf("watchdog: state %s after %0d cycles", state.name(), budget));
        return;
      end
      if (knob_arm_at >= 0 && issued_ops >= knob_arm_at) begin
        ctrl.bp_valid = arm_valid;
        ctrl.bp_row = arm_row;
        ctrl.bp_row_mask = arm_mask;
        ctrl.bp_data = arm_data;
        knob_arm_at = -1;
      end
      if (state == ARRAY_DONE) break;
      if (!ctrl.power_request) error("power request low while started");

      if (state == ARRAY_STOPPED) begin
        // The cause and point must be final in the first STOPPED clock
        stop_count++;
        expected_index = issue_index;
        if (request_in_running && !address_stopped && expected_index < reference.entries.size() &&
            reference.entries[expected_index].pause) begin
          expected_index++;
        end
        if (expected_index >= reference.entries.size()) begin
          error("array stopped with no operation left");
        end else begin
          entry = reference.entries[expected_index];
          if (int'(ctrl.stop_element) != entry.element ||
              int'(ctrl.stop_op) != (entry.pause ? 0 : entry.op) ||
              int'(ctrl.stop_row) != (entry.pause ? 0 : entry.row)) begin
            error($sformatf(
                  "stop point e%0d o%0d row %0d, expected e%0d o%0d row %0d",
                  ctrl.stop_element,
                  ctrl.stop_op,
                  ctrl.stop_row,
                  entry.element,
                  entry.pause ? 0 : entry.op,
                  entry.pause ? 0 : entry.row
                  ));
          end
        end
        if (!cause_locked) error("array stopped without a stop request");
        else if (ctrl.stop_cause != expected_cause) begin
          error($sformatf(
                "stop cause %s, expected %s", ctrl.stop_cause.name(), expected_cause.name()));
        end
        if (!test_active || !ctrl.power_request) error("stopped array released the RAM or power");

        // Breakpoints that fired are disarmed so the run can finish
        if (address_stopped) ctrl.bp_valid[hit_index] = 1'b0;
        else if (expected_cause == STOP_BREAKPOINT0) ctrl.bp_valid[0] = 1'b0;
        else if (expected_cause == STOP_BREAKPOINT1) ctrl.bp_valid[1] = 1'b0;
        idle_cycles(random.range(0, 20));
        pulse(ctrl.resume);
        continue;
      end

      if (stops_left > 0 && cycle >= next_stop &&
          (state == ARRAY_RUNNING || state == ARRAY_WAITING)) begin
        pulse(ctrl.stop);
        stops_left--;
        next_stop = cycle +
            longint'(random.range(1, (reference.op_count / (planned_stops + 1)) + 8));
      end
    end

    // Finished run
    idle_cycles(4);
    check_events_done();
    check_records();
    if (inject_taken_total - taken_base != reference.injected_writes) begin
      error($sformatf(
            "%0d test writes took the injection, expected %0d",
            inject_taken_total - taken_base,
            reference.injected_writes
            ));
    end
    set_inject('0);
    if (issued_ops != reference.op_count) begin
      error($sformatf("DONE after %0d of %0d operations", issued_ops, reference.op_count));
    end
    if (result_index != reference.results.size()) begin
      error($sformatf(
            "DONE after %0d of %0d compare results", result_index, reference.results.size()));
    end
    if (ctrl.power_request || test_active) error("power request or test_active high at DONE");
    // The status keeps the cause of the latest stop of the run
    if (ctrl.stop_cause != expected_cause) begin
      error($sformatf(
            "stop cause %s at DONE, expected %s", ctrl.stop_cause.name(), expected_cause.name()));
    end
    if (ctrl.fail_seen != (knob_stop_on_fail && any_fail)) begin
      error($sformatf("fail_seen %0d, expected %0d", ctrl.fail_seen, knob_stop_on_fail && any_fail
            ));
    end

    if (check_budget) begin
      if (!request_at_start) error("power request did not rise with the start pulse");
      if (first_issue_cycle - grant_cycle != 1) begin
        error($sformatf("grant to first issue %0d cycles", first_issue_cycle - grant_cycle));
      end
      if (last_issue_cycle - first_issue_cycle != longint'(reference.op_count - 1)) begin
        error($sformatf(
              "%0d operations took %0d cycles",
              reference.op_count,
              last_issue_cycle - first_issue_cycle + 1
              ));
      end
      if (done_cycle - last_issue_cycle != longint'(issue_to_result + RESULT_TO_DONE)) begin
        error($sformatf(
              "last issue to DONE %0d cycles, expected %0d",
              done_cycle - last_issue_cycle,
              issue_to_result + RESULT_TO_DONE
              ));
      end
      if (ctrl.run_cycles != 32'(reference.op_count + issue_to_result + RESULT_TO_DONE - 1)) begin
        error($sformatf(
              "run_cycles %0d, expected %0d",
              ctrl.run_cycles,
              reference.op_count + issue_to_result + RESULT_TO_DONE - 1
              ));
      end
      $display("BUDGET depth %0d width %0d latency %0d %0s view: %0s", DEPTH, WIDTH, LATENCY,
               knob_raw ? "raw" : knob_ecc ? "ECC" : "repaired",
               $sformatf(
                   "start to request 0, grant to first issue %0d, last issue to DONE %0d, %0s",
                   first_issue_cycle - grant_cycle, done_cycle - last_issue_cycle,
                   $sformatf("grant to DONE %0d = %0dN + %0d", done_cycle - grant_cycle,
                             reference.op_count / DEPTH,
                             done_cycle - grant_cycle - reference.op_count)));
    end
  endtask

  // TEST BOOKKEEPING
  task automatic begin_test(string name);
    test_name = name;
    errors = 0;
    set_knobs_default();
    clear_faults();
    ctrl.bp_valid = '0;
    ctrl.bp_data  = '0;
  endtask

  task automatic end_test();
    // Return to IDLE for the next test
    if (ctrl.state == ARRAY_DONE || ctrl.state == ARRAY_STOPPED) pulse(ctrl.clear);
    idle_cycles(2);
    if (ctrl.state != ARRAY_IDLE) begin
      error("array not idle after the test, resetting it");
      reset_design();
    end else if (ctrl.run_cycles != '0 || ctrl.stop_cause != STOP_NONE || ctrl.stop_element != '0 ||
                 ctrl.stop_op != '0 || ctrl.stop_row != '0) begin
      error($sformatf("idle array kept run cycles %0d or a stop", ctrl.run_cycles));
    end
    if (errors == 0) begin
      passed++;
      $display("PASS %0s %0s", label(), test_name);
    end else begin
      failed++;
      $display("FAIL %0s %0s (%0d errors)", label(), test_name, errors);
    end
  endtask

  function automatic string label();
    return $sformatf("%0s-%0d-%0d-L%0d%0s", TWO_PORT ? "1r1w" : "1p", DEPTH, WIDTH, LATENCY,
                     ECC ? "-ecc" : "");
  endfunction

  // DIRECTED TESTS
  task automatic test_chain();
    repair_t value;
    repair_t shifted;
    begin_test("chain_and_repair_write");
    value = random_repair();
    for (int i = REPAIR_BITS - 1; i >= 0; i--) begin
      chain_in = value[i];
      pulse(chain_shift);
    end
    pulse(chain_update);
    if (wrap_ctrl.repair_active != value) error("chain update did not load the shifted value");
    pulse(chain_capture);
    shifted = '0;
    for (int i = REPAIR_BITS - 1; i >= 0; i--) begin
      shifted[i] = chain_out;
      chain_in   = 1'b0;
      pulse(chain_shift);
    end
    if (shifted != value) error($sformatf("captured %h, shifted out %h", value, shifted));
    if (chain_out != 1'b0) error("chain did not take the new serial input");
    value = random_repair();
    set_repair(value);
    set_repair('0);
    end_test();
  endtask

  // FUNCTIONAL MODEL
  // A read's expected data and flags come from the reference's stored bits, decoded on an ECC array
  typedef struct {
    int           row;
    data_word_t   data;
    bit           spare;
    code_status_t code;
  } read_expect_t;

  function automatic read_expect_t read_model(int row);
    read_expect_t value;
    data_word_t stored;
    bit from_spare;
    stored = reference.logical_read(row, from_spare);
    value.row = row;
    value.spare = from_spare;
    value.code = '0;
    if (ECC) ecc_decode(phys_word_t'(stored), CODE_WORDS, value.data, value.code);
    else value.data = stored;
    return value;
  endfunction

  // A functional write as the array stores it, with the injection the bench holds in this clock
  function automatic void write_model(int row, data_word_t data);
    phys_word_t  stored;
    ecc_inject_t setting;
    if (ECC) begin
      setting = inject_effective(inject_setting, inject_used_epoch == inject_epoch, rst);
      stored  = ecc_encode(data & ((data_word_t'(1) << DATA_BITS) - 1), CODE_WORDS);
      if (setting.mode != INJECT_OFF && setting.functional) begin
        stored = stored ^ inject_mask(setting);
      end
      reference.logical_write(row, data_word_t'(stored));
    end else begin
      reference.logical_write(row, data & ((data_word_t'(1) << WIDTH) - 1));
    end
  endfunction

  function automatic void check_read(read_expect_t value, string where);
    bit corrected;
    bit uncorrectable;
    corrected = ECC && any_result(value.code, ECC_CORRECTED);
    uncorrectable = ECC && any_result(value.code, ECC_UNCORRECTABLE);
    if (func_read_data != value.data || func_read_corrected != corrected ||
        func_read_uncorrectable != uncorrectable) begin
      error($sformatf(
            "%0s read of row %0d: got %h flags %0d%0d, expected %h flags %0d%0d",
            where,
            value.row,
            func_read_data,
            func_read_corrected,
            func_read_uncorrectable,
            value.data,
            corrected,
            uncorrectable
            ));
    end
  endfunction

  // The event of a functional read presented while cycle was `presented`
  function automatic void expect_read_event(read_expect_t value, longint presented);
    if (ECC && any_syndrome(value.code)) begin
      expect_event(
          '{
              row: ROW_BITS'(value.row),
              source: ECC_SOURCE_FUNCTIONAL,
              spare: value.spare,
              code: value.code
          },
          presented + READ_DELAY + 4);
    end
  endfunction

  // Functional reads issued every cycle, each checked after the read latency, from the queue below
  read_expect_t read_queue[$];

  task automatic functional_read_all();
    read_expect_t due[$];
    int count;
    count = read_queue.size();
    for (int i = 0; i < count + READ_DELAY - 1; i++) begin
      if (i < count) begin
        func_read = 1'b1;
        func_read_addr = ROW_BITS'(read_queue[i].row);
        due.push_back(read_queue[i]);
        expect_read_event(read_queue[i], cycle);
      end else begin
        func_read = 1'b0;
      end
      @(negedge clk);
      if (i + 1 >= READ_DELAY) begin
        check_read(due[0], "functional");
        void'(due.pop_front());
      end
    end
    func_read = 1'b0;
    read_queue.delete();
    check_events_done();
  endtask

  function automatic void expect_read(int row);
    read_queue.push_back(read_model(row));
  endfunction

  task automatic test_functional();
    data_word_t data;
    read_expect_t old_data;
    read_expect_t held;
    int row;
    int other;
    begin_test("functional_repair");
    set_repair(random_repair());
    reference.repair = repair_now;
    random_faults(6);

    // Every row written, upper address and data bits set to show they are ignored
    for (int r = 0; r < DEPTH; r++) begin
      data = data_word_t'(random.word(MAX_DATA_BITS));
      func_write = 1'b1;
      func_write_addr = ROW_BITS'(r) | (ADDR_BITS < ROW_BITS ? ROW_BITS'(1) << ADDR_BITS : '0);
      func_write_data = data;
      write_model(r, data);
      @(negedge clk);
    end
    func_write = 1'b0;
    for (int r = 0; r < DEPTH; r++) expect_read(random.range(0, DEPTH - 1));
    functional_read_all();

    // Read and write meeting in one cycle
    row = random.range(0, DEPTH - 1);
    other = (row + 1) % DEPTH;
    old_data = read_model(row);
    held = read_model(other);
    expect_read(other);
    functional_read_all();
    idle_cycles(2);
    data = data_word_t'(random.word(WIDTH));
    func_read = 1'b1;
    func_read_addr = ROW_BITS'(row);
    func_write = 1'b1;
    func_write_addr = ROW_BITS'(row);
    func_write_data = data;
    @(negedge clk);
    func_read  = 1'b0;
    func_write = 1'b0;
    write_model(row, data);
    if (TWO_PORT) expect_read_event(old_data, cycle - 1);
    idle_cycles(READ_DELAY);
    if (TWO_PORT) begin
      // The read of the row being written returns the old data
      check_read(old_data, "read-during-write");
    end else begin
      // A single port takes the write and drops the read, so the last read data stays
      check_read(held, "dropped single-port");
    end
    check_events_done();
    expect_read(row);
    functional_read_all();
    end_test();
  endtask

  task automatic test_isolation();
    data_word_t data;
    int rows[8];
    int taken_base;
    begin_test("functional_isolation");
    set_repair('0);
    reference.repair = '0;
    for (int i = 0; i < 8; i++) begin
      rows[i] = random.range(0, DEPTH - 1);
      data = data_word_t'(random.word(WIDTH));
      func_write = 1'b1;
      func_write_addr = ROW_BITS'(rows[i]);
      func_write_data = data;
      write_model(rows[i], data);
      @(negedge clk);
    end
    func_write = 1'b0;

    // A pause-only algorithm holds the array while the tile keeps writing and reading. On an ECC
    // array every functional write would take the injection, and none of them may.
    algorithm.delete();
    algorithm.push_back(pause_element(300));
    ctrl.elements = '0;
    ctrl.elements[0] = algorithm[0];
    ctrl.element_count = 5'd1;
    ctrl.flags = '0;
    pulse(ctrl.start);
    set_inject('{mode: INJECT_ALWAYS, functional: 1'b1, valid0: 1'b1, column0: 8'd1, default: '0
               });
    taken_base = inject_taken_total;
    idle_cycles(2);
    for (int i = 0; i < 100; i++) begin
      func_write = 1'b1;
      func_write_addr = ROW_BITS'(rows[i%8]);
      func_write_data = '1;
      func_read = 1'b1;
      func_read_addr = ROW_BITS'(rows[(i+3)%8]);
      @(negedge clk);
      if (!test_active) error("test_active low during the test");
      if (func_read_data != '0 || func_read_corrected || func_read_uncorrectable) begin
        error("functional read data while the test is active");
      end
    end
    func_write = 1'b0;
    func_read  = 1'b0;
    while (ctrl.state != ARRAY_DONE && cycle < start_cycle + 2000) @(negedge clk);
    if (ctrl.state != ARRAY_DONE) error("pause-only run never finished");
    if (test_active) error("test_active high after DONE");
    if (inject_taken_total != taken_base) error("an ignored functional write took the injection");
    set_inject('0);
    for (int i = 0; i < 8; i++) expect_read(rows[i]);
    functional_read_all();
    end_test();
  endtask

  // FUNCTIONAL ACCESS ACROSS A RESET
  // The core reset clears the repair register in its first clock and leaves the array contents, so
  // the model writes through the repair held before each clock and reads through the one after it.
  task automatic test_functional_reset(bit repaired);
    repair_t value;
    int rows[$];
    int due_at[$];
    read_expect_t due[$];
    read_expect_t expected;
    data_word_t data;
    bit write;
    bit read;
    int write_row;
    int read_row;
    int lead;
    int reset_clocks;
    int tail;
    int total;
    int target;
    repair_t write_repair;
    begin_test($sformatf("functional_across_reset%0s", repaired ? "_repaired" : ""));
    value = '0;
    if (repaired) begin
      value = random_repair();
      value.row0 = '{valid: 1'b1, row: ROW_BITS'(random.range(0, DEPTH - 1))};
      if (random.chance(50))
        value.row1 = '{valid: 1'b1, row: ROW_BITS'(random.range(0, DEPTH - 1))};
    end
    if (value.row0.valid) rows.push_back(int'(value.row0.row));
    if (value.row1.valid) rows.push_back(int'(value.row1.row));
    while (rows.size() < 8) rows.push_back(random.range(0, DEPTH - 1));

    // Main rows first, then the spare rows through the repair
    for (int pass = 0; pass < 2; pass++) begin
      set_repair(pass == 0 ? repair_t'('0) : value);
      reference.repair = repair_now;
      foreach (rows[i]) begin
        data = data_word_t'(random.word(WIDTH));
        func_write = 1'b1;
        func_write_addr = ROW_BITS'(rows[i]);
        func_write_data = data;
        write_model(rows[i], data);
        @(negedge clk);
      end
      func_write = 1'b0;
    end

    // Traffic before, during and after the reset. A read whose clocks from presentation to its
    // data at the port meet a reset clock gives no event, because the reset clears the repair.
    lead = random.range(1, 3);
    reset_clocks = random.range(1, 5);
    tail = random.range(3, 6);
    total = lead + reset_clocks + tail;
    target = rows[random.range(0, rows.size()-1)];
    for (int k = 0; k < total + READ_DELAY; k++) begin
      rst = k >= lead && k < lead + reset_clocks;
      write = k < total && random.chance(60);
      write_row = rows[random.range(0, rows.size()-1)];
      read = k < total && random.chance(70);
      read_row = rows[random.range(0, rows.size()-1)];

      // A write in the clock before the last reset clock, read back in the last one
      if (k == lead + reset_clocks - 2) begin
        write = 1'b1;
        write_row = target;
      end
      if (k == lead + reset_clocks - 1) begin
        read = 1'b1;
        read_row = target;
        write = write && TWO_PORT;
      end
      if (!TWO_PORT && write) read = 1'b0;

      data = data_word_t'(random.word(MAX_DATA_BITS));
      func_write = write;
      func_write_addr = ROW_BITS'(write_row);
      func_write_data = data;
      func_read = read;
      func_read_addr = ROW_BITS'(read_row);

      // Repair in force before and after this clock
      write_repair = repair_now;
      if (rst) repair_now = '0;
      if (read) begin
        reference.repair = repair_now;
        expected = read_model(read_row);
        due.push_back(expected);
        due_at.push_back(k + READ_DELAY - 1);
        if (k + READ_DELAY < lead || k >= lead + reset_clocks) expect_read_event(expected, cycle);
      end
      if (write) begin
        reference.repair = write_repair;
        write_model(write_row, data);
      end
      reference.repair = repair_now;
      @(negedge clk);
      if (test_active) error("test_active high around a reset");
      while (due_at.size() > 0 && due_at[0] == k) begin
        check_read(due[0],
                   k < lead ? "functional before the reset" :
                       k < lead + reset_clocks ? "functional in the reset" :
                       "functional after the reset");
        void'(due.pop_front());
        void'(due_at.pop_front());
      end
    end
    func_write = 1'b0;
    func_read = 1'b0;
    rst = 1'b0;
    if (wrap_ctrl.repair_active != '0) error("reset did not clear the repair register");

    // The repair restored, every row reads the data written through it
    set_repair(value);
    reference.repair = repair_now;
    foreach (rows[i]) expect_read(rows[i]);
    functional_read_all();
    end_test();
  endtask

  // FUNCTIONAL BACK TO BACK ON THE SPARE ROWS
  // Each clock of the plan is a write, a read or both. The reads are checked after the read latency
  // against the reference, which reads before it writes within one clock.
  int         plan_write     [$];
  int         plan_read      [$];
  data_word_t plan_write_data[$];

  function automatic void plan_clock(int write_row, int read_row);
    plan_write.push_back(write_row);
    plan_read.push_back(read_row);
    plan_write_data.push_back(data_word_t'(random.word(WIDTH)));
  endfunction

  task automatic run_plan();
    read_expect_t due[$];
    read_expect_t expected;
    int due_at[$];
    int clocks;
    clocks = plan_write.size();
    for (int k = 0; k < clocks + READ_DELAY; k++) begin
      func_write = k < clocks && plan_write[k] >= 0;
      func_write_addr = func_write ? ROW_BITS'(plan_write[k]) : '0;
      func_write_data = func_write ? plan_write_data[k] : '0;
      func_read = k < clocks && plan_read[k] >= 0;
      func_read_addr = func_read ? ROW_BITS'(plan_read[k]) : '0;
      if (func_read) begin
        expected = read_model(plan_read[k]);
        due.push_back(expected);
        due_at.push_back(k + READ_DELAY - 1);
        expect_read_event(expected, cycle);
      end
      if (func_write) write_model(plan_write[k], plan_write_data[k]);
      @(negedge clk);
      while (due_at.size() > 0 && due_at[0] == k) begin
        check_read(due[0], $sformatf("clock %0d", k - READ_DELAY + 1));
        void'(due.pop_front());
        void'(due_at.pop_front());
      end
    end
    func_write = 1'b0;
    func_read  = 1'b0;
    plan_write.delete();
    plan_read.delete();
    plan_write_data.delete();
    check_events_done();
  endtask

  task automatic test_functional_back_to_back();
    repair_t value;
    int spare_rows[2];
    int other;
    int write_row;
    int read_row;
    begin_test("functional_back_to_back");
    spare_rows[0] = random.range(0, DEPTH - 1);
    spare_rows[1] = (spare_rows[0] + random.range(1, DEPTH - 1)) % DEPTH;
    other = (spare_rows[1] + random.range(1, DEPTH - 2)) % DEPTH;
    if (other == spare_rows[0]) other = (other + 1) % DEPTH;
    value = random_repair();
    value.row0 = '{valid: 1'b1, row: ROW_BITS'(spare_rows[0])};
    value.row1 = '{valid: 1'b1, row: ROW_BITS'(spare_rows[1])};
    set_repair(value);
    reference.repair = repair_now;

    // Stuck main cells under both spare rows show a read served from the main row
    for (int j = 0; j < 2; j++) begin
      for (int c = 0; c < 4; c++) main_faults.add(spare_rows[j], random.range(0, WIDTH - 1), c[0]);
    end

    // Every row of interest holds known data
    plan_clock(spare_rows[0], -1);
    plan_clock(spare_rows[1], -1);
    plan_clock(other, -1);
    run_plan();

    // A write, then reads of the same spare row in the next clocks
    for (int j = 0; j < 2; j++) begin
      plan_clock(spare_rows[j], -1);
      plan_clock(-1, spare_rows[j]);
      plan_clock(-1, spare_rows[j]);
      plan_clock(spare_rows[j], -1);
      plan_clock(-1, spare_rows[j]);
    end
    run_plan();

    // Writes to both spare rows in consecutive clocks, then reads of both back to back
    plan_clock(spare_rows[0], -1);
    plan_clock(spare_rows[1], -1);
    plan_clock(-1, spare_rows[0]);
    plan_clock(-1, spare_rows[1]);
    plan_clock(spare_rows[1], -1);
    plan_clock(spare_rows[0], -1);
    plan_clock(-1, spare_rows[1]);
    plan_clock(-1, spare_rows[0]);
    plan_clock(spare_rows[0], -1);
    plan_clock(other, -1);
    plan_clock(spare_rows[1], -1);
    plan_clock(-1, spare_rows[0]);
    plan_clock(-1, other);
    plan_clock(-1, spare_rows[1]);
    run_plan();

    // A 1R1W array also reads and writes in one clock, and the read returns the old data
    if (TWO_PORT) begin
      plan_clock(spare_rows[0], spare_rows[0]);
      plan_clock(spare_rows[1], spare_rows[0]);
      plan_clock(spare_rows[0], spare_rows[1]);
      plan_clock(spare_rows[1], spare_rows[1]);
      plan_clock(-1, spare_rows[0]);
      plan_clock(-1, spare_rows[1]);
      run_plan();
    end

    // Random traffic over the two spare-mapped rows and one main row
    for (int k = 0; k < 200; k++) begin
      write_row = random.chance(60) ? (random.chance(80) ? spare_rows[random.range(0, 1)] : other) :
          -1;
      read_row = random.chance(60) ? (random.chance(80) ? spare_rows[random.range(0, 1)] : other) :
          -1;
      if (!TWO_PORT && write_row >= 0) read_row = -1;
      plan_clock(write_row, read_row);
    end
    run_plan();
    end_test();
  endtask

  // MARCH TESTS
  task automatic test_march_budget(bit raw, bit diagnosis);
    begin_test($sformatf(
               "march_c_budget_%0s%0s", raw ? "raw" : "repaired", diagnosis ? "_diagnosis" : ""));
    march_c_minus();
    if (!raw) set_repair(random_repair());
    knob_raw = raw;
    knob_diagnosis = diagnosis;
    knob_background = raw ? BG_SOLID : BG_CHECKERBOARD;
    run_algorithm(0, 1'b1);
    end_test();
  endtask

  task automatic test_march_faults_raw();
    begin_test("march_c_faults_raw_diagnosis");
    march_c_minus();
    knob_raw = 1'b1;
    knob_diagnosis = 1'b1;
    knob_background = BG_ROW_STRIPE;
    knob_drain_period = 3;
    knob_check_gaps = 1'b0;
    main_faults.add(random.range(2, DEPTH - 1), random.range(0, WIDTH - 1), 1'b1);
    main_faults.add(random.range(0, DEPTH - 1), WIDTH, 1'b0);
    main_faults.add(1, WIDTH + 1, 1'b1);
    spare_faults.add(0, random.range(0, PHYS_BITS - 1), 1'b0);
    run_algorithm(0, 1'b0);
    end_test();
  endtask

  // Each fault sits under a spare, so the repaired view reads clean data
  task automatic test_march_repaired_covered();
    repair_t value;
    int bad_row;
    int bad_column;
    int column_row;
    begin_test("march_c_repaired_covered");
    march_c_minus();
    bad_row = random.range(0, DEPTH - 1);
    bad_column = random.range(0, WIDTH - 1);
    column_row = (bad_row + DEPTH / 2) % DEPTH;
    main_faults.add(bad_row, random.range(0, PHYS_BITS - 1), 1'b1);
    main_faults.add(random.range(0, DEPTH - 1), bad_column, 1'b0);
    main_faults.add(column_row, WIDTH, 1'b1);
    value = '0;
    value.row0 = '{valid: 1'b1, row: ROW_BITS'(bad_row)};
    value.row1 = '{valid: 1'b1, row: ROW_BITS'(column_row)};
    value.col0 = '{valid: 1'b1, col: COL_BITS'(bad_column)};
    set_repair(value);
    knob_background = BG_WORD;
    knob_word = 32'hA5C3_0F96;
    run_algorithm(0, 1'b0);
    foreach (reference.results[i]) begin
      if (reference.results[i].main_fail) error("reference expects a fail under full repair");
    end
    end_test();
  endtask

  // Both spares of each kind name one line and only the losing spare is faulty, so the repaired
  // view reads clean data only when spare row 0 and spare column 0 win
  task automatic test_spare_priority();
    repair_t value;
    int row;
    int column;
    begin_test("spare_priority");
    march_c_minus();
    row = random.range(0, DEPTH - 1);
    column = random.range(0, WIDTH - 1);
    spare_faults.add(1, random.range(0, PHYS_BITS - 1), 1'b1);
    spare_faults.add(1, WIDTH, 1'b0);
    main_faults.add(random.range(0, DEPTH - 1), WIDTH + 1, 1'b1);
    main_faults.add(random.range(0, DEPTH - 1), WIDTH + 1, 1'b0);
    value = '0;
    value.row0 = '{valid: 1'b1, row: ROW_BITS'(row)};
    value.row1 = '{valid: 1'b1, row: ROW_BITS'(row)};
    value.col0 = '{valid: 1'b1, col: COL_BITS'(column)};
    value.col1 = '{valid: 1'b1, col: COL_BITS'(column)};
    set_repair(value);
    knob_background = BG_CHECKERBOARD;
    run_algorithm(0, 1'b0);
    foreach (reference.results[i]) begin
      if (reference.results[i].main_fail) error("reference expects a fail with spare 0 winning");
    end
    end_test();
  endtask

  task automatic test_stop_on_fail();
    begin_test("stop_on_fail_resume");
    march_c_minus();
    knob_raw = 1'b1;
    knob_diagnosis = 1'b1;
    knob_stop_on_fail = 1'b1;
    knob_background = BG_COLUMN_STRIPE;
    knob_check_gaps = 1'b0;
    random_faults(4);
    main_faults.add(DEPTH / 2, 0, 1'b1);
    run_algorithm(0, 1'b0);
    if (stop_count == 0) error("no stop on fail");
    end_test();
  endtask

  task automatic test_address_breakpoints();
    int row;
    begin_test("address_breakpoints");
    march_c_minus();
    knob_raw = random.chance(50);
    knob_check_gaps = 1'b0;
    row = random.range(0, DEPTH - 1);
    ctrl.bp_valid = 2'b11;
    ctrl.bp_row[0] = ROW_BITS'(row);
    ctrl.bp_row_mask[0] = '1;
    ctrl.bp_row[1] = ROW_BITS'(random.range(0, DEPTH - 1));
    ctrl.bp_row_mask[1] = ROW_BITS'(DEPTH - 1) & ~ROW_BITS'(3);
    ctrl.bp_data = '0;
    run_algorithm(0, 1'b0);
    if (stop_count < 2) error($sformatf("%0d breakpoint stops, expected 2", stop_count));
    end_test();
  endtask

  task automatic test_data_breakpoint();
    int row;
    begin_test("data_breakpoint");
    march_c_minus();
    knob_check_gaps = 1'b0;
    knob_background = BG_SOLID;
    row = random.range(0, DEPTH - 1);
    ctrl.bp_valid = 2'b10;
    ctrl.bp_row[1] = ROW_BITS'(row);
    ctrl.bp_row_mask[1] = '1;
    ctrl.bp_data = 2'b10;
    bp_value[1] = '1;
    bp_mask[1] = (data_word_t'(1) << WIDTH) - 1;
    run_algorithm(0, 1'b0);
    if (stop_count < 1) error("data breakpoint never stopped the array");
    end_test();
  endtask

  // A spare row takes the logical row, and the breakpoint on that row still fires
  task automatic test_breakpoint_remapped();
    repair_t value;
    int row;
    begin_test("breakpoint_on_remapped_row");
    march_c_minus();
    knob_check_gaps = 1'b0;
    row = random.range(0, DEPTH - 1);
    main_faults.add(row, random.range(0, WIDTH - 1), 1'b1);
    value = '0;
    value.row1 = '{valid: 1'b1, row: ROW_BITS'(row)};
    set_repair(value);
    ctrl.bp_valid = 2'b01;
    ctrl.bp_row[0] = ROW_BITS'(row);
    ctrl.bp_row_mask[0] = '1;
    run_algorithm(0, 1'b0);
    if (stop_count < 1) error("breakpoint on a remapped row never fired");
    end_test();
  endtask

  // The final read fails while an address breakpoint on the same row fires
  task automatic test_last_address(bit stop_on_fail);
    begin_test($sformatf("last_address_fail_and_breakpoint%0s", stop_on_fail ? "_stop_on_fail" : ""
               ));
    march_c_minus();
    knob_raw = 1'b1;
    knob_diagnosis = 1'b1;
    knob_stop_on_fail = stop_on_fail;
    knob_check_gaps = 1'b0;
    main_faults.add(DEPTH - 1, random.range(0, PHYS_BITS - 1), 1'b1);
    knob_arm_at = MARCH_C_OPS - DEPTH / 2;
    arm_valid   = 2'b01;
    arm_row[0]  = ROW_BITS'(DEPTH - 1);
    arm_mask[0] = '1;
    run_algorithm(0, 1'b0);
    if (!cause_locked || !address_stopped) error("breakpoint on the last operation did not fire");
    if (ctrl.state != ARRAY_DONE) error("array not DONE after its last operation");
    end_test();
  endtask

  // Breakpoint 1 hits a read by its address and breakpoint 0 by that read's data
  task automatic test_two_breakpoints_one_read();
    int row;
    begin_test("two_breakpoints_one_read");
    march_c_minus();
    knob_raw = random.chance(50);
    knob_check_gaps = 1'b0;
    row = random.range(2, DEPTH - 1);
    bp0_taken_over = 0;
    knob_arm_at = DEPTH;
    arm_valid = 2'b11;
    arm_row[0] = ROW_BITS'(row);
    arm_mask[0] = '1;
    arm_row[1] = ROW_BITS'(row);
    arm_mask[1] = '1;
    arm_data = 2'b01;
    bp_value[0] = '0;
    bp_mask[0] = '0;
    run_algorithm(0, 1'b0);
    if (bp0_taken_over == 0) error("breakpoint 0 data hit never met the breakpoint 1 address hit");
    end_test();
  endtask

  // A breakpoint 0 data hit of the read before an address hit of breakpoint 1 arrives after it
  task automatic test_breakpoint0_earlier_read();
    int row;
    int column;
    begin_test("breakpoint0_hit_of_earlier_read");
    march_c_minus();
    knob_raw = 1'b1;
    knob_check_gaps = 1'b0;
    row = random.range(3, DEPTH - 1);
    column = random.range(0, WIDTH - 1);
    main_faults.add(row - 1, column, 1'b1);
    bp0_left_alone = 0;
    knob_arm_at = DEPTH;
    arm_valid = 2'b11;
    arm_row[0] = '0;
    arm_mask[0] = '0;
    arm_row[1] = ROW_BITS'(row);
    arm_mask[1] = '1;
    arm_data = 2'b01;
    bp_value[0] = data_word_t'(1) << column;
    bp_mask[0] = data_word_t'(1) << column;
    run_algorithm(0, 1'b0);
    if (bp0_left_alone == 0) error("no breakpoint 0 hit of an earlier read met the address hit");
    end_test();
  endtask

  // Only the final read fails, so the stop on fail lies past the last operation
  task automatic test_final_read_fail();
    int kinds[8];
    bit polarities[8];
    begin_test("final_read_fail_stop_on_fail");
    algorithm.delete();
    kinds = '{default: int'(OP_KIND_WRITE)};
    polarities = '{default: 1'b0};
    algorithm.push_back(march_element(ORDER_UP, 1, kinds, polarities));
    kinds[0] = int'(OP_KIND_READ);
    algorithm.push_back(march_element(ORDER_UP, 1, kinds, polarities));
    knob_stop_on_fail = 1'b1;
    knob_check_gaps   = 1'b0;
    main_faults.add(DEPTH - 1, random.range(0, WIDTH - 1), 1'b1);
    run_algorithm(0, 1'b0);
    if (ctrl.state != ARRAY_DONE) error("array not DONE after a fail on its final read");
    if (ctrl.stop_cause != STOP_FAIL) begin
      error($sformatf("stop cause %s after a fail on the final read", ctrl.stop_cause.name()));
    end
    if (ctrl.stop_element != '0 || ctrl.stop_op != '0 || ctrl.stop_row != '0) begin
      error("stop point past the last operation is not zero");
    end
    end_test();
  endtask

  // Only the final read fails, and the status is watched every clock around DONE
  task automatic test_final_read_status(bit diagnosis, bit raw);
    int kinds[8];
    bit polarities[8];
    begin_test(
        $sformatf(
        "final_read_fail_status_every_clock%0s%0s", diagnosis ? "_diagnosis" : "", raw ? "_raw" : ""
        ));
    algorithm.delete();
    kinds = '{default: int'(OP_KIND_WRITE)};
    polarities = '{default: 1'b0};
    algorithm.push_back(march_element(ORDER_UP, 1, kinds, polarities));
    kinds[0] = int'(OP_KIND_READ);
    algorithm.push_back(march_element(ORDER_UP, 1, kinds, polarities));
    knob_stop_on_fail = 1'b1;
    knob_diagnosis = diagnosis;
    knob_raw = raw;
    knob_check_gaps = 1'b0;
    main_faults.add(DEPTH - 1, random.range(0, WIDTH - 1), 1'b1);
    watch_expected = STOP_FAIL;
    watch_done = 1'b0;
    watch_done_clocks = 0;
    watch_status = 1'b1;
    run_algorithm(0, 1'b0);
    watch_status = 1'b0;
    if (!watch_done) error("DONE never seen by the status watch");
    else if (watch_done_clocks < 4) error("status watched for too few DONE clocks");
    if (ctrl.stop_element != '0 || ctrl.stop_op != '0 || ctrl.stop_row != '0) begin
      error("stop point past the last operation is not zero");
    end
    end_test();
  endtask

  task automatic test_stop_waiting(bit resume_before_grant);
    begin_test($sformatf("stop_while_waiting%0s", resume_before_grant ? "_resume_first" : ""));
    march_c_minus();
    knob_hold_grant = 1'b1;
    algorithm[0].order = ORDER_DOWN;
    ctrl.elements = '0;
    foreach (algorithm[e]) ctrl.elements[e] = algorithm[e];
    ctrl.element_count = 5'(algorithm.size());
    ctrl.flags = '0;
    reference.repair = repair_now;
    reference.build(algorithm, 0);
    reference.run(1'b0, 1'b0, BG_SOLID, '0);
    issue_index  = 0;
    issued_ops   = 0;
    result_index = 0;
    bp_expected.delete();
    pulse(ctrl.start);
    idle_cycles(3);
    if (ctrl.state != ARRAY_WAITING) error("array not waiting for its grant");
    pulse(ctrl.stop);
    idle_cycles(2);
    if (ctrl.state != ARRAY_STOPPED) error("waiting array did not stop");
    if (ctrl.stop_cause != STOP_COMMAND) error("stop cause of a waiting array");
    if (ctrl.stop_element != '0 || ctrl.stop_op != '0 || int'(ctrl.stop_row) != DEPTH - 1) begin
      error("stop point of a waiting array is not its first operation");
    end
    if (!ctrl.power_request) error("waiting array gave up its place in the power queue");
    if (resume_before_grant) begin
      pulse(ctrl.resume);
      idle_cycles(3);
      if (ctrl.state != ARRAY_WAITING) error("resumed array without a grant is not waiting");
      knob_hold_grant = 1'b0;
    end else begin
      knob_hold_grant = 1'b0;
      idle_cycles(knob_grant_delay + 4);
      if (ctrl.state != ARRAY_STOPPED) error("grant moved a stopped array");
      pulse(ctrl.resume);
    end
    while (ctrl.state != ARRAY_DONE && cycle < start_cycle + 4 * MARCH_C_OPS + 1000) @(negedge clk);
    if (ctrl.state != ARRAY_DONE) error("array never finished");
    idle_cycles(4);
    if (issued_ops != reference.op_count || result_index != reference.results.size()) begin
      error("operations or results missing after stop while waiting");
    end
    end_test();
  endtask

  // A stop during a pause takes effect at the end of the pause, and the array reports STOPPING
  // from the stop on. Without a pending stop the request comes in the last clock of the pause.
  task automatic test_stop_in_pause(bit pending);
    int kinds[8];
    bit polarities[8];
    int length;
    int last_clock;
    int stop_clock;
    int stop_index;
    longint deadline;
    entry_t entry;
    begin_test($sformatf("stop_in_pause%0s", pending ? "_pending" : "_last_clock"));
    algorithm.delete();
    kinds = '{default: int'(OP_KIND_WRITE)};
    polarities = '{default: random.chance(50)};
    algorithm.push_back(march_element(ORDER_UP, 1, kinds, polarities));
    length = random.range(pending ? 2 : 0, 24);
    algorithm.push_back(pause_element(length));
    kinds[0] = int'(OP_KIND_READ);
    algorithm.push_back(march_element(addr_order_e'(random.range(0, 3)), 1, kinds, polarities));
    stride = random.range(0, ADDR_BITS - 1);
    knob_check_gaps = 1'b0;
    ctrl.elements = '0;
    foreach (algorithm[e]) ctrl.elements[e] = algorithm[e];
    ctrl.element_count = 5'(algorithm.size());
    ctrl.stride_log2 = STRIDE_BITS'(stride);
    ctrl.flags = '0;
    reference.repair = repair_now;
    reference.build(algorithm, stride);
    reference.run(1'b0, 1'b0, BG_SOLID, '0);
    issue_index  = 0;
    issued_ops   = 0;
    result_index = 0;
    bp_expected.delete();

    // The stop point is the first operation after the pause
    stop_index = 0;
    while (stop_index < reference.entries.size() && !reference.entries[stop_index].pause) begin
      stop_index++;
    end
    stop_index++;
    entry = reference.entries[stop_index];

    pulse(ctrl.start);
    deadline = cycle + 4 * DEPTH + 200;
    while (issued_ops < DEPTH && cycle < deadline) @(negedge clk);

    // Now in the first clock of the pause
    last_clock = (length == 0) ? 1 : length;
    stop_clock = pending ? random.range(1, last_clock - 1) : last_clock;
    for (int clock = 1; clock <= last_clock; clock++) begin
      if (ctrl.state != (clock > stop_clock ? ARRAY_STOPPING : ARRAY_RUNNING)) begin
        error($sformatf(
              "pause clock %0d of %0d, stop in clock %0d: state %s",
              clock,
              last_clock,
              stop_clock,
              ctrl.state.name()
              ));
      end
      ctrl.stop = clock == stop_clock || (pending && clock == last_clock && random.chance(50));
      @(negedge clk);
      ctrl.stop = 1'b0;
    end

    // STOPPING until the writes before the pause have drained
    for (
        int clock = 0;
        clock < ISSUE_TO_RESULT + RESULT_TO_DONE && ctrl.state != ARRAY_STOPPED;
        clock++
    ) begin
      if (ctrl.state != ARRAY_STOPPING) begin
        error($sformatf("state %s %0d clocks after the pause", ctrl.state.name(), clock));
      end
      @(negedge clk);
    end
    if (ctrl.state != ARRAY_STOPPED) error("array not stopped after the pause and the drain");
    if (issued_ops != DEPTH) error($sformatf("%0d operations issued before the stop", issued_ops));
    if (ctrl.stop_cause != STOP_COMMAND) error($sformatf("stop cause %s", ctrl.stop_cause.name()));
    if (int'(ctrl.stop_element) != entry.element || int'(ctrl.stop_op) != entry.op ||
        int'(ctrl.stop_row) != entry.row) begin
      error($sformatf(
            "stop point e%0d o%0d row %0d, expected e%0d o%0d row %0d",
            ctrl.stop_element,
            ctrl.stop_op,
            ctrl.stop_row,
            entry.element,
            entry.op,
            entry.row
            ));
    end

    idle_cycles(random.range(0, 10));
    pulse(ctrl.resume);
    deadline = cycle + 4 * DEPTH + 200;
    while (ctrl.state != ARRAY_DONE && cycle < deadline) @(negedge clk);
    if (ctrl.state != ARRAY_DONE) error("array never finished after the resume");
    idle_cycles(4);
    if (issued_ops != reference.op_count || result_index != reference.results.size()) begin
      error("operations or results missing after a stop in a pause");
    end
    end_test();
  endtask

  task automatic test_stop_then_clear();
    longint stop_deadline;
    begin_test("stop_then_clear");
    march_c_minus();
    ctrl.elements = '0;
    foreach (algorithm[e]) ctrl.elements[e] = algorithm[e];
    ctrl.element_count = 5'(algorithm.size());
    ctrl.flags = '0;
    reference.repair = repair_now;
    reference.build(algorithm, 0);
    reference.run(1'b0, 1'b0, BG_SOLID, '0);
    issue_index  = 0;
    issued_ops   = 0;
    result_index = 0;
    bp_expected.delete();
    pulse(ctrl.start);
    while (issued_ops < DEPTH) @(negedge clk);
    pulse(ctrl.stop);
    stop_deadline = cycle + 100;
    while (ctrl.state != ARRAY_STOPPED && cycle < stop_deadline) @(negedge clk);
    if (ctrl.state != ARRAY_STOPPED) error("array did not stop");
    pulse(ctrl.clear);
    @(negedge clk);
    if (ctrl.state != ARRAY_IDLE || ctrl.power_request || test_active) begin
      error("clear did not return the array to IDLE and release power");
    end
    end_test();
  endtask

  task automatic test_pauses();
    int kinds[8];
    bit polarities[8];
    begin_test("pauses_back_to_back");
    algorithm.delete();
    kinds = '{default: int'(OP_KIND_WRITE)};
    polarities = '{default: 1'b1};
    algorithm.push_back(pause_element(5));
    algorithm.push_back(march_element(ORDER_COMPLEMENT, 1, kinds, polarities));
    algorithm.push_back(pause_element(17));
    algorithm.push_back(pause_element(0));
    kinds[0] = int'(OP_KIND_READ);
    algorithm.push_back(march_element(ORDER_STRIDE, 1, kinds, polarities));
    algorithm.push_back(pause_element(1));
    algorithm.push_back(march_element(ORDER_DOWN, 1, kinds, polarities));
    algorithm.push_back(pause_element(9));
    stride   = ADDR_BITS - 1;
    knob_raw = 1'b1;
    run_algorithm(0, 1'b0);
    end_test();
  endtask

  // A reset in mid-run, then a run started in the first cycle after the reset
  task automatic test_reset_mid_run();
    begin_test("reset_mid_run");
    march_c_minus();
    ctrl.elements = '0;
    foreach (algorithm[e]) ctrl.elements[e] = algorithm[e];
    ctrl.element_count = 5'(algorithm.size());
    ctrl.flags = '0;
    reference.repair = repair_now;
    reference.build(algorithm, 0);
    reference.run(1'b0, 1'b0, BG_SOLID, '0);
    issue_index  = 0;
    issued_ops   = 0;
    result_index = 0;
    bp_expected.delete();
    pulse(ctrl.start);
    while (issued_ops < DEPTH + 7) @(negedge clk);
    rst = 1'b1;
    @(negedge clk);
    if (test.busy || cmp.valid || test.valid) error("pipeline active in reset");
    rst = 1'b0;
    if (ctrl.state != ARRAY_IDLE || ctrl.power_request || test_active)
      error("reset did not idle the array");
    if (wrap_ctrl.repair_active != '0) error("reset did not clear the repair register");
    repair_now = '0;
    march_c_minus();
    knob_raw = 1'b1;
    run_algorithm(0, 1'b1);
    end_test();
  endtask

  function automatic ecc_inject_t random_inject();
    ecc_inject_t value;
    value = '0;
    value.mode = random.chance(50) ? INJECT_ONCE : INJECT_ALWAYS;
    value.test = random.chance(80);
    value.functional = random.chance(50);
    value.valid0 = random.chance(80);
    value.column0 = ECC_COLUMN_BITS'(random.range(0, WIDTH - 1));
    value.valid1 = random.chance(40);
    value.column1 = ECC_COLUMN_BITS'(random.range(0, WIDTH - 1));
    return value;
  endfunction

  task automatic test_random(int index);
    int stops;
    begin_test($sformatf("random_%0d", index));
    random_algorithm(1'b1);
    knob_raw = random.chance(50);
    knob_ecc = ECC && !knob_raw && random.chance(60);
    if (ECC && random.chance(50)) knob_inject = random_inject();
    knob_diagnosis = random.chance(50);
    knob_stop_on_fail = random.chance(30);
    knob_background = background_e'(random.range(0, 4));
    knob_word = word_t'(random.next());
    knob_grant_delay = random.range(0, 12);
    knob_release_delay = knob_diagnosis && random.chance(30) ? random.range(1, 6) : 0;
    knob_drain_period = random.range(0, 4);
    if (!knob_raw) set_repair(random_repair());
    random_faults(random.range(0, 4));
    stops = random.range(0, 4);
    knob_check_gaps = stops == 0 && !knob_stop_on_fail && knob_release_delay == 0;
    run_algorithm(stops, 1'b0);
    end_test();
  endtask

  // ECC TESTS
  // A stuck cell that holds the inverse of what the cell stores now
  function automatic void flip_main(int row, int column);
    main_faults.add(row, column, !reference.main_memory[row][column]);
  endfunction

  function automatic void flip_spare(int index, int column);
    spare_faults.add(index, column, !reference.spare_memory[index][column]);
  endfunction

  function automatic int data_column(int code_word, int bit_index);
    return code_word * ECC_CODE_BITS + bit_index;
  endfunction

  function automatic int check_column(int code_word, int check);
    return code_word * ECC_CODE_BITS + ECC_DATA_BITS + check;
  endfunction

  // Distinct random rows
  function automatic void pick_rows(ref int rows[$], input int count);
    int row;
    rows.delete();
    while (rows.size() < count) begin
      row = random.range(0, DEPTH - 1);
      if (!(row inside {rows})) rows.push_back(row);
    end
  endfunction

  task automatic write_rows(int rows[$]);
    foreach (rows[i]) plan_clock(rows[i], -1);
    run_plan();
  endtask

  task automatic read_rows(int rows[$], int repeats);
    for (int pass = 0; pass < repeats; pass++) foreach (rows[i]) expect_read(rows[i]);
    functional_read_all();
  endtask

  // Stuck cells in data, check and spare columns and in a spare row, one or two per code word
  task automatic test_ecc_faults();
    repair_t value;
    int rows[$];
    int replaced;
    int column;
    begin_test("ecc_functional_faults");
    pick_rows(rows, 6);
    replaced = random.range(0, ECC_DATA_BITS - 1);
    value = '0;
    value.col0 = '{valid: 1'b1, col: COL_BITS'(data_column(CODE_WORDS - 1, replaced))};
    value.row0 = '{valid: 1'b1, row: ROW_BITS'(rows[5])};
    set_repair(value);
    reference.repair = repair_now;
    write_rows(rows);

    // One data column, one check column, then two errors in code word 0
    column = random.range(0, ECC_DATA_BITS - 1);
    if (data_column(0, column) == int'(value.col0.col)) column = (column + 1) % ECC_DATA_BITS;
    flip_main(rows[0], data_column(0, column));
    flip_main(rows[1], check_column(CODE_WORDS - 1, random.range(0, ECC_CHECK_BITS - 1)));
    flip_main(rows[2], data_column(0, (column + 7) % ECC_DATA_BITS));
    flip_main(rows[2], check_column(0, random.range(0, ECC_CHECK_BITS - 1)));

    // A corrected and an uncorrectable code word in one read, or three errors in one code word
    flip_main(rows[3], data_column(0, random.range(0, ECC_DATA_BITS - 1)));
    flip_main(rows[3], data_column(CODE_WORDS - 1, 40));
    flip_main(rows[3], check_column(CODE_WORDS - 1, 3));

    // The spare column holds the replaced bit, and the replaced main column is no longer read
    flip_main(rows[4], WIDTH);
    flip_main(rows[4], int'(value.col0.col));

    // The spare row serves its row, and the main row under it is no longer read
    flip_spare(0, check_column(CODE_WORDS - 1, random.range(0, ECC_CHECK_BITS - 1)));
    flip_main(rows[5], data_column(0, 0));
    flip_main(rows[5], data_column(0, 1));

    read_rows(rows, 2);
    end_test();
  endtask

  // Injection into functional writes: next write and every write, positions in data, check and
  // spare columns, and a setting for test writes only
  task automatic test_ecc_injection();
    repair_t value;
    ecc_inject_t setting;
    int rows[$];
    int taken_base;
    int expected_taken;
    int replaced;
    begin_test("ecc_functional_injection");
    pick_rows(rows, 8);
    replaced = data_column(CODE_WORDS - 1, random.range(0, ECC_DATA_BITS - 1));
    value = '0;
    value.col1 = '{valid: 1'b1, col: COL_BITS'(replaced)};
    set_repair(value);
    reference.repair = repair_now;
    taken_base = inject_taken_total;
    expected_taken = 0;

    // Next write: only the first of two writes is injected
    setting = '0;
    setting.mode = INJECT_ONCE;
    setting.functional = 1'b1;
    setting.valid0 = 1'b1;
    setting.column0 = ECC_COLUMN_BITS'(data_column(0, random.range(0, ECC_DATA_BITS - 1)));
    set_inject(setting);
    plan_clock(rows[0], -1);
    plan_clock(rows[1], -1);
    run_plan();
    expected_taken += 1;

    // Every write, two positions in one code word
    setting.mode = INJECT_ALWAYS;
    setting.valid1 = 1'b1;
    setting.column1 = ECC_COLUMN_BITS'(check_column(0, random.range(0, ECC_CHECK_BITS - 1)));
    set_inject(setting);
    plan_clock(rows[2], -1);
    plan_clock(rows[3], -1);
    run_plan();
    expected_taken += 2;

    // A position in a column that a spare column replaces lands in the spare column
    setting = '0;
    setting.mode = INJECT_ALWAYS;
    setting.functional = 1'b1;
    setting.valid1 = 1'b1;
    setting.column1 = ECC_COLUMN_BITS'(replaced);
    set_inject(setting);
    plan_clock(rows[4], -1);
    run_plan();
    expected_taken += 1;

    // One position in each code word, or a check column of the only one
    setting = '0;
    setting.mode = INJECT_ONCE;
    setting.functional = 1'b1;
    setting.valid0 = 1'b1;
    setting.column0 = ECC_COLUMN_BITS'(check_column(0, random.range(0, ECC_CHECK_BITS - 1)));
    setting.valid1 = CODE_WORDS > 1;
    setting.column1 = ECC_COLUMN_BITS'(data_column(CODE_WORDS - 1, 5));
    set_inject(setting);
    plan_clock(rows[5], -1);
    run_plan();
    expected_taken += 1;

    // A setting for test writes alone, and an off setting with valid positions
    setting.mode = INJECT_ALWAYS;
    setting.functional = 1'b0;
    setting.test = 1'b1;
    set_inject(setting);
    plan_clock(rows[6], -1);
    run_plan();
    setting.mode = INJECT_OFF;
    setting.functional = 1'b1;
    set_inject(setting);
    plan_clock(rows[7], -1);
    run_plan();
    set_inject('0);

    if (inject_taken_total - taken_base != expected_taken) begin
      error($sformatf(
            "%0d writes took the injection, expected %0d",
            inject_taken_total - taken_base,
            expected_taken
            ));
    end
    read_rows(rows, 1);
    end_test();
  endtask

  // ECC view: the code words of the data background, decoded reads, faults in data, check and
  // spare cells, and injection into test writes
  task automatic test_ecc_view_budget(bit diagnosis);
    begin_test($sformatf("march_c_budget_ecc%0s", diagnosis ? "_diagnosis" : ""));
    march_c_minus();
    set_repair(random_repair());
    knob_ecc = 1'b1;
    knob_diagnosis = diagnosis;
    knob_background = BG_CHECKERBOARD;
    run_algorithm(0, 1'b1);
    end_test();
  endtask

  task automatic test_ecc_view_faults();
    repair_t value;
    int rows[$];
    phys_word_t written;
    begin_test("march_c_ecc_faults_diagnosis");
    march_c_minus();
    pick_rows(rows, 6);
    value = '0;
    value.row1 = '{valid: 1'b1, row: ROW_BITS'(rows[4])};
    value.col0 = '{valid: 1'b1, col: COL_BITS'(check_column(0, 2))};
    set_repair(value);
    knob_ecc = 1'b1;
    knob_diagnosis = 1'b1;
    knob_drain_period = 2;
    knob_background = BG_WORD;
    knob_word = word_t'(random.next());

    // Single stuck cells are corrected and pass, two in one code word fail. The pair in the last code
    // word holds the inverse of what polarity 0 writes, so the reads of that polarity are uncorrectable
    // whatever the word.
    main_faults.add(rows[0], data_column(0, random.range(0, ECC_DATA_BITS - 1)), 1'b1);
    main_faults.add(rows[1], check_column(CODE_WORDS - 1, 6), 1'b0);
    written = ecc_encode(
        data_word_t'(reference.pattern(BG_WORD, knob_word, rows[2], DATA_BITS, 1'b0)), CODE_WORDS);
    main_faults.add(rows[2], data_column(CODE_WORDS - 1, 17), !written[data_column(CODE_WORDS - 1, 17)]);
    main_faults.add(rows[2], data_column(CODE_WORDS - 1, 18), !written[data_column(CODE_WORDS - 1, 18)]);
    main_faults.add(rows[3], WIDTH, 1'b1);
    spare_faults.add(1, data_column(0, 9), 1'b0);

    // Each check bit covers an even number of data bits, so the check bits of the word background
    // are the same in both polarities. Two of them stuck inverted make every read of the row
    // uncorrectable with its data bits intact.
    written = ecc_encode(
        data_word_t'(reference.pattern(BG_WORD, knob_word, rows[5], DATA_BITS, 1'b0)), CODE_WORDS);
    main_faults.add(rows[5], check_column(0, 0), !written[check_column(0, 0)]);
    main_faults.add(rows[5], check_column(0, 5), !written[check_column(0, 5)]);
    run_algorithm(0, 1'b0);
    end_test();
  endtask

  task automatic test_ecc_view_injection(inject_mode_e mode, bit stop_on_fail);
    ecc_inject_t setting;
    begin_test($sformatf("march_c_ecc_injection_%0s%0s", mode.name(), stop_on_fail ? "_stop" : ""));
    march_c_minus();
    set_repair(random_repair());
    knob_ecc = 1'b1;
    knob_stop_on_fail = stop_on_fail;
    knob_check_gaps = 1'b0;
    knob_background = BG_COLUMN_STRIPE;
    setting = '0;
    setting.mode = mode;
    setting.test = 1'b1;
    setting.functional = random.chance(50);
    setting.valid0 = 1'b1;
    setting.column0 =
        ECC_COLUMN_BITS'(random.range(0, stop_on_fail ? ECC_CODE_BITS - 1 : WIDTH - 1));
    // Two positions in code word 0 make every injected write uncorrectable
    setting.valid1 = stop_on_fail;
    setting.column1 = ECC_COLUMN_BITS'((int'(setting.column0) + 1) % ECC_CODE_BITS);
    knob_inject = setting;
    run_algorithm(0, 1'b0);
    end_test();
  endtask

  // Raw-view and repaired-view test writes never take the injection
  task automatic test_ecc_views_not_injected(bit raw);
    begin_test($sformatf("march_c_%0s_not_injected", raw ? "raw" : "repaired"));
    march_c_minus();
    knob_raw = raw;
    knob_inject = '{
        mode: INJECT_ALWAYS,
        test: 1'b1,
        functional: 1'b1,
        valid0: 1'b1,
        column0: 8'd3,
        default: '0
    };
    run_algorithm(0, 1'b0);
    end_test();
  endtask

  // A data breakpoint compares the corrected data, so it fires on a row with a stuck cell
  task automatic test_ecc_view_data_breakpoint();
    int row;
    begin_test("ecc_data_breakpoint_corrected");
    march_c_minus();
    knob_ecc = 1'b1;
    knob_check_gaps = 1'b0;
    row = random.range(0, DEPTH - 1);
    main_faults.add(row, data_column(0, 3), 1'b1);
    ctrl.bp_valid = 2'b01;
    ctrl.bp_row[0] = ROW_BITS'(row);
    ctrl.bp_row_mask[0] = '1;
    ctrl.bp_data = 2'b01;
    bp_value[0] = '0;
    bp_mask[0] = (data_word_t'(1) << DATA_BITS) - 1;
    run_algorithm(0, 1'b0);
    if (stop_count < 1) error("data breakpoint on corrected data never stopped the array");
    end_test();
  endtask

  // REPAIR CHANGE UNDER FUNCTIONAL READS
  // A row is read in every clock while the repair register is written once. Reads whose clocks
  // from presentation to their data at the port include the write give no event and their data is
  // not defined. The others read through the register in force when they were presented.
  task automatic test_ecc_repair_change(int source);
    repair_t old_repair;
    repair_t new_repair;
    int row;
    int clocks;
    int change;
    int due_at[$];
    read_expect_t due[$];
    bit due_checked[$];
    read_expect_t expected;
    bit in_window;
    string source_name;
    source_name = source == 0 ? "same_value" : source == 1 ? "chain_update" : "new_spare_row";
    begin_test($sformatf("ecc_repair_change_%0s", source_name));
    row = random.range(0, DEPTH - 1);

    // Every read has an event until the change. A change to the same value keeps reading a spare
    // row with a stuck cell. A change that adds the spare row moves the reads from a main row with
    // a stuck cell to a clean spare row that holds older data.
    new_repair = random_repair();
    new_repair.row0 = '{valid: 1'b1, row: ROW_BITS'(row)};
    old_repair = (source == 2) ? repair_t'('0) : new_repair;
    set_repair(new_repair);
    reference.repair = repair_now;
    plan_clock(row, -1);
    run_plan();
    set_repair(old_repair);
    reference.repair = repair_now;
    if (source == 2) begin
      plan_clock(row, -1);
      run_plan();
      flip_main(row, data_column(0, random.range(0, ECC_DATA_BITS - 1)));
    end else begin
      flip_spare(0, check_column(0, random.range(0, ECC_CHECK_BITS - 1)));
    end

    // The chain register holds the value that its update writes
    if (source == 1) begin
      for (int i = REPAIR_BITS - 1; i >= 0; i--) begin
        chain_in = new_repair[i];
        pulse(chain_shift);
      end
    end

    clocks = READ_DELAY + 8;
    for (change = 2; change < clocks - 1; change++) begin
      for (int k = 0; k < clocks + READ_DELAY; k++) begin
        func_read = k < clocks;
        func_read_addr = ROW_BITS'(row);
        wrap_ctrl.repair_value = new_repair;
        wrap_ctrl.repair_write = k == change && source != 1;
        chain_update = k == change && source == 1;
        if (k < clocks) begin
          reference.repair = k > change ? new_repair : old_repair;
          expected = read_model(row);
          in_window = change >= k && change <= k + READ_DELAY;
          if (!in_window) expect_read_event(expected, cycle);
          due.push_back(expected);
          due_checked.push_back(!in_window);
          due_at.push_back(k + READ_DELAY - 1);
        end
        @(negedge clk);
        wrap_ctrl.repair_write = 1'b0;
        chain_update = 1'b0;
        while (due_at.size() > 0 && due_at[0] == k) begin
          if (due_checked[0]) check_read(due[0], $sformatf("change in clock %0d", change));
          void'(due.pop_front());
          void'(due_checked.pop_front());
          void'(due_at.pop_front());
        end
      end
      func_read = 1'b0;
      check_events_done();
      repair_now = new_repair;
      reference.repair = repair_now;
      if (wrap_ctrl.repair_active != new_repair) error("repair register did not take the change");
      set_repair(old_repair);
      reference.repair = repair_now;
    end
    end_test();
  endtask

  // END OF RUN SWEEP
  // A STOP, a stop on fail, or an address or data breakpoint is placed at every offset around the
  // final read, alone and in pairs. The STOP follows the node controller's rule: it is decoded in
  // one clock and reaches the sequencer in the next, and only while the last operation is still to
  // issue in the decode clock.
  int sweep_stop_left;  // operations left after the decode clock, or -1 for no STOP
  int sweep_issued;
  bit sweep_last_seen;
  bit sweep_stop_due;
  bit pair_watch;
  bit pair_valid;
  bit pair_pulse;
  array_state_e pair_state;
  stop_cause_e pair_cause;
  logic [ELEMENT_BITS-1:0] pair_element;
  logic [OP_INDEX_BITS-1:0] pair_op;
  logic [ROW_BITS-1:0] pair_row;

  always @(posedge clk) begin
    if (rst || ctrl.start) begin
      sweep_issued    = 0;
      sweep_last_seen = 1'b0;
      sweep_stop_due  = 1'b0;
    end else begin
      if (test.valid) sweep_issued++;
      if (test.valid && test.last) sweep_last_seen = 1'b1;
      if (sweep_stop_left > 0 && !sweep_last_seen &&
          sweep_issued == reference.op_count - sweep_stop_left &&
          (ctrl.state == ARRAY_RUNNING || ctrl.state == ARRAY_WAITING)) begin
        sweep_stop_due  = 1'b1;
        sweep_stop_left = -1;
      end
    end
  end

  always @(negedge clk) begin
    if (sweep_stop_due) begin
      ctrl.stop = 1'b1;
      sweep_stop_due = 1'b0;
    end else if (pair_watch) begin
      ctrl.stop = 1'b0;
    end
  end

  // STATE AND CAUSE PAIR
  // Sampled every clock as a READ_STATUS snapshot would take them. The stop cause and point change
  // only in a clock in which the state changes too, apart from START, RESUME and CLEAR.
  function automatic bit operation_left();
    for (int i = issue_index; i < reference.entries.size(); i++) begin
      if (!reference.entries[i].pause) return 1'b1;
    end
    return 1'b0;
  endfunction

  always @(posedge clk) begin
    array_state_e state;
    bit changed;
    state = ctrl.state;
    if (!pair_watch || rst) begin
      pair_valid = 1'b0;
    end else begin
      changed = ctrl.stop_cause != pair_cause || ctrl.stop_element != pair_element ||
          ctrl.stop_op != pair_op || ctrl.stop_row != pair_row;
      if (pair_valid && !pair_pulse) begin
        if (changed && state == pair_state) begin
          error($sformatf(
                "stop cause went from %s to %s while the array stayed %s",
                pair_cause.name(),
                ctrl.stop_cause.name(),
                state.name()
                ));
        end
        if (pair_state == ARRAY_STOPPING && state != ARRAY_STOPPING && state != ARRAY_STOPPED) begin
          error($sformatf("array went from STOPPING to %s", state.name()));
        end
        if (state == ARRAY_STOPPED && pair_state != ARRAY_STOPPED && !operation_left()) begin
          error("array STOPPED with no operation left to resume");
        end
        if (state == ARRAY_DONE && pair_state != ARRAY_DONE && cause_locked) begin
          if (ctrl.stop_cause != expected_cause) begin
            error($sformatf(
                  "first DONE clock shows stop cause %s, expected %s",
                  ctrl.stop_cause.name(),
                  expected_cause.name()
                  ));
          end
          if (ctrl.stop_element != '0 || ctrl.stop_op != '0 || ctrl.stop_row != '0) begin
            error("stop past the last operation reports a stop point other than zero at DONE");
          end
        end
      end
      if ((state == ARRAY_DONE || state == ARRAY_STOPPED) && fail_fb.halt) begin
        error($sformatf("halt reached a %s array", state.name()));
      end
      pair_valid = 1'b1;
      pair_pulse = ctrl.start || ctrl.resume || ctrl.clear;
      pair_state = state;
      pair_cause = ctrl.stop_cause;
      pair_element = ctrl.stop_element;
      pair_op = ctrl.stop_op;
      pair_row = ctrl.stop_row;
    end
  end

  typedef enum int {
    SWEEP_FAIL,
    SWEEP_DATA_BP,
    SWEEP_ADDRESS_BP
  } sweep_source_e;

  // Write 0 up, then reads up, with a write after each read, one trailing pause or two
  function automatic void sweep_algorithm(int shape);
    int kinds[8];
    bit polarities[8];
    algorithm.delete();
    kinds = '{default: int'(OP_KIND_WRITE)};
    polarities = '{default: 1'b0};
    algorithm.push_back(march_element(ORDER_UP, 1, kinds, polarities));
    kinds[0] = int'(OP_KIND_READ);
    polarities[1] = 1'b1;
    algorithm.push_back(march_element(ORDER_UP, shape == 1 ? 2 : 1, kinds, polarities));
    if (shape == 2) algorithm.push_back(pause_element(3));
    if (shape == 3) begin
      algorithm.push_back(pause_element(1));
      algorithm.push_back(pause_element(4));
    end
    stride = 0;
  endfunction

  // One run: the source placed on the row `distance` reads before the final one, and a STOP with
  // `stop_left` operations left after its decode clock (0 for none)
  task automatic sweep_run(int shape, sweep_source_e source, int distance, int stop_left);
    int row;
    row = DEPTH - 1 - distance;
    test_name = $sformatf(
        "end_sweep shape %0d %s distance %0d stop_left %0d",
        shape,
        source.name(),
        distance,
        stop_left
    );
    set_knobs_default();
    clear_faults();
    ctrl.bp_valid = '0;
    ctrl.bp_data  = '0;
    sweep_algorithm(shape);
    knob_raw = random.chance(50);
    knob_diagnosis = random.chance(50);
    knob_check_gaps = 1'b0;
    knob_arm_at = DEPTH;
    unique case (source)
      SWEEP_FAIL: begin
        knob_stop_on_fail = 1'b1;
        if (distance >= 0) main_faults.add(row, random.range(0, WIDTH - 1), 1'b1);
      end
      SWEEP_DATA_BP: begin
        arm_valid = 2'b10;
        arm_row[1] = ROW_BITS'(row);
        arm_mask[1] = '1;
        arm_data = 2'b10;
        bp_value[1] = '0;
        bp_mask[1] = (data_word_t'(1) << WIDTH) - 1;
      end
      default: begin
        // The final read also fails, so its stop on fail meets the breakpoint's stop
        knob_stop_on_fail = 1'b1;
        main_faults.add(DEPTH - 1, random.range(0, WIDTH - 1), 1'b1);
        arm_valid   = 2'b01;
        arm_row[0]  = ROW_BITS'(row);
        arm_mask[0] = '1;
      end
    endcase
    sweep_stop_left = (stop_left > 0) ? stop_left : -1;
    pair_watch = 1'b1;
    run_algorithm(0, 1'b0);
    pair_watch = 1'b0;
    sweep_stop_left = -1;
    ctrl.stop = 1'b0;
    if (ctrl.state != ARRAY_DONE) error("array not DONE at the end of the run");
    pulse(ctrl.clear);
  endtask

  task automatic test_end_sweep(int shape, sweep_source_e source);
    int distances;
    string name;
    name = $sformatf("end_of_run_sweep_shape%0d_%0s", shape, source.name());
    begin_test(name);
    // The fail's halt comes 3 + LATENCY clocks after its read issues, so distances up to 12 put
    // it at every clock from well before the STOP to well after the last issue
    distances = (source == SWEEP_FAIL) ? 12 : 4;
    for (int distance = (source == SWEEP_FAIL) ? -1 : 0; distance <= distances; distance++) begin
      for (int stop_left = 0; stop_left <= 8; stop_left++) begin
        sweep_run(shape, source, distance, stop_left);
      end
    end
    test_name = name;
    end_test();
  endtask

  task automatic end_of_run_sweeps();
    // The sweep runs on the short arrays only, where a run is a few hundred clocks
    if (BIG) return;
    for (int shape = 0; shape < 4; shape++) begin
      test_end_sweep(shape, SWEEP_FAIL);
      test_end_sweep(shape, SWEEP_DATA_BP);
      test_end_sweep(shape, SWEEP_ADDRESS_BP);
    end
  endtask

  // TEST PROGRAM
  initial begin
    passed = 0;
    failed = 0;
    finished = 1'b0;
    watch_status = 1'b0;
    pair_watch = 1'b0;
    sweep_stop_left = -1;
    cycle = 0;
    issue_index = 0;
    result_index = 0;
    random = new(SEED);
    main_faults = fault_lookup($sformatf("%m.wrap.%0s.main_ram", RAM_SCOPE));
    spare_faults = fault_lookup($sformatf("%m.wrap.%0s.spare_ram", RAM_SCOPE));
    reference = new(DEPTH, WIDTH, ADDR_BITS, TWO_PORT, ECC, main_faults, spare_faults);
    set_knobs_default();
    reset_design();

    test_chain();
    test_functional();
    test_isolation();
    test_functional_reset(1'b0);
    test_functional_reset(1'b1);
    test_functional_back_to_back();
    test_march_budget(1'b1, 1'b0);
    test_march_budget(1'b0, 1'b0);
    test_march_budget(1'b1, 1'b1);
    test_march_faults_raw();
    test_march_repaired_covered();
    test_spare_priority();
    test_stop_on_fail();
    test_address_breakpoints();
    test_data_breakpoint();
    test_breakpoint_remapped();
    test_last_address(1'b0);
    test_last_address(1'b1);
    test_final_read_fail();
    test_final_read_status(1'b0, 1'b0);
    test_final_read_status(1'b1, 1'b1);
    test_stop_waiting(1'b0);
    test_stop_waiting(1'b1);
    test_stop_then_clear();
    test_stop_in_pause(1'b0);
    test_stop_in_pause(1'b1);
    test_pauses();
    test_reset_mid_run();
    if (ECC) begin
      test_ecc_faults();
      test_ecc_injection();
      test_ecc_view_budget(1'b0);
      test_ecc_view_budget(1'b1);
      test_ecc_view_faults();
      test_ecc_view_injection(INJECT_ONCE, 1'b0);
      test_ecc_view_injection(INJECT_ALWAYS, 1'b0);
      test_ecc_view_injection(INJECT_ALWAYS, 1'b1);
      test_ecc_views_not_injected(1'b0);
      test_ecc_views_not_injected(1'b1);
      test_ecc_view_data_breakpoint();
      for (int source = 0; source < 3; source++) test_ecc_repair_change(source);
    end
    end_of_run_sweeps();
    for (int i = 0; i < RANDOM_RUNS; i++) test_random(i);
    test_two_breakpoints_one_read();
    test_breakpoint0_earlier_read();

    finished = 1'b1;
  end

endmodule
