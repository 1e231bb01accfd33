// Node controller to fail capture: settings, record reads and counters of every slot.
interface tmb_fail_ctrl_if;
  import tmb_pkg::*;
  import tmb_build_pkg::*;

  // Settings, written at START or SET_BP
  logic [SLOTS-1:0] diagnosis;
  logic [SLOTS-1:0] stop_on_fail;
  logic [SLOTS-1:0] clear;  // one cycle, empty FIFO and zero counters
  logic [BREAKPOINTS-1:0][SLOT_BITS-1:0] bp_slot;
  logic [BREAKPOINTS-1:0][MAX_DATA_BITS-1:0] bp_data_value;
  logic [BREAKPOINTS-1:0][MAX_DATA_BITS-1:0] bp_data_mask;

  // Record read: word of the record at offset from the head, data one cycle later
  logic [SLOT_BITS-1:0] read_slot;
  logic [RECORD_INDEX_BITS-1:0] read_record;
  logic [RECORD_WORD_BITS-1:0] read_word;
  word_t read_data;
  logic pop;  // one cycle, remove pop_count records
  logic [RECORD_COUNT_BITS-1:0] pop_count;

  // Counters per slot
  logic [SLOTS-1:0][RECORD_COUNT_BITS-1:0] occupancy;
  logic [SLOTS-1:0][FAIL_COUNTER_BITS-1:0] fail_reads;
  logic [SLOTS-1:0][FAIL_COUNTER_BITS-1:0] fail_rows;
  logic [SLOTS-1:0][FAIL_COUNTER_BITS-1:0] fail_cols;
  logic [SLOTS-1:0][FAIL_COUNTER_BITS-1:0] dropped;

  modport ctrl(
      output diagnosis,
      output stop_on_fail,
      output clear,
      output bp_slot,
      output bp_data_value,
      output bp_data_mask,
      output read_slot,
      output read_record,
      output read_word,
      input read_data,
      output pop,
      output pop_count,
      input occupancy,
      input fail_reads,
      input fail_rows,
      input fail_cols,
      input dropped
  );
  modport capture(
      input diagnosis,
      input stop_on_fail,
      input clear,
      input bp_slot,
      input bp_data_value,
      input bp_data_mask,
      input read_slot,
      input read_record,
      input read_word,
      output read_data,
      input pop,
      input pop_count,
      output occupancy,
      output fail_reads,
      output fail_rows,
      output fail_cols,
      output dropped
  );
endinterface
