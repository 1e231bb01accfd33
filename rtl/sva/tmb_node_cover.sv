// Cover points of tmb_node: breakpoints on logical rows that a spare row replaces.
module tmb_node_cover
  import tmb_pkg::*;
  import tmb_build_pkg::*;
(
    input logic                                                  clk,
    input logic                                                  rst,
    input logic       [SLOTS-1:0]                                issue,
    input logic       [SLOTS-1:0][   ROW_BITS-1:0]               row,
    input logic       [SLOTS-1:0]                                raw_view,
    input logic       [SLOTS-1:0][BREAKPOINTS-1:0]               bp_valid,
    input logic       [SLOTS-1:0][BREAKPOINTS-1:0][ROW_BITS-1:0] bp_row,
    input logic       [SLOTS-1:0][BREAKPOINTS-1:0][ROW_BITS-1:0] bp_row_mask,
    input logic       [SLOTS-1:0][BREAKPOINTS-1:0]               bp_data,
    input spare_row_t [SLOTS-1:0]                                spare_row0,
    input spare_row_t [SLOTS-1:0]                                spare_row1,
    input logic       [SLOTS-1:0]                                compare_valid,
    input logic       [SLOTS-1:0]                                compare_spare_hit,
    input logic       [SLOTS-1:0][BREAKPOINTS-1:0]               compare_bp_pending
);

  logic [SLOTS-1:0] address_hit_remapped;
  logic [SLOTS-1:0] data_compare_remapped;

  // An address breakpoint fires at issue on a repaired-view row that a valid spare row replaces
  for (genvar slot = 0; slot < SLOTS; slot++) begin : g_slot
    logic [BREAKPOINTS-1:0] address_hit;
    logic remapped;

    for (genvar index = 0; index < BREAKPOINTS; index++) begin : g_bp
      assign address_hit[index] = bp_valid[slot][index] && !bp_data[slot][index] &&
          (((row[slot] ^ bp_row[slot][index]) & bp_row_mask[slot][index]) == '0);
    end

    assign remapped = (spare_row0[slot].valid && spare_row0[slot].row == row[slot]) ||
        (spare_row1[slot].valid && spare_row1[slot].row == row[slot]);
    assign address_hit_remapped[slot] = issue[slot] && !raw_view[slot] && remapped &&
        (address_hit != '0);
    assign data_compare_remapped[slot] = compare_valid[slot] && compare_spare_hit[slot] &&
        (compare_bp_pending[slot] != '0);
  end

  cp_address_bp_remapped_row :
  cover property (@(posedge clk) disable iff (rst) address_hit_remapped != '0);

  // A data breakpoint compares the read that the spare row served
  cp_data_bp_remapped_row :
  cover property (@(posedge clk) disable iff (rst) data_compare_remapped != '0);

endmodule

bind tmb_node tmb_node_cover cover_points (
    .clk(clk),
    .rst(rst),
    .issue({test[3].valid, test[2].valid, test[1].valid, test[0].valid}),
    .row({test[3].row, test[2].row, test[1].row, test[0].row}),
    .raw_view({test[3].raw_view, test[2].raw_view, test[1].raw_view, test[0].raw_view}),
    .bp_valid({
      seq_ctrl[3].bp_valid, seq_ctrl[2].bp_valid, seq_ctrl[1].bp_valid, seq_ctrl[0].bp_valid
    }),
    .bp_row({seq_ctrl[3].bp_row, seq_ctrl[2].bp_row, seq_ctrl[1].bp_row, seq_ctrl[0].bp_row}),
    .bp_row_mask({
      seq_ctrl[3].bp_row_mask,
      seq_ctrl[2].bp_row_mask,
      seq_ctrl[1].bp_row_mask,
      seq_ctrl[0].bp_row_mask
    }),
    .bp_data({seq_ctrl[3].bp_data, seq_ctrl[2].bp_data, seq_ctrl[1].bp_data, seq_ctrl[0].bp_data}),
    .spare_row0({
      wrap_ctrl[3].repair_active.row0,
      wrap_ctrl[2].repair_active.row0,
      wrap_ctrl[1].repair_active.row0,
      wrap_ctrl[0].repair_active.row0
    }),
    .spare_row1({
      wrap_ctrl[3].repair_active.row1,
      wrap_ctrl[2].repair_active.row1,
      wrap_ctrl[1].repair_active.row1,
      wrap_ctrl[0].repair_active.row1
    }),
    .compare_valid({cmp[3].valid, cmp[2].valid, cmp[1].valid, cmp[0].valid}),
    .compare_spare_hit({cmp[3].spare_hit, cmp[2].spare_hit, cmp[1].spare_hit, cmp[0].spare_hit}),
    .compare_bp_pending({
      cmp[3].bp_pending, cmp[2].bp_pending, cmp[1].bp_pending, cmp[0].bp_pending
    })
);
