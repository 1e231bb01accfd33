// Cover points of tmb_egress: every status code in a response taken from any source.
module tmb_egress_cover
  import tmb_pkg::*;
#(
    parameter int SOURCES = 4
) (
    input logic                clk,
    input logic                rst,
    input logic  [SOURCES-1:0] source_valid,
    input logic  [SOURCES-1:0] source_ready,
    input flit_t [SOURCES-1:0] source_flit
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

endmodule

bind tmb_egress tmb_egress_cover #(
    .SOURCES(SOURCES)
) cover_points (
    .clk         (clk),
    .rst         (rst),
    .source_valid(source_valid),
    .source_ready(source_ready),
    .source_flit (source_flit)
);
