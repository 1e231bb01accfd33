module tmb_ring_router_props
  import tmb_pkg::*;
  import tmb_build_pkg::*;
#(
    parameter int CMD_WORDS = 38,
    parameter int RSP_WORDS = 4,
    parameter int CHECK = 0,  // 0 credit books, 1 response order
    localparam int SERIAL_BITS = 5
) (
    input logic  clk,
    input logic  rst,
    input logic  cmd_in_valid,
    input flit_t cmd_in_flit,
    input logic  cmd_out_credit,
    input logic  rsp_in_valid,
    input flit_t rsp_in_flit,
    input logic  rsp_out_credit,
    input logic  local_cmd_ready,
    input logic  local_scan_ready,
    input logic  local_rsp_valid,
    input flit_t local_rsp_flit,
    input logic  scan_hold,
    input logic  [SERIAL_BITS-1:0] pick_serial
);

  localparam int BOOK_BITS = 8;

  tmb_ring_if cmd_in ();
  tmb_ring_if cmd_out ();
  tmb_ring_if rsp_in ();
  tmb_ring_if rsp_out ();
  tmb_stream_if local_cmd ();
  tmb_stream_if local_scan ();
  tmb_stream_if local_rsp ();

  assign cmd_in.valid = cmd_in_valid;
  assign cmd_in.flit = cmd_in_flit;
  assign cmd_out.credit = cmd_out_credit;
  assign rsp_in.valid = rsp_in_valid;
  assign rsp_in.flit = rsp_in_flit;
  assign rsp_out.credit = rsp_out_credit;
  assign local_cmd.ready = local_cmd_ready;
  assign local_scan.ready = local_scan_ready;
  assign local_rsp.valid = local_rsp_valid;
  assign local_rsp.flit = local_rsp_flit;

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
      .scan_hold (scan_hold)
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

  // CREDIT BOOKS
  // Upstream books count the credits the sender holds, downstream books the words the receiver
  // holds. Senders send only against a credit, and receivers return a credit only for a word held.
  logic [BOOK_BITS-1:0] cmd_up;
  logic [BOOK_BITS-1:0] rsp_up;
  logic [BOOK_BITS-1:0] cmd_down;
  logic [BOOK_BITS-1:0] rsp_down;
  logic cmd_open;
  logic rsp_open;
  logic local_open;

  always_comb begin
    if (started && !rst) begin
      assume (!cmd_in_valid || cmd_up != '0);
      assume (!rsp_in_valid || rsp_up != '0);
      assume (!cmd_out_credit || cmd_down != '0);
      assume (!rsp_out_credit || rsp_down != '0);
      if (cmd_in_valid) begin
        assume (cmd_in_flit.first == !cmd_open);
      end
      if (rsp_in_valid) begin
        assume (rsp_in_flit.first == !rsp_open);
      end
      if (local_rsp_valid) begin
        assume (local_rsp_flit.first == !local_open);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      cmd_up <= BOOK_BITS'(CMD_WORDS);
      rsp_up <= BOOK_BITS'(RSP_WORDS);
      cmd_down <= '0;
      rsp_down <= '0;
      cmd_open <= 1'b0;
      rsp_open <= 1'b0;
      local_open <= 1'b0;
    end else begin
      cmd_up <= cmd_up - BOOK_BITS'(cmd_in_valid) + BOOK_BITS'(cmd_in.credit);
      rsp_up <= rsp_up - BOOK_BITS'(rsp_in_valid) + BOOK_BITS'(rsp_in.credit);
      cmd_down <= cmd_down + BOOK_BITS'(cmd_out.valid) - BOOK_BITS'(cmd_out_credit);
      rsp_down <= rsp_down + BOOK_BITS'(rsp_out.valid) - BOOK_BITS'(rsp_out_credit);
      if (cmd_in_valid) begin
        cmd_open <= !cmd_in_flit.last;
      end
      if (rsp_in_valid) begin
        rsp_open <= !rsp_in_flit.last;
      end
      if (local_rsp_valid && local_rsp.ready) begin
        local_open <= !local_rsp_flit.last;
      end
    end
  end

  // INVARIANTS
  // These make the full proof inductive. On each link a credit is either with the sender, on its
  // way back in a credit register, or spent on a word in flight or held by the receiver. The two
  // copies of the command buffer agree on the words it holds.
  int cmd_held;
  int cmd_up_loop;
  int cmd_down_loop;
  int rsp_up_loop;
  int rsp_down_loop;

  assign cmd_held = int'(dut.cmd_buffer.local_pending) + int'(dut.cmd_buffer.local_lead);
  assign cmd_up_loop = int'(cmd_up) + int'(dut.cmd_credit_out_q) + cmd_held;
  assign cmd_down_loop = int'(dut.cmd_credits) + int'(dut.cmd_credit_in_q) +
      int'(dut.cmd_out_valid_q) + int'(cmd_down);
  assign rsp_up_loop = int'(rsp_up) + int'(dut.rsp_credit_out_q) + int'(dut.rsp_buffer.count);
  assign rsp_down_loop = int'(dut.rsp_credits) + int'(dut.rsp_credit_in_q) +
      int'(dut.rsp_out_valid_q) + int'(rsp_down);

  always_ff @(posedge clk) begin
    if (CHECK == 0 && started && !rst) begin
      assert (cmd_up_loop == CMD_WORDS);
      assert (cmd_down_loop == CMD_WORDS);
      assert (rsp_up_loop == RSP_WORDS);
      assert (rsp_down_loop == RSP_WORDS);
      assert (int'(dut.cmd_buffer.forward_pending) + int'(dut.cmd_buffer.forward_lead) == cmd_held);
    end
  end

  // PROPERTIES
  always_ff @(posedge clk) begin
    if (CHECK == 0 && started && !rst) begin
      // Never a credit returned for a word not received, so the sender's buffer never overflows
      assert (cmd_up <= BOOK_BITS'(CMD_WORDS));
      assert (rsp_up <= BOOK_BITS'(RSP_WORDS));

      // Never a word sent without a credit, so the receiver's buffer never overflows
      assert (cmd_down <= BOOK_BITS'(CMD_WORDS));
      assert (rsp_down <= BOOK_BITS'(RSP_WORDS));
      if (cmd_down == BOOK_BITS'(CMD_WORDS)) begin
        assert (!cmd_out.valid || cmd_out_credit);
      end
    end
  end

  // RESPONSE ORDER
  // Passing words and the node's own words are told apart by their verdict, which the router never
  // reads. The solver picks one passing word by its number at reset, and it must leave once, in its
  // place among the passing words and unchanged.
  localparam verdict_e LOCAL_TAG = VERDICT_ABORTED;

  logic [SERIAL_BITS-1:0] tracked_serial;
  logic [SERIAL_BITS-1:0] pass_in;
  logic [SERIAL_BITS-1:0] pass_out;
  logic pass_leaves;
  flit_t tracked_flit;
  logic tracked_in;
  logic tracked_out;

  assign pass_leaves = rsp_out.valid && rsp_out.flit.verdict != LOCAL_TAG;

  always_comb begin
    if (CHECK == 1 && started && !rst) begin
      if (local_rsp_valid) begin
        assume (local_rsp_flit.verdict == LOCAL_TAG);
      end
      if (rsp_in_valid) begin
        assume (rsp_in_flit.verdict != LOCAL_TAG);
        assume (!(tracked_in && pass_in == tracked_serial));
      end
    end
  end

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
          tracked_in   <= 1'b1;
          tracked_flit <= rsp_in_flit;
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

  // The passing words in the router are the buffer's words and the output register's word, in order
  localparam int RSP_INDEX_BITS = $clog2(RSP_WORDS);

  logic out_pass;
  logic [SERIAL_BITS-1:0] tracked_offset;
  logic [RSP_INDEX_BITS-1:0] tracked_slot;

  assign out_pass = dut.rsp_out_valid_q && dut.rsp_out_flit_q.verdict != LOCAL_TAG;
  assign tracked_offset = tracked_serial - pass_out - SERIAL_BITS'(out_pass);
  assign tracked_slot = dut.rsp_buffer.read_index + tracked_offset[RSP_INDEX_BITS-1:0];

  always_ff @(posedge clk) begin
    if (CHECK == 1 && started && !rst) begin
      assert (rsp_up_loop == RSP_WORDS);
      assert (pass_in - pass_out == SERIAL_BITS'(dut.rsp_buffer.count) + SERIAL_BITS'(out_pass));
      assert (dut.rsp_buffer.write_index ==
              dut.rsp_buffer.read_index + RSP_INDEX_BITS'(dut.rsp_buffer.count));
      for (int i = 0; i < RSP_WORDS; i++) begin
        if (i < int'(dut.rsp_buffer.count)) begin
          assert (flit_t'(dut.rsp_buffer.storage[dut.rsp_buffer.read_index+RSP_INDEX_BITS'(i)]).verdict
                  != LOCAL_TAG);
        end
      end
      if (tracked_in && !tracked_out) begin
        assert (tracked_serial - pass_out < pass_in - pass_out);
        if (out_pass && tracked_serial == pass_out) begin
          assert (dut.rsp_out_flit_q == tracked_flit);
        end else begin
          assert (dut.rsp_buffer.storage[tracked_slot] == tracked_flit);
        end
      end
      if (!tracked_in) begin
        assert (pass_out <= pass_in && pass_in <= tracked_serial);
        assert (!tracked_out);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (CHECK == 1 && started && !rst) begin
      assert (pass_in - pass_out <= SERIAL_BITS'(RSP_WORDS + 1));
      if (pass_leaves) begin
        assert (pass_in != pass_out);
        if (pass_out == tracked_serial && !tracked_out) begin
          assert (tracked_in);
          assert (rsp_out.flit == tracked_flit);
        end
      end
    end
  end

  // REACH
  always_ff @(posedge clk) begin
    if (CHECK == 0 && started && !rst) begin
      cover (rsp_down == BOOK_BITS'(RSP_WORDS) && rsp_up == '0);
      cover (cmd_out.valid && cmd_in.credit);
    end
  end

endmodule
