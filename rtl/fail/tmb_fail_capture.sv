// Fail capture of one node: a record FIFO, counters and stop requests per array.
module tmb_fail_capture
  import tmb_pkg::*;
  import tmb_build_pkg::*;
#(
    parameter int NODE_ID = 0
) (
    input logic clk,
    input logic rst,

    tmb_cmp_if.capture       cmp     [SLOTS],
    tmb_fail_fb_if.capture   feedback[SLOTS],
    tmb_fail_ctrl_if.capture ctrl
);

  word_t [SLOTS-1:0] slot_read_data;

  // ARRAY SLICES
  for (genvar s = 0; s < SLOTS; s++) begin : g_slot
    logic [BREAKPOINTS-1:0] bp_select;
    logic pop;

    for (genvar i = 0; i < BREAKPOINTS; i++) begin : g_bp
      assign bp_select[i] = (ctrl.bp_slot[i] == SLOT_BITS'(s));
    end

    assign pop = ctrl.pop && (ctrl.read_slot == SLOT_BITS'(s));

    tmb_fail_slot #(
        .SLOT   (s),
        .NODE_ID(NODE_ID)
    ) slot (
        .clk          (clk),
        .rst          (rst),
        .cmp          (cmp[s]),
        .feedback     (feedback[s]),
        .diagnosis    (ctrl.diagnosis[s]),
        .stop_on_fail (ctrl.stop_on_fail[s]),
        .clear        (ctrl.clear[s]),
        .bp_select    (bp_select),
        .bp_data_value(ctrl.bp_data_value),
        .bp_data_mask (ctrl.bp_data_mask),
        .pop          (pop),
        .pop_count    (ctrl.pop_count),
        .read_record  (ctrl.read_record),
        .read_word    (ctrl.read_word),
        .read_data    (slot_read_data[s]),
        .occupancy    (ctrl.occupancy[s]),
        .fail_reads   (ctrl.fail_reads[s]),
        .fail_rows    (ctrl.fail_rows[s]),
        .fail_cols    (ctrl.fail_cols[s]),
        .dropped      (ctrl.dropped[s])
    );
  end

  // RECORD READ PORT
  always_ff @(posedge clk) begin
    if (rst) begin
      ctrl.read_data <= '0;
    end else begin
      ctrl.read_data <= slot_read_data[ctrl.read_slot];
    end
  end

endmodule
