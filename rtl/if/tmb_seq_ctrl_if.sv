// Node controller to one march sequencer: run control, microcode and breakpoint rows.
interface tmb_seq_ctrl_if;
  import tmb_pkg::*;

  // Run control, one-cycle pulses
  logic start;
  start_flags_t flags;
  word_t background_word;
  logic stop;
  logic resume;
  logic clear;  // return a stopped or done array to idle

  // Power, through the root sideband
  logic power_request;  // level, from START acceptance until done or cleared
  logic grant;  // one cycle

  // Shared microcode store of the node
  march_element_t [MAX_ELEMENTS-1:0] elements;
  logic [ELEMENT_COUNT_BITS-1:0] element_count;
  logic [STRIDE_BITS-1:0] stride_log2;

  // Address breakpoints armed for this array
  logic [BREAKPOINTS-1:0] bp_valid;
  logic [BREAKPOINTS-1:0][ROW_BITS-1:0] bp_row;
  logic [BREAKPOINTS-1:0][ROW_BITS-1:0] bp_row_mask;  // 1 compares the bit
  logic [BREAKPOINTS-1:0] bp_data;  // hit waits for the data compare

  // Sequencer state
  array_state_e state;
  logic fail_seen;
  stop_cause_e stop_cause;
  logic [ELEMENT_BITS-1:0] stop_element;  // first operation never issued
  logic [OP_INDEX_BITS-1:0] stop_op;
  logic [ROW_BITS-1:0] stop_row;
  logic [31:0] run_cycles;  // grant to done, saturating

  modport ctrl(
      output start,
      output flags,
      output background_word,
      output stop,
      output resume,
      output clear,
      input power_request,
      output grant,
      output elements,
      output element_count,
      output stride_log2,
      output bp_valid,
      output bp_row,
      output bp_row_mask,
      output bp_data,
      input state,
      input fail_seen,
      input stop_cause,
      input stop_element,
      input stop_op,
      input stop_row,
      input run_cycles
  );
  modport seq(
      input start,
      input flags,
      input background_word,
      input stop,
      input resume,
      input clear,
      output power_request,
      input grant,
      input elements,
      input element_count,
      input stride_log2,
      input bp_valid,
      input bp_row,
      input bp_row_mask,
      input bp_data,
      output state,
      output fail_seen,
      output stop_cause,
      output stop_element,
      output stop_op,
      output stop_row,
      output run_cycles
  );
endinterface
