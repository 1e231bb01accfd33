// Buffer, table and merged-response properties of tmb_merge.
// Checkers read only the fields they check, so unused bits are waived for the whole module.
/* verilator lint_off UNUSEDSIGNAL */
module tmb_merge_checker
  import tmb_pkg::*;
#(
    parameter int RESPONSE_WORDS = 5,
    parameter int ENTRIES = 8,
    localparam int INDEX_BITS = $clog2(ENTRIES),
    localparam int FIFO_COUNT_BITS = $clog2(RESPONSE_WORDS + 1)
) (
    input logic                         clk,
    input logic                         rst,
    input logic                         response_valid,
    input flit_t                        response_flit,
    input logic                         fifo_full,
    input logic   [FIFO_COUNT_BITS-1:0] fifo_count,
    input logic                         alloc_valid,
    input logic                         alloc_ready,
    input port_e                        alloc_port,
    input epoch_t                       alloc_epoch,
    input seq_t                         alloc_seq,
    input logic   [ NODE_MASK_BITS-1:0] alloc_mask,
    input logic   [     INDEX_BITS-1:0] free_index,
    input logic   [        ENTRIES-1:0] entry_valid,
    input logic   [        ENTRIES-1:0] entry_complete,
    input logic                         commit,
    input logic   [     INDEX_BITS-1:0] part_index,
    input logic   [ NODE_MASK_BITS-1:0] commit_bit,
    input logic   [ NODE_MASK_BITS-1:0] commit_expected,
    input logic   [ NODE_MASK_BITS-1:0] commit_previous,
    input logic                         emit_start,
    input logic   [     INDEX_BITS-1:0] ready_index,
    input logic                         emit_free,
    input logic   [     INDEX_BITS-1:0] emit_index,
    input logic   [ NODE_MASK_BITS-1:0] emit_expected,
    input logic   [ NODE_MASK_BITS-1:0] emit_responders,
    input logic                         out_valid,
    input logic                         out_ready,
    input flit_t                        out_flit,
    input logic                         ring_answered
);

  // RESPONSE CHANNEL
  assert property (@(posedge clk) disable iff (rst) response_valid |-> !fifo_full)
  else $error("tmb_merge: response word arrived without a credit");

  assert property (@(posedge clk) disable iff (rst) fifo_count <= FIFO_COUNT_BITS'(RESPONSE_WORDS))
  else $error("tmb_merge: buffer above its size");

  logic response_open;

  always_ff @(posedge clk) begin
    if (rst) begin
      response_open <= 1'b0;
    end else if (response_valid) begin
      response_open <= !response_flit.last;
    end
  end

  assert property (@(posedge clk) disable iff (rst)
      response_valid |-> (response_flit.first == !response_open)
      && !(response_flit.first && response_flit.last))
  else $error("tmb_merge: response packet framing broken");

  // TABLE
  assert property (@(posedge clk) disable iff (rst)
      alloc_valid && alloc_ready |-> !entry_valid[free_index])
  else $error("tmb_merge: allocation over a live entry");

  assert property (@(posedge clk) disable iff (rst) alloc_valid && alloc_ready |-> alloc_mask != '0)
  else $error("tmb_merge: entry allocated with no expected node");

  assert property (@(posedge clk) disable iff (rst)
      commit |-> entry_valid[part_index] && !entry_complete[part_index])
  else $error("tmb_merge: part merged into a free or finished entry");

  assert property (@(posedge clk) disable iff (rst)
      commit |-> ((commit_bit & commit_expected) != '0) && ((commit_bit & commit_previous) == '0))
  else $error("tmb_merge: part from an unexpected node or a node that already answered");

  assert property (@(posedge clk) disable iff (rst)
      emit_start |-> entry_valid[ready_index] && entry_complete[ready_index])
  else $error("tmb_merge: merged response started from an incomplete entry");

  assert property (@(posedge clk) disable iff (rst)
      emit_free |-> entry_valid[emit_index] && (emit_responders == emit_expected))
  else $error("tmb_merge: merged response does not cover the expected nodes");

  // One merged response for every allocation, and none without one
  logic [ENTRIES-1:0] armed;

  always_ff @(posedge clk) begin
    if (rst) begin
      armed <= '0;
    end else begin
      if (alloc_valid && alloc_ready) begin
        armed[free_index] <= 1'b1;
      end
      if (emit_free) begin
        armed[emit_index] <= 1'b0;
      end
    end
  end

  assert property (@(posedge clk) disable iff (rst) emit_free |-> armed[emit_index])
  else $error("tmb_merge: second merged response for one multicast");

  assert property (@(posedge clk) disable iff (rst) armed == entry_valid)
  else $error("tmb_merge: table entries differ from allocations");

  // Keys are unique in the table
  port_e key_port[ENTRIES];
  epoch_t key_epoch[ENTRIES];
  seq_t key_seq[ENTRIES];
  logic [ENTRIES-1:0] key_clash;

  always_ff @(posedge clk) begin
    if (alloc_valid && alloc_ready) begin
      key_port[free_index]  <= alloc_port;
      key_epoch[free_index] <= alloc_epoch;
      key_seq[free_index]   <= alloc_seq;
    end
  end

  always_comb begin
    for (int i = 0; i < ENTRIES; i++) begin
      key_clash[i] = armed[i] && (key_port[i] == alloc_port) && (key_epoch[i] == alloc_epoch)
          && (key_seq[i] == alloc_seq);
    end
  end

  assert property (@(posedge clk) disable iff (rst) alloc_valid && alloc_ready |-> key_clash == '0)
  else $error("tmb_merge: two live entries with one key");

  // EGRESS STREAM
  assert property (@(posedge clk) disable iff (rst)
      out_valid && !out_ready |=> out_valid && $stable(
      out_flit
  ))
  else $error("tmb_merge: response flit dropped or changed while waiting");

  logic out_open;

  always_ff @(posedge clk) begin
    if (rst) begin
      out_open <= 1'b0;
    end else if (out_valid && out_ready) begin
      out_open <= !out_flit.last;
    end
  end

  assert property (@(posedge clk) disable iff (rst)
      out_valid |-> (out_flit.first == !out_open) && !(out_flit.first && out_flit.last))
  else $error("tmb_merge: response packets interleaved at the egress");

  // COVERAGE
  cover property (@(posedge clk) disable iff (rst) alloc_valid && !alloc_ready);
  cover property (@(posedge clk) disable iff (rst) &entry_valid);
  cover property (@(posedge clk) disable iff (rst) ring_answered && alloc_valid && alloc_ready);


  // FORMAL PROOF PROPERTIES
  assert property (@(posedge clk) disable iff (rst) alloc_valid && alloc_ready |-> !(&entry_valid))
  else $error("tmb_merge: allocation into a full table");
endmodule
/* verilator lint_on UNUSEDSIGNAL */

bind tmb_merge tmb_merge_checker #(
    .RESPONSE_WORDS(RESPONSE_WORDS),
    .ENTRIES       (ENTRIES)
) merge_checker (
    .clk            (clk),
    .rst            (rst),
    .response_valid (ring_response.valid),
    .response_flit  (ring_response.flit),
    .fifo_full      (fifo_full),
    .fifo_count     (fifo_count),
    .alloc_valid    (alloc_valid),
    .alloc_ready    (alloc_ready),
    .alloc_port     (alloc_port),
    .alloc_epoch    (alloc_epoch),
    .alloc_seq      (alloc_seq),
    .alloc_mask     (alloc_mask),
    .free_index     (free_index),
    .entry_valid    (entry_valid),
    .entry_complete (entry_complete),
    .commit         (commit),
    .part_index     (part_index),
    .commit_bit     (commit_bit),
    .commit_expected(commit_entry.expected),
    .commit_previous(commit_entry.responders),
    .emit_start     (emit_start),
    .ready_index    (ready_index),
    .emit_free      (emit_free),
    .emit_index     (emit_index),
    .emit_expected  (emit_entry.expected),
    .emit_responders(emit_entry.responders),
    .out_valid      (out_valid),
    .out_ready      (egress_response.ready),
    .out_flit       (out_flit),
    .ring_answered  (ring_answered)
);
