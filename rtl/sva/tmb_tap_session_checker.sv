// Session properties of the TAP port's ring and root responses, bound at the top.
module tmb_tap_session_checker (
    input logic       clk,
    input logic       rst,
    input logic       tap_reset,
    input logic       tap_injected,     // first flit of a TAP packet taken by the injection
    input logic       tap_write,        // response for the TAP started by the egress writer
    input logic       tap_drop,         // response for the TAP dropped by the egress
    input logic [1:0] tap_pick,         // source of that response
    input logic       tap_epoch_wait,
    input logic       tap_head_waiting  // a TAP packet's first flit offered to the injection
);

  localparam int COUNT_BITS = 16;
  localparam logic [1:0] SOURCE_PARALLEL = 2'd2;  // as tmb_egress encodes them
  localparam logic [1:0] SOURCE_TAP = 2'd3;

  // Framer error responses are left out, because they never pass the injection
  logic tap_framed;
  logic tap_written;
  logic tap_dropped;

  assign tap_framed  = (tap_pick == SOURCE_PARALLEL) || (tap_pick == SOURCE_TAP);
  assign tap_written = tap_write && !tap_framed;
  assign tap_dropped = tap_drop && !tap_framed;

  // RESPONSES WRITTEN
  logic [COUNT_BITS-1:0] injected;
  logic [COUNT_BITS-1:0] written;

  // A packet taken in the clock of the reset belongs to the session that ends
  always_ff @(posedge clk) begin
    if (rst || tap_reset) begin
      injected <= '0;
      written  <= '0;
    end else begin
      if (tap_injected && injected != '1) begin
        injected <= injected + 1'b1;
      end
      if (tap_written && written != '1) begin
        written <= written + 1'b1;
      end
    end
  end

  assert property (@(posedge clk) disable iff (rst) tap_written |-> written < injected)
  else
    $error("tmb_top: TAP response written with no TAP packet injected since the TAP reset for it");

  // RESPONSES DROPPED
  // Every response still on its way after a TAP reset belongs to an ended session, and only those
  // may be dropped. Packets taken and responses picked in the clock of the reset belong to the
  // session that ends. A count cannot tell which response is dropped, so a current one dropped
  // while ended ones are on their way fires at the drop of the last ended one, and not at all if
  // another TAP reset comes first.
  logic [COUNT_BITS-1:0] on_way;
  logic [COUNT_BITS-1:0] on_way_next;
  logic [COUNT_BITS-1:0] ended;  // responses of ended sessions still on their way

  assign on_way_next = on_way + COUNT_BITS'(tap_injected) - COUNT_BITS'(tap_written || tap_dropped);

  always_ff @(posedge clk) begin
    if (rst) begin
      on_way <= '0;
      ended  <= '0;
    end else begin
      on_way <= on_way_next;
      if (tap_reset) begin
        ended <= on_way_next;
      end else if (tap_dropped && ended != '0) begin
        ended <= ended - 1'b1;
      end
    end
  end

  assert property (@(posedge clk) disable iff (rst) tap_dropped |-> ended != '0)
  else $error("tmb_top: TAP response of the session in progress dropped as stale");

  // COVERAGE
  // A response of an earlier session that carries the current epoch is dropped while the port waits
  cp_stale_drop_while_waiting :
  cover property (@(posedge clk) disable iff (rst) tap_dropped && tap_epoch_wait);

  // A TAP packet waits in its framer while the port waits
  cp_packet_held_while_waiting :
  cover property (@(posedge clk) disable iff (rst) tap_head_waiting && tap_epoch_wait);

endmodule

bind tmb_top tmb_tap_session_checker tap_session (
    .clk             (clk),
    .rst             (rst),
    .tap_reset       (tap_reset),
    .tap_injected    (inject.tap_tag),
    .tap_write       (egress.start_write[tmb_pkg::PORT_TAP]),
    .tap_drop        (egress.start_drop[tmb_pkg::PORT_TAP]),
    .tap_pick        (egress.g_port[tmb_pkg::PORT_TAP].pick),
    .tap_epoch_wait  (inject.tap_epoch_wait),
    .tap_head_waiting(inject.tap_valid && inject.tap_flit.first)
);
