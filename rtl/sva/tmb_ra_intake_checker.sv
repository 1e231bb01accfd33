// Table invariants of the redundancy analysis intake.
module tmb_ra_intake_checker
  import tmb_pkg::*;
  import tmb_ra_pkg::*;
(
    input logic        clk,
    input logic        rst,
    input logic        clear,
    input ra_summary_t summary,

    input logic [  ROW_BITS-1:0] stage_row,
    input logic [RA_ENTRIES-1:0] row_match,
    input logic                  row_is_must
);

  logic [RA_ENTRIES-1:0] duplicate;
  logic [RA_ENTRIES-1:0] covered;

  always_comb begin
    duplicate = '0;
    covered   = '0;
    for (int e = 0; e < RA_ENTRIES; e++) begin
      for (int f = e + 1; f < RA_ENTRIES; f++) begin
        if (summary.cells[e].valid && summary.cells[f].valid &&
            summary.cells[e].row == summary.cells[f].row &&
            summary.cells[e].col == summary.cells[f].col) begin
          duplicate[e] = 1'b1;
        end
      end
      for (int i = 0; i < RA_SPARES; i++) begin
        if (summary.cells[e].valid &&
            ((summary.must_rows[i].valid && summary.must_rows[i].row == summary.cells[e].row) ||
             (summary.must_cols[i].valid && summary.must_cols[i].col == summary.cells[e].col))) begin
          covered[e] = 1'b1;
        end
      end
    end
  end

  // Row matches of the update, formed directly from the summary
  logic [RA_ENTRIES-1:0] direct_match;
  logic direct_must;

  always_comb begin
    for (int e = 0; e < RA_ENTRIES; e++) begin
      direct_match[e] = summary.cells[e].valid && summary.cells[e].row == stage_row;
    end
    direct_must = 1'b0;
    for (int i = 0; i < RA_SPARES; i++) begin
      if (summary.must_rows[i].valid && summary.must_rows[i].row == stage_row) direct_must = 1'b1;
    end
  end

  // TABLE CONTENTS
  assert property (@(posedge clk) disable iff (rst) duplicate == '0)
  else $error("ra intake: one cell held twice");

  assert property (@(posedge clk) disable iff (rst) covered == '0)
  else $error("ra intake: table cell on a must-repair line");

  // MUST-REPAIR LINES
  assert property (@(posedge clk) disable iff (rst)
      summary.must_rows[1].valid |-> summary.must_rows[0].valid &&
      summary.must_rows[0].row != summary.must_rows[1].row)
  else $error("ra intake: must-repair rows out of order or repeated");

  assert property (@(posedge clk) disable iff (rst)
      summary.must_cols[1].valid |-> summary.must_cols[0].valid &&
      summary.must_cols[0].col != summary.must_cols[1].col)
  else $error("ra intake: must-repair columns out of order or repeated");

  // EARLY ROW COMPARE
  assert property (@(posedge clk) disable iff (rst) row_match == direct_match)
  else $error("ra intake: forwarded row match differs from the table");

  assert property (@(posedge clk) disable iff (rst) row_is_must == direct_must)
  else $error("ra intake: forwarded must-repair row differs from the summary");

  // CLEAR
  assert property (@(posedge clk) disable iff (rst) clear |=> summary == '0)
  else $error("ra intake: state left after clear");

endmodule

bind tmb_ra_intake tmb_ra_intake_checker ra_intake_checker (
    .clk        (clk),
    .rst        (rst),
    .clear      (clear),
    .summary    (summary),
    .stage_row  (stage_row),
    .row_match  (row_match),
    .row_is_must(row_is_must)
);
