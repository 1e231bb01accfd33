// Response payload of the node controller, with the status and scan report snapshots.
module tmb_node_readout
  import tmb_pkg::*;
  import tmb_build_pkg::*;
#(
    parameter int NODE_ID = 0
) (
    input logic clk,
    input logic rst,

    // REQUEST
    input logic                        decode_cycle,
    input logic  [    OPCODE_BITS-1:0] opcode,
    input word_t [MAX_CMD_PAYLOAD-1:0] payload,

    // VERDICT
    input status_e                         status,
    input logic                            flag_response,
    input logic    [            SLOTS-1:0] acted,
    input logic    [            SLOTS-1:0] refused,
    input logic    [  SLOT_COUNT_BITS-1:0] acted_count,
    input logic    [        SLOT_BITS-1:0] slot,
    input logic    [FAIL_COUNTER_BITS-1:0] dropped,
    input logic    [RECORD_COUNT_BITS-1:0] fail_left,
    input logic    [RECORD_COUNT_BITS-1:0] fail_returned,

    // NODE STATE
    input logic         [WEIGHT_BITS-1:0]                    budget,
    input logic                                              configured,
    input start_flags_t [      SLOTS-1:0]                    run_flags,
    input array_state_e [      SLOTS-1:0]                    array_state,
    input stop_cause_e  [      SLOTS-1:0]                    stop_cause,
    input logic         [      SLOTS-1:0][ ELEMENT_BITS-1:0] stop_element,
    input logic         [      SLOTS-1:0][OP_INDEX_BITS-1:0] stop_op,
    input logic         [      SLOTS-1:0][     ROW_BITS-1:0] stop_row,
    input word_t        [      SLOTS-1:0]                    run_cycles,
    input repair_t      [      SLOTS-1:0]                    repair_active,

    // FAIL COUNTERS
    input logic [SLOTS-1:0][RECORD_COUNT_BITS-1:0] occupancy,
    input logic [SLOTS-1:0][FAIL_COUNTER_BITS-1:0] fail_reads,
    input logic [SLOTS-1:0][FAIL_COUNTER_BITS-1:0] fail_rows,
    input logic [SLOTS-1:0][FAIL_COUNTER_BITS-1:0] fail_cols,
    input logic [SLOTS-1:0][FAIL_COUNTER_BITS-1:0] fail_dropped,

    // SYNDROME LOG
    input logic                                      ecc_alarm,
    input logic                                      ecc_uncorrectable_seen,
    input logic                                      ecc_snapshot_valid,
    // verilator lint_off UNUSEDSIGNAL
    // The reserved bits of the settings are returned as zero
    input ecc_settings_t                             ecc_settings,
    // verilator lint_on UNUSEDSIGNAL
    input logic          [       ECC_COUNT_BITS-1:0] ecc_corrected,
    input logic          [       ECC_COUNT_BITS-1:0] ecc_uncorrectable,
    input logic          [       ECC_COUNT_BITS-1:0] ecc_not_logged,
    input logic          [ECC_EVENT_NUMBER_BITS-1:0] ecc_next_number,
    input ecc_inject_t                               ecc_inject,
    input logic                                      ecc_first_valid,
    input ecc_event_t                                ecc_first_event,
    input logic          [   ECC_LOG_COUNT_BITS-1:0] ecc_entries_left,
    input logic          [   ECC_LOG_COUNT_BITS-1:0] ecc_entries_returned,
    input ecc_entry_t    [        ECC_LOG_DEPTH-1:0] ecc_entries,

    // SCAN AND REDUNDANCY ANALYSIS
    input word_t [SCAN_REPORT_WORDS-1:0] scan_report,
    input tmb_ra_pkg::ra_result_e [SLOTS-1:0] ra_result,
    input repair_t [SLOTS-1:0] ra_repair,
    input logic [SLOTS-1:0][tmb_ra_pkg::RA_SPARE_COUNT_BITS-1:0] ra_rows_used,
    input logic [SLOTS-1:0][tmb_ra_pkg::RA_SPARE_COUNT_BITS-1:0] ra_cols_used,

    // PAYLOAD WORD
    input  logic  [RSP_INDEX_BITS-1:0] payload_index,
    output word_t                      payload_word
);

  localparam int NODE_STATUS_WORDS = 1;
  localparam int STATUS_WORDS = NODE_STATUS_WORDS + SLOTS * STATUS_WORDS_PER_SLOT;
  localparam int ECC_READ_WORDS = ECC_READ_HEAD_WORDS + ECC_LOG_DEPTH * ECC_ENTRY_WORDS;
  localparam int SNAPSHOT_WORDS = (STATUS_WORDS > ECC_READ_WORDS) ? STATUS_WORDS : ECC_READ_WORDS;

  // Words of one slot in a READ_STATUS response
  localparam int SLOT_STATE_WORD = 0;
  localparam int SLOT_STOP_WORD = 1;
  localparam int SLOT_FAIL_WORD = 2;
  localparam int SLOT_COLUMN_WORD = 3;
  localparam int SLOT_CYCLES_WORD = 4;

  // READ_RA response words
  localparam int RA_SUMMARY_WORD = 0;
  localparam int RA_ROWS_WORD = 1;

  // READ_ECC response words
  localparam int ECC_HEAD_WORD = 0;
  localparam int ECC_COUNT_WORD = 1;
  localparam int ECC_NUMBER_WORD = 2;
  localparam int ECC_INJECT_WORD = 3;
  localparam int ECC_FIRST_WORD = 4;

  // WORD LAYOUTS
  typedef struct packed {
    logic [WEIGHT_BITS-1:0] budget;
    logic [4:0]             reserved;
    logic                   ecc_uncorrectable;
    logic                   ecc_alarm;
    logic                   configured;
    logic [7:0]             node;
  } node_status_word_t;

  typedef struct packed {
    logic [8:0]                   reserved_high;
    logic [OP_INDEX_BITS-1:0]     stop_op;
    logic [ELEMENT_BITS-1:0]      stop_element;
    logic [RECORD_COUNT_BITS-1:0] occupancy;
    logic                         reserved_cause;
    stop_cause_e                  stop_cause;
    logic                         ecc_view;
    logic                         stop_on_fail;
    logic                         raw_view;
    logic                         diagnosis;
    logic                         failed;
    array_state_e                 array_state;
  } slot_state_word_t;

  typedef struct packed {
    logic [FAIL_COUNTER_BITS-1:0] dropped;
    logic [3:0]                   reserved;
    logic [ROW_BITS-1:0]          stop_row;
  } slot_stop_word_t;

  typedef struct packed {
    logic [FAIL_COUNTER_BITS-1:0] rows;
    logic [FAIL_COUNTER_BITS-1:0] reads;
  } slot_fail_word_t;

  typedef struct packed {
    logic [15:0]                  reserved;
    logic [FAIL_COUNTER_BITS-1:0] cols;
  } slot_column_word_t;

  typedef struct packed {
    logic [21:0]                                reserved_high;
    logic [tmb_ra_pkg::RA_SPARE_COUNT_BITS-1:0] cols_used;
    logic [1:0]                                 reserved_mid;
    logic [tmb_ra_pkg::RA_SPARE_COUNT_BITS-1:0] rows_used;
    logic [1:0]                                 reserved_low;
    tmb_ra_pkg::ra_result_e                     result;
  } ra_summary_word_t;

  typedef struct packed {
    logic [ECC_COUNT_BITS-1:0]     threshold;
    logic [6:0]                    reserved;
    logic                          log_functional;
    logic [ECC_LOG_COUNT_BITS-1:0] left;
    logic [ECC_LOG_COUNT_BITS-1:0] returned;
  } ecc_head_word_t;

  typedef struct packed {
    logic [ROW_BITS-1:0]              row;
    ecc_source_e                      source;
    logic                             spare;
    logic [SLOT_BITS-1:0]             slot;
    logic [ECC_EVENT_NUMBER_BITS-1:0] number;  // the valid bit for the first uncorrectable event
  } ecc_entry_word_t;

  typedef struct packed {
    logic [5:0]                reserved_high;
    ecc_result_e               result1;
    logic [ECC_CHECK_BITS-1:0] syndrome1;
    logic [5:0]                reserved_low;
    ecc_result_e               result0;
    logic [ECC_CHECK_BITS-1:0] syndrome0;
  } ecc_code_word_t;

  function automatic word_t [ECC_ENTRY_WORDS-1:0] entry_words(
      logic [ECC_EVENT_NUMBER_BITS-1:0] number, logic [SLOT_BITS-1:0] entry_slot,
      ecc_event_t event_data);
    word_t [ECC_ENTRY_WORDS-1:0] words;
    words[0] = ecc_entry_word_t'{
        row: event_data.row,
        source: event_data.source,
        spare: event_data.spare,
        slot: entry_slot,
        number: number
    };
    words[1] = ecc_code_word_t'{
        reserved_high: '0,
        result1: event_data.code[1].result,
        syndrome1: event_data.code[1].syndrome,
        reserved_low: '0,
        result0: event_data.code[0].result,
        syndrome0: event_data.code[0].syndrome
    };
    return words;
  endfunction

  // STATUS WORDS
  word_t [SLOTS-1:0][STATUS_WORDS_PER_SLOT-1:0] slot_status;

  for (genvar s = 0; s < SLOTS; s++) begin : g_status
    assign slot_status[s][SLOT_STATE_WORD] = slot_state_word_t'{
            reserved_high: '0,
            stop_op: stop_op[s],
            stop_element: stop_element[s],
            occupancy: occupancy[s],
            reserved_cause: 1'b0,
            stop_cause: stop_cause[s],
            ecc_view: run_flags[s].ecc_view,
            stop_on_fail: run_flags[s].stop_on_fail,
            raw_view: run_flags[s].raw_view,
            diagnosis: run_flags[s].diagnosis,
            failed: fail_reads[s] != '0,
            array_state: array_state[s]
        };
    assign slot_status[s][SLOT_STOP_WORD] = slot_stop_word_t'{
            dropped: fail_dropped[s],
            reserved: '0,
            stop_row: stop_row[s]
        };
    assign slot_status[s][SLOT_FAIL_WORD] = slot_fail_word_t'{
            rows: fail_rows[s],
            reads: fail_reads[s]
        };
    assign slot_status[s][SLOT_COLUMN_WORD] = slot_column_word_t'{
            reserved: '0,
            cols: fail_cols[s]
        };
    assign slot_status[s][SLOT_CYCLES_WORD] = run_cycles[s];
  end

  // RESPONSE SNAPSHOT
  // READ_STATUS and READ_ECC share one snapshot, because the controller answers one command at a
  // time and a snapshot is taken only in the decode clock or the clock after it.
  // Every word of a READ_STATUS response comes from the clock of its decode. The fail capture
  // counts dropped records one clock and failing columns two clocks after the compare, so those
  // two counts are taken that much later to cover exactly the reads counted in the snapshot.
  word_t [STATUS_WORDS-1:0] status_live;
  word_t [ECC_READ_WORDS-1:0] ecc_live;
  word_t [SNAPSHOT_WORDS-1:0] snapshot;
  logic status_take;
  logic [1:0] status_late;  // clocks after the take

  assign status_live[0] = node_status_word_t'{
          budget: budget,
          reserved: '0,
          ecc_uncorrectable: ecc_uncorrectable_seen,
          ecc_alarm: ecc_alarm,
          configured: configured,
          node: 8'(NODE_ID)
      };

  for (genvar s = 0; s < SLOTS; s++) begin : g_status_live
    for (genvar j = 0; j < STATUS_WORDS_PER_SLOT; j++) begin : g_word
      assign status_live[NODE_STATUS_WORDS+s*STATUS_WORDS_PER_SLOT+j] = slot_status[s][j];
    end
  end

  assign status_take = decode_cycle && opcode == OP_READ_STATUS;

  // READ_ECC words, from the log's snapshot of the decode clock
  assign ecc_live[ECC_HEAD_WORD] = ecc_head_word_t'{
          threshold: ecc_settings.threshold,
          reserved: '0,
          log_functional: ecc_settings.log_functional,
          left: ecc_entries_left,
          returned: ecc_entries_returned
      };
  assign ecc_live[ECC_COUNT_WORD] = {ecc_uncorrectable, ecc_corrected};
  assign ecc_live[ECC_NUMBER_WORD] = {ecc_next_number, ecc_not_logged};
  assign ecc_live[ECC_INJECT_WORD] = ecc_inject;
  assign ecc_live[ECC_FIRST_WORD+:ECC_ENTRY_WORDS] = ecc_first_valid ? entry_words(
      ECC_EVENT_NUMBER_BITS'(1), slot, ecc_first_event
  ) : '0;

  for (genvar i = 0; i < ECC_LOG_DEPTH; i++) begin : g_entry
    assign ecc_live[ECC_READ_HEAD_WORDS+i*ECC_ENTRY_WORDS+:ECC_ENTRY_WORDS] = entry_words(
        ecc_entries[i].number, ecc_entries[i].slot, ecc_entries[i].event_data
    );
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      status_late <= '0;
    end else begin
      status_late <= {status_late[0], status_take};
    end
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      snapshot <= '0;
    end else begin
      if (status_take) begin
        snapshot <= (SNAPSHOT_WORDS * WORD_BITS)'(status_live);
      end else if (ecc_snapshot_valid) begin
        snapshot <= (SNAPSHOT_WORDS * WORD_BITS)'(ecc_live);
      end
      for (int s = 0; s < SLOTS; s++) begin
        if (status_late[0]) begin
          snapshot[NODE_STATUS_WORDS+s*STATUS_WORDS_PER_SLOT+SLOT_STOP_WORD]
              [WORD_BITS-1-:FAIL_COUNTER_BITS] <= fail_dropped[s];
        end
        if (status_late[1]) begin
          snapshot[NODE_STATUS_WORDS+s*STATUS_WORDS_PER_SLOT+SLOT_COLUMN_WORD]
              [FAIL_COUNTER_BITS-1:0] <= fail_cols[s];
        end
      end
    end
  end

  // SCAN REPORT SNAPSHOT
  // The unload goes on while the response words are issued, so a SCAN_READ answers from the report
  // as it stood in its decode clock.
  word_t [SCAN_REPORT_WORDS-1:0] scan_snapshot;

  always_ff @(posedge clk) begin
    if (rst) begin
      scan_snapshot <= '0;
    end else if (decode_cycle && opcode == OP_SCAN_READ) begin
      scan_snapshot <= scan_report;
    end
  end

  // PAYLOAD WORD
  word_t snapshot_word;
  repair_t repair_read;
  repair_t ra_read;
  repair_rows_word_t repair_rows;
  repair_cols_word_t repair_cols;
  repair_rows_word_t ra_rows;
  repair_cols_word_t ra_cols;

  always_comb begin
    snapshot_word = snapshot[0];
    for (int w = 1; w < SNAPSHOT_WORDS; w++) begin
      if (payload_index == RSP_INDEX_BITS'(w)) snapshot_word = snapshot[w];
    end
  end

  assign repair_read = repair_active[slot];
  assign ra_read = ra_repair[slot];
  assign repair_rows = '{
          reserved_high: '0,
          row1: repair_read.row1,
          reserved_low: '0,
          row0: repair_read.row0
      };
  assign repair_cols = '{reserved: '0, col1: repair_read.col1, col0: repair_read.col0};
  assign ra_rows = '{
          reserved_high: '0,
          row1: ra_read.row1,
          reserved_low: '0,
          row0: ra_read.row0
      };
  assign ra_cols = '{reserved: '0, col1: ra_read.col1, col0: ra_read.col0};

  always_comb begin
    payload_word = '0;
    if (flag_response) begin
      payload_word = (payload_index == 6'd0) ? {24'd0, refused, acted} : 32'(acted_count);
    end else if (opcode == OP_WRITE_REPAIR || (opcode == OP_READ_REPAIR && status == ST_OK)) begin
      payload_word = (payload_index == 6'd0) ? word_t'(repair_rows) : word_t'(repair_cols);
    end else if (status == ST_OK) begin
      case (opcode)
        OP_ECHO: payload_word = payload[payload_index[CMD_INDEX_BITS-1:0]];
        OP_READ_STATUS, OP_READ_ECC: payload_word = snapshot_word;
        OP_READ_RA: begin
          unique case (payload_index)
            RSP_INDEX_BITS'(RA_SUMMARY_WORD): begin
              payload_word = ra_summary_word_t'{
                  reserved_high: '0,
                  cols_used: ra_cols_used[slot],
                  reserved_mid: '0,
                  rows_used: ra_rows_used[slot],
                  reserved_low: '0,
                  result: ra_result[slot]
              };
            end
            RSP_INDEX_BITS'(RA_ROWS_WORD): payload_word = ra_rows;
            default: payload_word = ra_cols;
          endcase
        end
        OP_SCAN_READ: payload_word = scan_snapshot[payload_index[$clog2(SCAN_REPORT_WORDS)-1:0]];
        OP_READ_FAIL: payload_word = {8'd0, dropped, fail_left, fail_returned};
        default: payload_word = '0;
      endcase
    end
  end

endmodule
