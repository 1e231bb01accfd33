// Request, response, chain and fuse pin properties of tmb_repair_ctrl.
/* verilator lint_off UNUSEDSIGNAL */
module tmb_repair_ctrl_checker
  import tmb_pkg::*;
(
    input logic                   clk,
    input logic                   rst,
    input logic                   request,
    input logic                   ready,
    input logic                   response,
    input logic [STATUS_BITS-1:0] response_status,
    input logic                   boot_done,
    input logic                   chain_shift,
    input logic                   chain_update,
    input logic                   chain_capture,
    input logic                   fuse_clk,
    input logic                   fuse_select,
    input logic                   fuse_data_out
);

  logic open_request;

  always_ff @(posedge clk) begin
    if (rst) begin
      open_request <= 1'b0;
    end else if (request && ready) begin
      open_request <= 1'b1;
    end else if (response) begin
      open_request <= 1'b0;
    end
  end

  // REQUESTS AND RESPONSES
  assert property (@(posedge clk) disable iff (rst) request |-> ready)
  else $error("tmb_repair_ctrl: request while not ready");

  assert property (@(posedge clk) disable iff (rst) ready |-> boot_done)
  else $error("tmb_repair_ctrl: ready before boot is done");

  assert property (@(posedge clk) disable iff (rst) response |-> open_request)
  else $error("tmb_repair_ctrl: response without a request");

  assert property (@(posedge clk) disable iff (rst) ready |-> !open_request || response)
  else $error("tmb_repair_ctrl: ready while a request is open");

  assert property (@(posedge clk) disable iff (rst) response |-> response_status inside {
      ST_OK, ST_NOT_SUPPORTED, ST_FUSE_ERROR, ST_CHAIN_ERROR})
  else $error("tmb_repair_ctrl: unexpected response status");

  assert property (@(posedge clk) disable iff (rst) $past(boot_done) |-> boot_done)
  else $error("tmb_repair_ctrl: boot_done fell outside reset");

  // CHAIN CONTROLS
  assert property (@(posedge clk) disable iff (rst) $onehot0(
      {chain_shift, chain_update, chain_capture}
  ))
  else $error("tmb_repair_ctrl: more than one chain control at once");

  // FUSE PINS
  // Select and data change only while fuse_clk is low, half a period from the macro's rising edge
  assert property (@(posedge clk) disable iff (rst) ($changed(
      fuse_select
  ) || $changed(
      fuse_data_out
  )) |-> !fuse_clk)
  else $error("tmb_repair_ctrl: fuse pins changed with fuse_clk high");

  cover property (@(posedge clk) disable iff (rst) response && response_status == ST_CHAIN_ERROR);
  cover property (@(posedge clk) disable iff (rst) response && response_status == ST_FUSE_ERROR);

endmodule
/* verilator lint_on UNUSEDSIGNAL */

bind tmb_repair_ctrl tmb_repair_ctrl_checker repair_ctrl_checker (
    .clk            (clk),
    .rst            (rst),
    .request        (request),
    .ready          (ready),
    .response       (response),
    .response_status(response_status),
    .boot_done      (boot_done),
    .chain_shift    (chain_shift),
    .chain_update   (chain_update),
    .chain_capture  (chain_capture),
    .fuse_clk       (fuse_clk),
    .fuse_select    (fuse_select),
    .fuse_data_out  (fuse_data_out)
);
