// Redundancy analysis intake of one array: must-repair lines and the table of remaining fails.
module tmb_ra_intake
  import tmb_pkg::*;
  import tmb_ra_pkg::*;
#(
    parameter int WIDTH = 32
) (
    input logic clk,
    input logic rst,
    input logic clear, // START or CLEAR_STATUS of this array

    tmb_cmp_if.capture cmp,

    output ra_summary_t summary,
    output logic        busy      // a fail record not yet in the summary
);

  localparam int GROUP_BITS = 16;
  localparam int GROUP_INDEX_BITS = $clog2(GROUP_BITS);
  localparam int GROUPS = (WIDTH + GROUP_BITS - 1) / GROUP_BITS;
  localparam int GROUP_SELECT_BITS = (GROUPS > 1) ? $clog2(GROUPS) : 1;

  // FAILING COLUMNS OF ONE SYNDROME
  // Count is 0, 1, 2 or 3 for three or more; first and last are the lowest and highest failing bits.
  typedef struct packed {
    logic [1:0]          count;
    logic [COL_BITS-1:0] first;
    logic [COL_BITS-1:0] last;
    logic [1:0]          spare;
  } syndrome_cells_t;

  // The same for one group of 16 data columns
  typedef struct packed {
    logic [1:0]                  count;
    logic [GROUP_INDEX_BITS-1:0] first;
    logic [GROUP_INDEX_BITS-1:0] last;
  } group_cells_t;

  typedef struct packed {
    group_cells_t [GROUPS-1:0] groups;
    logic [1:0]                spare;
  } syndrome_groups_t;

  function automatic group_cells_t decode_group(logic [GROUP_BITS-1:0] data);
    group_cells_t cells;
    logic [GROUP_BITS-1:0] inner;
    logic [GROUP_INDEX_BITS-1:0] first;
    logic [GROUP_INDEX_BITS-1:0] last;

    first = '0;
    last  = '0;
    for (int b = GROUP_BITS - 1; b >= 0; b--) begin
      if (data[b]) first = GROUP_INDEX_BITS'(b);
    end
    for (int b = 0; b < GROUP_BITS; b++) begin
      if (data[b]) last = GROUP_INDEX_BITS'(b);
    end

    inner = data;
    inner[first] = 1'b0;
    inner[last] = 1'b0;

    if (data == '0) cells.count = 2'd0;
    else if (first == last) cells.count = 2'd1;
    else if (inner == '0) cells.count = 2'd2;
    else cells.count = 2'd3;
    cells.first = first;
    cells.last  = last;
    return cells;
  endfunction

  function automatic syndrome_groups_t split_syndrome(logic [WIDTH+1:0] syndrome);
    syndrome_groups_t split;
    logic [GROUPS*GROUP_BITS-1:0] data;

    data = (GROUPS * GROUP_BITS)'(syndrome[WIDTH-1:0]);
    for (int g = 0; g < GROUPS; g++) begin
      split.groups[g] = decode_group(data[g*GROUP_BITS+:GROUP_BITS]);
    end
    split.spare = syndrome[WIDTH+1:WIDTH];
    return split;
  endfunction

  function automatic logic [1:0] saturating_sum(logic [1:0] a, logic [1:0] b);
    logic [2:0] sum;
    sum = 3'(a) + 3'(b);
    return sum[2] ? 2'd3 : sum[1:0];
  endfunction

  // Count tree, then the lowest and highest failing group
  function automatic syndrome_cells_t join_groups(syndrome_groups_t split);
    syndrome_cells_t cells;
    logic [GROUPS-1:0][1:0] counts;

    for (int g = 0; g < GROUPS; g++) counts[g] = split.groups[g].count;
    for (int step = 1; step < GROUPS; step = 2 * step) begin
      for (int g = 0; g + step < GROUPS; g = g + 2 * step) begin
        counts[g] = saturating_sum(counts[g], counts[g+step]);
      end
    end

    cells.count = counts[0];
    cells.first = '0;
    cells.last  = '0;
    for (int g = GROUPS - 1; g >= 0; g--) begin
      if (split.groups[g].count != 2'd0) begin
        cells.first = COL_BITS'({GROUP_SELECT_BITS'(g), split.groups[g].first});
      end
    end
    for (int g = 0; g < GROUPS; g++) begin
      if (split.groups[g].count != 2'd0) begin
        cells.last = COL_BITS'({GROUP_SELECT_BITS'(g), split.groups[g].last});
      end
    end
    cells.spare = split.spare;
    return cells;
  endfunction

  // GROUP STAGE
  // The syndrome is decoded over two clocks, by groups of columns and then across the groups,
  // because a 146-bit decode does not fit one clock.
  logic group_valid;
  logic [ROW_BITS-1:0] group_row;
  syndrome_groups_t group_main;
  logic group_spare_valid;
  logic group_spare_index;
  syndrome_groups_t group_spare;

  always_ff @(posedge clk) begin
    if (rst || clear) begin
      group_valid <= 1'b0;
      group_row <= '0;
      group_main <= '0;
      group_spare_valid <= 1'b0;
      group_spare_index <= 1'b0;
      group_spare <= '0;
    end else begin
      group_valid <= cmp.valid && (cmp.main_fail || (cmp.spare_valid && cmp.spare_fail));
      group_row <= cmp.row;
      group_main <= cmp.main_fail ? split_syndrome(cmp.main_syndrome[WIDTH+1:0]) : '0;
      group_spare_valid <= cmp.valid && cmp.spare_valid && cmp.spare_fail;
      group_spare_index <= cmp.row[0];
      group_spare <= split_syndrome(cmp.spare_syndrome[WIDTH+1:0]);
    end
  end

  // DECODE STAGE
  // The row is also compared here with the table and the must-repair rows, a clock ahead of the
  // update. The summary changes in that same clock by the record ahead, whose row can only land in
  // lines that were free, so a free line is taken to match when the two records share a row.
  logic stage_valid;
  logic [ROW_BITS-1:0] stage_row;
  syndrome_cells_t stage_main;
  logic stage_spare_valid;
  logic stage_spare_index;
  syndrome_cells_t stage_spare;
  logic [RA_ENTRIES-1:0] stage_cell_match;  // valid entry on this row
  logic [RA_ENTRIES-1:0] stage_cell_free;
  logic [RA_SPARES-1:0] stage_must_match;
  logic [RA_SPARES-1:0] stage_must_free;
  logic stage_row_repeat;  // same row as the record ahead

  always_ff @(posedge clk) begin
    if (rst || clear) begin
      stage_valid <= 1'b0;
      stage_row <= '0;
      stage_main <= '0;
      stage_spare_valid <= 1'b0;
      stage_spare_index <= 1'b0;
      stage_spare <= '0;
      stage_cell_match <= '0;
      stage_cell_free <= '0;
      stage_must_match <= '0;
      stage_must_free <= '0;
      stage_row_repeat <= 1'b0;
    end else begin
      stage_valid <= group_valid;
      stage_row <= group_row;
      stage_main <= join_groups(group_main);
      stage_spare_valid <= group_spare_valid;
      stage_spare_index <= group_spare_index;
      stage_spare <= join_groups(group_spare);
      for (int e = 0; e < RA_ENTRIES; e++) begin
        stage_cell_match[e] <= summary.cells[e].valid && summary.cells[e].row == group_row;
        stage_cell_free[e]  <= !summary.cells[e].valid;
      end
      for (int i = 0; i < RA_SPARES; i++) begin
        stage_must_match[i] <= summary.must_rows[i].valid && summary.must_rows[i].row == group_row;
        stage_must_free[i]  <= !summary.must_rows[i].valid;
      end
      stage_row_repeat <= group_row == stage_row;
    end
  end

  assign busy = group_valid || stage_valid;

  // TABLE UPDATE
  // One read-modify-write of the registered summary. Columns are compared here, and the row
  // matches come from the decode stage.
  ra_summary_t next;

  logic [1:0] must_row_count;
  logic [1:0] must_col_count;
  logic [1:0] cols_left;
  logic [1:0] rows_left;
  logic [RA_SPARES-1:0] must_row_match;
  logic row_is_must;
  logic [1:0][COL_BITS-1:0] new_col;
  logic [1:0] new_cell;
  logic [1:0] col_is_must;
  logic [1:0] in_table;
  logic [RA_ENTRIES-1:0] row_match;
  logic [1:0][RA_ENTRIES-1:0] col_match;
  logic [3:0] row_total;
  logic [1:0][3:0] col_total;
  logic promote_row;
  logic [1:0] promote_col;
  logic [1:0] insert;
  logic [RA_ENTRIES-1:0] free;
  logic [RA_ENTRY_BITS-1:0] free_first;
  logic [RA_ENTRY_BITS-1:0] free_second;
  logic [3:0] free_count;

  assign must_row_count = 2'(summary.must_rows[0].valid) + 2'(summary.must_rows[1].valid);
  assign must_col_count = 2'(summary.must_cols[0].valid) + 2'(summary.must_cols[1].valid);
  assign cols_left = 2'd2 - must_col_count;
  assign rows_left = 2'd2 - must_row_count;

  assign row_is_must = (must_row_match != '0);

  assign new_col[0] = stage_main.first;
  assign new_col[1] = stage_main.last;

  for (genvar i = 0; i < 2; i++) begin : g_new
    assign col_is_must[i] = (summary.must_cols[0].valid && summary.must_cols[0].col == new_col[i]) ||
        (summary.must_cols[1].valid && summary.must_cols[1].col == new_col[i]);
    assign in_table[i] = (row_match & col_match[i]) != '0;
    assign new_cell[i] = stage_valid && stage_main.count > 2'(i) && !row_is_must &&
        !col_is_must[i] && !in_table[i];

    for (genvar e = 0; e < RA_ENTRIES; e++) begin : g_col
      assign col_match[i][e] = summary.cells[e].valid && summary.cells[e].col == new_col[i];
    end

    // A second cell in the same column of this read cannot exist, so only the table counts
    assign col_total[i] = 4'($countones(col_match[i])) + 4'd1;
  end

  for (genvar i = 0; i < RA_SPARES; i++) begin : g_must_row
    assign must_row_match[i] = summary.must_rows[i].valid &&
        (stage_must_match[i] || (stage_must_free[i] && stage_row_repeat));
  end

  for (genvar e = 0; e < RA_ENTRIES; e++) begin : g_entry
    assign row_match[e] = summary.cells[e].valid &&
        (stage_cell_match[e] || (stage_cell_free[e] && stage_row_repeat));
    assign free[e] = !summary.cells[e].valid;
  end

  assign row_total = 4'($countones(row_match)) + 4'(new_cell[0]) + 4'(new_cell[1]);
  assign promote_row = stage_valid && !row_is_must && stage_main.count != 2'd0 &&
      (stage_main.count == 2'd3 || row_total > 4'(cols_left));

  for (genvar i = 0; i < 2; i++) begin : g_promote
    assign promote_col[i] = new_cell[i] && !promote_row && col_total[i] > 4'(rows_left);
    assign insert[i] = new_cell[i] && !promote_row && !promote_col[i];
  end

  always_comb begin
    free_first  = '0;
    free_second = '0;
    for (int e = RA_ENTRIES - 1; e >= 0; e--) begin
      if (free[e]) free_first = RA_ENTRY_BITS'(e);
    end
    for (int e = 0; e < RA_ENTRIES; e++) begin
      if (free[e]) free_second = RA_ENTRY_BITS'(e);
    end
  end

  assign free_count = 4'($countones(free));

  always_comb begin
    logic [ROW_BITS-1:0] row;
    logic [1:0] added_cols;  // must columns added this cycle
    logic [COL_BITS-1:0] spare_col;
    logic known;  // line already listed

    next = summary;
    row = stage_row;
    added_cols = '0;
    spare_col = '0;
    known = 1'b0;

    if (stage_valid) next.any_fail = 1'b1;

    // Must-repair row
    if (promote_row) begin
      if (must_row_count == 2'd2) next.overflow = 1'b1;
      else if (!summary.must_rows[0].valid) next.must_rows[0] = '{valid: 1'b1, row: row};
      else next.must_rows[1] = '{valid: 1'b1, row: row};
      for (int e = 0; e < RA_ENTRIES; e++) begin
        if (row_match[e]) next.cells[e].valid = 1'b0;
      end
    end

    // Must-repair columns
    for (int i = 0; i < 2; i++) begin
      if (promote_col[i]) begin
        if (must_col_count + added_cols >= 2'd2) begin
          next.overflow = 1'b1;
        end else if (!summary.must_cols[0].valid && added_cols == 2'd0) begin
          next.must_cols[0] = '{valid: 1'b1, col: new_col[i]};
        end else begin
          next.must_cols[1] = '{valid: 1'b1, col: new_col[i]};
        end
        added_cols = added_cols + 1'b1;
        for (int e = 0; e < RA_ENTRIES; e++) begin
          if (col_match[i][e]) next.cells[e].valid = 1'b0;
        end
      end
    end

    // Table inserts
    if (insert[0] && insert[1]) begin
      if (free_count < 4'd2) next.overflow = 1'b1;
      else begin
        next.cells[free_first]  = '{valid: 1'b1, row: row, col: new_col[0]};
        next.cells[free_second] = '{valid: 1'b1, row: row, col: new_col[1]};
      end
    end else if (insert[0] || insert[1]) begin
      if (free_count == 4'd0) next.overflow = 1'b1;
      else
        next.cells[free_first] = '{
            valid: 1'b1,
            row: row,
            col: insert[0] ? new_col[0] : new_col[1]
        };
    end

    // Spare columns failing on a main row
    for (int k = 0; k < RA_SPARES; k++) begin
      if (stage_valid && stage_main.spare[k] && !row_is_must && !promote_row) begin
        known = (summary.spare_cols[k].rows[0].valid && summary.spare_cols[k].rows[0].row == row) ||
            (summary.spare_cols[k].rows[1].valid && summary.spare_cols[k].rows[1].row == row);
        if (!known) begin
          if (!summary.spare_cols[k].rows[0].valid) begin
            next.spare_cols[k].rows[0] = '{valid: 1'b1, row: row};
          end else if (!summary.spare_cols[k].rows[1].valid) begin
            next.spare_cols[k].rows[1] = '{valid: 1'b1, row: row};
          end else begin
            next.spare_cols[k].dead = 1'b1;
          end
        end
      end
    end

    // Spare row fails
    if (stage_spare_valid) begin
      next.spare_rows[stage_spare_index].spare_cols =
          summary.spare_rows[stage_spare_index].spare_cols | stage_spare.spare;
      if (stage_spare.count == 2'd3) begin
        next.spare_rows[stage_spare_index].dead = 1'b1;
      end else begin
        for (int i = 0; i < 2; i++) begin
          spare_col = (i == 0) ? stage_spare.first : stage_spare.last;
          if (stage_spare.count > 2'(i)) begin
            known = (next.spare_rows[stage_spare_index].cols[0].valid &&
                     next.spare_rows[stage_spare_index].cols[0].col == spare_col) ||
                (next.spare_rows[stage_spare_index].cols[1].valid &&
                 next.spare_rows[stage_spare_index].cols[1].col == spare_col);
            if (!known) begin
              if (!next.spare_rows[stage_spare_index].cols[0].valid) begin
                next.spare_rows[stage_spare_index].cols[0] = '{valid: 1'b1, col: spare_col};
              end else if (!next.spare_rows[stage_spare_index].cols[1].valid) begin
                next.spare_rows[stage_spare_index].cols[1] = '{valid: 1'b1, col: spare_col};
              end else begin
                next.spare_rows[stage_spare_index].dead = 1'b1;
              end
            end
          end
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (rst || clear) summary <= '0;
    else summary <= next;
  end

  // verilator lint_off UNUSEDSIGNAL
  // Run position, view flags and breakpoint state do not affect the analysis
  logic cmp_unused;
  assign cmp_unused = ^{cmp.element, cmp.op, cmp.spare_hit, cmp.last, cmp.bp_pending, cmp.read_data};

  if (WIDTH + 2 < MAX_PHYS_BITS) begin : g_upper
    logic syndrome_unused;
    assign syndrome_unused = ^{cmp.main_syndrome[MAX_PHYS_BITS-1:WIDTH+2],
                               cmp.spare_syndrome[MAX_PHYS_BITS-1:WIDTH+2]};
  end
  // verilator lint_on UNUSEDSIGNAL

endmodule
