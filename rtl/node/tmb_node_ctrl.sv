// Node controller: runs the node's commands in arrival order and answers each with one response.
module tmb_node_ctrl
  import tmb_pkg::*;
  import tmb_build_pkg::*;
#(
    parameter int NODE_ID = 0
) (
    input logic clk,
    input logic rst,

    // COMMANDS AND RESPONSES
           tmb_stream_if.sink   cmd_in,
           tmb_stream_if.source rsp_out,
    output logic                scan_hold,

    // SCAN UNIT
    output logic                           scan_config_write,
    output logic  [  SCAN_LENGTH_BITS-1:0] scan_chain_length,
    output logic  [CAPTURE_COUNT_BITS-1:0] scan_capture_count,
    output logic                           scan_compare,
    output logic  [   CHAINS_PER_NODE-1:0] scan_compare_mask,
    input  word_t [ SCAN_REPORT_WORDS-1:0] scan_report,

    // POWER SIDEBAND
    input  logic [WEIGHT_BITS-1:0] budget,
    input  logic [      SLOTS-1:0] power_grant,
    output logic [      SLOTS-1:0] power_request,

    // ARRAY SLICES
    tmb_seq_ctrl_if.ctrl seq_ctrl[SLOTS],
    tmb_wrap_ctrl_if.ctrl wrap_ctrl[SLOTS],
    tmb_fail_ctrl_if.ctrl fail_ctrl,
    input logic [SLOTS-1:0] last_issue,  // the last operation of the run issues

    // SYNDROME LOG
    tmb_ecc_ctrl_if.ctrl ecc,

    // REDUNDANCY ANALYSIS
    output logic                   [SLOTS-1:0]                                      ra_run,
    input  logic                                                                    ra_busy,
    input  tmb_ra_pkg::ra_result_e [SLOTS-1:0]                                      ra_result,
    input  repair_t                [SLOTS-1:0]                                      ra_repair,
    input  logic                   [SLOTS-1:0][tmb_ra_pkg::RA_SPARE_COUNT_BITS-1:0] ra_rows_used,
    input  logic                   [SLOTS-1:0][tmb_ra_pkg::RA_SPARE_COUNT_BITS-1:0] ra_cols_used
);

  typedef enum logic [1:0] {
    CTRL_RECEIVE = 2'd0,
    CTRL_DECODE  = 2'd1,
    CTRL_EXECUTE = 2'd2,
    CTRL_RESPOND = 2'd3
  } ctrl_state_e;

  // Header words held
  localparam logic [1:0] HEADER_NONE = 2'd0;
  localparam logic [1:0] HEADER_ROUTE = 2'd1;
  localparam logic [1:0] HEADER_FULL = 2'(HEADER_WORDS);

  // Payload words past word 0
  localparam int ALG_ELEMENT_WORD = 1;
  localparam int START_BACKGROUND_WORD = 1;
  localparam int SCAN_MASK_WORD = 1;
  localparam int REPAIR_COLS_WORD = 1;
  localparam int ECC_INJECT_WORD = 1;
  localparam int BP_DATA_WORDS = (MAX_DATA_BITS + WORD_BITS - 1) / WORD_BITS;
  localparam int BP_VALUE_WORD = 3;
  localparam int BP_MASK_WORD = BP_VALUE_WORD + BP_DATA_WORDS;

  ctrl_state_e ctrl_state;
  logic response_done;

  // REQUEST CAPTURE
  logic accept;
  logic [1:0] header_count;
  logic [CMD_COUNT_BITS-1:0] received;
  logic [SLOTS-1:0] request_slots;
  logic [OPCODE_BITS-1:0] request_opcode;
  len_t request_length;
  seq_t request_seq;
  port_e request_port;
  epoch_t request_epoch;
  word_t [MAX_CMD_PAYLOAD-1:0] payload;
  logic request_complete;

  // verilator lint_off UNUSEDSIGNAL
  // Header fields already checked at the ingress are not kept
  route_t flit_route;
  command_t flit_command;
  // verilator lint_on UNUSEDSIGNAL

  assign flit_route = route_t'(cmd_in.flit.data);
  assign flit_command = command_t'(cmd_in.flit.data);

  // A command waits while the search runs, so READ_RA and APPLY_RA after RUN_RA see its result
  assign cmd_in.ready = !rst && ctrl_state == CTRL_RECEIVE && !ra_busy && ra_run == '0;
  assign accept = cmd_in.valid && cmd_in.ready;

  // A packet without its command word has no sequence number to answer, so it is dropped
  assign request_complete = accept && cmd_in.flit.last && !cmd_in.flit.first && header_count != HEADER_NONE;

  always_ff @(posedge clk) begin
    if (rst) begin
      header_count <= '0;
      received <= '0;
      request_slots <= '0;
      request_opcode <= '0;
      request_length <= '0;
      request_seq <= '0;
      request_port <= PORT_PARALLEL;
      request_epoch <= '0;
    end else if (accept) begin
      if (cmd_in.flit.first) begin
        header_count <= cmd_in.flit.last ? HEADER_NONE : HEADER_ROUTE;
        received <= '0;
        request_slots <= flit_route.slot_mask;
        request_port <= cmd_in.flit.port;
        request_epoch <= cmd_in.flit.epoch;
      end else if (header_count == HEADER_ROUTE) begin
        header_count <= cmd_in.flit.last ? HEADER_NONE : HEADER_FULL;
        request_opcode <= flit_command.opcode;
        request_length <= flit_command.length;
        request_seq <= flit_command.seq;
      end else if (header_count == HEADER_FULL) begin
        if (cmd_in.flit.last) header_count <= HEADER_NONE;
        if (received <= CMD_COUNT_BITS'(MAX_CMD_PAYLOAD)) received <= received + 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      payload <= '0;
    end else if (accept && !cmd_in.flit.first && header_count == HEADER_FULL &&
                 received < CMD_COUNT_BITS'(MAX_CMD_PAYLOAD)) begin
      payload[received[CMD_INDEX_BITS-1:0]] <= cmd_in.flit.data;
    end
  end

  // SCAN HOLD
  // The hold also covers the cycle the command word arrives, so a scan packet right behind
  // a payload-free scan command can never be delivered first.
  logic hold_active;
  logic hold_arriving;

  // verilator lint_off UNUSEDSIGNAL
  // Only the scan class matters before the command is decoded
  opcode_info_t arriving_info;
  // verilator lint_on UNUSEDSIGNAL

  assign arriving_info = opcode_info(flit_command.opcode);
  assign hold_arriving = ctrl_state == CTRL_RECEIVE && cmd_in.valid && !cmd_in.flit.first &&
      header_count == HEADER_ROUTE && arriving_info.scan_class;
  assign scan_hold = hold_active || hold_arriving;

  always_ff @(posedge clk) begin
    if (rst) begin
      hold_active <= 1'b0;
    end else if (accept && hold_arriving) begin
      hold_active <= 1'b1;
    end else if (response_done) begin
      hold_active <= 1'b0;
    end
  end

  // SEQUENCE
  always_ff @(posedge clk) begin
    if (rst) begin
      ctrl_state <= CTRL_RECEIVE;
    end else begin
      unique case (ctrl_state)
        CTRL_RECEIVE: if (request_complete) ctrl_state <= CTRL_DECODE;
        CTRL_DECODE:  ctrl_state <= CTRL_EXECUTE;
        CTRL_EXECUTE: ctrl_state <= CTRL_RESPOND;
        CTRL_RESPOND: if (response_done) ctrl_state <= CTRL_RECEIVE;
        default:      ctrl_state <= CTRL_RECEIVE;
      endcase
    end
  end

  // NODE STATE
  march_element_t [MAX_ELEMENTS-1:0] elements;
  logic [ELEMENT_COUNT_BITS-1:0] element_count;
  logic [STRIDE_BITS-1:0] stride_log2;
  logic configured;
  logic alg_rdw;
  logic alg_operations;  // some element is not a pause

  start_flags_t [SLOTS-1:0] run_flags;
  word_t [SLOTS-1:0] run_background;

  logic [BREAKPOINTS-1:0] bp_armed;
  logic [BREAKPOINTS-1:0][SLOT_BITS-1:0] bp_slot;
  logic [BREAKPOINTS-1:0][ROW_BITS-1:0] bp_row;
  logic [BREAKPOINTS-1:0][ROW_BITS-1:0] bp_row_mask;
  logic [BREAKPOINTS-1:0] bp_data_enable;
  logic [BREAKPOINTS-1:0][MAX_DATA_BITS-1:0] bp_data_value;
  logic [BREAKPOINTS-1:0][MAX_DATA_BITS-1:0] bp_data_mask;

  array_state_e [SLOTS-1:0] array_state;
  repair_t [SLOTS-1:0] repair_active;
  logic [SLOTS-1:0] seq_power_request;
  logic [SLOTS-1:0] raw_view;
  logic [SLOTS-1:0] ra_repaired;
  logic [SLOTS-1:0] last_issued;  // since START
  logic [SLOTS-1:0] run_open;  // the last operation is still to issue

  for (genvar s = 0; s < SLOTS; s++) begin : g_state
    assign array_state[s] = seq_ctrl[s].state;
    assign repair_active[s] = wrap_ctrl[s].repair_active;
    assign seq_power_request[s] = seq_ctrl[s].power_request;
    assign raw_view[s] = run_flags[s].raw_view;
    assign ra_repaired[s] = ra_result[s] == tmb_ra_pkg::RA_REPAIRED;
  end

  assign power_request = seq_power_request;

  // verilator lint_off UNUSEDSIGNAL
  // The failed flag of READ_STATUS comes from the failing-read counter, which also sees fails
  // of runs without stop on fail
  logic [SLOTS-1:0] seq_fail_seen;
  // verilator lint_on UNUSEDSIGNAL

  for (genvar s = 0; s < SLOTS; s++) begin : g_fail_seen
    assign seq_fail_seen[s] = seq_ctrl[s].fail_seen;
  end

  // DECODE
  status_e decode_status;
  logic [SLOTS-1:0] decode_acted;
  logic [SLOTS-1:0] decode_refused;
  logic [SLOT_COUNT_BITS-1:0] decode_acted_count;
  logic decode_flag_response;
  len_t decode_response_length;
  logic [SLOT_BITS-1:0] decode_target_slot;
  logic [ELEMENT_COUNT_BITS-1:0] decode_config_count;
  logic [STRIDE_BITS-1:0] decode_config_stride;
  logic decode_config_rdw;
  logic decode_config_operations;
  logic decode_bp_index;
  logic decode_bp_data_enable;
  logic decode_bp_arm;
  logic [SLOT_BITS-1:0] decode_bp_slot;
  logic [ROW_BITS-1:0] decode_bp_row;
  logic [ROW_BITS-1:0] decode_bp_mask;
  logic [RECORD_COUNT_BITS-1:0] decode_fail_returned;
  logic [RECORD_COUNT_BITS-1:0] decode_fail_left;

  tmb_node_decode #(
      .NODE_ID(NODE_ID)
  ) decode (
      .opcode           (request_opcode),
      .length           (request_length),
      .received         (received),
      .slot_mask        (request_slots),
      .payload          (payload[MAX_ELEMENTS:0]),
      .array_state      (array_state),
      .run_open         (run_open),
      .configured       (configured),
      .budget           (budget),
      .occupancy        (fail_ctrl.occupancy),
      .alg_rdw          (alg_rdw),
      .raw_view         (raw_view),
      .ra_repaired      (ra_repaired),
      .status           (decode_status),
      .acted            (decode_acted),
      .refused          (decode_refused),
      .acted_count      (decode_acted_count),
      .flag_response    (decode_flag_response),
      .response_length  (decode_response_length),
      .target_slot      (decode_target_slot),
      .config_count     (decode_config_count),
      .config_stride    (decode_config_stride),
      .config_rdw       (decode_config_rdw),
      .config_operations(decode_config_operations),
      .bp_index         (decode_bp_index),
      .bp_data_enable   (decode_bp_data_enable),
      .bp_arm           (decode_bp_arm),
      .bp_target_slot   (decode_bp_slot),
      .bp_target_row    (decode_bp_row),
      .bp_target_mask   (decode_bp_mask),
      .fail_returned    (decode_fail_returned),
      .fail_left        (decode_fail_left)
  );

  // VERDICT REGISTERS
  status_e verdict_status;
  logic [SLOTS-1:0] verdict_acted;
  logic [SLOTS-1:0] verdict_refused;
  logic [SLOT_COUNT_BITS-1:0] verdict_acted_count;
  logic verdict_flag_response;
  len_t verdict_length;
  logic [SLOT_BITS-1:0] verdict_slot;
  logic [ELEMENT_COUNT_BITS-1:0] verdict_config_count;
  logic [STRIDE_BITS-1:0] verdict_config_stride;
  logic verdict_config_rdw;
  logic verdict_config_operations;
  logic verdict_bp_index;
  logic verdict_bp_data_enable;
  logic verdict_bp_arm;
  logic [SLOT_BITS-1:0] verdict_bp_slot;
  logic [ROW_BITS-1:0] verdict_bp_row;
  logic [ROW_BITS-1:0] verdict_bp_mask;
  logic [RECORD_COUNT_BITS-1:0] verdict_fail_returned;
  logic [RECORD_COUNT_BITS-1:0] verdict_fail_left;
  logic [FAIL_COUNTER_BITS-1:0] verdict_dropped;

  always_ff @(posedge clk) begin
    if (rst) begin
      verdict_status <= ST_OK;
      verdict_acted <= '0;
      verdict_refused <= '0;
      verdict_acted_count <= '0;
      verdict_flag_response <= 1'b0;
      verdict_length <= '0;
      verdict_slot <= '0;
      verdict_config_count <= '0;
      verdict_config_stride <= '0;
      verdict_config_rdw <= 1'b0;
      verdict_config_operations <= 1'b0;
      verdict_bp_index <= 1'b0;
      verdict_bp_data_enable <= 1'b0;
      verdict_bp_arm <= 1'b0;
      verdict_bp_slot <= '0;
      verdict_bp_row <= '0;
      verdict_bp_mask <= '0;
      verdict_fail_returned <= '0;
      verdict_fail_left <= '0;
      verdict_dropped <= '0;
    end else if (ctrl_state == CTRL_DECODE) begin
      verdict_status <= decode_status;
      verdict_acted <= decode_acted;
      verdict_refused <= decode_refused;
      verdict_acted_count <= decode_acted_count;
      verdict_flag_response <= decode_flag_response;
      verdict_length <= decode_response_length;
      verdict_slot <= decode_target_slot;
      verdict_config_count <= decode_config_count;
      verdict_config_stride <= decode_config_stride;
      verdict_config_rdw <= decode_config_rdw;
      verdict_config_operations <= decode_config_operations;
      verdict_bp_index <= decode_bp_index;
      verdict_bp_data_enable <= decode_bp_data_enable;
      verdict_bp_arm <= decode_bp_arm;
      verdict_bp_slot <= decode_bp_slot;
      verdict_bp_row <= decode_bp_row;
      verdict_bp_mask <= decode_bp_mask;
      verdict_fail_returned <= decode_fail_returned;
      verdict_fail_left <= decode_fail_left;
      verdict_dropped <= fail_ctrl.dropped[decode_target_slot];
    end
  end

  // COMMAND FIELDS
  // verilator lint_off UNUSEDSIGNAL
  // Reserved bits are checked at the decode
  fail_read_t fail_read;
  scan_config_t scan_config;
  repair_rows_word_t repair_rows;
  repair_cols_word_t repair_cols;
  // verilator lint_on UNUSEDSIGNAL
  start_flags_t start_request;
  logic [RECORD_COUNT_BITS-1:0] fail_ack;

  assign fail_read = fail_read_t'(payload[0]);
  assign scan_config = scan_config_t'(payload[0]);
  assign repair_rows = repair_rows_word_t'(payload[0]);
  assign repair_cols = repair_cols_word_t'(payload[REPAIR_COLS_WORD]);
  assign start_request = start_flags_t'(payload[0]);
  assign fail_ack = fail_read.acknowledge;

  // RUN CONTROL PULSES
  // Pulses and run settings are taken from the decode itself, so the sequencers see them
  // together in the execute cycle.
  logic decode_ok;
  logic execute_ok;
  logic [SLOTS-1:0] start_pulse;
  logic [SLOTS-1:0] stop_pulse;
  logic [SLOTS-1:0] resume_pulse;
  logic [SLOTS-1:0] clear_pulse;
  logic [SLOTS-1:0] fail_clear_pulse;
  logic [SLOTS-1:0] repair_write_pulse;
  logic [SLOTS-1:0] apply_pulse;
  logic pop_pulse;
  logic [SLOTS-1:0] diagnosis;
  logic [SLOTS-1:0] stop_on_fail;

  assign decode_ok  = ctrl_state == CTRL_DECODE && decode_status == ST_OK;
  assign execute_ok = ctrl_state == CTRL_EXECUTE && verdict_status == ST_OK;

  always_ff @(posedge clk) begin
    if (rst) begin
      start_pulse <= '0;
      stop_pulse <= '0;
      resume_pulse <= '0;
      clear_pulse <= '0;
      fail_clear_pulse <= '0;
      repair_write_pulse <= '0;
      apply_pulse <= '0;
      ra_run <= '0;
      pop_pulse <= 1'b0;
    end else begin
      start_pulse <= '0;
      stop_pulse <= '0;
      resume_pulse <= '0;
      clear_pulse <= '0;
      fail_clear_pulse <= '0;
      repair_write_pulse <= '0;
      apply_pulse <= '0;
      ra_run <= '0;
      pop_pulse <= 1'b0;
      if (decode_ok) begin
        case (request_opcode)
          OP_START: begin
            start_pulse <= decode_acted;
            fail_clear_pulse <= decode_acted;
          end
          OP_STOP: stop_pulse <= decode_acted;
          OP_RESUME: resume_pulse <= decode_acted;
          OP_CLEAR_STATUS: begin
            clear_pulse <= decode_acted;
            fail_clear_pulse <= decode_acted;
          end
          OP_WRITE_REPAIR: repair_write_pulse[decode_target_slot] <= 1'b1;
          OP_READ_FAIL: pop_pulse <= fail_ack != '0;
          OP_RUN_RA: ra_run <= decode_acted;
          OP_APPLY_RA: apply_pulse <= decode_acted;
          default: ;
        endcase
      end
    end
  end

  // RUN END
  // The stop pulse reaches the sequencer the clock after the decode, so a last operation issued in
  // the decode clock already closes the run for a STOP. A run of pauses alone has none to issue.
  assign run_open = ~(last_issued | last_issue);

  always_ff @(posedge clk) begin
    if (rst) begin
      last_issued <= '0;
    end else begin
      for (int s = 0; s < SLOTS; s++) begin
        if (start_pulse[s]) begin
          last_issued[s] <= !alg_operations;
        end else if (last_issue[s]) begin
          last_issued[s] <= 1'b1;
        end
      end
    end
  end

  // RUN SETTINGS
  always_ff @(posedge clk) begin
    if (rst) begin
      run_flags <= '0;
      run_background <= '0;
      diagnosis <= '0;
      stop_on_fail <= '0;
    end else if (decode_ok && request_opcode == OP_START) begin
      for (int s = 0; s < SLOTS; s++) begin
        if (decode_acted[s]) begin
          run_flags[s] <= start_request;
          run_background[s] <= payload[START_BACKGROUND_WORD];
          diagnosis[s] <= start_request.diagnosis;
          stop_on_fail[s] <= start_request.stop_on_fail;
        end
      end
    end else if (decode_ok && request_opcode == OP_CLEAR_STATUS) begin
      for (int s = 0; s < SLOTS; s++) begin
        if (decode_acted[s]) begin
          run_flags[s] <= '0;
          run_background[s] <= '0;
          diagnosis[s] <= 1'b0;
          stop_on_fail[s] <= 1'b0;
        end
      end
    end
  end

  // MICROCODE STORE
  always_ff @(posedge clk) begin
    if (rst) begin
      elements <= '0;
      element_count <= '0;
      stride_log2 <= '0;
      configured <= 1'b0;
      alg_rdw <= 1'b0;
      alg_operations <= 1'b0;
    end else if (execute_ok && request_opcode == OP_CONFIG_ALG) begin
      for (int e = 0; e < MAX_ELEMENTS; e++) begin
        elements[e] <= (ELEMENT_COUNT_BITS'(e) < verdict_config_count) ?
            march_element_t'(payload[ALG_ELEMENT_WORD+e]) : '0;
      end
      element_count <= verdict_config_count;
      stride_log2 <= verdict_config_stride;
      configured <= 1'b1;
      alg_rdw <= verdict_config_rdw;
      alg_operations <= verdict_config_operations;
    end
  end

  // SCAN SETTINGS
  always_ff @(posedge clk) begin
    if (rst) begin
      scan_config_write <= 1'b0;
      scan_chain_length <= '0;
      scan_capture_count <= '0;
      scan_compare <= 1'b0;
      scan_compare_mask <= '0;
    end else begin
      scan_config_write <= execute_ok && request_opcode == OP_SCAN_CONFIG;
      if (execute_ok && request_opcode == OP_SCAN_CONFIG) begin
        scan_chain_length <= scan_config.chain_length;
        scan_capture_count <= scan_config.capture_count;
        scan_compare <= scan_config.compare;
        scan_compare_mask <= payload[SCAN_MASK_WORD][CHAINS_PER_NODE-1:0];
      end
    end
  end

  // BREAKPOINTS
  logic [MAX_DATA_BITS-1:0] bp_value_words;
  logic [MAX_DATA_BITS-1:0] bp_mask_words;

  assign bp_value_words = MAX_DATA_BITS'(payload[BP_VALUE_WORD+BP_DATA_WORDS-1:BP_VALUE_WORD]);
  assign bp_mask_words  = MAX_DATA_BITS'(payload[BP_MASK_WORD+BP_DATA_WORDS-1:BP_MASK_WORD]);

  always_ff @(posedge clk) begin
    if (rst) begin
      bp_armed <= '0;
      bp_slot <= '0;
      bp_row <= '0;
      bp_row_mask <= '0;
      bp_data_enable <= '0;
      bp_data_value <= '0;
      bp_data_mask <= '0;
    end else if (execute_ok && request_opcode == OP_SET_BP && verdict_bp_arm) begin
      bp_armed[verdict_bp_index] <= 1'b1;
      bp_slot[verdict_bp_index] <= verdict_bp_slot;
      bp_row[verdict_bp_index] <= verdict_bp_row;
      bp_row_mask[verdict_bp_index] <= verdict_bp_mask;
      bp_data_enable[verdict_bp_index] <= verdict_bp_data_enable;
      bp_data_value[verdict_bp_index] <= verdict_bp_data_enable ? bp_value_words : '0;
      bp_data_mask[verdict_bp_index] <= verdict_bp_data_enable ? bp_mask_words : '0;
    end else if (execute_ok && request_opcode == OP_CLEAR_BP) begin
      for (int i = 0; i < BREAKPOINTS; i++) begin
        if (payload[0][i]) bp_armed[i] <= 1'b0;
      end
    end
  end

  // SEQUENCER AND WRAPPER PORTS
  for (genvar s = 0; s < SLOTS; s++) begin : g_slot
    assign seq_ctrl[s].start = start_pulse[s];
    assign seq_ctrl[s].flags = run_flags[s];
    assign seq_ctrl[s].background_word = run_background[s];
    assign seq_ctrl[s].stop = stop_pulse[s];
    assign seq_ctrl[s].resume = resume_pulse[s];
    assign seq_ctrl[s].clear = clear_pulse[s];
    assign seq_ctrl[s].grant = power_grant[s];
    assign seq_ctrl[s].elements = elements;
    assign seq_ctrl[s].element_count = element_count;
    assign seq_ctrl[s].stride_log2 = stride_log2;

    for (genvar i = 0; i < BREAKPOINTS; i++) begin : g_bp
      assign seq_ctrl[s].bp_valid[i] = bp_armed[i] && bp_slot[i] == SLOT_BITS'(s);
    end

    assign seq_ctrl[s].bp_row = bp_row;
    assign seq_ctrl[s].bp_row_mask = bp_row_mask;
    assign seq_ctrl[s].bp_data = bp_data_enable;

    assign wrap_ctrl[s].repair_write = repair_write_pulse[s] || apply_pulse[s];
    assign wrap_ctrl[s].repair_value = apply_pulse[s] ? ra_repair[s] : '{
            col1: repair_cols.col1,
            col0: repair_cols.col0,
            row1: repair_rows.row1,
            row0: repair_rows.row0
        };
  end

  // FAIL CAPTURE PORT
  logic [RECORD_INDEX_BITS-1:0] read_record;
  logic [ RECORD_WORD_BITS-1:0] read_word;

  assign fail_ctrl.diagnosis = diagnosis;
  assign fail_ctrl.stop_on_fail = stop_on_fail;
  assign fail_ctrl.clear = fail_clear_pulse;
  assign fail_ctrl.bp_slot = bp_slot;
  assign fail_ctrl.bp_data_value = bp_data_value;
  assign fail_ctrl.bp_data_mask = bp_data_mask;
  assign fail_ctrl.read_slot = verdict_slot;
  assign fail_ctrl.read_record = read_record;
  assign fail_ctrl.read_word = read_word;
  assign fail_ctrl.pop = pop_pulse;
  assign fail_ctrl.pop_count = fail_ack;

  // SYNDROME LOG PORT
  // The log acts in the decode clock, as READ_STATUS takes its snapshot, so the pulses come
  // straight from the decode and not from the registered verdict.
  assign ecc.set = decode_ok && request_opcode == OP_SET_ECC;
  assign ecc.clear = decode_ok && request_opcode == OP_CLEAR_ECC;
  assign ecc.slots = request_slots;
  assign ecc.settings = ecc_settings_t'(payload[0]);
  assign ecc.inject = ecc_inject_t'(payload[ECC_INJECT_WORD]);
  assign ecc.read = decode_ok && request_opcode == OP_READ_ECC;
  assign ecc.read_slot = decode_target_slot;
  assign ecc.read_request = ecc_read_t'(payload[0]);

  // RESPONSE PAYLOAD
  stop_cause_e [SLOTS-1:0] stop_cause;
  logic [SLOTS-1:0][ELEMENT_BITS-1:0] stop_element;
  logic [SLOTS-1:0][OP_INDEX_BITS-1:0] stop_op;
  logic [SLOTS-1:0][ROW_BITS-1:0] stop_row;
  word_t [SLOTS-1:0] run_cycles;
  logic [RSP_INDEX_BITS-1:0] payload_index;
  word_t payload_word;

  for (genvar s = 0; s < SLOTS; s++) begin : g_stop
    assign stop_cause[s] = seq_ctrl[s].stop_cause;
    assign stop_element[s] = seq_ctrl[s].stop_element;
    assign stop_op[s] = seq_ctrl[s].stop_op;
    assign stop_row[s] = seq_ctrl[s].stop_row;
    assign run_cycles[s] = seq_ctrl[s].run_cycles;
  end

  tmb_node_readout #(
      .NODE_ID(NODE_ID)
  ) readout (
      .clk                   (clk),
      .rst                   (rst),
      .decode_cycle          (ctrl_state == CTRL_DECODE),
      .opcode                (request_opcode),
      .payload               (payload),
      .status                (verdict_status),
      .flag_response         (verdict_flag_response),
      .acted                 (verdict_acted),
      .refused               (verdict_refused),
      .acted_count           (verdict_acted_count),
      .slot                  (verdict_slot),
      .dropped               (verdict_dropped),
      .fail_left             (verdict_fail_left),
      .fail_returned         (verdict_fail_returned),
      .budget                (budget),
      .configured            (configured),
      .run_flags             (run_flags),
      .array_state           (array_state),
      .stop_cause            (stop_cause),
      .stop_element          (stop_element),
      .stop_op               (stop_op),
      .stop_row              (stop_row),
      .run_cycles            (run_cycles),
      .repair_active         (repair_active),
      .occupancy             (fail_ctrl.occupancy),
      .fail_reads            (fail_ctrl.fail_reads),
      .fail_rows             (fail_ctrl.fail_rows),
      .fail_cols             (fail_ctrl.fail_cols),
      .fail_dropped          (fail_ctrl.dropped),
      .scan_report           (scan_report),
      .ra_result             (ra_result),
      .ra_repair             (ra_repair),
      .ra_rows_used          (ra_rows_used),
      .ra_cols_used          (ra_cols_used),
      .ecc_alarm             (ecc.alarm),
      .ecc_uncorrectable_seen(ecc.uncorrectable_seen),
      .ecc_snapshot_valid    (ecc.snapshot_valid),
      .ecc_settings          (ecc.snapshot_settings),
      .ecc_corrected         (ecc.corrected),
      .ecc_uncorrectable     (ecc.uncorrectable),
      .ecc_not_logged        (ecc.not_logged),
      .ecc_next_number       (ecc.next_number),
      .ecc_inject            (ecc.snapshot_inject),
      .ecc_first_valid       (ecc.first_valid),
      .ecc_first_event       (ecc.first_event),
      .ecc_entries_left      (ecc.entries_left),
      .ecc_entries_returned  (ecc.entries_returned),
      .ecc_entries           (ecc.entries),
      .payload_index         (payload_index),
      .payload_word          (payload_word)
  );

  // RESPONSE
  // READ_ECC's length follows the log's entry count, which the snapshot gives in the execute clock
  // that starts the response.
  route_t   response_route;
  command_t response_command;
  len_t     response_length;

  assign response_length = (request_opcode == OP_READ_ECC && verdict_status == ST_OK) ?
      len_t'(ECC_READ_HEAD_WORDS) + len_t'(ecc.entries_returned) * len_t'(ECC_ENTRY_WORDS) :
      verdict_length;

  assign response_route = '{
          broadcast: 1'b0,
          dest: NODE_ID_BITS'(NODE_ID),
          node_mask: '0,
          slot_mask: request_slots,
          reserved: '0
      };
  assign response_command = '{
          opcode: request_opcode | RESPONSE_BIT,
          length: response_length,
          seq: request_seq,
          reserved: '0,
          status: verdict_status
      };

  tmb_node_response response (
      .clk          (clk),
      .rst          (rst),
      .start        (ctrl_state == CTRL_EXECUTE),
      .route        (response_route),
      .command      (response_command),
      .port         (request_port),
      .epoch        (request_epoch),
      .records      (request_opcode == OP_READ_FAIL && verdict_status == ST_OK),
      .done         (response_done),
      .payload_index(payload_index),
      .payload_word (payload_word),
      .read_record  (read_record),
      .read_word    (read_word),
      .read_data    (fail_ctrl.read_data),
      .rsp_out      (rsp_out)
  );

endmodule
