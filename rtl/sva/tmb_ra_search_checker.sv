// Progress and result properties of the redundancy analysis search.
module tmb_ra_search_checker
  import tmb_pkg::*;
  import tmb_build_pkg::*;
  import tmb_ra_pkg::*;
(
    input logic                                            clk,
    input logic                                            rst,
    input logic       [SLOTS-1:0]                          run,
    input logic       [SLOTS-1:0]                          clear,
    input logic                                            busy,
    input ra_result_e [SLOTS-1:0]                          result,
    input repair_t    [SLOTS-1:0]                          repair,
    input logic       [SLOTS-1:0][RA_SPARE_COUNT_BITS-1:0] rows_used,
    input logic       [SLOTS-1:0][RA_SPARE_COUNT_BITS-1:0] cols_used
);

  // Each array takes the walk over the table, one clock per candidate, the candidate pipeline and
  // three clocks of sequencing. The first load can wait for the intakes' two decode stages.
  localparam int CANDIDATES = 24;
  localparam int PIPELINE_CYCLES = 6;
  localparam int INTAKE_CYCLES = 2;
  localparam int SEARCH_CYCLES = SLOTS * (RA_ENTRIES + CANDIDATES + PIPELINE_CYCLES + 3) +
      INTAKE_CYCLES + 2;

  // PROGRESS
  assert property (@(posedge clk) disable iff (rst) run != '0 |-> ##[1:SEARCH_CYCLES] !busy)
  else $error("ra search: still busy past its bound");

  for (genvar s = 0; s < SLOTS; s++) begin : g_slot
    // RESULTS
    assert property (@(posedge clk) disable iff (rst)
        result[s] != RA_REPAIRED |-> repair[s] == '0 && rows_used[s] == '0 && cols_used[s] == '0)
    else $error("ra search: repair words without a repaired result");

    assert property (@(posedge clk) disable iff (rst)
        result[s] == RA_REPAIRED |->
        rows_used[s] == 2'(repair[s].row0.valid) + 2'(repair[s].row1.valid) &&
        cols_used[s] == 2'(repair[s].col0.valid) + 2'(repair[s].col1.valid))
    else $error("ra search: spare counts differ from the repair words");

    assert property (@(posedge clk) disable iff (rst)
        result[s] == RA_REPAIRED && repair[s].row0.valid && repair[s].row1.valid |->
        repair[s].row0.row != repair[s].row1.row)
    else $error("ra search: both spare rows on one row");

    assert property (@(posedge clk) disable iff (rst)
        result[s] == RA_REPAIRED && repair[s].col0.valid && repair[s].col1.valid |->
        repair[s].col0.col != repair[s].col1.col)
    else $error("ra search: both spare columns on one column");

    assert property (@(posedge clk) disable iff (rst) clear[s] |=> result[s] == RA_NOT_RUN)
    else $error("ra search: result kept after clear");
  end

endmodule

bind tmb_ra_search tmb_ra_search_checker ra_search_checker (
    .clk      (clk),
    .rst      (rst),
    .run      (run),
    .clear    (clear),
    .busy     (busy),
    .result   (result),
    .repair   (repair),
    .rows_used(rows_used),
    .cols_used(cols_used)
);
