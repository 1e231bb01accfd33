// March sequencer to memory wrapper: one test operation per cycle.
interface tmb_test_if;
  import tmb_pkg::*;

  // Run settings, stable while active
  logic                            active;  // the array is taken from the tile
  logic                            raw_view;
  logic                            ecc_view;  // repaired view through the code
  background_e                     background;
  word_t                           background_word;

  // Operation
  logic                            valid;
  op_kind_e                        kind;
  logic                            polarity;
  logic        [     ROW_BITS-1:0] row;
  logic        [ ELEMENT_BITS-1:0] element;
  logic        [OP_INDEX_BITS-1:0] op;
  logic        [  BREAKPOINTS-1:0] bp_pending;  // address matched, data compare decides
  logic                            last;  // last operation of the algorithm

  // Wrapper state
  logic                            busy;  // operations still in the read and compare pipeline

  modport seq(
      output active,
      output raw_view,
      output ecc_view,
      output background,
      output background_word,
      output valid,
      output kind,
      output polarity,
      output row,
      output element,
      output op,
      output bp_pending,
      output last,
      input busy
  );
  modport wrap(
      input active,
      input raw_view,
      input ecc_view,
      input background,
      input background_word,
      input valid,
      input kind,
      input polarity,
      input row,
      input element,
      input op,
      input bp_pending,
      input last,
      output busy
  );
endinterface
