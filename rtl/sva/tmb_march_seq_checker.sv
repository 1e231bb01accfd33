// Issue, power and stop properties of tmb_march_seq.
module tmb_march_seq_checker
  import tmb_pkg::*;
(
    input logic                                 clk,
    input logic                                 rst,
    input array_state_e                         state,
    input logic                                 power_request,
    input logic                                 start,
    input logic                                 stop,
    input logic                                 resume,
    input logic                                 clear,
    input logic                                 halt,
    input logic                                 diagnosis,
    input logic                                 raw_view,
    input logic         [         ROW_BITS-1:0] row,
    input logic                                 paired_row,
    input logic                                 active,
    input logic                                 valid,
    input logic                                 last,
    input op_kind_e                             kind,
    input logic                                 busy,
    input logic         [                  1:0] reserve,
    input logic         [RECORD_COUNT_BITS-1:0] free_slots,
    input stop_cause_e                          stop_cause,
    input logic         [     ELEMENT_BITS-1:0] stop_element,
    input logic         [    OP_INDEX_BITS-1:0] stop_op,
    input logic         [         ROW_BITS-1:0] stop_row,
    input logic         [                 31:0] run_cycles
);

  logic started;
  logic read_issue;

  assign started = state inside {ARRAY_WAITING, ARRAY_RUNNING, ARRAY_STOPPING, ARRAY_STOPPED};
  assign read_issue = valid && kind != OP_KIND_WRITE;

  // ISSUE
  assert property (@(posedge clk) disable iff (rst) valid |-> state == ARRAY_RUNNING && active)
  else $error("tmb_march_seq: operation issued outside RUNNING");

  assert property (@(posedge clk) disable iff (rst) valid |-> !stop && !halt)
  else $error("tmb_march_seq: operation issued with a stop request");

  // DIAGNOSIS SLOTS
  assert property (@(posedge clk) disable iff (rst) reserve != 2'd0 |-> read_issue)
  else $error("tmb_march_seq: slots reserved without a read");

  assert property (@(posedge clk) disable iff (rst)
      read_issue && diagnosis |-> reserve != 2'd0 && {2'b00, reserve} <= free_slots)
  else $error("tmb_march_seq: diagnosis read without its slots");

  assert property (@(posedge clk) disable iff (rst) !diagnosis |-> reserve == 2'd0)
  else $error("tmb_march_seq: production run reserved slots");

  // POWER
  assert property (@(posedge clk) disable iff (rst)
      power_request == (started || (start && state inside {ARRAY_IDLE, ARRAY_DONE})))
  else $error("tmb_march_seq: power request does not follow the array state");

  assert property (@(posedge clk) disable iff (rst) active == started)
  else $error("tmb_march_seq: test_active does not follow the array state");

  // DRAIN
  // DONE follows two clocks without busy, so the halt of the final compare is in by then.
  assert property (@(posedge clk) disable iff (rst)
      state != ARRAY_DONE ##1 state == ARRAY_DONE |-> $past(
      state
  ) == ARRAY_RUNNING && $past(
      !busy
  ) && $past(
      !busy, 2
  ))
  else $error("tmb_march_seq: DONE before the pipeline drained");

  // STATUS AT REST
  assert property (@(posedge clk) disable iff (rst) state inside {ARRAY_DONE, ARRAY_STOPPED} |-> !halt)
  else $error("tmb_march_seq: halt reached a DONE or STOPPED array");

  assert property (@(posedge clk) disable iff (rst)
      state == ARRAY_DONE ##1 state == ARRAY_DONE |->
      $stable(
      stop_cause
  ) && $stable(
      stop_element
  ) && $stable(
      stop_op
  ) && $stable(
      stop_row
  ))
  else $error("tmb_march_seq: stop cause or point changed while DONE");

  assert property (@(posedge clk) disable iff (rst)
      state != ARRAY_STOPPED ##1 state == ARRAY_STOPPED |->
      ($past(
      state
  ) == ARRAY_STOPPING && $past(
      !busy
  ) && $past(
      !busy, 2
  )) || $past(
      state
  ) == ARRAY_WAITING)
  else $error("tmb_march_seq: STOPPED before the pipeline drained");

  assert property (@(posedge clk) disable iff (rst)
      state == ARRAY_STOPPED ##1 state == ARRAY_STOPPED |->
      $stable(
      stop_cause
  ) && $stable(
      stop_element
  ) && $stable(
      stop_op
  ) && $stable(
      stop_row
  ))
  else $error("tmb_march_seq: stop cause or point changed while stopped");

  // STATE AND CAUSE TOGETHER
  // A READ_STATUS snapshot takes the state and the stop fields in one clock, so the fields may only
  // move in a clock that moves the state, or right after a START, RESUME or CLEAR.
  assert property (@(posedge clk) disable iff (rst) !$stable(
      {stop_cause, stop_element, stop_op, stop_row}
  ) |-> !$stable(
      state
  ) || $past(
      start || resume || clear
  ))
  else $error("tmb_march_seq: stop cause or point changed without a state change");

  assert property (@(posedge clk) disable iff (rst)
      state == ARRAY_STOPPING |=> state inside {ARRAY_STOPPING, ARRAY_STOPPED})
  else $error("tmb_march_seq: STOPPING left for a state other than STOPPED");

  // A stop whose point lies past the last operation ends the run in DONE
  logic last_issued;

  always_ff @(posedge clk) begin
    if (rst || start || resume) begin
      last_issued <= 1'b0;
    end else if (valid && last) begin
      last_issued <= 1'b1;
    end
  end

  assert property (@(posedge clk) disable iff (rst) state == ARRAY_STOPPED |-> !last_issued)
  else $error("tmb_march_seq: STOPPED after the last operation issued");

  // SPARE PARTNER FLAG
  assert property (@(posedge clk) disable iff (rst) paired_row == (raw_view && ((row >> 1) == '0)))
  else $error("tmb_march_seq: spare partner flag out of step with the row");

  // RUN CYCLES
  assert property (@(posedge clk) disable iff (rst) !start && !clear |=> run_cycles >= $past(
      run_cycles
  ))
  else $error("tmb_march_seq: run cycles went back");

  assert property (@(posedge clk) disable iff (rst)
      clear && state inside {ARRAY_IDLE, ARRAY_DONE, ARRAY_STOPPED} |=> run_cycles == '0)
  else $error("tmb_march_seq: run cycles kept after a clear");

endmodule

bind tmb_march_seq tmb_march_seq_checker march_seq_checker (
    .clk(clk),
    .rst(rst),
    .state(ctrl.state),
    .power_request(ctrl.power_request),
    .start(ctrl.start),
    .stop(ctrl.stop),
    .resume(ctrl.resume),
    .clear(ctrl.clear),
    .halt(fail_fb.halt),
    .diagnosis(diagnosis),
    .raw_view(raw_view),
    .row(test.row),
    .paired_row(paired_row),
    .active(test.active),
    .valid(test.valid),
    .last(test.last),
    .kind(test.kind),
    .busy(test.busy),
    .reserve(fail_fb.reserve),
    .free_slots(fail_fb.free_slots),
    .stop_cause(ctrl.stop_cause),
    .stop_element(ctrl.stop_element),
    .stop_op(ctrl.stop_op),
    .stop_row(ctrl.stop_row),
    .run_cycles(ctrl.run_cycles)
);
