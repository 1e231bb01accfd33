// Handshake, framing and packet-integrity properties of tmb_framer.
module tmb_framer_checker
  import tmb_pkg::*;
#(
    parameter int STORE_DEPTH = 2 * (HEADER_WORDS + MAX_CMD_PAYLOAD),
    localparam int STORE_COUNT_BITS = $clog2(STORE_DEPTH + 1)
) (
    input logic clk,
    input logic rst,
    input logic port_reset,

    // PORTS
    input logic        in_ready,
    input logic        out_valid,
    input logic        out_ready,
    input flit_t       out_flit,
    input logic        error_valid,
    input logic        error_ready,
    input flit_t       error_flit,
    input logic        request,
    input logic  [6:0] words,
    input logic        grant,
    input logic        release_valid,
    input logic  [6:0] release_words,

    // INTERNALS
    input logic     [                 3:0] state,
    input logic                            seed_init,
    input logic                            header_word,
    input logic                            open,
    input logic                            scan,
    input logic                            accepted,
    input logic                            crc_match,
    input logic                            seq_ok_held,
    input logic                            address_ok_held,
    input logic                            store_write,
    input logic                            store_last,
    input verdict_e                        store_verdict,
    input logic                            store_commit,
    input logic                            store_rollback,
    input logic     [STORE_COUNT_BITS-1:0] store_used
);

  // Framer state codes
  localparam logic [3:0] S_ROUTE = 4'd1;
  localparam logic [3:0] S_HEADER = 4'd3;
  localparam logic [3:0] S_PAYLOAD = 4'd5;
  localparam logic [3:0] S_CRC = 4'd6;
  localparam logic [3:0] S_CHECK = 4'd7;

  logic out_fire;
  logic error_fire;
  logic out_open;  // a packet has started on the output and not ended
  logic out_scan;  // the open packet is scan data
  logic out_second;  // the next flit is the command word
  logic error_second;
  logic flit_scan;
  int   pending_commands;  // accepted command packets not yet sent whole

  assign out_fire   = out_valid && out_ready;
  assign error_fire = error_valid && error_ready;
  assign flit_scan  = out_second ? (out_flit.data[31:24] == OP_SCAN_DATA) : out_scan;

  // INPUT
  assert property (@(posedge clk) (rst || port_reset) |-> !in_ready)
  else $error("tmb_framer: input ready during reset");

  // HANDSHAKES
  // Port reset may withdraw a flit, as the sink flushes the same port in the same cycle
  assert property (@(posedge clk) disable iff (rst || port_reset)
      out_valid && !out_ready |=> out_valid && $stable(
      out_flit
  ))
  else $error("tmb_framer: packet flit dropped or changed before ready");

  assert property (@(posedge clk) disable iff (rst || port_reset)
      error_valid && !error_ready |=> error_valid && $stable(
      error_flit
  ))
  else $error("tmb_framer: error flit dropped or changed before ready");

  assert property (@(posedge clk) disable iff (rst || port_reset)
      request && !grant |=> request && $stable(
      words
  ))
  else $error("tmb_framer: reservation request withdrawn or changed before grant");

  assert property (@(posedge clk) disable iff (rst) request |-> (words >= 7'd4))
  else $error("tmb_framer: reservation smaller than an error response");

  assert property (@(posedge clk) disable iff (rst) release_valid |-> (release_words != '0))
  else $error("tmb_framer: empty release");

  assert property (@(posedge clk) disable iff (rst)
      port_reset |-> !request && !error_valid ##1 !request && !release_valid)
  else $error("tmb_framer: reservation left over a port reset");

  // Only a response whose route word has gone may go on after a port reset
  assert property (@(posedge clk) disable iff (rst) port_reset && !error_second |=> !error_valid)
  else $error("tmb_framer: error response left over a port reset");

  // OUTPUT FRAMING
  always_ff @(posedge clk) begin
    if (rst) begin
      out_open <= 1'b0;
      out_scan <= 1'b0;
      out_second <= 1'b0;
      error_second <= 1'b0;
    end else begin
      if (out_fire) begin
        out_open   <= !out_flit.last;
        out_second <= out_flit.first && !out_flit.last;
        out_scan   <= flit_scan;
      end
      if (error_fire) begin
        error_second <= !error_second;
      end
    end
  end

  assert property (@(posedge clk) disable iff (rst) out_valid |-> (out_flit.first == !out_open))
  else $error("tmb_framer: packet start flag out of place");

  assert property (@(posedge clk) disable iff (rst)
      out_valid && !out_flit.last |-> (out_flit.verdict == VERDICT_NONE))
  else $error("tmb_framer: verdict before the tail");

  assert property (@(posedge clk) disable iff (rst)
      out_valid && out_flit.last && !out_flit.first |->
      ((out_flit.verdict != VERDICT_NONE) == flit_scan))
  else $error("tmb_framer: tail verdict does not match the packet class");

  assert property (@(posedge clk) disable iff (rst) out_valid && out_flit.first |-> !out_flit.last)
  else $error("tmb_framer: packet without command word");

  assert property (@(posedge clk) disable iff (rst)
      error_valid |-> (error_flit.first == !error_second) && (error_flit.last == error_second))
  else $error("tmb_framer: error response is not two flits");

  // FAILED COMMANDS NEVER LEAVE
  // After a port reset only the packet already leaving may still end
  always_ff @(posedge clk) begin
    if (rst) begin
      pending_commands <= 0;
    end else if (port_reset) begin
      pending_commands <= (out_fire ? !out_flit.last : out_open) ? 1 : 0;
    end else begin
      pending_commands <= pending_commands + ((accepted && !scan) ? 1 : 0) -
          ((out_fire && out_flit.last && !flit_scan) ? 1 : 0);
    end
  end

  assert property (@(posedge clk) disable iff (rst)
      out_valid && out_flit.last && !flit_scan |-> (pending_commands > 0))
  else $error("tmb_framer: command packet sent without being accepted");

  assert property (@(posedge clk) disable iff (rst)
      accepted |-> crc_match && seq_ok_held && address_ok_held)
  else $error("tmb_framer: packet accepted with a failed check");

  assert property (@(posedge clk) disable iff (rst)
      (state == S_CHECK) && !accepted && !scan |-> store_rollback && !store_commit && !store_write)
  else $error("tmb_framer: failed command packet not rolled back");

  // REGISTERED STATE DECODES
  assert property (@(posedge clk) disable iff (rst)
      seed_init == ((state == S_ROUTE) || (state == S_HEADER)) && header_word == (state == S_HEADER))
  else $error("tmb_framer: registered CRC selects out of step with the state");

  // CUT-THROUGH PACKETS END
  assert property (@(posedge clk) disable iff (rst)
      open |-> (state == S_PAYLOAD) || (state == S_CRC) || (state == S_CHECK))
  else $error("tmb_framer: cut-through packet open outside its payload");

  assert property (@(posedge clk) disable iff (rst) $fell(
      open
  ) && !$past(
      rst
  ) |-> $past(
      store_write && store_last
  ))
  else $error("tmb_framer: cut-through packet closed without a tail");

  assert property (@(posedge clk) disable iff (rst)
      open && store_write && store_last |-> (store_verdict != VERDICT_NONE) && store_commit)
  else $error("tmb_framer: cut-through tail without a verdict");

  // STORE
  assert property (@(posedge clk) disable iff (rst)
      store_write |-> (store_used < STORE_COUNT_BITS'(STORE_DEPTH)))
  else $error("tmb_framer: store written while full");

  assert property (@(posedge clk) disable iff (rst) !(store_rollback && (store_commit || store_write)))
  else $error("tmb_framer: store rollback mixed with a write or commit");

endmodule

bind tmb_framer tmb_framer_checker framer_checker (
    .clk(clk),
    .rst(rst),
    .port_reset(port_reset),
    .in_ready(word_in.ready),
    .out_valid(packet_out.valid),
    .out_ready(packet_out.ready),
    .out_flit(packet_out.flit),
    .error_valid(error_out.valid),
    .error_ready(error_out.ready),
    .error_flit(error_out.flit),
    .request(reserve.request),
    .words(reserve.words),
    .grant(reserve.grant),
    .release_valid(reserve.release_valid),
    .release_words(reserve.release_words),
    .state(state),
    .seed_init(seed_init),
    .header_word(header_word),
    .open(open),
    .scan(scan),
    .accepted(events.accepted),
    .crc_match(crc_match),
    .seq_ok_held(seq_ok_held),
    .address_ok_held(address_ok_held),
    .store_write(store_write),
    .store_last(store_last),
    .store_verdict(store_verdict),
    .store_commit(store_commit),
    .store_rollback(store_rollback),
    .store_used(packet_store.used_count)
);
