// Redundancy analysis search of one node: six allocation orders over the table of each array.
module tmb_ra_search
  import tmb_pkg::*;
  import tmb_build_pkg::*;
  import tmb_ra_pkg::*;
(
    input logic clk,
    input logic rst,

    input  ra_summary_t [SLOTS-1:0] summary,
    input  logic        [SLOTS-1:0] clear,    // result back to not run
    input  logic        [SLOTS-1:0] run,      // RUN_RA on these arrays
    output logic                    busy,

    output ra_result_e [SLOTS-1:0]      result,
    output repair_t    [SLOTS-1:0]      repair,
    output logic       [SLOTS-1:0][1:0] rows_used,
    output logic       [SLOTS-1:0][1:0] cols_used
);

  localparam int ORDERS = 6;
  localparam int MAPPINGS = 4;  // spare row swap times spare column swap
  localparam int CANDIDATES = ORDERS * MAPPINGS;
  localparam int CANDIDATE_BITS = $clog2(CANDIDATES);

  // Spare type of each allocation step, bit i set for a column: RRCC, RCRC, RCCR, CRRC, CRCR, CCRR
  localparam logic [ORDERS-1:0][3:0] ORDER_TYPES = {
    4'b0011, 4'b0101, 4'b1001, 4'b0110, 4'b1010, 4'b1100
  };

  typedef enum logic [2:0] {
    SEARCH_IDLE   = 3'd0,
    SEARCH_WALK   = 3'd1,
    SEARCH_PLACE  = 3'd2,
    SEARCH_CHECK  = 3'd3,
    SEARCH_SELECT = 3'd4
  } search_state_e;

  typedef struct packed {
    logic                    dead;
    logic [2:0]              step;       // allocations made by the order
    logic [1:0]              row_count;
    logic [1:0]              col_count;
    ra_row_t [RA_SPARES-1:0] rows;
    ra_col_t [RA_SPARES-1:0] cols;
  } walker_t;

  search_state_e state;
  logic [SLOTS-1:0] pending;
  logic [SLOT_BITS-1:0] slot;
  logic [RA_ENTRY_BITS-1:0] entry;
  // verilator lint_off UNUSEDSIGNAL
  // Must lines and the overflow flag are read from the intake when the walk is loaded
  ra_summary_t work;
  // verilator lint_on UNUSEDSIGNAL
  walker_t [ORDERS-1:0] walker;
  logic [CANDIDATES-1:0] candidate_ok;
  logic [CANDIDATES-1:0][2:0] candidate_spares;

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
      walker_start[w].row_count = 2'(loaded.must_rows[0].valid) + 2'(loaded.must_rows[1].valid);
      walker_start[w].col_count = 2'(loaded.must_cols[0].valid) + 2'(loaded.must_cols[1].valid);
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
        if (walker[w].step == 3'd4) begin
          walker_step[w].dead = 1'b1;
        end else if (take_col) begin
          if (walker[w].col_count == 2'd2) walker_step[w].dead = 1'b1;
          else begin
            walker_step[w].cols[walker[w].col_count[0]] = '{valid: 1'b1, col: entry_cell.col};
            walker_step[w].col_count = walker[w].col_count + 1'b1;
          end
        end else begin
          if (walker[w].row_count == 2'd2) walker_step[w].dead = 1'b1;
          else begin
            walker_step[w].rows[walker[w].row_count[0]] = '{valid: 1'b1, row: entry_cell.row};
            walker_step[w].row_count = walker[w].row_count + 1'b1;
          end
        end
      end
    end
  end

  // SPARE HEALTH CHECK
  // Each order's lines are tried on both spare rows and both spare columns, because a failing
  // spare may be usable in one position and not in the other. A used spare row with failing data
  // columns first takes spare columns for them, and a used spare column failing on main rows then
  // takes spare rows for those, each while spares are left.
  ra_row_t [CANDIDATES-1:0][RA_SPARES-1:0] place_rows;
  ra_col_t [CANDIDATES-1:0][RA_SPARES-1:0] place_cols;
  logic [CANDIDATES-1:0] place_ok;
  ra_row_t [CANDIDATES-1:0][RA_SPARES-1:0] placed_rows;
  ra_col_t [CANDIDATES-1:0][RA_SPARES-1:0] placed_cols;
  logic [CANDIDATES-1:0] placed_ok;
  ra_row_t [CANDIDATES-1:0][RA_SPARES-1:0] candidate_rows;
  ra_col_t [CANDIDATES-1:0][RA_SPARES-1:0] candidate_cols;
  ra_row_t [CANDIDATES-1:0][RA_SPARES-1:0] checked_rows;
  logic [CANDIDATES-1:0] check_ok;

  function automatic logic row_in(ra_row_t [RA_SPARES-1:0] rows, logic [ROW_BITS-1:0] row);
    return (rows[0].valid && rows[0].row == row) || (rows[1].valid && rows[1].row == row);
  endfunction

  function automatic logic col_in(ra_col_t [RA_SPARES-1:0] cols, logic [COL_BITS-1:0] col);
    return (cols[0].valid && cols[0].col == col) || (cols[1].valid && cols[1].col == col);
  endfunction

  for (genvar c = 0; c < CANDIDATES; c++) begin : g_candidate
    localparam int W = c / MAPPINGS;
    localparam bit ROW_SWAP = 1'((c % MAPPINGS) / 2);
    localparam bit COL_SWAP = 1'(c % 2);

    // Spare columns for failing spare rows
    always_comb begin
      ra_col_t [RA_SPARES-1:0] cols;
      logic [1:0] count;

      placed_rows[c][0] = walker[W].rows[ROW_SWAP];
      placed_rows[c][1] = walker[W].rows[!ROW_SWAP];
      cols = walker[W].cols;
      count = walker[W].col_count;
      placed_ok[c] = !walker[W].dead;
      for (int j = 0; j < RA_SPARES; j++) begin
        if (placed_rows[c][j].valid) begin
          if (work.spare_rows[j].dead) placed_ok[c] = 1'b0;
          for (int i = 0; i < RA_SPARES; i++) begin
            if (work.spare_rows[j].cols[i].valid && !col_in(
                    cols, work.spare_rows[j].cols[i].col
                )) begin
              if (count == 2'd2) placed_ok[c] = 1'b0;
              else begin
                cols[count[0]] = '{valid: 1'b1, col: work.spare_rows[j].cols[i].col};
                count = count + 1'b1;
              end
            end
          end
        end
      end
      placed_cols[c][0] = cols[COL_SWAP];
      placed_cols[c][1] = cols[!COL_SWAP];
    end

    // Spare rows for failing spare columns, then the full check
    always_comb begin
      ra_row_t [RA_SPARES-1:0] rows;

      rows = place_rows[c];
      check_ok[c] = place_ok[c];
      for (int k = 0; k < RA_SPARES; k++) begin
        if (place_cols[c][k].valid) begin
          if (work.spare_cols[k].dead) check_ok[c] = 1'b0;
          for (int i = 0; i < RA_SPARES; i++) begin
            if (work.spare_cols[k].rows[i].valid && !row_in(
                    rows, work.spare_cols[k].rows[i].row
                )) begin
              if (!rows[0].valid) rows[0] = '{valid: 1'b1, row: work.spare_cols[k].rows[i].row};
              else if (!rows[1].valid)
                rows[1] = '{valid: 1'b1, row: work.spare_cols[k].rows[i].row};
              else check_ok[c] = 1'b0;
            end
          end
        end
      end

      for (int j = 0; j < RA_SPARES; j++) begin
        if (rows[j].valid) begin
          if (work.spare_rows[j].dead) check_ok[c] = 1'b0;
          for (int i = 0; i < RA_SPARES; i++) begin
            if (work.spare_rows[j].cols[i].valid && !col_in(
                    place_cols[c], work.spare_rows[j].cols[i].col
                )) begin
              check_ok[c] = 1'b0;
            end
          end
          for (int k = 0; k < RA_SPARES; k++) begin
            if (work.spare_rows[j].spare_cols[k] && place_cols[c][k].valid) check_ok[c] = 1'b0;
          end
        end
      end
      checked_rows[c] = rows;
    end
  end

  // FEWEST SPARES
  logic [CANDIDATE_BITS-1:0] best;
  logic best_found;
  logic [2:0] best_spares;

  always_comb begin
    best = '0;
    best_found = 1'b0;
    best_spares = '1;
    for (int c = 0; c < CANDIDATES; c++) begin
      if (candidate_ok[c] && (!best_found || candidate_spares[c] < best_spares)) begin
        best = CANDIDATE_BITS'(c);
        best_found = 1'b1;
        best_spares = candidate_spares[c];
      end
    end
  end

  // SEQUENCE
  always_ff @(posedge clk) begin
    if (rst) begin
      state <= SEARCH_IDLE;
      pending <= '0;
      slot <= '0;
      entry <= '0;
      work <= '0;
      walker <= '0;
      place_rows <= '0;
      place_cols <= '0;
      place_ok <= '0;
      candidate_ok <= '0;
      candidate_rows <= '0;
      candidate_cols <= '0;
      candidate_spares <= '0;
    end else begin
      pending <= (pending | run) & ~clear;
      unique case (state)
        SEARCH_IDLE: begin
          if (pending != '0) begin
            pending[next_slot] <= 1'b0;
            slot <= next_slot;
            entry <= '0;
            work <= loaded;
            walker <= walker_start;
            state <= SEARCH_WALK;
          end
        end

        SEARCH_WALK: begin
          walker <= walker_step;
          entry  <= entry + 1'b1;
          if (entry == RA_ENTRY_BITS'(RA_ENTRIES - 1)) state <= SEARCH_PLACE;
        end

        SEARCH_PLACE: begin
          place_rows <= placed_rows;
          place_cols <= placed_cols;
          place_ok <= placed_ok;
          state <= SEARCH_CHECK;
        end

        SEARCH_CHECK: begin
          candidate_ok   <= check_ok;
          candidate_rows <= checked_rows;
          candidate_cols <= place_cols;
          for (int c = 0; c < CANDIDATES; c++) begin
            candidate_spares[c] <= 3'(checked_rows[c][0].valid) + 3'(checked_rows[c][1].valid) +
                3'(place_cols[c][0].valid) + 3'(place_cols[c][1].valid);
          end
          state <= SEARCH_SELECT;
        end

        SEARCH_SELECT: begin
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
      end else if (state == SEARCH_SELECT && slot == SLOT_BITS'(s)) begin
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
              col1: '{valid: candidate_cols[best][1].valid, col: candidate_cols[best][1].col},
              col0: '{valid: candidate_cols[best][0].valid, col: candidate_cols[best][0].col},
              row1: '{valid: candidate_rows[best][1].valid, row: candidate_rows[best][1].row},
              row0: '{valid: candidate_rows[best][0].valid, row: candidate_rows[best][0].row}
          };
          rows_used[s] <= 2'(candidate_rows[best][0].valid) + 2'(candidate_rows[best][1].valid);
          cols_used[s] <= 2'(candidate_cols[best][0].valid) + 2'(candidate_cols[best][1].valid);
        end
      end
    end
  end

endmodule
