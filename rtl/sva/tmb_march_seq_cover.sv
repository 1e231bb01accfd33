// Cover points of tmb_march_seq: array states and transitions, stop causes and issued operations.
module tmb_march_seq_cover
  import tmb_pkg::*;
#(
    parameter bit TWO_PORT = 1'b0
) (
    input logic         clk,
    input logic         rst,
    input array_state_e state,
    input stop_cause_e  stop_cause,
    input logic         issue,
    input addr_order_e  order,
    input op_kind_e     kind,
    input logic         polarity,
    input background_e  background,
    input logic         raw_view,
    input logic         diagnosis,
    input logic         paired_row,
    input logic         op_ready,
    input logic         slots_ok,
    input logic         stop_request
);

  localparam int STATES = 6;
  localparam int CAUSES = 5;
  localparam int ORDERS = 4;
  localparam int BACKGROUNDS = 5;
  localparam int KINDS = 3;

  // Transitions the state machine can make, by state code (IDLE, WAITING, RUNNING, STOPPING,
  // STOPPED, DONE), from in the first index
  localparam bit [STATES-1:0] LEGAL[STATES] = '{
      6'b000010,  // IDLE to WAITING
      6'b010100,  // WAITING to RUNNING or STOPPED
      6'b101000,  // RUNNING to STOPPING or DONE
      6'b010000,  // STOPPING to STOPPED
      6'b000111,  // STOPPED to IDLE, WAITING or RUNNING
      6'b000011  // DONE to IDLE or WAITING
  };

  // ARRAY STATES
  for (genvar code = 0; code < STATES; code++) begin : g_state
    cp_state :
    cover property (@(posedge clk) disable iff (rst) state == array_state_e'(code));
  end

  for (genvar from = 0; from < STATES; from ++) begin : g_from
    for (genvar to = 0; to < STATES; to++) begin : g_to
      if (LEGAL[from][to]) begin : g_legal
        cp_transition :
        cover property (@(posedge clk) disable iff (rst)
            state == array_state_e'(from) ##1 state == array_state_e'(to));
      end
    end
  end

  // STOP CAUSES
  // A fail or breakpoint stop whose point lies past the last operation leaves the array done
  for (genvar code = 1; code < CAUSES; code++) begin : g_cause
    cp_stopped :
    cover property (@(posedge clk) disable iff (rst)
        state == ARRAY_STOPPED && stop_cause == stop_cause_e'(code));

    if (code != int'(STOP_COMMAND)) begin : g_past_end
      cp_done :
      cover property (@(posedge clk) disable iff (rst)
          state == ARRAY_DONE && stop_cause == stop_cause_e'(code));
    end
  end

  // ISSUED OPERATIONS
  for (genvar code = 0; code < ORDERS; code++) begin : g_order
    cp_issue :
    cover property (@(posedge clk) disable iff (rst) issue && order == addr_order_e'(code));
  end

  for (genvar code = 0; code < BACKGROUNDS; code++) begin : g_background
    cp_issue :
    cover property (@(posedge clk) disable iff (rst) issue && background == background_e'(code));
  end

  // A single-port array issues read-during-write as a read
  for (genvar code = 0; code < KINDS; code++) begin : g_kind
    if (TWO_PORT || code != int'(OP_KIND_RDW)) begin : g_port_allows
      for (genvar value = 0; value < 2; value++) begin : g_polarity
        cp_issue :
        cover property (@(posedge clk) disable iff (rst)
            issue && kind == op_kind_e'(code) && polarity == 1'(value));
      end
    end
  end

  // VIEWS AND MODES
  cp_raw_view :
  cover property (@(posedge clk) disable iff (rst) issue && raw_view);
  cp_repaired_view :
  cover property (@(posedge clk) disable iff (rst) issue && !raw_view);
  cp_raw_view_spare_pair :
  cover property (@(posedge clk) disable iff (rst) issue && paired_row && kind != OP_KIND_WRITE);
  cp_diagnosis :
  cover property (@(posedge clk) disable iff (rst) issue && diagnosis);
  cp_production :
  cover property (@(posedge clk) disable iff (rst) issue && !diagnosis);

  // Diagnosis mode holds a read until its fail FIFO has a slot for it
  cp_diagnosis_slot_stall :
  cover property (@(posedge clk) disable iff (rst) op_ready && diagnosis && !slots_ok && !stop_request);

endmodule

bind tmb_march_seq tmb_march_seq_cover #(
    .TWO_PORT(TWO_PORT)
) cover_points (
    .clk         (clk),
    .rst         (rst),
    .state       (state),
    .stop_cause  (ctrl.stop_cause),
    .issue       (test.valid),
    .order       (element_word.order),
    .kind        (test.kind),
    .polarity    (test.polarity),
    .background  (background),
    .raw_view    (raw_view),
    .diagnosis   (diagnosis),
    .paired_row  (paired_row),
    .op_ready    (op_ready),
    .slots_ok    (slots_ok),
    .stop_request(stop_request)
);
