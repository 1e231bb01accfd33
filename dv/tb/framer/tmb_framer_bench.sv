module tmb_framer_bench
  import tmb_pkg::*;
(
    input logic clk,
    input logic rst,

    // INPUT WORDS
    input  logic         [1:0]                port_reset,
    input  logic         [1:0]                in_valid,
    input  logic         [1:0][WORD_BITS-1:0] in_data,
    output logic         [1:0]                in_ready,
    input  idle_config_t [1:0]                idle_config,

    // ACCEPTED PACKETS
    output logic  [1:0] out_valid,
    input  logic  [1:0] out_ready,
    output flit_t [1:0] out_flit,

    // ERROR RESPONSES
    output logic  [1:0] error_valid,
    input  logic  [1:0] error_ready,
    output flit_t [1:0] error_flit,

    // EGRESS RESERVATIONS
    output logic [1:0]      request,
    output logic [1:0][6:0] words,
    input  logic [1:0]      grant,
    output logic [1:0]      release_valid,
    output logic [1:0][6:0] release_words,

    output port_counters_t [1:0] counters
);

  for (genvar index = 0; index < 2; index++) begin : g_port
    tmb_word_if word_if ();
    tmb_stream_if packet_if ();
    tmb_stream_if error_if ();
    tmb_reserve_if reserve_if ();

    assign word_if.valid = in_valid[index];
    assign word_if.data = in_data[index];
    assign in_ready[index] = word_if.ready;

    assign out_valid[index] = packet_if.valid;
    assign out_flit[index] = packet_if.flit;
    assign packet_if.ready = out_ready[index];

    assign error_valid[index] = error_if.valid;
    assign error_flit[index] = error_if.flit;
    assign error_if.ready = error_ready[index];

    assign request[index] = reserve_if.request;
    assign words[index] = reserve_if.words;
    assign reserve_if.grant = grant[index];
    assign release_valid[index] = reserve_if.release_valid;
    assign release_words[index] = reserve_if.release_words;

    tmb_framer #(
        .PORT(port_e'(index))
    ) framer (
        .clk(clk),
        .rst(rst),
        .port_reset(port_reset[index]),
        .word_in(word_if),
        .idle_config(idle_config[index]),
        .packet_out(packet_if),
        .error_out(error_if),
        .reserve(reserve_if),
        .counters(counters[index])
    );
  end

endmodule
