module tmb_merge_props
  import tmb_pkg::*;
  import tmb_build_pkg::*;
#(
    parameter int RESPONSE_WORDS = 5,
    parameter int ENTRIES = 8
) (
    input logic                       clk,
    input logic                       rst,
    input logic                       response_valid,
    input flit_t                      response_flit,
    input logic                       alloc_valid,
    input port_e                      alloc_port,
    input epoch_t                     alloc_epoch,
    input seq_t                       alloc_seq,
    input logic  [NODE_MASK_BITS-1:0] alloc_mask,
    input logic                       out_ready,
    input port_e                      pick_port,
    input epoch_t                     pick_epoch,
    input seq_t                       pick_seq
);

  localparam int CREDIT_BITS = $clog2(RESPONSE_WORDS + 1);
  localparam int COUNT_BITS = $clog2(ENTRIES + 1);
  localparam logic [NODE_MASK_BITS-1:0] NODES_PRESENT = NODE_MASK_BITS'((1 << NODES) - 1);

  tmb_ring_if response_bus ();
  tmb_stream_if egress_bus ();
  logic alloc_ready;
  logic ring_answered;
  logic [COUNT_BITS-1:0] entries_used;

  assign response_bus.valid = response_valid;
  assign response_bus.flit = response_flit;
  assign egress_bus.ready = out_ready;

  tmb_merge #(
      .RESPONSE_WORDS(RESPONSE_WORDS)
  ) dut (
      .clk            (clk),
      .rst            (rst),
      .ring_response  (response_bus),
      .alloc_valid    (alloc_valid),
      .alloc_ready    (alloc_ready),
      .alloc_port     (alloc_port),
      .alloc_epoch    (alloc_epoch),
      .alloc_seq      (alloc_seq),
      .alloc_mask     (alloc_mask),
      .egress_response(egress_bus),
      .ring_answered  (ring_answered),
      .entries_used   (entries_used)
  );

  // RESET AT START
  logic started = 1'b0;

  always_ff @(posedge clk) begin
    started <= 1'b1;
  end

  always_comb begin
    if (!started) begin
      assume (rst);
    end else begin
      assume (!rst);
    end
  end

  // TRACKED MULTICAST
  // The key is picked by the solver at reset. The multicast allocated with it is followed to its
  // answer, and no other packet on the ring carries the key.
  port_e tracked_port;
  epoch_t tracked_epoch;
  seq_t tracked_seq;

  always_ff @(posedge clk) begin
    if (rst) begin
      tracked_port  <= pick_port;
      tracked_epoch <= pick_epoch;
      tracked_seq   <= pick_seq;
    end
  end

  logic alloc_fire;
  logic alloc_tracked;
  logic tracked_live;  // allocated and not yet answered
  logic tracked_done;
  logic [NODE_MASK_BITS-1:0] expected;
  logic [NODE_MASK_BITS-1:0] responders;
  logic [NODE_MASK_BITS-1:0] errors;
  word_t flags;
  word_t total;
  logic [CREDIT_BITS-1:0] credits;

  assign alloc_fire = alloc_valid && alloc_ready;
  assign alloc_tracked = alloc_port == tracked_port && alloc_epoch == tracked_epoch &&
      alloc_seq == tracked_seq;

  // ALLOCATION CONTRACT
  // Injection allocates a multicast to nodes of the build, and never twice with the key.
  always_comb begin
    if (started && !rst && alloc_valid) begin
      assume (alloc_mask != '0);
      assume ((alloc_mask & ~NODES_PRESENT) == '0);
      assume (!(alloc_tracked && (tracked_live || tracked_done)));
    end
  end

  // RING CONTRACT
  // Words are sent only against credits. Node responses have a route and a command word, with
  // broadcast 0 and dest naming the node.
  logic in_open;
  logic in_second;
  logic [2:0] in_word;  // words after the command word, saturating
  route_t in_route;
  logic in_tracked;  // the packet arriving carries the key
  command_t in_command;
  logic part_error;
  word_t part_flags;
  word_t part_count;

  assign in_command = command_t'(response_flit.data);

  always_comb begin
    if (started && !rst && response_valid) begin
      assume (credits != '0);
      assume (response_flit.first == !in_open);
      if (response_flit.first) begin
        assume (!response_flit.last);
        assume (!route_t'(response_flit.data).broadcast);
        assume (int'(route_t'(response_flit.data).dest) < NODES);
      end
      if (in_second && response_flit.port == tracked_port && response_flit.epoch == tracked_epoch &&
          in_command.seq == tracked_seq) begin
        assume (tracked_live);
        assume (expected[in_route.dest]);
        assume (!responders[in_route.dest]);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      credits <= CREDIT_BITS'(RESPONSE_WORDS);
      in_open <= 1'b0;
      in_second <= 1'b0;
      in_tracked <= 1'b0;
      in_word <= '0;
    end else begin
      credits <= credits + CREDIT_BITS'(response_bus.credit) - CREDIT_BITS'(response_valid);
      if (response_valid) begin
        in_open   <= !response_flit.last;
        in_second <= response_flit.first;
        if (response_flit.first) begin
          in_route <= route_t'(response_flit.data);
          in_word  <= '0;
        end else if (in_word != '1) begin
          in_word <= in_word + 1'b1;
        end
        if (in_second) begin
          in_tracked <= response_flit.port == tracked_port &&
              response_flit.epoch == tracked_epoch && in_command.seq == tracked_seq;
          part_error <= in_command.status != ST_OK;
          part_flags <= '0;
          part_count <= '0;
        end
        if (!response_flit.first && !in_second && in_word == 3'd1) begin
          part_flags <= response_flit.data;
        end
        if (!response_flit.first && !in_second && in_word == 3'd2) begin
          part_count <= response_flit.data;
        end
      end
    end
  end

  // Parts of the tracked multicast as they were sent, counted at their last word
  logic part_end;
  logic [NODE_MASK_BITS-1:0] part_bit;

  assign part_end = response_valid && response_flit.last && !response_flit.first &&
      (in_second ? (response_flit.port == tracked_port && response_flit.epoch == tracked_epoch &&
                    in_command.seq == tracked_seq) : in_tracked);
  assign part_bit = NODE_MASK_BITS'(1) << in_route.dest;

  word_t part_flags_now;
  word_t part_count_now;
  logic part_error_now;

  always_comb begin
    part_flags_now = in_second ? '0 : part_flags;
    part_count_now = in_second ? '0 : part_count;
    part_error_now = in_second ? (in_command.status != ST_OK) : part_error;
    if (!in_second && in_word == 3'd1) begin
      part_flags_now = response_flit.data;
    end
    if (!in_second && in_word == 3'd2) begin
      part_count_now = response_flit.data;
    end
  end

  // OUTPUT WATCH
  logic out_fire;
  logic out_open;
  logic [2:0] out_word;
  route_t out_route;
  logic out_tracked;
  command_t out_command;
  logic [COUNT_BITS:0] outstanding;  // allocations whose merged answer has not started
  logic answer_start;

  assign out_fire = egress_bus.valid && out_ready;
  assign out_command = command_t'(egress_bus.flit.data);
  assign answer_start = out_fire && egress_bus.flit.first &&
      route_t'(egress_bus.flit.data).broadcast;

  always_ff @(posedge clk) begin
    if (rst) begin
      out_open <= 1'b0;
      out_word <= '0;
      out_tracked <= 1'b0;
      tracked_live <= 1'b0;
      tracked_done <= 1'b0;
      outstanding <= '0;
      responders <= '0;
      errors <= '0;
      flags <= '0;
      total <= '0;
    end else begin
      outstanding <= outstanding + (COUNT_BITS + 1)'(alloc_fire) -
          (COUNT_BITS + 1)'(answer_start);
      if (alloc_fire && alloc_tracked) begin
        tracked_live <= 1'b1;
        expected <= alloc_mask;
      end
      if (part_end) begin
        responders <= responders | part_bit;
        if (part_error_now) begin
          errors <= errors | part_bit;
        end
        flags <= flags | part_flags_now;
        total <= total + part_count_now;
      end
      if (out_fire) begin
        out_open <= !egress_bus.flit.last;
        // Saturates, so a long passing packet never counts back to its command word
        if (egress_bus.flit.first) begin
          out_word <= 3'd1;
        end else if (out_word != '1) begin
          out_word <= out_word + 1'b1;
        end
        if (egress_bus.flit.first) begin
          out_route <= route_t'(egress_bus.flit.data);
        end
        if (out_word == 3'd1) begin
          out_tracked <= egress_bus.flit.port == tracked_port &&
              egress_bus.flit.epoch == tracked_epoch && out_command.seq == tracked_seq;
          if (egress_bus.flit.port == tracked_port && egress_bus.flit.epoch == tracked_epoch &&
              out_command.seq == tracked_seq) begin
            tracked_live <= 1'b0;
            tracked_done <= 1'b1;
          end
        end
      end
    end
  end

  // PROPERTIES
  always_ff @(posedge clk) begin
    if (started && !rst) begin
      // Every merged answer has a live allocation, and the table never holds more than it has
      assert (outstanding <= (COUNT_BITS + 1)'(ENTRIES));
      assert (entries_used <= COUNT_BITS'(outstanding + (out_open && out_route.broadcast)));
      if (egress_bus.valid) begin
        assert (egress_bus.flit.first == !out_open);
      end
      if (answer_start) begin
        assert (outstanding != '0);
      end

      // The tracked multicast is answered once, after all its parts, with every part merged
      if (egress_bus.valid && out_word == 3'd1 && egress_bus.flit.port == tracked_port &&
          egress_bus.flit.epoch == tracked_epoch && out_command.seq == tracked_seq) begin
        assert (tracked_live);
        assert (responders == expected);
        assert (out_route.broadcast);
        assert (out_route.node_mask == expected);
        assert (out_command.length == 9'd3);
        assert (out_command.status == ((errors != '0) ? ST_NODE_ERROR : ST_OK));
      end
      if (egress_bus.valid && out_tracked) begin
        if (out_word == 3'd2) begin
          assert (egress_bus.flit.data == {errors, responders});
        end
        if (out_word == 3'd3) begin
          assert (egress_bus.flit.data == flags);
        end
        if (out_word == 3'd4) begin
          assert (egress_bus.flit.data == total);
          assert (egress_bus.flit.last);
        end
      end
    end
  end

  // REACH
  always_ff @(posedge clk) begin
    if (started && !rst) begin
      cover (tracked_done && expected == 16'h0003 && errors == 16'h0001 && !out_open);
      cover (outstanding == (COUNT_BITS + 1)'(ENTRIES));
    end
  end

endmodule
