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
    input logic         [      SLOTS-1:0][3:0] occupancy
);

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

  assert property (@(posedge clk) disable iff (rst) $onehot0(repair_write_pulse))
  else $error("node controller: repair write to several arrays");

  assert property (@(posedge clk) disable iff (rst) pop |-> pop_count <= occupancy[read_slot])
  else $error("node controller: acknowledge above the FIFO occupancy");

endmodule

bind tmb_node_ctrl tmb_node_ctrl_checker node_ctrl_checker (
    .clk               (clk),
    .rst               (rst),
    .command_decoded   (ctrl_state == CTRL_DECODE),
    .request_seq       (request_seq),
    .request_opcode    (request_opcode),
    .busy              (ctrl_state != CTRL_RECEIVE),
    .scan_hold         (scan_hold),
    .rsp_valid         (rsp_out.valid),
    .rsp_ready         (rsp_out.ready),
    .rsp_flit          (rsp_out.flit),
    .array_state       (array_state),
    .start_pulse       (start_pulse),
    .stop_pulse        (stop_pulse),
    .resume_pulse      (resume_pulse),
    .clear_pulse       (clear_pulse),
    .repair_write_pulse(repair_write_pulse),
    .config_write      (execute_ok && request_opcode == OP_CONFIG_ALG),
    .pop               (pop_pulse),
    .pop_count         (fail_ctrl.pop_count),
    .read_slot         (fail_ctrl.read_slot),
    .occupancy         (fail_ctrl.occupancy)
);
