// The TAP port's epoch, and the responses still owed to each epoch value.
module tmb_tap_epoch
  import tmb_pkg::*;
#(
    parameter int OWED_BITS = 6  // a session owes at most one response per 4 words of its buffer
) (
    input logic clk,
    input logic rst,
    input logic tap_reset,

    // A TAP packet's first flit taken by the injection, tagged with tap_epoch
    input logic tag_valid,

    // A ring or root response for the TAP picked by the egress, written or dropped
    input logic   retire_valid,
    input epoch_t retire_epoch,

    output epoch_t tap_epoch,
    output logic   epoch_wait
);

  localparam int EPOCHS = 1 << EPOCH_BITS;

  logic [EPOCHS-1:0][OWED_BITS-1:0] owed;
  logic [EPOCHS-1:0][OWED_BITS-1:0] owed_next;
  epoch_t next_epoch;

  always_comb begin
    for (int e = 0; e < EPOCHS; e++) begin
      owed_next[e] = owed[e] + OWED_BITS'(tag_valid && (tap_epoch == EPOCH_BITS'(e)))
          - OWED_BITS'(retire_valid && (retire_epoch == EPOCH_BITS'(e)));
    end
  end

  assign next_epoch = tap_epoch + 1'b1;

  // The wait is decided on owed_next to count a retire in the clock of the reset
  always_ff @(posedge clk) begin
    if (rst) begin
      owed <= '0;
      tap_epoch <= '0;
      epoch_wait <= 1'b0;
    end else begin
      owed <= owed_next;
      if (tap_reset) begin
        tap_epoch  <= next_epoch;
        epoch_wait <= owed_next[next_epoch] != '0;
      end else if (owed_next[tap_epoch] == '0) begin
        epoch_wait <= 1'b0;
      end
    end
  end

endmodule
