// Response merge table at the return of the ring's response channel.
module tmb_merge
  import tmb_pkg::*;
  import tmb_build_pkg::*;
#(
    parameter int RESPONSE_WORDS = 5,  // input buffer, equal to the last node's response credits
    localparam int ENTRIES = 8,
    localparam int INDEX_BITS = $clog2(ENTRIES),
    localparam int COUNT_BITS = $clog2(ENTRIES + 1)
) (
    input logic clk,
    input logic rst,

    // RING RESPONSE CHANNEL
    tmb_ring_if.rx ring_response,

    // ALLOCATION
    input  logic                        alloc_valid,
    output logic                        alloc_ready,
    input  port_e                       alloc_port,
    input  epoch_t                      alloc_epoch,
    input  seq_t                        alloc_seq,
    input  logic   [NODE_MASK_BITS-1:0] alloc_mask,

    // EGRESS
           tmb_stream_if.source egress_response,
    output logic                ring_answered,

    // STATUS
    output logic [COUNT_BITS-1:0] entries_used
);

  localparam int FLIT_BITS = $bits(flit_t);
  localparam int PART_WORD_BITS = 2;
  localparam int HALF_BITS = WORD_BITS / 2;
  localparam int EMIT_WORD_BITS = 3;
  localparam logic [EMIT_WORD_BITS-1:0] EMIT_LAST = 3'd4;
  localparam len_t MERGED_LENGTH = 9'd3;

  typedef struct packed {
    port_e                     port;
    epoch_t                    epoch;
    seq_t                      seq;
    logic [OPCODE_BITS-1:0]    opcode;
    logic [SLOT_MASK_BITS-1:0] slot_mask;
    logic [NODE_MASK_BITS-1:0] expected;
    logic [NODE_MASK_BITS-1:0] responders;
    logic [NODE_MASK_BITS-1:0] errors;
    word_t                     flags;
    word_t                     total;
  } entry_t;

  // INPUT BUFFER
  logic fifo_empty;
  logic fifo_pop;
  flit_t fifo_flit;
  logic response_credit;

  // Credits keep the buffer from filling, which the checker watches.
  /* verilator lint_off UNUSEDSIGNAL */
  logic fifo_full;
  logic [$clog2(RESPONSE_WORDS+1)-1:0] fifo_count;
  /* verilator lint_on UNUSEDSIGNAL */

  tmb_fifo #(
      .WIDTH(FLIT_BITS),
      .DEPTH(RESPONSE_WORDS)
  ) input_fifo (
      .clk      (clk),
      .rst      (rst),
      .flush    (1'b0),
      .push     (ring_response.valid),
      .push_data(ring_response.flit),
      .full     (fifo_full),
      .pop      (fifo_pop),
      .pop_data (fifo_flit),
      .empty    (fifo_empty),
      .count    (fifo_count)
  );

  always_ff @(posedge clk) begin
    if (rst) begin
      response_credit <= 1'b0;
    end else begin
      response_credit <= fifo_pop;
    end
  end

  assign ring_response.credit = response_credit;

  // TABLE
  logic [ENTRIES-1:0] entry_valid;
  logic [ENTRIES-1:0] entry_complete;
  entry_t entry[ENTRIES];

  logic [ENTRIES-1:0] lookup_match;
  logic [ENTRIES-1:0] alloc_match;
  logic [INDEX_BITS-1:0] lookup_index;
  logic [INDEX_BITS-1:0] free_index;
  logic [INDEX_BITS-1:0] ready_index;
  logic [ENTRIES-1:0] entry_ready;

  // Field views of whole words, of which only a few fields are read
  /* verilator lint_off UNUSEDSIGNAL */
  command_t fifo_command;
  route_t b_route;
  command_t b_command;
  entry_t emit_entry;
  entry_t part_entry;
  /* verilator lint_on UNUSEDSIGNAL */

  assign fifo_command = command_t'(fifo_flit.data);
  assign entry_ready  = entry_valid & entry_complete;

  always_comb begin
    for (int i = 0; i < ENTRIES; i++) begin
      lookup_match[i] = entry_valid[i] && (entry[i].port == fifo_flit.port)
          && (entry[i].epoch == fifo_flit.epoch) && (entry[i].seq == fifo_command.seq);
      alloc_match[i] = entry_valid[i] && (entry[i].port == alloc_port)
          && (entry[i].epoch == alloc_epoch) && (entry[i].seq == alloc_seq);
    end
  end

  // Lowest index of each set
  always_comb begin
    lookup_index = '0;
    free_index   = '0;
    ready_index  = '0;
    for (int i = ENTRIES - 1; i >= 0; i--) begin
      if (lookup_match[i]) begin
        lookup_index = INDEX_BITS'(i);
      end
      if (!entry_valid[i]) begin
        free_index = INDEX_BITS'(i);
      end
      if (entry_ready[i]) begin
        ready_index = INDEX_BITS'(i);
      end
    end
  end

  // A key still in the table is held back too, so a stale entry of a wrapped epoch never
  // collects parts of a new command.
  assign alloc_ready = !(&entry_valid) && !(|alloc_match);

  // STAGE A, LOOKUP
  logic a_valid;
  flit_t a_flit;
  logic a_hit;
  logic [INDEX_BITS-1:0] a_index;
  logic a_to_b;
  logic expect_command;
  logic [ENTRIES-1:0] free_mask;

  assign fifo_pop = !fifo_empty && (!a_valid || a_to_b);

  always_ff @(posedge clk) begin
    if (rst) begin
      a_valid <= 1'b0;
      a_hit <= 1'b0;
      expect_command <= 1'b0;
    end else begin
      if (fifo_pop) begin
        a_valid <= 1'b1;
        expect_command <= fifo_flit.first;
        if (expect_command) begin
          a_hit <= |(lookup_match & ~free_mask);
        end
      end else if (a_to_b) begin
        a_valid <= 1'b0;
      end
      if (!(fifo_pop && expect_command) && free_mask[a_index]) begin
        a_hit <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (fifo_pop) begin
      a_flit <= fifo_flit;
      if (expect_command) begin
        a_index <= lookup_index;
      end
    end
  end

  // STAGE B, PASS OR COLLECT
  logic  b_valid;
  flit_t b_flit;
  logic  b_leave;
  logic  part_mode;
  logic  pass_first;
  logic  pass_rest;
  logic  part_first;
  logic  part_rest;
  logic  out_valid;
  logic  out_open;
  logic  emit_active;
  logic  emit_start;
  logic  pass_active;

  assign b_route = route_t'(b_flit.data);
  assign b_command = command_t'(b_flit.data);
  assign out_open = !out_valid || egress_response.ready;
  assign emit_start = !emit_active && !pass_active && (|entry_ready);

  assign part_first = b_valid && b_flit.first && a_valid && a_hit;
  assign pass_first = b_valid && b_flit.first && a_valid && !a_hit && !emit_active && !emit_start
      && out_open;
  assign part_rest = b_valid && !b_flit.first && part_mode;
  assign pass_rest = b_valid && !b_flit.first && !part_mode && out_open;
  assign b_leave = part_first || pass_first || part_rest || pass_rest;
  assign a_to_b = a_valid && (!b_valid || b_leave);

  always_ff @(posedge clk) begin
    if (rst) begin
      b_valid <= 1'b0;
      part_mode <= 1'b0;
      pass_active <= 1'b0;
    end else begin
      if (pass_first) begin
        pass_active <= 1'b1;
      end else if (pass_rest && b_flit.last) begin
        pass_active <= 1'b0;
      end
      if (a_to_b) begin
        b_valid <= 1'b1;
      end else if (b_leave) begin
        b_valid <= 1'b0;
      end
      if (part_first) begin
        part_mode <= 1'b1;
      end else if (pass_first) begin
        part_mode <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (a_to_b) begin
      b_flit <= a_flit;
    end
  end

  // PART CAPTURE
  logic [INDEX_BITS-1:0] part_index;
  logic [NODE_BITS-1:0] part_node;
  logic [SLOT_MASK_BITS-1:0] part_slots;
  logic [OPCODE_BITS-1:0] part_opcode;
  word_t part_flags;
  logic [HALF_BITS:0] part_low;  // lower half of the sum, with its carry
  logic [HALF_BITS-1:0] part_high;  // upper half of the sum, without that carry
  logic [PART_WORD_BITS-1:0] part_word;  // words after the route word, saturating
  logic part_live;
  logic part_take;  // the entry waits for this node
  logic part_leads;  // first answer, which gives the entry its opcode and slots
  logic part_complete;  // last answer
  logic [NODE_MASK_BITS-1:0] part_bit;
  logic [NODE_MASK_BITS-1:0] part_responders;
  logic [NODE_MASK_BITS-1:0] part_errors;
  logic commit;
  logic commit_take;

  // A part whose entry is freed before its commit, that comes from a node outside the mask or that
  // repeats a node's answer is dropped. The ring never sends one, but a stray part must neither
  // land in the next multicast of its entry nor keep an entry from completing.
  always_ff @(posedge clk) begin
    if (rst) begin
      commit <= 1'b0;
      part_live <= 1'b0;
    end else begin
      commit <= part_rest && b_flit.last;
      if (part_first) begin
        part_live <= !free_mask[a_index];
      end else if (free_mask[part_index]) begin
        part_live <= 1'b0;
      end
    end
  end

  // The entry is read at the command word, and the part's take, completion and new fields are formed
  // from it there, so the commit only writes them back. The count is added to the total in halves in
  // its own clock, and the commit adds the carry into the upper half. The previous part's commit has
  // always been written by the command word, and a freed entry clears part_live, so the entry cannot
  // change between the command word and the commit.
  assign part_entry = entry[part_index];
  assign part_bit   = NODE_MASK_BITS'(1) << part_node;

  always_ff @(posedge clk) begin
    if (part_first) begin
      part_index <= a_index;
      part_node  <= b_route.dest[NODE_BITS-1:0];
      part_slots <= b_route.slot_mask;
      part_word  <= '0;
    end else if (part_rest) begin
      unique case (part_word)
        2'd0: begin
          part_opcode <= b_command.opcode;
          part_take <= entry_valid[part_index] && !entry_complete[part_index]
              && ((part_entry.expected & part_bit) != '0)
              && ((part_entry.responders & part_bit) == '0);
          part_leads <= part_entry.responders == '0;
          part_complete <= (part_entry.responders | part_bit) == part_entry.expected;
          part_responders <= part_entry.responders | part_bit;
          part_errors <= (b_command.status != ST_OK) ? (part_entry.errors | part_bit) :
              part_entry.errors;
          part_flags <= part_entry.flags;
          part_low <= {1'b0, part_entry.total[HALF_BITS-1:0]};
          part_high <= part_entry.total[WORD_BITS-1:HALF_BITS];
        end
        2'd1: part_flags <= part_flags | b_flit.data;
        2'd2: begin
          part_low  <= part_low[HALF_BITS-1:0] + (HALF_BITS + 1)'(b_flit.data[HALF_BITS-1:0]);
          part_high <= part_high + b_flit.data[WORD_BITS-1:HALF_BITS];
        end
        default: ;
      endcase
      if (part_word != '1) begin
        part_word <= part_word + 1'b1;
      end
    end
  end

  // MERGED RESPONSE
  logic [INDEX_BITS-1:0] emit_index;
  logic [EMIT_WORD_BITS-1:0] emit_word;
  logic emit_go;
  flit_t emit_flit;
  route_t merged_route;
  command_t merged_command;

  assign emit_go = emit_active && out_open;
  assign emit_entry = entry[emit_index];

  always_comb begin
    merged_route = '0;
    merged_route.broadcast = 1'b1;
    merged_route.node_mask = emit_entry.responders;
    merged_route.slot_mask = emit_entry.slot_mask;

    merged_command = '0;
    merged_command.opcode = emit_entry.opcode | RESPONSE_BIT;
    merged_command.length = MERGED_LENGTH;
    merged_command.seq = emit_entry.seq;
    merged_command.status = (emit_entry.errors != '0) ? ST_NODE_ERROR : ST_OK;

    emit_flit = '0;
    emit_flit.first = (emit_word == '0);
    emit_flit.last = (emit_word == EMIT_LAST);
    emit_flit.port = emit_entry.port;
    emit_flit.epoch = emit_entry.epoch;
    emit_flit.verdict = VERDICT_NONE;
    unique case (emit_word)
      3'd0: emit_flit.data = word_t'(merged_route);
      3'd1: emit_flit.data = word_t'(merged_command);
      3'd2: emit_flit.data = {emit_entry.errors, emit_entry.responders};
      3'd3: emit_flit.data = emit_entry.flags;
      default: emit_flit.data = emit_entry.total;
    endcase
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      emit_active <= 1'b0;
      emit_index  <= '0;
      emit_word   <= '0;
    end else if (emit_start) begin
      emit_active <= 1'b1;
      emit_index  <= ready_index;
      emit_word   <= '0;
    end else if (emit_go) begin
      if (emit_word == EMIT_LAST) begin
        emit_active <= 1'b0;
      end
      emit_word <= emit_word + 1'b1;
    end
  end

  // TABLE UPDATE
  logic emit_free;

  assign emit_free   = emit_go && (emit_word == EMIT_LAST);
  assign free_mask   = emit_free ? (ENTRIES'(1) << emit_index) : '0;
  assign commit_take = commit && part_live && part_take;

  always_ff @(posedge clk) begin
    if (rst) begin
      entry_valid <= '0;
      entry_complete <= '0;
    end else begin
      if (alloc_valid && alloc_ready) begin
        entry_valid[free_index] <= 1'b1;
        entry_complete[free_index] <= 1'b0;
      end
      if (commit_take) begin
        entry_complete[part_index] <= part_complete;
      end
      if (emit_free) begin
        entry_valid[emit_index] <= 1'b0;
        entry_complete[emit_index] <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (alloc_valid && alloc_ready) begin
      entry[free_index].port <= alloc_port;
      entry[free_index].epoch <= alloc_epoch;
      entry[free_index].seq <= alloc_seq;
      entry[free_index].opcode <= '0;
      entry[free_index].slot_mask <= '0;
      entry[free_index].expected <= alloc_mask;
      entry[free_index].responders <= '0;
      entry[free_index].errors <= '0;
      entry[free_index].flags <= '0;
      entry[free_index].total <= '0;
    end
    if (commit_take) begin
      if (part_leads) begin
        entry[part_index].opcode <= part_opcode;
        entry[part_index].slot_mask <= part_slots;
      end
      entry[part_index].responders <= part_responders;
      entry[part_index].errors <= part_errors;
      entry[part_index].flags <= part_flags;
      entry[part_index].total <= {
        part_high + HALF_BITS'(part_low[HALF_BITS]), part_low[HALF_BITS-1:0]
      };
    end
  end

  // OCCUPANCY
  always_ff @(posedge clk) begin
    if (rst) begin
      entries_used <= '0;
    end else begin
      entries_used <= COUNT_BITS'($countones(entry_valid));
    end
  end

  // OUTPUT REGISTER
  flit_t out_flit;

  always_ff @(posedge clk) begin
    if (rst) begin
      out_valid <= 1'b0;
      ring_answered <= 1'b0;
    end else begin
      if (out_open) begin
        out_valid <= pass_first || pass_rest || emit_go;
      end
      ring_answered <= (pass_rest && b_flit.last) || emit_free;
    end
  end

  always_ff @(posedge clk) begin
    if (pass_first || pass_rest) begin
      out_flit <= b_flit;
    end else if (emit_go) begin
      out_flit <= emit_flit;
    end
  end

  assign egress_response.valid = out_valid;
  assign egress_response.flit  = out_flit;

endmodule
