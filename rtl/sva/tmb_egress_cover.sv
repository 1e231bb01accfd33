// Cover points of tmb_egress: every status code in a response, and TAP resets in a response body.
module tmb_egress_cover
  import tmb_pkg::*;
#(
    parameter  int SOURCES     = 4,
    localparam int SOURCE_BITS = $clog2(SOURCES)
) (
    input logic                    clk,
    input logic                    rst,
    input logic  [    SOURCES-1:0] source_valid,
    input logic  [    SOURCES-1:0] source_ready,
    input flit_t [    SOURCES-1:0] source_flit,
    input logic                    tap_flush,
    input logic                    tap_writing,
    input logic                    tap_dropping,
    input logic  [SOURCE_BITS-1:0] tap_source
);

  localparam int STATUS_CODES = 14;

  logic [SOURCES-1:0] take;
  logic [SOURCES-1:0] command_next;  // the next flit of the source is its command word

  assign take = source_valid & source_ready;

  always_ff @(posedge clk) begin
    if (rst) begin
      command_next <= '0;
    end else begin
      for (int source = 0; source < SOURCES; source++) begin
        if (take[source]) begin
          command_next[source] <= source_flit[source].first && !source_flit[source].last;
        end
      end
    end
  end

  // STATUS CODES
  for (genvar code = 0; code < STATUS_CODES; code++) begin : g_status
    logic [SOURCES-1:0] seen;

    // The status field is the low end of the command word
    for (genvar source = 0; source < SOURCES; source++) begin : g_source
      assign seen[source] = take[source] && command_next[source] &&
          source_flit[source].data[STATUS_BITS-1:0] == STATUS_BITS'(code);
    end

    cp_produced :
    cover property (@(posedge clk) disable iff (rst) seen != '0);
  end

  // TAP RESETS IN A RESPONSE BODY
  // Sources 0 and 1 are the ring and the root, and the last source is the TAP framer
  localparam int FRAMER = SOURCES - 1;

  logic framer_flushed;
  logic ring_flushed;

  assign framer_flushed = tap_flush && tap_writing && (tap_source == SOURCE_BITS'(FRAMER));
  assign ring_flushed   = tap_flush && tap_writing && (tap_source <= SOURCE_BITS'(1));

  cp_flush_framer_route :
  cover property (@(posedge clk) disable iff (rst) framer_flushed && !command_next[FRAMER]);

  cp_drop_framer_command :
  cover property (@(posedge clk) disable iff (rst)
      tap_dropping && (tap_source == SOURCE_BITS'(FRAMER)) && take[FRAMER]);

  cp_flush_ring_response :
  cover property (@(posedge clk) disable iff (rst) ring_flushed);

endmodule

bind tmb_egress tmb_egress_cover #(
    .SOURCES(SOURCES)
) cover_points (
    .clk         (clk),
    .rst         (rst),
    .source_valid(source_valid),
    .source_ready(source_ready),
    .source_flit (source_flit),
    .tap_flush   (port_flush[PORT_TAP]),
    .tap_writing (state[PORT_TAP] == WRITE_BODY),
    .tap_dropping(state[PORT_TAP] == WRITE_DROP),
    .tap_source  (g_port[PORT_TAP].source)
);
