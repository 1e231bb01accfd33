// Command checks of the node controller: status, acting slots and response shape.
module tmb_node_decode
  import tmb_pkg::*;
  import tmb_build_pkg::*;
#(
    parameter int NODE_ID = 0
) (
    // REQUEST
    input logic  [   OPCODE_BITS-1:0] opcode,
    input len_t                       length,
    input logic  [CMD_COUNT_BITS-1:0] received,   // payload words held
    input logic  [         SLOTS-1:0] slot_mask,
    input word_t [    MAX_ELEMENTS:0] payload,    // the words any check looks at

    // NODE STATE
    input array_state_e [SLOTS-1:0] array_state,
    input logic [SLOTS-1:0] run_open,  // the last operation is still to issue
    input logic configured,
    input logic [WEIGHT_BITS-1:0] budget,
    input logic [SLOTS-1:0][RECORD_COUNT_BITS-1:0] occupancy,
    input logic alg_rdw,
    input logic [SLOTS-1:0] raw_view,  // of the latest run
    input logic [SLOTS-1:0] ra_repaired,

    // VERDICT
    output status_e                       status,
    output logic    [          SLOTS-1:0] acted,
    output logic    [          SLOTS-1:0] refused,
    output logic    [SLOT_COUNT_BITS-1:0] acted_count,
    output logic                          flag_response,   // two-word flag and count payload
    output len_t                          response_length,

    // DERIVED FIELDS
    output logic [         SLOT_BITS-1:0] target_slot,
    output logic [ELEMENT_COUNT_BITS-1:0] config_count,
    output logic [       STRIDE_BITS-1:0] config_stride,
    output logic                          config_rdw,
    output logic                          config_operations,  // some element is not a pause
    output logic                          bp_index,
    output logic                          bp_data_enable,
    output logic                          bp_arm,
    output logic [         SLOT_BITS-1:0] bp_target_slot,
    output logic [          ROW_BITS-1:0] bp_target_row,
    output logic [          ROW_BITS-1:0] bp_target_mask,
    output logic [ RECORD_COUNT_BITS-1:0] fail_returned,
    output logic [ RECORD_COUNT_BITS-1:0] fail_left
);

  localparam int LANE_BITS = $clog2(RF_LANES);
  localparam int PER_LANE_BITS = $clog2(RF_ELEMENTS_PER_LANE);
  localparam op_kind_e OP_KIND_UNDEFINED = op_kind_e'(2'd3);
  localparam inject_mode_e INJECT_UNDEFINED = inject_mode_e'(2'd3);
  localparam int BANK_BITS = $clog2(RF_BANKS);

  // Payload lengths in words
  localparam len_t CONFIG_MIN_LENGTH = 1;
  localparam len_t START_LENGTH = 2;
  localparam len_t BP_LENGTH = 3;
  localparam len_t BP_DATA_LENGTH = 13;  // with the data pattern
  localparam len_t CLEAR_BP_LENGTH = 1;
  localparam len_t READ_FAIL_LENGTH = 1;
  localparam len_t REPAIR_LENGTH = 2;
  localparam len_t SCAN_CONFIG_LENGTH = 2;
  localparam len_t FLAG_LENGTH = 2;  // also the length of the repair words
  localparam len_t READ_RA_LENGTH = 3;
  localparam len_t SET_ECC_LENGTH = 2;
  localparam len_t CLEAR_ECC_LENGTH = 0;
  localparam len_t READ_ECC_LENGTH = 1;
  localparam int INJECT_WORD = 1;

  // BUILD CONSTANTS
  function automatic logic [SLOTS-1:0] two_port_slots();
    logic [SLOTS-1:0] slots;
    for (int s = 0; s < SLOTS; s++) begin
      slots[s] = SLOT_TWO_PORT[s];
    end
    return slots;
  endfunction

  function automatic logic [SLOTS-1:0] ecc_slots();
    logic [SLOTS-1:0] slots;
    for (int s = 0; s < SLOTS; s++) begin
      slots[s] = SLOT_ECC[s];
    end
    return slots;
  endfunction

  function automatic int min_addr_bits();
    int bits;
    bits = SLOT_ADDR_BITS[0];
    for (int s = 1; s < SLOTS; s++) begin
      if (SLOT_ADDR_BITS[s] < bits) bits = SLOT_ADDR_BITS[s];
    end
    return bits;
  endfunction

  function automatic logic [SLOT_BITS-1:0] bank_slot(int bank);
    logic [SLOT_BITS-1:0] slot;
    slot = '0;
    for (int s = SLOTS - 1; s >= 0; s--) begin
      if (SLOT_RF[s] && SLOT_RF_BANK[s] == bank) slot = SLOT_BITS'(s);
    end
    return slot;
  endfunction

  localparam logic [SLOTS-1:0] TWO_PORT_SLOTS = two_port_slots();
  localparam logic [SLOTS-1:0] ECC_SLOTS = ecc_slots();
  localparam int MIN_ADDR_BITS = min_addr_bits();

  // SLOT CLASSES
  logic [SLOTS-1:0] idle_or_done;
  logic [SLOTS-1:0] done;
  logic [SLOTS-1:0] stoppable;
  logic [SLOTS-1:0] stopped;
  logic [SLOTS-1:0] clearable;
  logic [SLOTS-1:0] started;
  logic [SLOTS-1:0] over_budget;
  logic [SLOTS-1:0][ROW_BITS:0] slot_depth;
  logic [SLOTS-1:0][COL_BITS:0] slot_width;

  for (genvar s = 0; s < SLOTS; s++) begin : g_slot
    localparam int WEIGHT = (SLOT_WIDTH[s] + 2) * (SLOT_TWO_PORT[s] ? 2 : 1);

    assign idle_or_done[s] = array_state[s] == ARRAY_IDLE || array_state[s] == ARRAY_DONE;
    assign done[s] = array_state[s] == ARRAY_DONE;
    assign stoppable[s] = run_open[s] &&
        (array_state[s] == ARRAY_WAITING || array_state[s] == ARRAY_RUNNING);
    assign stopped[s] = array_state[s] == ARRAY_STOPPED;
    assign clearable[s] = idle_or_done[s] || stopped[s];
    assign started[s] = !idle_or_done[s];
    assign over_budget[s] = 32'(budget) < WEIGHT;
    assign slot_depth[s] = (ROW_BITS + 1)'(SLOT_DEPTH[s]);
    assign slot_width[s] = (COL_BITS + 1)'(SLOT_WIDTH[s]);
  end

  // UNICAST SLOT
  always_comb begin
    target_slot = '0;
    for (int s = SLOTS - 1; s >= 0; s--) begin
      if (slot_mask[s]) target_slot = SLOT_BITS'(s);
    end
  end

  // CONFIG_ALG FIELDS
  alg_header_t header;
  logic [ELEMENT_COUNT_BITS-1:0] element_count;
  logic [MAX_ELEMENTS-1:0] element_used;
  logic [MAX_ELEMENTS-1:0] element_reserved;
  logic [MAX_ELEMENTS-1:0] element_rdw;
  logic [MAX_ELEMENTS-1:0] element_pause;
  logic config_bad;

  assign header = alg_header_t'(payload[0]);
  assign element_count = header.element_count;
  assign config_count = header.element_count;
  assign config_stride = header.stride_log2;

  for (genvar e = 0; e < MAX_ELEMENTS; e++) begin : g_element
    // verilator lint_off UNUSEDSIGNAL
    // The address order takes any value, so only the other fields are checked
    march_element_t element;
    // verilator lint_on UNUSEDSIGNAL
    logic [MAX_OPS-1:0] rdw_ops;
    logic [MAX_OPS-1:0] unknown_ops;

    assign element = march_element_t'(payload[e+1]);
    assign element_used[e] = ELEMENT_COUNT_BITS'(e) < element_count;
    assign element_reserved[e] = element.pause ? (payload[e+1][30:24] != '0) :
        (element.reserved != '0 || unknown_ops != '0);

    assign rdw_ops[0] = element.ops[0].kind == OP_KIND_RDW;
    assign unknown_ops[0] = element.ops[0].kind == OP_KIND_UNDEFINED;

    for (genvar j = 1; j < MAX_OPS; j++) begin : g_op
      assign rdw_ops[j] = (OP_INDEX_BITS'(j) <= element.last_op) &&
          (element.ops[j].kind == OP_KIND_RDW);
      assign unknown_ops[j] = (OP_INDEX_BITS'(j) <= element.last_op) &&
          (element.ops[j].kind == OP_KIND_UNDEFINED);
    end

    assign element_rdw[e]   = !element.pause && (rdw_ops != '0);
    assign element_pause[e] = element.pause;
  end

  assign config_rdw = (element_used & element_rdw) != '0;
  assign config_operations = (element_used & ~element_pause) != '0;
  assign config_bad = element_count == '0 || element_count > ELEMENT_COUNT_BITS'(MAX_ELEMENTS) ||
      length != len_t'(element_count) + 1'b1 || header.reserved_low != '0 ||
      header.reserved_high != '0 || 32'(header.stride_log2) >= MIN_ADDR_BITS ||
      (element_used & element_reserved) != '0;

  // START FIELDS
  // verilator lint_off UNUSEDSIGNAL
  // The mode bits take any value
  start_flags_t start_flags;
  // verilator lint_on UNUSEDSIGNAL
  logic start_bad;

  assign start_flags = start_flags_t'(payload[0]);
  assign start_bad = length != START_LENGTH || !configured || start_flags.reserved != '0 ||
      start_flags.background > BG_WORD || (alg_rdw && (slot_mask & ~TWO_PORT_SLOTS) != '0) ||
      (start_flags.ecc_view && (start_flags.raw_view || (slot_mask & ~ECC_SLOTS) != '0));

  // SET_BP FIELDS
  bp_control_t bp_control;
  bp_vector_t bp_vector;
  logic [VREG_BITS-1:0] vector_register;
  logic [VECTOR_ELEMENT_BITS-1:0] vector_element;
  logic vector_bank;
  logic [ROW_BITS:0] bp_depth;
  logic bp_bad;

  assign bp_control = bp_control_t'(payload[0]);
  assign bp_vector = bp_vector_t'(payload[1]);
  assign vector_register = bp_vector.vreg;
  assign vector_element = bp_vector.element;
  assign vector_bank = vector_register[0];
  assign bp_index = bp_control.index;
  assign bp_data_enable = bp_control.data_enable;

  always_comb begin
    if (bp_control.vector_form) begin
      bp_target_slot = vector_bank ? bank_slot(1) : bank_slot(0);
      bp_target_row = ROW_BITS'({
        vector_register[VREG_BITS-1:BANK_BITS], vector_element[PER_LANE_BITS+LANE_BITS-1:LANE_BITS]
      });
      bp_target_mask = '1;
      bp_arm = vector_element[LANE_BITS-1:0] == LANE_BITS'(NODE_ID);
    end else begin
      bp_target_slot = bp_control.slot;
      bp_target_row = payload[1][ROW_BITS-1:0];
      bp_target_mask = payload[2][ROW_BITS-1:0];
      bp_arm = 1'b1;
    end
  end

  assign bp_depth = slot_depth[bp_target_slot];
  assign bp_bad = length != (bp_control.data_enable ? BP_DATA_LENGTH : BP_LENGTH) ||
      bp_control.reserved != '0 || bp_control.reserved_low != '0 ||
      (bp_control.vector_form ? (bp_vector.reserved_high != '0 || bp_vector.reserved_low != '0 ||
      payload[2] != '0 || 32'(vector_element) >= RF_ELEMENTS) :
      (payload[1][WORD_BITS-1:ROW_BITS] != '0 || payload[2][WORD_BITS-1:ROW_BITS] != '0)) ||
      (ROW_BITS + 1)'(bp_target_row) >= bp_depth;

  // READ_FAIL FIELDS
  fail_read_t fail_read;
  logic [RECORD_COUNT_BITS-1:0] fail_occupancy;
  logic [RECORD_COUNT_BITS-1:0] fail_ack;
  logic [RECORD_COUNT_BITS-1:0] fail_max;

  assign fail_read = fail_read_t'(payload[0]);
  assign fail_occupancy = occupancy[target_slot];
  assign fail_ack = fail_read.acknowledge;
  assign fail_max = (fail_read.max_records == '0 ||
      fail_read.max_records > RECORD_COUNT_BITS'(MAX_RECORDS_PER_READ)) ?
      RECORD_COUNT_BITS'(MAX_RECORDS_PER_READ) : fail_read.max_records;
  assign fail_left = fail_occupancy - fail_ack;
  assign fail_returned = (fail_left < fail_max) ? fail_left : fail_max;

  // WRITE_REPAIR FIELDS
  repair_rows_word_t repair_rows;
  repair_cols_word_t repair_cols;
  logic repair_bad;
  logic [ROW_BITS:0] repair_depth;
  logic [COL_BITS:0] repair_width;

  assign repair_rows = repair_rows_word_t'(payload[0]);
  assign repair_cols = repair_cols_word_t'(payload[1]);
  assign repair_depth = slot_depth[target_slot];
  assign repair_width = slot_width[target_slot];
  // Rows and columns are checked whether their valid bits are set or not
  assign repair_bad = length < REPAIR_LENGTH || repair_rows.reserved_high != '0 ||
      repair_rows.reserved_low != '0 || repair_cols.reserved != '0 ||
      (ROW_BITS + 1)'(repair_rows.row1.row) >= repair_depth ||
      (ROW_BITS + 1)'(repair_rows.row0.row) >= repair_depth ||
      (COL_BITS + 1)'(repair_cols.col1.col) >= repair_width ||
      (COL_BITS + 1)'(repair_cols.col0.col) >= repair_width;

  // ECC COMMAND FIELDS
  // verilator lint_off UNUSEDSIGNAL
  // Only the reserved bits, mode and positions are checked
  ecc_settings_t ecc_settings;
  ecc_inject_t ecc_inject;
  ecc_read_t ecc_read;
  // verilator lint_on UNUSEDSIGNAL
  logic [SLOTS-1:0] inject_out_of_range;
  logic set_ecc_bad;
  logic clear_ecc_bad;
  logic read_ecc_bad;

  assign ecc_settings = ecc_settings_t'(payload[0]);
  assign ecc_inject = ecc_inject_t'(payload[INJECT_WORD]);
  assign ecc_read = ecc_read_t'(payload[0]);

  // Positions are checked whether their valid bits are set or not
  for (genvar s = 0; s < SLOTS; s++) begin : g_inject
    assign inject_out_of_range[s] = (COL_BITS + 1)'(ecc_inject.column0) >= slot_width[s] ||
        (COL_BITS + 1)'(ecc_inject.column1) >= slot_width[s];
  end

  assign set_ecc_bad = length != SET_ECC_LENGTH || (slot_mask & ~ECC_SLOTS) != '0 ||
      ecc_settings.reserved != '0 || ecc_inject.reserved_high != '0 ||
      ecc_inject.reserved_mid != '0 || ecc_inject.reserved_low != '0 ||
      ecc_inject.mode == INJECT_UNDEFINED ||
      (slot_mask & inject_out_of_range) != '0;
  assign clear_ecc_bad = length != CLEAR_ECC_LENGTH || (slot_mask & ~ECC_SLOTS) != '0;
  assign read_ecc_bad = length != READ_ECC_LENGTH || (slot_mask & ~ECC_SLOTS) != '0 ||
      ecc_read.reserved_high != '0 || ecc_read.reserved_low != '0;

  // SCAN_CONFIG FIELDS
  // verilator lint_off UNUSEDSIGNAL
  // Only the reserved bits and the capture count are checked
  scan_config_t scan_config;
  // verilator lint_on UNUSEDSIGNAL

  assign scan_config = scan_config_t'(payload[0]);

  // STATUS BY OPCODE
  // verilator lint_off UNUSEDSIGNAL
  // Only the multicast rule shapes a response here
  opcode_info_t info;
  // verilator lint_on UNUSEDSIGNAL

  assign info = opcode_info(opcode);

  // State is checked before parameters and parameters before the budget, and the first failure
  // decides the status.
  always_comb begin
    status = ST_OK;
    acted = '0;
    flag_response = 1'b0;
    response_length = '0;

    if (len_t'(received) != length) begin
      // Defensive only: the ingress delivers whole packets of the stated length
      status = ST_HEADER_ERROR;
      flag_response = info.multicast_ok;
    end else begin
      unique case (opcode)
        OP_NOP: begin
          flag_response = 1'b1;
        end

        OP_ECHO: begin
          response_length = length;
        end

        OP_CONFIG_ALG: begin
          flag_response = 1'b1;
          if (started != '0) status = ST_STATE_ERROR;
          else if (length < CONFIG_MIN_LENGTH || config_bad) status = ST_PARAM_ERROR;
        end

        OP_START: begin
          flag_response = 1'b1;
          if ((slot_mask & ~idle_or_done) != '0) status = ST_STATE_ERROR;
          else if (start_bad) status = ST_PARAM_ERROR;
          else if ((slot_mask & over_budget) != '0) status = ST_BUDGET_ERROR;
          else acted = slot_mask;
        end

        OP_STOP: begin
          flag_response = 1'b1;
          if ((slot_mask & ~stoppable) != '0) status = ST_STATE_ERROR;
          else acted = slot_mask;
        end

        OP_RESUME: begin
          flag_response = 1'b1;
          if ((slot_mask & ~stopped) != '0) status = ST_STATE_ERROR;
          else acted = slot_mask;
        end

        OP_CLEAR_STATUS: begin
          flag_response = 1'b1;
          if ((slot_mask & ~clearable) != '0) status = ST_STATE_ERROR;
          else acted = slot_mask;
        end

        OP_SET_BP: begin
          flag_response = 1'b1;
          if (bp_bad) status = ST_PARAM_ERROR;
        end

        OP_CLEAR_BP: begin
          flag_response = 1'b1;
          if (length != CLEAR_BP_LENGTH || payload[0][WORD_BITS-1:BREAKPOINTS] != '0)
            status = ST_PARAM_ERROR;
        end

        OP_READ_STATUS: begin
          response_length = len_t'(1 + SLOTS * STATUS_WORDS_PER_SLOT);
        end

        OP_READ_FAIL: begin
          if (length != READ_FAIL_LENGTH || fail_read.reserved != '0 || fail_ack > fail_occupancy) begin
            status = ST_PARAM_ERROR;
          end else response_length = len_t'(fail_returned) * len_t'(RECORD_WORDS) + 1'b1;
        end

        OP_READ_REPAIR: begin
          response_length = REPAIR_LENGTH;
        end

        OP_WRITE_REPAIR: begin
          if (!idle_or_done[target_slot]) status = ST_STATE_ERROR;
          else if (repair_bad) status = ST_PARAM_ERROR;
        end

        OP_SCAN_CONFIG: begin
          flag_response = 1'b1;
          if (length != SCAN_CONFIG_LENGTH || scan_config.reserved != '0 ||
              scan_config.capture_count == '0 ||
              payload[1][WORD_BITS-1:CHAINS_PER_NODE] != '0) begin
            status = ST_PARAM_ERROR;
          end
        end

        OP_SCAN_READ: begin
          response_length = len_t'(SCAN_REPORT_WORDS);
        end

        OP_RUN_RA: begin
          flag_response = 1'b1;
          if ((slot_mask & ~(done & raw_view)) != '0) status = ST_STATE_ERROR;
          else acted = slot_mask;
        end

        OP_READ_RA: begin
          response_length = READ_RA_LENGTH;
        end

        OP_APPLY_RA: begin
          flag_response = 1'b1;
          if ((slot_mask & ~(idle_or_done & ra_repaired)) != '0) status = ST_STATE_ERROR;
          else acted = slot_mask;
        end

        // Accepted in every array state
        OP_SET_ECC: begin
          flag_response = 1'b1;
          if (set_ecc_bad) status = ST_PARAM_ERROR;
          else acted = slot_mask;
        end

        OP_CLEAR_ECC: begin
          flag_response = 1'b1;
          if (clear_ecc_bad) status = ST_PARAM_ERROR;
          else acted = slot_mask;
        end

        // The entry count comes from the log's snapshot, so the controller sets the length
        OP_READ_ECC: begin
          if (read_ecc_bad) status = ST_PARAM_ERROR;
        end

        default: begin
          flag_response = info.multicast_ok;
          status = ST_NOT_SUPPORTED;
        end
      endcase
    end

    // The repair words in force are returned even when the write is refused
    if (flag_response || opcode == OP_WRITE_REPAIR) begin
      response_length = FLAG_LENGTH;
    end
  end

  assign refused = (status == ST_OK) ? '0 : slot_mask;
  assign acted_count = 3'($countones(acted));

endmodule
