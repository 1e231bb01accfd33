// Count and wait properties of tmb_tap_epoch, and its cover points.
module tmb_tap_epoch_checker
  import tmb_pkg::*;
#(
    parameter  int OWED_BITS = 6,
    localparam int EPOCHS    = 1 << EPOCH_BITS,
    localparam int MAX_OWED  = 128 / 4  // 128-word buffer, 4-word smallest reservation
) (
    input logic                               clk,
    input logic                               rst,
    input logic                               tap_reset,
    input logic                               tag_valid,
    input logic                               retire_valid,
    input epoch_t                             retire_epoch,
    input epoch_t                             tap_epoch,
    input logic                               epoch_wait,
    input logic   [EPOCHS-1:0][OWED_BITS-1:0] owed
);

  // COUNTS
  assert property (@(posedge clk) disable iff (rst) retire_valid |-> owed[retire_epoch] != '0)
  else $error("tmb_tap_epoch: response retired that no TAP packet of its epoch owed");

  assert property (@(posedge clk) disable iff (rst) tag_valid |-> owed[tap_epoch] != '1)
  else $error("tmb_tap_epoch: count of responses owed overflows");

  // A response owed holds its egress reservation until after its retire, and tagging on an epoch
  // value starts only once nothing is owed to it, so a count holds one session's reservations
  assert property (@(posedge clk) disable iff (rst) tag_valid |-> int'(owed[tap_epoch]) < MAX_OWED)
  else $error("tmb_tap_epoch: more responses owed to one epoch than a session can reserve");

  // WAIT
  // No packet is tagged while the port waits, and it waits only while responses of an earlier
  // session carry the current epoch
  assert property (@(posedge clk) disable iff (rst) tag_valid |-> !epoch_wait)
  else $error("tmb_tap_epoch: TAP packet tagged while the port waits");

  assert property (@(posedge clk) disable iff (rst) epoch_wait |-> owed[tap_epoch] != '0)
  else $error("tmb_tap_epoch: port waits with no response owed to its epoch");

  assert property (@(posedge clk) disable iff (rst) !epoch_wait && !tap_reset |=> !epoch_wait)
  else $error("tmb_tap_epoch: wait began without a TAP reset");

  // A reset that finds responses owed to the next epoch makes the port wait, and one that finds
  // none does not
  assert property (@(posedge clk) disable iff (rst) tap_reset |=> epoch_wait == (owed[tap_epoch] != '0))
  else $error("tmb_tap_epoch: wait after a TAP reset disagrees with the responses owed");

  assert property (@(posedge clk) disable iff (rst)
      epoch_wait && !tap_reset && !(retire_valid && (retire_epoch == tap_epoch)) |=> epoch_wait)
  else $error("tmb_tap_epoch: wait ended with no response retired");

  // COVERAGE
  cp_wait_begins :
  cover property (@(posedge clk) disable iff (rst) epoch_wait && !$past(epoch_wait));

  cp_wait_ends :
  cover property (@(posedge clk) disable iff (rst) !epoch_wait && $past(epoch_wait && !tap_reset));

  cp_reset_while_waiting :
  cover property (@(posedge clk) disable iff (rst) tap_reset && epoch_wait);

  cp_reset_with_responses_owed :
  cover property (@(posedge clk) disable iff (rst) tap_reset && owed[tap_epoch] != '0);

endmodule

bind tmb_tap_epoch tmb_tap_epoch_checker #(
    .OWED_BITS(OWED_BITS)
) checker_props (
    .clk         (clk),
    .rst         (rst),
    .tap_reset   (tap_reset),
    .tag_valid   (tag_valid),
    .retire_valid(retire_valid),
    .retire_epoch(retire_epoch),
    .tap_epoch   (tap_epoch),
    .epoch_wait  (epoch_wait),
    .owed        (owed)
);
