// Cover points of tmb_node: breakpoints on remapped rows, ECC commands and their refusals.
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
    input logic       [SLOTS-1:0][BREAKPOINTS-1:0]               compare_bp_pending,

    // Node controller
    input logic                                  command_decoded,
    input logic         [       OPCODE_BITS-1:0] opcode,
    input len_t                                  length,
    input logic         [             SLOTS-1:0] slot_mask,
    input word_t        [                   1:0] payload,
    input status_e                               decode_status,
    input array_state_e [             SLOTS-1:0] array_state,
    input logic         [             SLOTS-1:0] run_ecc_view,
    input logic                                  ecc_alarm,
    input logic                                  ecc_uncorrectable,
    input logic         [ECC_LOG_COUNT_BITS-1:0] ecc_entries_returned,
    input logic                                  ecc_snapshot_valid
);

  function automatic logic [SLOTS-1:0] ecc_slot_mask();
    logic [SLOTS-1:0] mask;
    for (int s = 0; s < SLOTS; s++) begin
      mask[s] = SLOT_ECC[s];
    end
    return mask;
  endfunction

  localparam logic [SLOTS-1:0] ECC_SLOTS = ecc_slot_mask();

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

  // ECC COMMANDS
  logic set_ecc;
  logic clear_ecc;
  logic read_ecc;
  logic start;
  logic accepted;
  logic refused;
  logic plain_slot;  // the mask names an array without ECC
  logic [SLOTS-1:0] position_out_of_range;
  logic [SLOTS-1:0] ecc_running;
  // verilator lint_off UNUSEDSIGNAL
  // Only the fields that a refusal or cover names are read
  start_flags_t start_flags;
  ecc_settings_t ecc_settings;
  ecc_inject_t ecc_inject;
  ecc_read_t ecc_read;
  // verilator lint_on UNUSEDSIGNAL

  assign set_ecc = command_decoded && opcode == OP_SET_ECC;
  assign clear_ecc = command_decoded && opcode == OP_CLEAR_ECC;
  assign read_ecc = command_decoded && opcode == OP_READ_ECC;
  assign start = command_decoded && opcode == OP_START;
  assign accepted = decode_status == ST_OK;
  assign refused = decode_status == ST_PARAM_ERROR;
  assign plain_slot = (slot_mask & ~ECC_SLOTS) != '0;
  assign start_flags = start_flags_t'(payload[0]);
  assign ecc_settings = ecc_settings_t'(payload[0]);
  assign ecc_inject = ecc_inject_t'(payload[1]);
  assign ecc_read = ecc_read_t'(payload[0]);

  for (genvar slot = 0; slot < SLOTS; slot++) begin : g_ecc_slot
    assign position_out_of_range[slot] = slot_mask[slot] &&
        (32'(ecc_inject.column0) >= SLOT_WIDTH[slot] || 32'(ecc_inject.column1) >= SLOT_WIDTH[slot]);
    assign ecc_running[slot] = slot_mask[slot] && array_state[slot] == ARRAY_RUNNING;
  end

  cp_set_ecc_accepted :
  cover property (@(posedge clk) disable iff (rst) set_ecc && accepted);

  cp_set_ecc_during_run :
  cover property (@(posedge clk) disable iff (rst) set_ecc && accepted && ecc_running != '0);

  cp_clear_ecc_accepted :
  cover property (@(posedge clk) disable iff (rst) clear_ecc && accepted);

  cp_read_ecc_accepted :
  cover property (@(posedge clk) disable iff (rst) read_ecc && accepted);

  cp_read_ecc_acknowledge :
  cover property (@(posedge clk) disable iff (rst) read_ecc && accepted && ecc_read.acknowledge_valid);

  cp_read_ecc_full_log :
  cover property (@(posedge clk) disable iff (rst)
      ecc_snapshot_valid && ecc_entries_returned == ECC_LOG_COUNT_BITS'(ECC_LOG_DEPTH));

  // Refusals, each with its cause present
  cp_set_ecc_plain_slot :
  cover property (@(posedge clk) disable iff (rst) set_ecc && refused && plain_slot);

  cp_set_ecc_length :
  cover property (@(posedge clk) disable iff (rst) set_ecc && refused && length != len_t'(2));

  cp_set_ecc_reserved :
  cover property (@(posedge clk) disable iff (rst) set_ecc && refused &&
      (ecc_settings.reserved != '0 || ecc_inject.reserved_high != '0 ||
      ecc_inject.reserved_mid != '0 || ecc_inject.reserved_low != '0));

  cp_set_ecc_mode :
  cover property (@(posedge clk) disable iff (rst) set_ecc && refused &&
      ecc_inject.mode == inject_mode_e'(2'd3));

  cp_set_ecc_position_valid :
  cover property (@(posedge clk) disable iff (rst) set_ecc && refused &&
      position_out_of_range != '0 && (ecc_inject.valid0 || ecc_inject.valid1));

  cp_set_ecc_position_not_valid :
  cover property (@(posedge clk) disable iff (rst) set_ecc && refused &&
      position_out_of_range != '0 && !ecc_inject.valid0 && !ecc_inject.valid1);

  cp_clear_ecc_plain_slot :
  cover property (@(posedge clk) disable iff (rst) clear_ecc && refused && plain_slot);

  cp_read_ecc_plain_slot :
  cover property (@(posedge clk) disable iff (rst) read_ecc && refused && plain_slot);

  cp_read_ecc_length :
  cover property (@(posedge clk) disable iff (rst) read_ecc && refused && length != len_t'(1));

  cp_read_ecc_reserved :
  cover property (@(posedge clk) disable iff (rst) read_ecc && refused &&
      (ecc_read.reserved_high != '0 || ecc_read.reserved_low != '0));

  cp_start_ecc_view_plain_slot :
  cover property (@(posedge clk) disable iff (rst) start && refused && start_flags.ecc_view &&
      plain_slot);

  cp_start_ecc_view_raw_view :
  cover property (@(posedge clk) disable iff (rst) start && refused && start_flags.ecc_view &&
      start_flags.raw_view);

  cp_start_ecc_view_accepted :
  cover property (@(posedge clk) disable iff (rst) start && accepted && start_flags.ecc_view);

  cp_run_ra_after_ecc_view :
  cover property (@(posedge clk) disable iff (rst) command_decoded && opcode == OP_RUN_RA &&
      decode_status == ST_STATE_ERROR && (slot_mask & run_ecc_view) != '0);

  // READ_STATUS SUMMARY BITS
  cp_read_status_ecc_alarm :
  cover property (@(posedge clk) disable iff (rst) command_decoded && opcode == OP_READ_STATUS &&
      ecc_alarm);

  cp_read_status_ecc_uncorrectable :
  cover property (@(posedge clk) disable iff (rst) command_decoded && opcode == OP_READ_STATUS &&
      ecc_uncorrectable);

  cp_read_status_ecc_view :
  cover property (@(posedge clk) disable iff (rst) command_decoded && opcode == OP_READ_STATUS &&
      run_ecc_view != '0);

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
    }),
    .command_decoded(ctrl.ctrl_state == ctrl.CTRL_DECODE),
    .opcode(ctrl.request_opcode),
    .length(ctrl.request_length),
    .slot_mask(ctrl.request_slots),
    .payload(ctrl.payload[1:0]),
    .decode_status(ctrl.decode_status),
    .array_state(ctrl.array_state),
    .run_ecc_view({
      ctrl.run_flags[3].ecc_view,
      ctrl.run_flags[2].ecc_view,
      ctrl.run_flags[1].ecc_view,
      ctrl.run_flags[0].ecc_view
    }),
    .ecc_alarm(ecc_ctrl.alarm),
    .ecc_uncorrectable(ecc_ctrl.uncorrectable_seen),
    .ecc_entries_returned(ecc_ctrl.entries_returned),
    .ecc_snapshot_valid(ecc_ctrl.snapshot_valid)
);
