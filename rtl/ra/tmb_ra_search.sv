// Redundancy analysis search of one node: six allocation orders over the table of each array.
module tmb_ra_search
  import tmb_pkg::*;
  import tmb_build_pkg::*;
  import tmb_ra_pkg::*;
(
    input logic clk,
    input logic rst,

    input  ra_summary_t [SLOTS-1:0] summary,
    input  logic        [SLOTS-1:0] intake_busy,  // fail records still on their way to summary
    input  logic        [SLOTS-1:0] clear,        // result back to not run
    input  logic        [SLOTS-1:0] run,          // RUN_RA on these arrays
    output logic                    busy,

    output ra_result_e [SLOTS-1:0]                          result,
    output repair_t    [SLOTS-1:0]                          repair,
    output logic       [SLOTS-1:0][RA_SPARE_COUNT_BITS-1:0] rows_used,
    output logic       [SLOTS-1:0][RA_SPARE_COUNT_BITS-1:0] cols_used
);

  localparam int ORDERS = 6;
  localparam int ORDER_BITS = $clog2(ORDERS);
  localparam int MAPPINGS = 4;  // spare row swap times spare column swap
  localparam int MAPPING_BITS = $clog2(MAPPINGS);

  // Spare type of each allocation step, bit i set for a column: RRCC, RCRC, RCCR, CRRC, CRCR, CCRR
  localparam logic [ORDERS-1:0][3:0] ORDER_TYPES = {
    4'b0011, 4'b0101, 4'b1001, 4'b0110, 4'b1010, 4'b1100
  };

  // Candidate pipeline stages, named by the step each one feeds
  localparam int STAGE_ROW0 = 0;
  localparam int STAGE_ROW1 = 1;
  localparam int STAGE_COL0 = 2;
  localparam int STAGE_COL1 = 3;
  localparam int STAGE_CHECK = 4;
  localparam int STAGES = 5;

  typedef enum logic [2:0] {
    SEARCH_IDLE   = 3'd0,
    SEARCH_WALK   = 3'd1,
    SEARCH_ISSUE  = 3'd2,
    SEARCH_DRAIN  = 3'd3,
    SEARCH_RESULT = 3'd4
  } search_state_e;

  typedef struct packed {
    logic                           dead;
    logic [RA_STEP_BITS-1:0]        step;       // allocations made by the order
    logic [RA_SPARE_COUNT_BITS-1:0] row_count;
    logic [RA_SPARE_COUNT_BITS-1:0] col_count;
    ra_row_t [RA_SPARES-1:0]        rows;
    ra_col_t [RA_SPARES-1:0]        cols;
  } walker_t;

  typedef struct packed {
    logic                           ok;
    logic                           col_swap;
    logic [RA_SPARE_COUNT_BITS-1:0] col_count;
    ra_row_t [RA_SPARES-1:0]        rows;
    ra_col_t [RA_SPARES-1:0]        cols;
  } candidate_t;

  search_state_e state;
  logic [SLOTS-1:0] pending;
  logic [SLOT_BITS-1:0] slot;
  logic [RA_ENTRY_BITS-1:0] entry;
  logic [MAPPING_BITS-1:0] mapping;
  logic [ORDER_BITS-1:0] order;
  // verilator lint_off UNUSEDSIGNAL
  // Must lines and the overflow flag are read from the intake when the walk is loaded
  ra_summary_t work;
  // verilator lint_on UNUSEDSIGNAL
  walker_t [ORDERS-1:0] walker;

  assign busy = state != SEARCH_IDLE || pending != '0;

  // NEXT ARRAY
  logic [SLOT_BITS-1:0] next_slot;

  always_comb begin
    next_slot = '0;
    for (int s = SLOTS - 1; s >= 0; s--) begin
      if (pending[s]) next_slot = SLOT_BITS'(s);
    end
  end

  // ORDER WALK
  walker_t [ORDERS-1:0] walker_start;
  walker_t [ORDERS-1:0] walker_step;
  ra_summary_t loaded;
  ra_cell_t entry_cell;

  assign loaded = summary[next_slot];
  assign entry_cell = work.cells[entry];

  for (genvar w = 0; w < ORDERS; w++) begin : g_walker
    logic covered;
    logic take_col;

    always_comb begin
      walker_start[w] = '0;
      walker_start[w].dead = loaded.overflow;
      walker_start[w].rows[0] = loaded.must_rows[0];
      walker_start[w].rows[1] = loaded.must_rows[1];
      walker_start[w].cols[0] = loaded.must_cols[0];
      walker_start[w].cols[1] = loaded.must_cols[1];
      walker_start[w].row_count = RA_SPARE_COUNT_BITS'(loaded.must_rows[0].valid) +
          RA_SPARE_COUNT_BITS'(loaded.must_rows[1].valid);
      walker_start[w].col_count = RA_SPARE_COUNT_BITS'(loaded.must_cols[0].valid) +
          RA_SPARE_COUNT_BITS'(loaded.must_cols[1].valid);
    end

    assign covered = (walker[w].rows[0].valid && walker[w].rows[0].row == entry_cell.row) ||
        (walker[w].rows[1].valid && walker[w].rows[1].row == entry_cell.row) ||
        (walker[w].cols[0].valid && walker[w].cols[0].col == entry_cell.col) ||
        (walker[w].cols[1].valid && walker[w].cols[1].col == entry_cell.col);
    assign take_col = ORDER_TYPES[w][walker[w].step[1:0]];

    always_comb begin
      walker_step[w] = walker[w];
      if (entry_cell.valid && !covered && !walker[w].dead) begin
        walker_step[w].step = walker[w].step + 1'b1;
        if (walker[w].step == RA_STEP_BITS'(2 * RA_SPARES)) begin
          walker_step[w].dead = 1'b1;
        end else if (take_col) begin
          if (walker[w].col_count == RA_SPARE_COUNT_BITS'(RA_SPARES)) walker_step[w].dead = 1'b1;
          else begin
            walker_step[w].cols[walker[w].col_count[0]] = '{valid: 1'b1, col: entry_cell.col};
            walker_step[w].col_count = walker[w].col_count + 1'b1;
          end
        end else begin
          if (walker[w].row_count == RA_SPARE_COUNT_BITS'(RA_SPARES)) walker_step[w].dead = 1'b1;
          else begin
            walker_step[w].rows[walker[w].row_count[0]] = '{valid: 1'b1, row: entry_cell.row};
            walker_step[w].row_count = walker[w].row_count + 1'b1;
          end
        end
      end
    end
  end

  // CANDIDATE PIPELINE
  // Each order's lines are tried on both spare rows and both spare columns, because a failing
  // spare may be usable in one position and not in the other. A used spare row with failing data
  // columns first takes spare columns for them, and a used spare column failing on main rows then
  // takes spare rows for those, each while spares are left. Candidates enter one per clock in
  // order and mapping order, and the first with the fewest spares is kept.
  function automatic logic row_in(ra_row_t [RA_SPARES-1:0] rows, logic [ROW_BITS-1:0] row);
    return (rows[0].valid && rows[0].row == row) || (rows[1].valid && rows[1].row == row);
  endfunction

  function automatic logic col_in(ra_col_t [RA_SPARES-1:0] cols, logic [COL_BITS-1:0] col);
    return (cols[0].valid && cols[0].col == col) || (cols[1].valid && cols[1].col == col);
  endfunction

  // Spare columns for the failing columns of one used spare row
  function automatic candidate_t place_spare_row(candidate_t candidate, logic dead,
                                                 ra_col_t [RA_SPARES-1:0] failing, logic used);
    candidate_t placed;
    placed = candidate;
    if (used) begin
      if (dead) placed.ok = 1'b0;
      for (int i = 0; i < RA_SPARES; i++) begin
        if (failing[i].valid && !col_in(placed.cols, failing[i].col)) begin
          if (placed.col_count == RA_SPARE_COUNT_BITS'(RA_SPARES)) placed.ok = 1'b0;
          else begin
            placed.cols[placed.col_count[0]] = '{valid: 1'b1, col: failing[i].col};
            placed.col_count = placed.col_count + 1'b1;
          end
        end
      end
    end
    return placed;
  endfunction

  // Spare rows for the failing main rows of one used spare column
  function automatic candidate_t place_spare_col(candidate_t candidate, ra_spare_col_t spare,
                                                 logic used);
    candidate_t placed;
    placed = candidate;
    if (used) begin
      if (spare.dead) placed.ok = 1'b0;
      for (int i = 0; i < RA_SPARES; i++) begin
        if (spare.rows[i].valid && !row_in(placed.rows, spare.rows[i].row)) begin
          if (!placed.rows[0].valid) placed.rows[0] = '{valid: 1'b1, row: spare.rows[i].row};
          else if (!placed.rows[1].valid) placed.rows[1] = '{valid: 1'b1, row: spare.rows[i].row};
          else placed.ok = 1'b0;
        end
      end
    end
    return placed;
  endfunction

  // Every used spare row against the final spare columns
  function automatic logic rows_usable(ra_row_t [RA_SPARES-1:0] rows, ra_col_t [RA_SPARES-1:0] cols,
                                       ra_spare_row_t [RA_SPARES-1:0] spares);
    logic usable;
    usable = 1'b1;
    for (int j = 0; j < RA_SPARES; j++) begin
      if (rows[j].valid) begin
        if (spares[j].dead) usable = 1'b0;
        for (int i = 0; i < RA_SPARES; i++) begin
          if (spares[j].cols[i].valid && !col_in(cols, spares[j].cols[i].col)) begin
            usable = 1'b0;
          end
        end
        for (int k = 0; k < RA_SPARES; k++) begin
          if (spares[j].spare_cols[k] && cols[k].valid) usable = 1'b0;
        end
      end
    end
    return usable;
  endfunction

  candidate_t issued;
  candidate_t row0_placed;
  candidate_t row1_placed;
  candidate_t col0_placed;
  candidate_t col1_placed;
  logic check_ok;
  logic [2:0] check_spares;

  candidate_t [STAGES-1:0] stage;
  logic [STAGES-1:0] stage_valid;
  logic checked_valid;
  logic checked_ok;
  ra_row_t [RA_SPARES-1:0] checked_rows;
  ra_col_t [RA_SPARES-1:0] checked_cols;
  logic [2:0] checked_spares;

  // Rows swapped at issue, columns after both spare rows have placed theirs
  always_comb begin
    issued = '0;
    issued.ok = !walker[0].dead;
    issued.col_swap = mapping[0];
    issued.col_count = walker[0].col_count;
    issued.rows[0] = walker[0].rows[mapping[1]];
    issued.rows[1] = walker[0].rows[!mapping[1]];
    issued.cols = walker[0].cols;
  end

  assign row0_placed = place_spare_row(
      stage[STAGE_ROW0],
      work.spare_rows[0].dead,
      work.spare_rows[0].cols,
      stage[STAGE_ROW0].rows[0].valid
  );

  always_comb begin
    candidate_t placed;
    placed = place_spare_row(
      stage[STAGE_ROW1],
      work.spare_rows[1].dead,
      work.spare_rows[1].cols,
      stage[STAGE_ROW1].rows[1].valid
    );
    row1_placed = placed;
    row1_placed.cols[0] = placed.cols[placed.col_swap];
    row1_placed.cols[1] = placed.cols[!placed.col_swap];
  end

  assign col0_placed = place_spare_col(
      stage[STAGE_COL0], work.spare_cols[0], stage[STAGE_COL0].cols[0].valid
  );
  assign col1_placed = place_spare_col(
      stage[STAGE_COL1], work.spare_cols[1], stage[STAGE_COL1].cols[1].valid
  );
  assign check_ok = stage[STAGE_CHECK].ok && rows_usable(
      stage[STAGE_CHECK].rows, stage[STAGE_CHECK].cols, work.spare_rows
  );

  assign check_spares = 3'(stage[STAGE_CHECK].rows[0].valid) +
      3'(stage[STAGE_CHECK].rows[1].valid) + 3'(stage[STAGE_CHECK].cols[0].valid) +
      3'(stage[STAGE_CHECK].cols[1].valid);

  always_ff @(posedge clk) begin
    if (rst) begin
      stage <= '0;
      stage_valid <= '0;
      checked_valid <= 1'b0;
      checked_ok <= 1'b0;
      checked_rows <= '0;
      checked_cols <= '0;
      checked_spares <= '0;
    end else begin
      stage_valid <= {stage_valid[STAGES-2:0], state == SEARCH_ISSUE};
      stage[STAGE_ROW0] <= issued;
      stage[STAGE_ROW1] <= row0_placed;
      stage[STAGE_COL0] <= row1_placed;
      stage[STAGE_COL1] <= col0_placed;
      stage[STAGE_CHECK] <= col1_placed;
      checked_valid <= stage_valid[STAGE_CHECK];
      checked_ok <= check_ok;
      checked_rows <= stage[STAGE_CHECK].rows;
      checked_cols <= stage[STAGE_CHECK].cols;
      checked_spares <= check_spares;
    end
  end

  // FEWEST SPARES
  // A later candidate replaces the best only with strictly fewer spares
  logic best_found;
  logic [2:0] best_spares;
  ra_row_t [RA_SPARES-1:0] best_rows;
  ra_col_t [RA_SPARES-1:0] best_cols;

  always_ff @(posedge clk) begin
    if (rst) begin
      best_found  <= 1'b0;
      best_spares <= '0;
      best_rows   <= '0;
      best_cols   <= '0;
    end else if (state == SEARCH_IDLE) begin
      best_found <= 1'b0;
    end else if (checked_valid && checked_ok && (!best_found || checked_spares < best_spares)) begin
      best_found  <= 1'b1;
      best_spares <= checked_spares;
      best_rows   <= checked_rows;
      best_cols   <= checked_cols;
    end
  end

  // SEQUENCE
  always_ff @(posedge clk) begin
    if (rst) begin
      state <= SEARCH_IDLE;
      pending <= '0;
      slot <= '0;
      entry <= '0;
      mapping <= '0;
      order <= '0;
      work <= '0;
      walker <= '0;
    end else begin
      pending <= (pending | run) & ~clear;
      unique case (state)
        // An array is loaded only once its intake holds no fail record, so a RUN_RA right after
        // DONE never misses the last fails of the run.
        SEARCH_IDLE: begin
          if (pending != '0 && !intake_busy[next_slot]) begin
            pending[next_slot] <= 1'b0;
            slot <= next_slot;
            entry <= '0;
            work <= loaded;
            walker <= walker_start;
            state <= SEARCH_WALK;
          end
        end

        SEARCH_WALK: begin
          walker  <= walker_step;
          entry   <= entry + 1'b1;
          mapping <= '0;
          order   <= '0;
          if (entry == RA_ENTRY_BITS'(RA_ENTRIES - 1)) state <= SEARCH_ISSUE;
        end

        // The next order moves to the front after its four mappings
        SEARCH_ISSUE: begin
          mapping <= mapping + 1'b1;
          if (mapping == MAPPING_BITS'(MAPPINGS - 1)) begin
            walker <= {walker_t'('0), walker[ORDERS-1:1]};
            order  <= order + 1'b1;
            if (order == ORDER_BITS'(ORDERS - 1)) state <= SEARCH_DRAIN;
          end
        end

        SEARCH_DRAIN: begin
          if (stage_valid == '0 && !checked_valid) state <= SEARCH_RESULT;
        end

        SEARCH_RESULT: begin
          state <= SEARCH_IDLE;
        end

        default: state <= SEARCH_IDLE;
      endcase
    end
  end

  // RESULTS
  for (genvar s = 0; s < SLOTS; s++) begin : g_result
    always_ff @(posedge clk) begin
      if (rst || clear[s]) begin
        result[s] <= RA_NOT_RUN;
        repair[s] <= '0;
        rows_used[s] <= '0;
        cols_used[s] <= '0;
      end else if (state == SEARCH_RESULT && slot == SLOT_BITS'(s)) begin
        if (!work.any_fail) begin
          result[s] <= RA_NO_FAILS;
          repair[s] <= '0;
          rows_used[s] <= '0;
          cols_used[s] <= '0;
        end else if (!best_found) begin
          result[s] <= RA_UNREPAIRABLE;
          repair[s] <= '0;
          rows_used[s] <= '0;
          cols_used[s] <= '0;
        end else begin
          result[s] <= RA_REPAIRED;
          repair[s] <= '{
              col1: '{valid: best_cols[1].valid, col: best_cols[1].col},
              col0: '{valid: best_cols[0].valid, col: best_cols[0].col},
              row1: '{valid: best_rows[1].valid, row: best_rows[1].row},
              row0: '{valid: best_rows[0].valid, row: best_rows[0].row}
          };
          rows_used[s] <= RA_SPARE_COUNT_BITS'(best_rows[0].valid) +
              RA_SPARE_COUNT_BITS'(best_rows[1].valid);
          cols_used[s] <= RA_SPARE_COUNT_BITS'(best_cols[0].valid) +
              RA_SPARE_COUNT_BITS'(best_cols[1].valid);
        end
      end
    end
  end

endmodule
