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
    input logic                         fifo_pop,
    input flit_t                        fifo_flit,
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
    input logic                         part_live,
    input logic                         part_take,
    input logic                         part_complete,
    input logic   [ NODE_MASK_BITS-1:0] part_responders,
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
  else $error("tmb_merge: ring sent a part for a free or finished entry");

  assert property (@(posedge clk) disable iff (rst)
      commit |-> ((commit_bit & commit_expected) != '0) && ((commit_bit & commit_previous) == '0))
  else
    $error("tmb_merge: ring sent a part from an unexpected node or a node that already answered");

  // The part's fields, formed at its command word, still match the table at the commit
  assert property (@(posedge clk) disable iff (rst)
      commit && part_live |-> part_take == (entry_valid[part_index] && !entry_complete[part_index]
      && ((commit_bit & commit_expected) != '0) && ((commit_bit & commit_previous) == '0)))
  else $error("tmb_merge: part taken on a stale view of its entry");

  assert property (@(posedge clk) disable iff (rst)
      commit && part_live |-> part_responders == (commit_previous | commit_bit)
      && part_complete == ((commit_previous | commit_bit) == commit_expected))
  else $error("tmb_merge: part completion or responders stale at the commit");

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

  // MERGED CONTENTS
  // A model of its own follows each word that leaves the input buffer. A part belongs to the live
  // entry whose key its command word carries, and is merged into the model at its last word. The
  // merged answer must carry the model's bitmaps, flags and count, which are taken when its
  // command word leaves, because its entry can be reused before its last word leaves.
  logic [NODE_MASK_BITS-1:0] model_responders[ENTRIES];
  logic [NODE_MASK_BITS-1:0] model_errors[ENTRIES];
  word_t model_flags[ENTRIES];
  word_t model_total[ENTRIES];

  route_t pop_route;
  command_t pop_command;
  logic pop_command_next;  // the next word is a command word
  logic [NODE_MASK_BITS-1:0] pop_bit;
  logic pop_part;
  logic [INDEX_BITS-1:0] pop_index;
  logic pop_error;
  word_t pop_flags;
  word_t pop_count;
  logic [1:0] pop_word;  // words after the command word, saturating
  logic [ENTRIES-1:0] pop_match;
  logic [INDEX_BITS-1:0] pop_match_index;
  logic part_now;
  logic [INDEX_BITS-1:0] part_index_now;
  logic part_error_now;
  word_t part_flags_now;
  word_t part_count_now;

  assign pop_route   = route_t'(fifo_flit.data);
  assign pop_command = command_t'(fifo_flit.data);

  always_comb begin
    pop_match_index = '0;
    for (int i = ENTRIES - 1; i >= 0; i--) begin
      pop_match[i] = armed[i] && (key_port[i] == fifo_flit.port) &&
          (key_epoch[i] == fifo_flit.epoch) && (key_seq[i] == pop_command.seq);
      if (pop_match[i]) begin
        pop_match_index = INDEX_BITS'(i);
      end
    end
  end

  always_comb begin
    part_now = pop_command_next ? (pop_match != '0) : pop_part;
    part_index_now = pop_command_next ? pop_match_index : pop_index;
    part_error_now = pop_command_next ? (pop_command.status != ST_OK) : pop_error;
    part_flags_now = (!pop_command_next && pop_word == 2'd1) ? fifo_flit.data : pop_flags;
    part_count_now = (!pop_command_next && pop_word == 2'd2) ? fifo_flit.data : pop_count;
    if (pop_command_next) begin
      part_flags_now = '0;
      part_count_now = '0;
    end
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      pop_command_next <= 1'b0;
      pop_part <= 1'b0;
    end else if (fifo_pop) begin
      pop_command_next <= fifo_flit.first;
      pop_part <= part_now;
      pop_index <= part_index_now;
      pop_error <= part_error_now;
      pop_flags <= part_flags_now;
      pop_count <= part_count_now;
      if (fifo_flit.first) begin
        pop_bit <= NODE_MASK_BITS'(1) << pop_route.dest;
      end
      if (fifo_flit.first || pop_command_next) begin
        pop_word <= 2'd1;
      end else if (pop_word != '1) begin
        pop_word <= pop_word + 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (alloc_valid && alloc_ready) begin
      model_responders[free_index] <= '0;
      model_errors[free_index] <= '0;
      model_flags[free_index] <= '0;
      model_total[free_index] <= '0;
    end
    if (fifo_pop && fifo_flit.last && !fifo_flit.first && part_now) begin
      model_responders[part_index_now] <= model_responders[part_index_now] | pop_bit;
      if (part_error_now) begin
        model_errors[part_index_now] <= model_errors[part_index_now] | pop_bit;
      end
      model_flags[part_index_now] <= model_flags[part_index_now] | part_flags_now;
      model_total[part_index_now] <= model_total[part_index_now] + part_count_now;
    end
  end

  // Answers at the egress
  route_t out_route;
  command_t out_command;
  logic [2:0] out_word;
  logic [ENTRIES-1:0] out_match;
  logic [INDEX_BITS-1:0] out_index;
  logic answer_open;
  logic [NODE_MASK_BITS-1:0] answer_responders;
  logic [NODE_MASK_BITS-1:0] answer_errors;
  word_t answer_flags;
  word_t answer_total;

  assign out_command = command_t'(out_flit.data);

  always_comb begin
    out_index = '0;
    for (int i = ENTRIES - 1; i >= 0; i--) begin
      out_match[i] = armed[i] && (key_port[i] == out_flit.port) &&
          (key_epoch[i] == out_flit.epoch) && (key_seq[i] == out_command.seq);
      if (out_match[i]) begin
        out_index = INDEX_BITS'(i);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      out_word <= '0;
      answer_open <= 1'b0;
    end else if (out_valid && out_ready) begin
      out_word <= out_flit.first ? 3'd1 : out_word + 1'b1;
      if (out_flit.first) begin
        out_route <= route_t'(out_flit.data);
      end
      if (out_word == 3'd1) begin
        answer_open <= out_route.broadcast;
        answer_responders <= model_responders[out_index];
        answer_errors <= model_errors[out_index];
        answer_flags <= model_flags[out_index];
        answer_total <= model_total[out_index];
      end
      if (out_flit.last) begin
        answer_open <= 1'b0;
      end
    end
  end

  assert property (@(posedge clk) disable iff (rst)
      out_valid && out_word == 3'd1 && out_route.broadcast |-> out_match != '0 &&
      out_route.node_mask == model_responders[out_index] &&
      out_command.length == 9'd3 &&
      out_command.status == ((model_errors[out_index] != '0) ? ST_NODE_ERROR : ST_OK))
  else $error("tmb_merge: merged answer header disagrees with its parts");

  assert property (@(posedge clk) disable iff (rst)
      out_valid && answer_open && out_word == 3'd2 |->
      out_flit.data == {answer_errors, answer_responders})
  else $error("tmb_merge: merged answer bitmaps disagree with its parts");

  assert property (@(posedge clk) disable iff (rst)
      out_valid && answer_open && out_word == 3'd3 |-> out_flit.data == answer_flags)
  else $error("tmb_merge: merged answer flags disagree with its parts");

  assert property (@(posedge clk) disable iff (rst)
      out_valid && answer_open && out_word == 3'd4 |-> out_flit.data == answer_total &&
      out_flit.last)
  else $error("tmb_merge: merged answer count disagrees with its parts");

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
    .fifo_pop       (fifo_pop),
    .fifo_flit      (fifo_flit),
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
    .commit_bit     (part_bit),
    .commit_expected(entry[part_index].expected),
    .commit_previous(entry[part_index].responders),
    .part_live      (part_live),
    .part_take      (part_take),
    .part_complete  (part_complete),
    .part_responders(part_responders),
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
