// Compare results of one array in issue order, one per read.
interface tmb_cmp_if;
  import tmb_pkg::*;

  logic valid;
  logic [ELEMENT_BITS-1:0] element;
  logic [OP_INDEX_BITS-1:0] op;
  logic [ROW_BITS-1:0] row;  // logical row
  logic spare_hit;  // repaired view, a spare row served the read
  logic last;
  logic [BREAKPOINTS-1:0] bp_pending;

  logic main_fail;
  logic [MAX_PHYS_BITS-1:0] main_syndrome;
  logic spare_valid;  // raw view, spare row tested with main rows 0 and 1
  logic spare_fail;
  logic [MAX_PHYS_BITS-1:0] spare_syndrome;
  logic [MAX_DATA_BITS-1:0] read_data;  // logical data bits, for data breakpoints

  // ECC view: main_syndrome holds the data syndrome and read_data the corrected data
  logic ecc_view;
  ecc_code_status_t [MAX_CODE_WORDS-1:0] ecc_code;

  modport wrap(
      output valid,
      output element,
      output op,
      output row,
      output spare_hit,
      output last,
      output bp_pending,
      output main_fail,
      output main_syndrome,
      output spare_valid,
      output spare_fail,
      output spare_syndrome,
      output read_data,
      output ecc_view,
      output ecc_code
  );
  modport capture(
      input valid,
      input element,
      input op,
      input row,
      input spare_hit,
      input last,
      input bp_pending,
      input main_fail,
      input main_syndrome,
      input spare_valid,
      input spare_fail,
      input spare_syndrome,
      input read_data,
      input ecc_view,
      input ecc_code
  );
endinterface
