module tmb_tap_epoch_props
  import tmb_pkg::*;
#(
    parameter int RESPONSES = 4,  // ring and root responses for the TAP on their way at once
    parameter int OWED_BITS = 6,
    localparam int RESPONSE_BITS = $clog2(RESPONSES),
    localparam int EPOCHS = 1 << EPOCH_BITS,
    localparam int CARRIED_BITS = $clog2(RESPONSES + 2)
) (
    input logic                     clk,
    input logic                     rst,
    input logic                     tap_reset,
    input logic                     tag_request,
    input logic [RESPONSE_BITS-1:0] tag_index,
    input logic                     pick_request,
    input logic [RESPONSE_BITS-1:0] pick_index
);

  epoch_t tap_epoch;
  logic   epoch_wait;
  logic   tag_valid;
  logic   retire_valid;
  epoch_t retire_epoch;

  tmb_tap_epoch #(
      .OWED_BITS(OWED_BITS)
  ) dut (
      .clk         (clk),
      .rst         (rst),
      .tap_reset   (tap_reset),
      .tag_valid   (tag_valid),
      .retire_valid(retire_valid),
      .retire_epoch(retire_epoch),
      .tap_epoch   (tap_epoch),
      .epoch_wait  (epoch_wait)
  );

  // RESET AT START
  logic started = 1'b0;

  always_ff @(posedge clk) begin
    started <= 1'b1;
  end

  always_comb begin
    if (!started) begin
      assume (rst);
    end
  end

  // RESPONSES ON THEIR WAY
  // A TAP packet is tagged only when the injection would take it, and its response then waits in a
  // free entry until the egress picks it. An entry's current flag is cleared by every TAP reset, so
  // it marks the responses that the session in progress asked for. A packet tagged in the clock of
  // a reset belongs to the session that ends.
  logic   [RESPONSES-1:0] response_valid;
  epoch_t [RESPONSES-1:0] response_epoch;
  logic   [RESPONSES-1:0] response_current;
  logic                   retire_current;
  logic                   pick_stale;

  always_comb begin
    if (tag_request) begin
      assume (!epoch_wait);
      assume (!response_valid[tag_index]);
    end
    if (pick_request) begin
      assume (response_valid[pick_index]);
    end
  end

  assign tag_valid  = tag_request;

  // The egress decides at the pick and retires one clock later
  assign pick_stale = (response_epoch[pick_index] != tap_epoch) || epoch_wait;

  always_ff @(posedge clk) begin
    if (rst) begin
      response_valid <= '0;
      response_current <= '0;
      retire_valid <= 1'b0;
      retire_current <= 1'b0;
    end else begin
      if (tap_reset) begin
        response_current <= '0;
      end
      if (pick_request) begin
        response_valid[pick_index] <= 1'b0;
      end
      if (tag_request) begin
        response_valid[tag_index]   <= 1'b1;
        response_epoch[tag_index]   <= tap_epoch;
        response_current[tag_index] <= !tap_reset;
      end
      retire_valid   <= pick_request;
      retire_current <= response_current[pick_index] && !tap_reset;
    end
  end

  always_ff @(posedge clk) begin
    retire_epoch <= response_epoch[pick_index];
  end

  // COUNTS CARRIED
  logic [EPOCHS-1:0][CARRIED_BITS-1:0] carried;
  logic                                earlier_owed;

  always_comb begin
    earlier_owed = retire_valid && !retire_current && (retire_epoch == tap_epoch);
    for (int e = 0; e < EPOCHS; e++) begin
      carried[e] = CARRIED_BITS'(retire_valid && (retire_epoch == EPOCH_BITS'(e)));
    end
    for (int r = 0; r < RESPONSES; r++) begin
      if (response_valid[r]) begin
        carried[response_epoch[r]] += 1'b1;
        if (!response_current[r] && (response_epoch[r] == tap_epoch)) begin
          earlier_owed = 1'b1;
        end
      end
    end
  end

  // INVARIANTS
  // A response of the session in progress carries the current epoch, and none is on its way while
  // the port waits
  always_ff @(posedge clk) begin
    if (started && !rst) begin
      for (int r = 0; r < RESPONSES; r++) begin
        if (response_valid[r] && response_current[r]) begin
          assert (response_epoch[r] == tap_epoch);
          assert (!epoch_wait);
        end
      end
      if (retire_valid && retire_current) begin
        assert (retire_epoch == tap_epoch);
        assert (!epoch_wait);
      end
    end
  end

  // PROPERTIES
  always_ff @(posedge clk) begin
    if (started && !rst) begin
      if (pick_request) begin
        written_when_current : assert ((!pick_stale) == response_current[pick_index]);
      end

      for (int e = 0; e < EPOCHS; e++) begin
        assert (dut.owed[e] == OWED_BITS'(carried[e]));
        assert (int'(dut.owed[e]) <= RESPONSES + 1);
      end
      if (retire_valid) begin
        assert (dut.owed[retire_epoch] != '0);
      end
      if (tag_valid) begin
        assert (dut.owed[tap_epoch] != '1);
      end

      assert (epoch_wait == earlier_owed);
    end
  end

  // REACH
  logic wait_last;
  logic reset_last;
  logic reset_in_wait_last;
  logic wait_kept_over_reset;
  logic wait_ended;
  logic ended_after_reset;

  always_ff @(posedge clk) begin
    if (rst) begin
      wait_last <= 1'b0;
      reset_last <= 1'b0;
      reset_in_wait_last <= 1'b0;
      wait_kept_over_reset <= 1'b0;
      ended_after_reset <= 1'b0;
    end else begin
      wait_last <= epoch_wait;
      reset_last <= tap_reset;
      reset_in_wait_last <= tap_reset && epoch_wait;
      if (reset_in_wait_last && epoch_wait) begin
        wait_kept_over_reset <= 1'b1;
      end
      if (wait_ended && wait_kept_over_reset) begin
        ended_after_reset <= 1'b1;
      end
    end
  end

  // Ended by a retire, not by a reset to an epoch that nothing owes
  assign wait_ended = wait_last && !epoch_wait && !reset_last;

  always_ff @(posedge clk) begin
    if (started && !rst) begin
      cover (pick_request && epoch_wait && (response_epoch[pick_index] == tap_epoch));
      cover (wait_ended && wait_kept_over_reset);
      cover (ended_after_reset && pick_request && !pick_stale);

      // The last retire of the next value meets the reset, so no wait starts
      cover (tap_reset && retire_valid && (retire_epoch == epoch_t'(tap_epoch + 1'b1))
             && (dut.owed[retire_epoch] == OWED_BITS'(1)));
    end
  end

endmodule
