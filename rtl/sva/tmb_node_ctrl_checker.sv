// Command, response and run-control properties of the node controller.
module tmb_node_ctrl_checker
  import tmb_pkg::*;
  import tmb_build_pkg::*;
(
    input logic                                clk,
    input logic                                rst,
    input logic                                command_decoded,
    input logic         [   SEQ_BITS-1:0]      request_seq,
    input logic         [OPCODE_BITS-1:0]      request_opcode,
    input logic                                busy,                // a command is being executed
    input logic                                scan_hold,
    input logic                                rsp_valid,
    input logic                                rsp_ready,
    input flit_t                               rsp_flit,
    input array_state_e [      SLOTS-1:0]      array_state,
    input logic         [      SLOTS-1:0]      start_pulse,
    input logic         [      SLOTS-1:0]      stop_pulse,
    input logic         [      SLOTS-1:0]      resume_pulse,
    input logic         [      SLOTS-1:0]      clear_pulse,
    input logic         [      SLOTS-1:0]      repair_write_pulse,
    input logic                                config_write,
    input logic                                pop,
    input logic         [            3:0]      pop_count,
    input logic         [  SLOT_BITS-1:0]      read_slot,
    input logic         [      SLOTS-1:0][3:0] occupancy,
    input status_e                             decode_status,
    input logic         [      SLOTS-1:0]      request_slots,
    input logic         [      SLOTS-1:0]      run_raw_view,
    input logic         [      SLOTS-1:0]      run_ecc_view,
    input logic         [      SLOTS-1:0]      ra_run,
    input logic                                ecc_set,
    input logic                                ecc_clear,
    input logic                                ecc_read,
    input logic         [      SLOTS-1:0]      ecc_slots,
    input logic                                ecc_snapshot_valid
);

  function automatic logic [SLOTS-1:0] ecc_slot_mask();
    logic [SLOTS-1:0] mask;
    for (int s = 0; s < SLOTS; s++) begin
      mask[s] = SLOT_ECC[s];
    end
    return mask;
  endfunction

  localparam logic [SLOTS-1:0] ECC_SLOTS = ecc_slot_mask();
  localparam int WORD_COUNT_BITS = $clog2(HEADER_WORDS + MAX_RSP_PAYLOAD + 1);

  // RESPONSE ORDER MODEL
  // Sequence numbers of commands not yet answered, oldest first.
  logic [SEQ_BITS-1:0] pending_seq[4];
  logic [2:0] pending;
  logic response_start;
  logic response_end;
  logic [1:0] response_word;

  assign response_start = rsp_valid && rsp_ready && rsp_flit.first;
  assign response_end   = rsp_valid && rsp_ready && rsp_flit.last;

  always_ff @(posedge clk) begin
    if (rst) begin
      pending <= '0;
      response_word <= '0;
    end else begin
      logic [SEQ_BITS-1:0] next_seq[4];
      int count;
      next_seq = pending_seq;
      count = int'(pending);
      if (response_end && count != 0) begin
        for (int i = 0; i < 3; i++) next_seq[i] = next_seq[i+1];
        count--;
      end
      if (command_decoded && count < 4) begin
        next_seq[count] = request_seq;
        count++;
      end
      pending_seq <= next_seq;
      pending <= 3'(count);
      if (rsp_valid && rsp_ready) begin
        response_word <= rsp_flit.last ? 2'd0 : (response_word == 2'd2 ? 2'd2 : response_word + 1'b1);
      end
    end
  end

  // ONE RESPONSE PER COMMAND
  assert property (@(posedge clk) disable iff (rst) response_end |-> pending != '0 || command_decoded)
  else $error("node controller: response without a command");

  assert property (@(posedge clk) disable iff (rst) pending <= 3'd2)
  else $error("node controller: commands left unanswered");

  assert property (@(posedge clk) disable iff (rst)
      rsp_valid && rsp_ready && response_word == 2'd1 |-> rsp_flit.data[14:7] == pending_seq[0])
  else $error("node controller: response out of order");

  assert property (@(posedge clk) disable iff (rst)
      rsp_valid && rsp_ready |-> rsp_flit.first == (response_word == 2'd0))
  else $error("node controller: response framing broken");

  assert property (@(posedge clk) disable iff (rst)
      rsp_valid && rsp_ready && response_word == 2'd1 |-> rsp_flit.data[31])
  else $error("node controller: response bit missing");

  assert property (@(posedge clk) disable iff (rst) response_start |-> !rsp_flit.last)
  else $error("node controller: response shorter than its header");

  // RESPONSE LENGTH
  // Words of the response being sent, and its command word once it has passed
  logic [WORD_COUNT_BITS-1:0] response_words;
  command_t response_command;
  // verilator lint_off UNUSEDSIGNAL
  // Only the opcode, length and status are checked here
  command_t current_command;
  // verilator lint_on UNUSEDSIGNAL
  logic [WORD_COUNT_BITS-1:0] response_length;
  logic [OPCODE_BITS-1:0] response_opcode;

  assign current_command = (response_words == WORD_COUNT_BITS'(1)) ? command_t'(rsp_flit.data) :
      response_command;
  assign response_length = WORD_COUNT_BITS'(current_command.length);
  assign response_opcode = current_command.opcode & ~RESPONSE_BIT;

  always_ff @(posedge clk) begin
    if (rst) begin
      response_words   <= '0;
      response_command <= '0;
    end else if (rsp_valid && rsp_ready) begin
      response_words <= rsp_flit.last ? '0 : response_words + 1'b1;
      if (response_words == WORD_COUNT_BITS'(1)) response_command <= command_t'(rsp_flit.data);
    end
  end

  assert property (@(posedge clk) disable iff (rst)
      rsp_valid && rsp_ready && rsp_flit.last |-> response_words == response_length + 1'b1)
  else $error("node controller: response length differs from its command word");

  assert property (@(posedge clk) disable iff (rst)
      rsp_valid && rsp_ready && response_words == WORD_COUNT_BITS'(1) &&
      (response_opcode == OP_SET_ECC || response_opcode == OP_CLEAR_ECC) |->
      response_length == WORD_COUNT_BITS'(2))
  else $error("node controller: SET_ECC or CLEAR_ECC without its flag and count words");

  assert property (@(posedge clk) disable iff (rst)
      rsp_valid && rsp_ready && response_words == WORD_COUNT_BITS'(1) &&
      response_opcode == OP_READ_ECC && current_command.status != ST_OK |->
      response_length == '0)
  else $error("node controller: refused READ_ECC with a payload");

  // Word 0 of a READ_ECC response holds the entries returned (3:0) and left (7:4)
  assert property (@(posedge clk) disable iff (rst)
      rsp_valid && rsp_ready && response_words == WORD_COUNT_BITS'(HEADER_WORDS) &&
      response_opcode == OP_READ_ECC && response_command.status == ST_OK |->
      response_length == WORD_COUNT_BITS'(ECC_READ_HEAD_WORDS) +
      WORD_COUNT_BITS'(rsp_flit.data[3:0]) * WORD_COUNT_BITS'(ECC_ENTRY_WORDS) &&
      rsp_flit.data[3:0] <= 4'(ECC_LOG_DEPTH) && rsp_flit.data[3:0] <= rsp_flit.data[7:4])
  else $error("node controller: READ_ECC length differs from its entry count");

  // SYNDROME LOG COMMANDS
  // A refused ECC command never reaches the log, and an accepted one always does
  assert property (@(posedge clk) disable iff (rst) ecc_set |->
      command_decoded && request_opcode == OP_SET_ECC && decode_status == ST_OK)
  else $error("node controller: SET_ECC reached the log without being accepted");

  assert property (@(posedge clk) disable iff (rst) ecc_clear |->
      command_decoded && request_opcode == OP_CLEAR_ECC && decode_status == ST_OK)
  else $error("node controller: CLEAR_ECC reached the log without being accepted");

  assert property (@(posedge clk) disable iff (rst) ecc_read |->
      command_decoded && request_opcode == OP_READ_ECC && decode_status == ST_OK)
  else $error("node controller: READ_ECC reached the log without being accepted");

  assert property (@(posedge clk) disable iff (rst) command_decoded && decode_status == ST_OK |->
      ecc_set == (request_opcode == OP_SET_ECC) && ecc_clear == (request_opcode == OP_CLEAR_ECC) &&
      ecc_read == (request_opcode == OP_READ_ECC))
  else $error("node controller: accepted ECC command not passed to the log");

  assert property (@(posedge clk) disable iff (rst) ecc_set || ecc_clear |->
      ecc_slots != '0 && (ecc_slots & ~ECC_SLOTS) == '0 && ecc_slots == request_slots)
  else $error("node controller: ECC command on an array without ECC");

  assert property (@(posedge clk) disable iff (rst) ecc_read |-> $onehot(
      request_slots
  ) && (request_slots & ~ECC_SLOTS) == '0)
  else $error("node controller: READ_ECC of an array without ECC");

  // The response length is taken from the snapshot in the clock after the read
  assert property (@(posedge clk) disable iff (rst) ecc_read |=> ecc_snapshot_valid)
  else $error("node controller: no log snapshot after READ_ECC");

  assert property (@(posedge clk) disable iff (rst) ecc_snapshot_valid |-> $past(ecc_read))
  else $error("node controller: log snapshot without READ_ECC");

  // STREAM HANDSHAKE
  assert property (@(posedge clk) disable iff (rst) rsp_valid && !rsp_ready |=> rsp_valid && $stable(
      rsp_flit
  ))
  else $error("node controller: response word withdrawn");

  // SCAN HOLD
  assert property (@(posedge clk) disable iff (rst) busy && opcode_info(
      request_opcode
  ).scan_class |-> scan_hold)
  else $error("node controller: scan-class command without scan hold");

  // RUN CONTROL
  for (genvar s = 0; s < SLOTS; s++) begin : g_slot
    assert property (@(posedge clk) disable iff (rst)
        start_pulse[s] |-> array_state[s] == ARRAY_IDLE || array_state[s] == ARRAY_DONE)
    else $error("node controller: start of a busy array");

    assert property (@(posedge clk) disable iff (rst)
        resume_pulse[s] |-> array_state[s] == ARRAY_STOPPED)
    else $error("node controller: resume of an array that is not stopped");

    assert property (@(posedge clk) disable iff (rst) clear_pulse[s] |->
        array_state[s] == ARRAY_IDLE || array_state[s] == ARRAY_DONE || array_state[s] == ARRAY_STOPPED)
    else $error("node controller: clear of an active array");

    assert property (@(posedge clk) disable iff (rst) repair_write_pulse[s] |->
        array_state[s] == ARRAY_IDLE || array_state[s] == ARRAY_DONE)
    else $error("node controller: repair write to an active array");

    assert property (@(posedge clk) disable iff (rst) config_write |->
        array_state[s] == ARRAY_IDLE || array_state[s] == ARRAY_DONE)
    else $error("node controller: microcode changed under a started array");

    // A halt can reach the sequencer between the check and the pulse
    assert property (@(posedge clk) disable iff (rst) stop_pulse[s] |->
        array_state[s] == ARRAY_WAITING || array_state[s] == ARRAY_RUNNING ||
        array_state[s] == ARRAY_STOPPING)
    else $error("node controller: stop of an array that is not running");

    assert property (@(posedge clk) disable iff (rst) ra_run[s] |-> run_raw_view[s] &&
        !run_ecc_view[s])
    else $error("node controller: analysis run after a run that is not raw");

    // An accepted STOP must leave the array stopped, never DONE
    logic stop_owed;

    always_ff @(posedge clk) begin
      if (rst) begin
        stop_owed <= 1'b0;
      end else if (stop_pulse[s]) begin
        stop_owed <= 1'b1;
      end else if (array_state[s] == ARRAY_STOPPED) begin
        stop_owed <= 1'b0;
      end
    end

    assert property (@(posedge clk) disable iff (rst) stop_owed |-> array_state[s] != ARRAY_DONE)
    else $error("node controller: a STOP answered as acted ended in DONE");
  end

  // The ECC view is refused on arrays without ECC and together with the raw view
  assert property (@(posedge clk) disable iff (rst)
      (start_pulse & run_ecc_view & (~ECC_SLOTS | run_raw_view)) == '0)
  else $error("node controller: ECC-view run started on a plain array or in the raw view");

  assert property (@(posedge clk) disable iff (rst) $onehot0(repair_write_pulse))
  else $error("node controller: repair write to several arrays");

  assert property (@(posedge clk) disable iff (rst) pop |-> pop_count <= occupancy[read_slot])
  else $error("node controller: acknowledge above the FIFO occupancy");

endmodule

bind tmb_node_ctrl tmb_node_ctrl_checker node_ctrl_checker (
    .clk(clk),
    .rst(rst),
    .command_decoded(ctrl_state == CTRL_DECODE),
    .request_seq(request_seq),
    .request_opcode(request_opcode),
    .busy(ctrl_state != CTRL_RECEIVE),
    .scan_hold(scan_hold),
    .rsp_valid(rsp_out.valid),
    .rsp_ready(rsp_out.ready),
    .rsp_flit(rsp_out.flit),
    .array_state(array_state),
    .start_pulse(start_pulse),
    .stop_pulse(stop_pulse),
    .resume_pulse(resume_pulse),
    .clear_pulse(clear_pulse),
    .repair_write_pulse(repair_write_pulse),
    .config_write(execute_ok && request_opcode == OP_CONFIG_ALG),
    .pop(pop_pulse),
    .pop_count(fail_ctrl.pop_count),
    .read_slot(fail_ctrl.read_slot),
    .occupancy(fail_ctrl.occupancy),
    .decode_status(decode_status),
    .request_slots(request_slots),
    .run_raw_view(raw_view),
    .run_ecc_view({
      run_flags[3].ecc_view, run_flags[2].ecc_view, run_flags[1].ecc_view, run_flags[0].ecc_view
    }),
    .ra_run(ra_run),
    .ecc_set(ecc.set),
    .ecc_clear(ecc.clear),
    .ecc_read(ecc.read),
    .ecc_slots(ecc.slots),
    .ecc_snapshot_valid(ecc.snapshot_valid)
);
