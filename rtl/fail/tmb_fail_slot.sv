// Fail FIFO, slot reservations, counters and halt requests of one array.
module tmb_fail_slot
  import tmb_pkg::*;
  import tmb_build_pkg::*;
#(
    parameter int SLOT    = 0,
    parameter int NODE_ID = 0
) (
    input logic clk,
    input logic rst,

    // COMPARE RESULTS AND SEQUENCER FEEDBACK
    tmb_cmp_if.capture     cmp,
    tmb_fail_fb_if.capture feedback,

    // SETTINGS
    input logic                                      diagnosis,
    input logic                                      stop_on_fail,
    input logic                                      clear,
    input logic [BREAKPOINTS-1:0]                    bp_select,
    input logic [BREAKPOINTS-1:0][MAX_DATA_BITS-1:0] bp_data_value,
    input logic [BREAKPOINTS-1:0][MAX_DATA_BITS-1:0] bp_data_mask,

    // RECORD ACCESS
    input  logic                          pop,
    input  logic  [RECORD_COUNT_BITS-1:0] pop_count,
    input  logic  [RECORD_INDEX_BITS-1:0] read_record,
    input  logic  [ RECORD_WORD_BITS-1:0] read_word,
    output word_t                         read_data,

    // COUNTERS
    output logic [RECORD_COUNT_BITS-1:0] occupancy,
    output logic [FAIL_COUNTER_BITS-1:0] fail_reads,
    output logic [FAIL_COUNTER_BITS-1:0] fail_rows,
    output logic [FAIL_COUNTER_BITS-1:0] fail_cols,
    output logic [FAIL_COUNTER_BITS-1:0] dropped
);

  localparam int PHYS_BITS = SLOT_WIDTH[SLOT] + 2;
  localparam bit ECC_RECORDS = SLOT_ECC[SLOT];
  localparam int DETAIL_BITS = MAX_CODE_WORDS * $bits(ecc_code_status_t);
  localparam int COUNT_BITS = $clog2(FAIL_FIFO_DEPTH + 1);
  localparam int INDEX_BITS = $clog2(FAIL_FIFO_DEPTH);
  localparam int GROUP_BITS = 16;
  localparam int GROUPS = (PHYS_BITS + GROUP_BITS - 1) / GROUP_BITS;
  localparam int LANE_BITS = $clog2(RF_LANES);
  localparam int BANK_BITS = $clog2(RF_BANKS);
  localparam int PER_LANE_BITS = $clog2(RF_ELEMENTS_PER_LANE);
  localparam logic [FAIL_COUNTER_BITS-1:0] COUNTER_MAX = '1;

  typedef struct packed {
    logic [ELEMENT_BITS-1:0]  element;
    logic [OP_INDEX_BITS-1:0] op;
    logic                     spare;
    logic                     register_file;
    logic [ROW_BITS-1:0]      row;
    logic [PHYS_BITS-1:0]     syndrome;
  } record_t;

  // verilator lint_off UNUSEDSIGNAL
  // Syndrome bits above the array's physical width are always zero, and the last flag is not needed
  logic compare_unused;
  assign compare_unused = ^{cmp.last, cmp.main_syndrome, cmp.spare_syndrome};
  // verilator lint_on UNUSEDSIGNAL

  // RECORD FORMATION
  logic main_record;
  logic spare_record;
  logic any_fail;
  record_t main_entry;
  record_t spare_entry;
  record_t first_entry;
  logic [1:0] offered;
  logic [COUNT_BITS-1:0] popped;
  logic [COUNT_BITS-1:0] room;
  logic [1:0] accepted;
  logic [1:0] lost;
  logic [COUNT_BITS-1:0] count;

  assign main_record = cmp.valid && cmp.main_fail;
  assign spare_record = cmp.valid && cmp.spare_valid && cmp.spare_fail;
  assign any_fail = main_record || spare_record;

  assign main_entry = '{
          element: cmp.element,
          op: cmp.op,
          spare: cmp.spare_hit,
          register_file: SLOT_RF[SLOT],
          row: cmp.row,
          syndrome: cmp.main_syndrome[PHYS_BITS-1:0]
      };

  // A raw-view spare row has no logical row, so its record carries no vector fields
  assign spare_entry = '{
          element: cmp.element,
          op: cmp.op,
          spare: 1'b1,
          register_file: 1'b0,
          row: ROW_BITS'(cmp.row[0]),
          syndrome: cmp.spare_syndrome[PHYS_BITS-1:0]
      };

  assign first_entry = main_record ? main_entry : spare_entry;
  assign offered = 2'(main_record) + 2'(spare_record);

  // Records removed this cycle leave room for records arriving in it
  assign popped = pop ? COUNT_BITS'(pop_count) : '0;
  assign room = COUNT_BITS'(FAIL_FIFO_DEPTH) - count + popped;

  always_comb begin
    if (clear) begin
      accepted = 2'd0;
    end else if (COUNT_BITS'(offered) <= room) begin
      accepted = offered;
    end else begin
      accepted = 2'(room);
    end
  end

  assign lost = clear ? 2'd0 : offered - accepted;

  // RECORD STORE
  // An ECC array's records also hold each code word's result and syndrome. The ECC view has no
  // raw-view spare-row record, so the second record never carries them.
  localparam int ENTRY_BITS = $bits(record_t) + (ECC_RECORDS ? DETAIL_BITS : 0);

  logic [INDEX_BITS-1:0] read_offset;
  logic [ENTRY_BITS-1:0] push_first;
  logic [ENTRY_BITS-1:0] push_second;
  logic [ENTRY_BITS-1:0] read_bits;
  record_t read_entry;
  ecc_code_status_t [MAX_CODE_WORDS-1:0] read_detail;

  assign read_offset = INDEX_BITS'(read_record);

  if (ECC_RECORDS) begin : g_ecc_records
    ecc_code_status_t [MAX_CODE_WORDS-1:0] main_detail;

    assign main_detail = (main_record && cmp.ecc_view) ? cmp.ecc_code : '0;
    assign push_first  = {main_detail, first_entry};
    assign push_second = {DETAIL_BITS'(0), spare_entry};
    assign read_entry  = read_bits[$bits(record_t)-1:0];
    assign read_detail = read_bits[ENTRY_BITS-1-:DETAIL_BITS];
  end else begin : g_plain_records
    assign push_first  = first_entry;
    assign push_second = spare_entry;
    assign read_entry  = read_bits;
    assign read_detail = '0;

    // verilator lint_off UNUSEDSIGNAL
    logic unused_detail;
    assign unused_detail = ^{cmp.ecc_view, cmp.ecc_code};
    // verilator lint_on UNUSEDSIGNAL
  end

  tmb_fail_fifo #(
      .WIDTH(ENTRY_BITS),
      .DEPTH(FAIL_FIFO_DEPTH)
  ) fifo (
      .clk        (clk),
      .rst        (rst),
      .flush      (clear),
      .push_count (accepted),
      .push_first (push_first),
      .push_second(push_second),
      .pop_count  (clear ? '0 : popped),
      .read_offset(read_offset),
      .read_data  (read_bits),
      .count      (count)
  );

  assign occupancy = RECORD_COUNT_BITS'(count);

  // SLOT RESERVATIONS
  // Every reservation resolves at its compare, so free_slots is exact one cycle after issue.
  logic [COUNT_BITS-1:0] reserved;
  logic [COUNT_BITS-1:0] reserved_next;
  logic [1:0] resolved;
  logic [COUNT_BITS-1:0] count_next;

  assign resolved = (diagnosis && cmp.valid) ? (cmp.spare_valid ? 2'd2 : 2'd1) : 2'd0;
  assign reserved_next = reserved + COUNT_BITS'(feedback.reserve) - COUNT_BITS'(resolved);
  assign count_next = count + COUNT_BITS'(accepted) - popped;

  always_ff @(posedge clk) begin
    if (rst || clear) begin
      reserved <= '0;
      feedback.free_slots <= COUNT_BITS'(FAIL_FIFO_DEPTH);
    end else begin
      reserved <= reserved_next;
      feedback.free_slots <= COUNT_BITS'(FAIL_FIFO_DEPTH) - count_next - reserved_next;
    end
  end

  // HALT REQUESTS
  logic [BREAKPOINTS-1:0] bp_hit;

  for (genvar i = 0; i < BREAKPOINTS; i++) begin : g_bp
    assign bp_hit[i] = cmp.valid && cmp.bp_pending[i] && bp_select[i] &&
        (((cmp.read_data ^ bp_data_value[i]) & bp_data_mask[i]) == '0);
  end

  always_ff @(posedge clk) begin
    if (rst || clear) begin
      feedback.halt <= 1'b0;
      feedback.halt_cause <= STOP_NONE;
    end else begin
      feedback.halt <= (stop_on_fail && any_fail) || (bp_hit != '0);
      if (stop_on_fail && any_fail) begin
        feedback.halt_cause <= STOP_FAIL;
      end else if (bp_hit[0]) begin
        feedback.halt_cause <= STOP_BREAKPOINT0;
      end else if (bp_hit[1]) begin
        feedback.halt_cause <= STOP_BREAKPOINT1;
      end else begin
        feedback.halt_cause <= STOP_NONE;
      end
    end
  end

  // FAILING READS AND DROPPED RECORDS
  // Lost records are added to dropped one clock late to keep the compare result off the adder.
  logic [1:0] lost_late;

  always_ff @(posedge clk) begin
    if (rst || clear) begin
      fail_reads <= '0;
      lost_late <= '0;
      dropped <= '0;
    end else begin
      if (any_fail && fail_reads != COUNTER_MAX) begin
        fail_reads <= fail_reads + 1'b1;
      end
      lost_late <= lost;
      if (lost_late != 2'd0) begin
        dropped <= (dropped > COUNTER_MAX - FAIL_COUNTER_BITS'(lost_late)) ? COUNTER_MAX :
            dropped + FAIL_COUNTER_BITS'(lost_late);
      end
    end
  end

  // FAILING ROWS
  // All operations of an element on one address are issued together, so a row fails
  // again within an element only right after its previous fail.
  logic last_main_valid;
  logic [ELEMENT_BITS-1:0] last_main_element;
  logic [ROW_BITS-1:0] last_main_row;
  logic last_spare_valid;
  logic [ELEMENT_BITS-1:0] last_spare_element;
  logic last_spare_index;
  logic main_row_new;
  logic spare_row_new;
  logic [1:0] new_rows;

  assign main_row_new = main_record &&
      !(last_main_valid && last_main_element == cmp.element && last_main_row == cmp.row);
  assign spare_row_new = spare_record &&
      !(last_spare_valid && last_spare_element == cmp.element && last_spare_index == cmp.row[0]);
  assign new_rows = 2'(main_row_new) + 2'(spare_row_new);

  always_ff @(posedge clk) begin
    if (rst || clear) begin
      last_main_valid <= 1'b0;
      last_main_element <= '0;
      last_main_row <= '0;
      last_spare_valid <= 1'b0;
      last_spare_element <= '0;
      last_spare_index <= 1'b0;
      fail_rows <= '0;
    end else begin
      if (main_record) begin
        last_main_valid <= 1'b1;
        last_main_element <= cmp.element;
        last_main_row <= cmp.row;
      end
      if (spare_record) begin
        last_spare_valid   <= 1'b1;
        last_spare_element <= cmp.element;
        last_spare_index   <= cmp.row[0];
      end
      if (new_rows != 2'd0) begin
        fail_rows <= (fail_rows > COUNTER_MAX - FAIL_COUNTER_BITS'(new_rows)) ? COUNTER_MAX :
            fail_rows + FAIL_COUNTER_BITS'(new_rows);
      end
    end
  end

  // FAILING COLUMNS
  // The bit count is taken in two stages from the sticky map, so it trails the map by two clocks.
  localparam int GROUP_COUNT_BITS = $clog2(GROUP_BITS + 1);
  localparam int COLUMN_SUM_BITS = $clog2(MAX_PHYS_BITS + 1);

  logic [PHYS_BITS-1:0] fail_map;
  logic [GROUPS*GROUP_BITS-1:0] map_padded;
  logic [GROUPS-1:0][GROUP_COUNT_BITS-1:0] group_count;
  logic [COLUMN_SUM_BITS-1:0] column_sum;

  assign map_padded = (GROUPS * GROUP_BITS)'(fail_map);

  always_comb begin
    column_sum = '0;
    for (int g = 0; g < GROUPS; g++) begin
      column_sum = column_sum + COLUMN_SUM_BITS'(group_count[g]);
    end
  end

  always_ff @(posedge clk) begin
    if (rst || clear) begin
      fail_map <= '0;
      group_count <= '0;
      fail_cols <= '0;
    end else begin
      if (main_record) begin
        fail_map <= fail_map | cmp.main_syndrome[PHYS_BITS-1:0] |
            (spare_record ? cmp.spare_syndrome[PHYS_BITS-1:0] : '0);
      end else if (spare_record) begin
        fail_map <= fail_map | cmp.spare_syndrome[PHYS_BITS-1:0];
      end
      for (int g = 0; g < GROUPS; g++) begin
        group_count[g] <= GROUP_COUNT_BITS'($countones(map_padded[g*GROUP_BITS+:GROUP_BITS]));
      end
      fail_cols <= FAIL_COUNTER_BITS'(column_sum);
    end
  end

  // RECORD WORDS
  // The words sit in a table of eight, so the three-bit word index never reads past its end
  localparam int TABLE_WORDS = 8;

  if (RECORD_WORDS > TABLE_WORDS) begin : g_bad_record
    $error("tmb_fail_slot: a record has more words than the read table");
  end

  logic [RECORD_VECTOR_BITS-1:0] vector_register;
  logic [RECORD_VECTOR_BITS-1:0] vector_element;
  word_t [SYNDROME_WORDS-1:0] syndrome_words;
  word_t [TABLE_WORDS-1:0] record_words;
  ecc_result_e [MAX_CODE_WORDS-1:0] code_results;
  logic [MAX_CODE_WORDS-1:0][ECC_CHECK_BITS-1:0] code_syndromes;

  // Inverse register-file mapping: the row splits into register and element bits
  assign vector_register = RECORD_VECTOR_BITS'(({
    read_entry.row >> PER_LANE_BITS, BANK_BITS'(SLOT_RF_BANK[SLOT])
  }));
  assign vector_element = RECORD_VECTOR_BITS'({
    read_entry.row[PER_LANE_BITS-1:0], LANE_BITS'(NODE_ID)
  });
  assign syndrome_words = (SYNDROME_WORDS * WORD_BITS)'(read_entry.syndrome);

  always_comb begin
    for (int k = 0; k < MAX_CODE_WORDS; k++) begin
      code_results[k]   = read_detail[k].result;
      code_syndromes[k] = read_detail[k].syndrome;
    end
  end

  always_comb begin
    record_words = '0;
    record_words[0] = record_head_t'{
        slot: SLOT_BITS'(SLOT),
        element: read_entry.element,
        op: read_entry.op,
        spare: read_entry.spare,
        register_file: read_entry.register_file,
        reserved: '0,
        ecc_result: code_results,
        row: read_entry.row
    };
    if (read_entry.register_file) begin
      record_words[1] = record_vector_t'{
          reserved: '0,
          vreg: vector_register,
          element: vector_element
      };
    end
    for (int w = 0; w < SYNDROME_WORDS; w++) begin
      record_words[2+w] = syndrome_words[w];
    end

    // The code word syndromes share the last word with syndrome bits 128 and up. An ECC-view
    // syndrome ends below data bit 128, and records of the other views hold no code word detail.
    record_words[RECORD_WORDS-1] = record_words[RECORD_WORDS-1] | WORD_BITS'(code_syndromes);
  end

  assign read_data = record_words[read_word];

endmodule
