// Redundancy analysis summary passed from each intake to the node search.
package tmb_ra_pkg;
  import tmb_pkg::*;

  localparam int RA_ENTRIES = 8;
  localparam int RA_ENTRY_BITS = 3;
  localparam int RA_SPARES = 2;  // spare rows, and spare columns
  localparam int RA_SPARE_COUNT_BITS = $clog2(RA_SPARES + 1);
  localparam int RA_STEP_BITS = $clog2(2 * RA_SPARES + 1);

  // READ_RA result codes
  typedef enum logic [1:0] {
    RA_NOT_RUN      = 2'd0,
    RA_NO_FAILS     = 2'd1,
    RA_REPAIRED     = 2'd2,
    RA_UNREPAIRABLE = 2'd3
  } ra_result_e;

  typedef struct packed {
    logic                valid;
    logic [ROW_BITS-1:0] row;
  } ra_row_t;

  typedef struct packed {
    logic                valid;
    logic [COL_BITS-1:0] col;
  } ra_col_t;

  typedef struct packed {
    logic                valid;
    logic [ROW_BITS-1:0] row;
    logic [COL_BITS-1:0] col;
  } ra_cell_t;

  // Failing data columns of one spare row, and its cells in the spare columns
  typedef struct packed {
    logic                    dead;        // more failing columns than spare columns
    ra_col_t [RA_SPARES-1:0] cols;
    logic [RA_SPARES-1:0]    spare_cols;
  } ra_spare_row_t;

  // Main rows on which one spare column fails
  typedef struct packed {
    logic                    dead;
    ra_row_t [RA_SPARES-1:0] rows;
  } ra_spare_col_t;

  typedef struct packed {
    logic                          any_fail;
    logic                          overflow;
    ra_row_t [RA_SPARES-1:0]       must_rows;
    ra_col_t [RA_SPARES-1:0]       must_cols;
    ra_cell_t [RA_ENTRIES-1:0]     cells;
    ra_spare_row_t [RA_SPARES-1:0] spare_rows;
    ra_spare_col_t [RA_SPARES-1:0] spare_cols;
  } ra_summary_t;

endpackage
