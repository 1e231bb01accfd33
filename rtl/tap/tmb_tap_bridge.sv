// Crossing between the TAP on tck and the core on clk: word FIFOs, status snapshot and TAP reset.
module tmb_tap_bridge
  import tmb_pkg::*;
#(
    parameter  int FIFO_DEPTH = 8,
    localparam int COUNT_BITS = $clog2(FIFO_DEPTH) + 1
) (
    // TCK SIDE
    input  logic  tck,
    input  logic  tap_in_reset,
    output logic  packet_in_ready,
    output logic  packet_out_valid,
    output word_t packet_out_data,
    input  logic  packet_write,
    input  word_t packet_write_data,
    input  logic  packet_read,
    output word_t status_snapshot,

    // CORE SIDE
    input  logic                               clk,
    input  logic                               rst,
    input  logic                               boot_done,
    input  word_t                              status,
    output logic                               tap_reset,
           tmb_word_if.source                  to_framer,
           tmb_word_if.sink                    from_egress,
    input  logic                               from_egress_last,
    output logic              [COUNT_BITS-1:0] outbound_words,
    output logic              [COUNT_BITS-1:0] outbound_answers
);

  localparam int STATUS_DEPTH = 2;
  localparam int STATUS_BOOT_DONE_BIT = 0;
  localparam int STATUS_READY_BIT = 2;

  // TAP RESET INTO CLK
  // Both flops start at one, so a core reset never reports a TAP that merely sits in reset.
  logic tap_in_reset_clk;
  logic tap_in_reset_last;

  tmb_sync #(
      .WIDTH(1),
      .RESET_VALUE(1'b1)
  ) tap_reset_sync (
      .clk(clk),
      .rst(rst),
      .async_in(tap_in_reset),
      .sync_out(tap_in_reset_clk)
  );

  always_ff @(posedge clk) begin
    if (rst) begin
      tap_in_reset_last <= 1'b1;
    end else begin
      tap_in_reset_last <= tap_in_reset_clk;
    end
  end

  assign tap_reset = tap_in_reset_clk && !tap_in_reset_last;

  // INBOUND WORDS
  logic                   inbound_ready;
  logic                   inbound_read_active;
  logic                   inbound_active;
  logic                   inbound_valid;
  word_t                  inbound_data;
  logic  [COUNT_BITS-1:0] inbound_write_count;

  tmb_async_fifo #(
      .WIDTH(WORD_BITS),
      .DEPTH(FIFO_DEPTH)
  ) inbound_fifo (
      .write_clk(tck),
      .write_rst(tap_in_reset),
      .write_flush(1'b0),
      .write_valid(packet_write),
      .write_ready(inbound_ready),
      .write_data(packet_write_data),
      .write_active(inbound_active),
      .write_count(inbound_write_count),
      .read_clk(clk),
      .read_rst(rst),
      .read_flush(tap_reset),
      .read_valid(inbound_valid),
      .read_ready(to_framer.ready),
      .read_data(inbound_data),
      .read_active(inbound_read_active)
  );

  assign to_framer.valid = inbound_valid;
  assign to_framer.data  = inbound_data;

  // OUTBOUND WORDS
  logic outbound_ready;
  logic outbound_valid;
  logic outbound_active;
  logic outbound_write_active;

  tmb_async_fifo #(
      .WIDTH(WORD_BITS),
      .DEPTH(FIFO_DEPTH)
  ) outbound_fifo (
      .write_clk(clk),
      .write_rst(rst),
      .write_flush(tap_reset),
      .write_valid(from_egress.valid),
      .write_ready(outbound_ready),
      .write_data(from_egress.data),
      .write_active(outbound_write_active),
      .write_count(outbound_words),
      .read_clk(tck),
      .read_rst(tap_in_reset),
      .read_flush(1'b0),
      .read_valid(outbound_valid),
      .read_ready(packet_read),
      .read_data(packet_out_data),
      .read_active(outbound_active)
  );

  assign from_egress.ready = outbound_ready;

  // OUTBOUND RESPONSES
  // The core keeps the last-word flag of every word it hands to the outbound FIFO and retires the
  // flags one per clock as the FIFO's read pointer comes back, so a TAP reset knows how many
  // responses it cuts off. The TCK side takes at most one word per DR scan, so the retiring never
  // falls behind by more than the word just fetched.
  localparam int INDEX_BITS = COUNT_BITS - 1;

  logic outbound_push;
  logic outbound_retire;
  logic [FIFO_DEPTH-1:0] last_flags;
  logic [INDEX_BITS-1:0] push_index;
  logic [INDEX_BITS-1:0] retire_index;
  logic [COUNT_BITS-1:0] unretired;  // words handed over and not yet retired

  assign outbound_push   = from_egress.valid && outbound_ready;
  assign outbound_retire = outbound_write_active && (unretired != outbound_words);

  always_ff @(posedge clk) begin
    if (rst || tap_reset) begin
      push_index <= '0;
      retire_index <= '0;
      unretired <= '0;
      outbound_answers <= '0;
    end else begin
      if (outbound_push) begin
        push_index <= push_index + 1'b1;
      end
      if (outbound_retire) begin
        retire_index <= retire_index + 1'b1;
      end
      unretired <= unretired + COUNT_BITS'(outbound_push) - COUNT_BITS'(outbound_retire);
      outbound_answers <= outbound_answers + COUNT_BITS'(outbound_push && from_egress_last)
          - COUNT_BITS'(outbound_retire && last_flags[retire_index]);
    end
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      last_flags <= '0;
    end else if (outbound_push) begin
      last_flags[push_index] <= from_egress_last;
    end
  end

  // STATUS SNAPSHOT
  // The core pushes its status whenever the two-entry FIFO has room, and the TCK side pops every
  // word into the snapshot. While the crossing is being cleared the snapshot reads zero.
  logic status_valid;
  logic status_active;
  logic status_write_ready;
  logic status_write_active;
  word_t status_word;
  word_t status_data;
  word_t snapshot;
  logic [$clog2(STATUS_DEPTH):0] status_write_count;

  always_comb begin
    status_word = status;
    status_word[STATUS_BOOT_DONE_BIT] = boot_done;
    status_word[STATUS_READY_BIT] = 1'b0;
  end

  tmb_async_fifo #(
      .WIDTH(WORD_BITS),
      .DEPTH(STATUS_DEPTH)
  ) status_fifo (
      .write_clk(clk),
      .write_rst(rst),
      .write_flush(1'b0),
      .write_valid(1'b1),
      .write_ready(status_write_ready),
      .write_data(status_word),
      .write_active(status_write_active),
      .write_count(status_write_count),
      .read_clk(tck),
      .read_rst(tap_in_reset),
      .read_flush(1'b0),
      .read_valid(status_valid),
      .read_ready(1'b1),
      .read_data(status_data),
      .read_active(status_active)
  );

  always_ff @(posedge tck) begin
    if (tap_in_reset || !status_active) begin
      snapshot <= '0;
    end else if (status_valid) begin
      snapshot <= status_data;
    end
  end

  // PACKET READINESS
  // Boot done is taken from the snapshot and not from a synchronizer of its own, so every capture
  // that shows PACKET ready also shows boot done, whatever the host did with TCK before it.
  logic snapshot_boot_done;
  logic packet_ready;

  assign snapshot_boot_done = snapshot[STATUS_BOOT_DONE_BIT];
  assign packet_ready = inbound_active && outbound_active && snapshot_boot_done;
  assign packet_in_ready = packet_ready && inbound_ready;
  assign packet_out_valid = packet_ready && outbound_valid;

  always_comb begin
    status_snapshot = snapshot;
    status_snapshot[STATUS_READY_BIT] = packet_ready;
  end

  // The clk side reads only the FIFOs' data flags and the outbound count, the TCK side decides
  // readiness. The core's own bits 0 and 2 are replaced above.
  // verilator lint_off UNUSEDSIGNAL
  logic unused_flags;
  assign unused_flags = ^{inbound_read_active, inbound_write_count, status_write_ready,
                          status_write_active, status_write_count, status[STATUS_BOOT_DONE_BIT],
                          status[STATUS_READY_BIT], snapshot[STATUS_READY_BIT]};
  // verilator lint_on UNUSEDSIGNAL

endmodule
