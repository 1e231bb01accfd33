module tmb_ring_progress_props
  import tmb_pkg::*;
  import tmb_build_pkg::*;
#(
    parameter int RSP_WORDS = 4,
    parameter int CREDIT_WAIT = 2,  // clocks downstream may hold words without returning a credit
    parameter int LOCAL_WORDS = HEADER_WORDS + MAX_RSP_PAYLOAD,  // longest node response
    localparam int SERIAL_BITS = 5,
    localparam int BOUND_BITS = 16,
    // Sends that can come before the tracked word: the words ahead of it, a whole node response
    // after each passing packet that ends ahead of it, and one more node response.
    localparam int SENDS_MAX = (RSP_WORDS - 1) + RSP_WORDS * LOCAL_WORDS,
    // Each send waits at most CREDIT_WAIT clocks, and the word then spends a clock in the output
    localparam int HOLD_BOUND = (CREDIT_WAIT + 1) * SENDS_MAX + CREDIT_WAIT + 1
) (
    input logic                   clk,
    input logic                   rst,
    input logic                   rsp_in_valid,
    input flit_t                  rsp_in_flit,
    input logic                   rsp_out_credit,
    input logic                   local_rsp_valid,
    input flit_t                  local_rsp_flit,
    input logic [SERIAL_BITS-1:0] pick_serial
);

  localparam int BOOK_BITS = 8;
  localparam int RSP_INDEX_BITS = $clog2(RSP_WORDS);
  localparam verdict_e LOCAL_TAG = VERDICT_ABORTED;

  tmb_ring_if cmd_in ();
  tmb_ring_if cmd_out ();
  tmb_ring_if rsp_in ();
  tmb_ring_if rsp_out ();
  tmb_stream_if local_cmd ();
  tmb_stream_if local_scan ();
  tmb_stream_if local_rsp ();

  assign rsp_in.valid = rsp_in_valid;
  assign rsp_in.flit = rsp_in_flit;
  assign rsp_out.credit = rsp_out_credit;
  assign local_rsp.valid = local_rsp_valid;
  assign local_rsp.flit = local_rsp_flit;

  // The command channel is idle in this proof
  assign cmd_in.valid = 1'b0;
  assign cmd_in.flit = '0;
  assign cmd_out.credit = 1'b0;
  assign local_cmd.ready = 1'b1;
  assign local_scan.ready = 1'b1;

  tmb_ring_router #(
      .NODE_ID(0)
  ) dut (
      .clk       (clk),
      .rst       (rst),
      .cmd_in    (cmd_in),
      .cmd_out   (cmd_out),
      .rsp_in    (rsp_in),
      .rsp_out   (rsp_out),
      .local_cmd (local_cmd),
      .local_scan(local_scan),
      .local_rsp (local_rsp),
      .scan_hold (1'b0)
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

  // LINK CONTRACT
  // Words are sent only against a credit, and credits come back only for words held. Passing and
  // node words are told apart by their verdict, which the router never reads.
  logic [BOOK_BITS-1:0] rsp_up;
  logic [BOOK_BITS-1:0] rsp_down;
  logic rsp_open;
  logic local_open;
  logic [BOOK_BITS-1:0] local_count;  // words of the open node response sent
  logic [BOOK_BITS-1:0] quiet;  // clocks downstream has held words without a credit
  logic local_fire;

  assign local_fire = local_rsp_valid && local_rsp.ready;

  // FAIRNESS
  // Downstream returns a credit at least every CREDIT_WAIT clocks while it holds words. A node
  // response is sent without gaps and has at most LOCAL_WORDS words.
  always_comb begin
    if (started && !rst) begin
      assume (!rsp_in_valid || rsp_up != '0);
      assume (!rsp_out_credit || rsp_down != '0);
      assume (!(rsp_down != '0 && !rsp_out_credit && quiet == BOOK_BITS'(CREDIT_WAIT - 1)));
      if (rsp_in_valid) begin
        assume (rsp_in_flit.first == !rsp_open);
        assume (rsp_in_flit.verdict != LOCAL_TAG);
      end
      if (local_open) begin
        assume (local_rsp_valid);
      end
      if (local_rsp_valid) begin
        assume (local_rsp_flit.first == !local_open);
        assume (local_rsp_flit.verdict == LOCAL_TAG);
        if (local_count == BOOK_BITS'(LOCAL_WORDS - 1)) begin
          assume (local_rsp_flit.last);
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      rsp_up <= BOOK_BITS'(RSP_WORDS);
      rsp_down <= '0;
      rsp_open <= 1'b0;
      local_open <= 1'b0;
      local_count <= '0;
      quiet <= '0;
    end else begin
      rsp_up <= rsp_up - BOOK_BITS'(rsp_in_valid) + BOOK_BITS'(rsp_in.credit);
      rsp_down <= rsp_down + BOOK_BITS'(rsp_out.valid) - BOOK_BITS'(rsp_out_credit);
      quiet <= (rsp_down != '0 && !rsp_out_credit) ? quiet + 1'b1 : '0;
      if (rsp_in_valid) begin
        rsp_open <= !rsp_in_flit.last;
      end
      if (local_fire) begin
        local_open <= !local_rsp_flit.last;
        local_count <= local_rsp_flit.last ? '0 : local_count + 1'b1;
      end
    end
  end

  // TRACKED WORD
  // The solver picks one passing word by its number at reset and it is timed from the clock it
  // enters the buffer to the clock it is on rsp_out.
  logic [SERIAL_BITS-1:0] tracked_serial;
  logic [SERIAL_BITS-1:0] pass_in;
  logic [SERIAL_BITS-1:0] pass_out;
  logic tracked_in;
  logic tracked_out;
  logic pass_leaves;
  logic out_pass;
  logic waiting;  // in the buffer
  logic [BOUND_BITS-1:0] age;
  logic [BOUND_BITS-1:0] sends;  // words sent by the arbiter while it waits
  logic [BOUND_BITS-1:0] stall;  // clocks since the last send while it waits

  assign pass_leaves = rsp_out.valid && rsp_out.flit.verdict != LOCAL_TAG;
  assign out_pass = dut.rsp_out_valid_q && dut.rsp_out_flit_q.verdict != LOCAL_TAG;

  always_ff @(posedge clk) begin
    if (rst) begin
      tracked_serial <= pick_serial;
      pass_in <= '0;
      pass_out <= '0;
      tracked_in <= 1'b0;
      tracked_out <= 1'b0;
    end else begin
      if (rsp_in_valid) begin
        pass_in <= pass_in + 1'b1;
        if (pass_in == tracked_serial) begin
          tracked_in <= 1'b1;
        end
      end
      if (pass_leaves) begin
        pass_out <= pass_out + 1'b1;
        if (pass_out == tracked_serial) begin
          tracked_out <= 1'b1;
        end
      end
    end
  end

  always_comb begin
    if (started && !rst && rsp_in_valid) begin
      assume (!(tracked_in && pass_in == tracked_serial));
    end
  end

  // Passing words already taken from the buffer, and the tracked word's place behind the head
  logic [SERIAL_BITS-1:0] taken;
  logic [SERIAL_BITS-1:0] ahead;

  assign taken = pass_out + SERIAL_BITS'(out_pass);
  assign ahead = tracked_serial - taken;
  assign waiting = tracked_in && !tracked_out && ahead < SERIAL_BITS'(dut.rsp_buffer.count);

  always_ff @(posedge clk) begin
    if (rst || !waiting) begin
      age <= '0;
      sends <= '0;
      stall <= '0;
    end else begin
      age <= age + 1'b1;
      sends <= sends + BOUND_BITS'(dut.rsp_send);
      stall <= dut.rsp_send ? '0 : stall + 1'b1;
    end
  end

  // Sends still possible before the tracked word, counted from the arbiter's state
  int ends_ahead;
  int owner_share;
  int sends_left;

  always_comb begin
    ends_ahead = 0;
    for (int i = 0; i < RSP_WORDS - 1; i++) begin
      if (SERIAL_BITS'(i) < ahead &&
          flit_t'(dut.rsp_buffer.storage[dut.rsp_buffer.read_index+RSP_INDEX_BITS'(i)]).last) begin
        ends_ahead++;
      end
    end
    unique case (dut.rsp_owner)
      2'd2: owner_share = LOCAL_WORDS - int'(local_count);
      2'd0: owner_share = dut.local_served_last ? 0 : LOCAL_WORDS;
      default: owner_share = 0;
    endcase
    sends_left = int'(ahead) + LOCAL_WORDS * ends_ahead + owner_share;
  end

  // INVARIANTS
  // The credit loop and the passing-word count of the order proof, the arbiter's owner against
  // the node response in progress, and the stall, age and send counts against each other.
  int rsp_up_loop;
  int rsp_down_loop;

  assign rsp_up_loop = int'(rsp_up) + int'(dut.rsp_credit_out_q) + int'(dut.rsp_buffer.count);
  assign rsp_down_loop = int'(dut.rsp_credits) + int'(dut.rsp_credit_in_q) +
      int'(dut.rsp_out_valid_q) + int'(rsp_down);

  always_ff @(posedge clk) begin
    if (started && !rst) begin
      assert (rsp_up_loop == RSP_WORDS);
      assert (rsp_down_loop == RSP_WORDS);
      assert (int'(quiet) < CREDIT_WAIT);
      assert (pass_in - pass_out == SERIAL_BITS'(dut.rsp_buffer.count) + SERIAL_BITS'(out_pass));
      assert (dut.rsp_buffer.write_index ==
              dut.rsp_buffer.read_index + RSP_INDEX_BITS'(dut.rsp_buffer.count));
      for (int i = 0; i < RSP_WORDS; i++) begin
        if (i < int'(dut.rsp_buffer.count)) begin
          assert (flit_t'(dut.rsp_buffer.storage[dut.rsp_buffer.read_index+RSP_INDEX_BITS'(i)]).verdict
                  != LOCAL_TAG);
        end
      end
      assert (dut.rsp_owner != 2'd3);
      assert ((dut.rsp_owner == 2'd2) == local_open);
      assert (int'(local_count) < LOCAL_WORDS);
      if (!local_open) begin
        assert (local_count == '0);
      end
      if (tracked_in && !tracked_out) begin
        assert (waiting || (out_pass && tracked_serial == pass_out));
      end
      if (!tracked_in) begin
        assert (pass_out <= pass_in && pass_in <= tracked_serial);
        assert (!tracked_out);
      end
      if (waiting) begin
        assert (int'(stall) <= CREDIT_WAIT);
        if (stall != '0) begin
          assert (dut.rsp_credits == '0);
          assert (int'(stall) <= int'(quiet) + 1);
        end
        assert (int'(age) <= (CREDIT_WAIT + 1) * int'(sends) + int'(stall));
        assert (int'(sends) + sends_left <= SENDS_MAX);

        // PROPERTY
        assert (int'(age) < HOLD_BOUND);
      end
    end
  end

  // REACH
  always_ff @(posedge clk) begin
    if (started && !rst) begin
      cover (waiting && int'(age) >= 12 && ends_ahead >= 1);
      cover (waiting && dut.rsp_owner == 2'd2 && int'(local_count) >= 3 && ahead == '0);
    end
  end

endmodule
