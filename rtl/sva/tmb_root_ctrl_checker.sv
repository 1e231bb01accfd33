// Handshake, fence and one-response-per-command properties of tmb_root_ctrl.
// Checkers read only the fields they check, so unused bits are waived for the whole module.
/* verilator lint_off UNUSEDSIGNAL */
module tmb_root_ctrl_checker
  import tmb_pkg::*;
(
    input logic  clk,
    input logic  rst,
    input logic  command_valid,
    input logic  command_ready,
    input flit_t command_flit,
    input logic  response_valid,
    input logic  response_ready,
    input flit_t response_flit,
    input logic  busy,
    input logic  scan_quiet,
    input logic  scan_idle_all,
    input logic  capture_strobe
);

  logic [1:0] open_commands;
  port_e request_port;
  epoch_t request_epoch;

  always_ff @(posedge clk) begin
    if (rst) begin
      open_commands <= '0;
      request_port  <= PORT_PARALLEL;
      request_epoch <= '0;
    end else begin
      if (command_valid && command_ready && command_flit.first) begin
        request_port  <= command_flit.port;
        request_epoch <= command_flit.epoch;
      end
      open_commands <= open_commands +
          2'(command_valid && command_ready && command_flit.last) -
          2'(response_valid && response_ready && response_flit.last);
    end
  end

  // HANDSHAKES
  assert property (@(posedge clk) disable iff (rst)
      response_valid && !response_ready |=> response_valid && $stable(
      response_flit
  ))
  else $error("tmb_root_ctrl: response flit dropped or changed while waiting");

  assert property (@(posedge clk) disable iff (rst) response_valid |-> !command_ready)
  else $error("tmb_root_ctrl: command taken while a response is leaving");

  // ONE RESPONSE PER COMMAND
  assert property (@(posedge clk) disable iff (rst) open_commands <= 2'd1)
  else $error("tmb_root_ctrl: more responses than commands, or two commands open");

  assert property (@(posedge clk) disable iff (rst)
      response_valid |-> response_flit.port == request_port && response_flit.epoch == request_epoch)
  else $error("tmb_root_ctrl: response tags differ from the request's");

  // FENCE
  assert property (@(posedge clk) disable iff (rst) open_commands != '0 || response_valid |-> busy)
  else $error("tmb_root_ctrl: busy low while a command is open");

  // CAPTURE
  // One strobe per SCAN_CAPTURE, after the scan packets ahead of it are back and every node has
  // been seen idle through the sideband, and before its response.
  logic command_second;
  logic capture_open;
  logic capture_strobed;
  command_t command_word;

  assign command_word = command_t'(command_flit.data);

  always_ff @(posedge clk) begin
    if (rst) begin
      command_second <= 1'b0;
      capture_open <= 1'b0;
      capture_strobed <= 1'b0;
    end else begin
      if (command_valid && command_ready) begin
        command_second <= command_flit.first;
        if (command_second) begin
          capture_open <= command_word.opcode == OP_SCAN_CAPTURE;
          capture_strobed <= 1'b0;
        end
      end
      if (capture_strobe) begin
        capture_strobed <= 1'b1;
      end
      if (response_valid && response_ready && response_flit.last) begin
        capture_open <= 1'b0;
      end
    end
  end

  assert property (@(posedge clk) disable iff (rst) capture_strobe |-> capture_open
      && !capture_strobed)
  else $error("tmb_root_ctrl: capture strobe outside a SCAN_CAPTURE, or given twice");

  assert property (@(posedge clk) disable iff (rst) capture_strobe |-> $past(
      scan_quiet, 2
  ) && $past(
      scan_idle_all, 3
  ))
  else $error("tmb_root_ctrl: capture strobe before quiet and idle");

  assert property (@(posedge clk) disable iff (rst)
      capture_open && response_valid && response_flit.last |-> capture_strobed || capture_strobe)
  else $error("tmb_root_ctrl: SCAN_CAPTURE answered before its strobe");

endmodule
/* verilator lint_on UNUSEDSIGNAL */

bind tmb_root_ctrl tmb_root_ctrl_checker root_ctrl_checker (
    .clk(clk),
    .rst(rst),
    .command_valid(command.valid),
    .command_ready(command.ready),
    .command_flit(command.flit),
    .response_valid(response.valid),
    .response_ready(response.ready),
    .response_flit(response.flit),
    .busy(busy),
    .scan_quiet(scan_quiet),
    .scan_idle_all(&scan_idle),
    .capture_strobe(capture_strobe)
);
