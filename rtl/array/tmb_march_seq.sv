// March sequencer of one array, issuing one test operation per clock from the node's microcode.
module tmb_march_seq
  import tmb_pkg::*;
#(
    parameter bit TWO_PORT  = 1'b0,
    parameter int DEPTH     = 64,
    parameter int ADDR_BITS = 6,
    parameter int WIDTH     = 16,
    parameter int LATENCY   = 1
) (
    input logic               clk,
    input logic               rst,
          tmb_seq_ctrl_if.seq ctrl,
          tmb_test_if.seq     test,
          tmb_fail_fb_if.seq  fail_fb
);

  typedef logic [ADDR_BITS-1:0] addr_t;
  typedef logic [PAUSE_BITS-1:0] pause_t;

  // PARAMETER CHECKS
  if (DEPTH != (1 << ADDR_BITS) || ADDR_BITS < 2 || ADDR_BITS > ROW_BITS) begin : g_bad_depth
    $error("tmb_march_seq: DEPTH must be 2**ADDR_BITS with ADDR_BITS from 2 to ROW_BITS");
  end
  if (WIDTH < 1 || WIDTH > MAX_DATA_BITS || LATENCY < 1 || LATENCY > 2) begin : g_bad_shape
    $error("tmb_march_seq: WIDTH or LATENCY out of range");
  end

  // ADDRESS ORDERS
  function automatic addr_t rotate_left(addr_t value, int amount);
    return (value << amount) | (value >> (ADDR_BITS - amount));
  endfunction

  // The stride rotation is built from fixed rotations by 2**j, so an exponent past the address
  // width still rotates modulo the width without a modulo operator on the signal.
  function automatic addr_t order_row(addr_order_e order, addr_t step,
                                      logic [STRIDE_BITS-1:0] stride);
    addr_t half;
    addr_t rotated;
    addr_t result;
    half    = step >> 1;
    rotated = step;
    for (int j = 0; j < STRIDE_BITS; j++) begin
      if (stride[j]) begin
        rotated = rotate_left(rotated, (1 << j) % ADDR_BITS);
      end
    end
    unique case (order)
      ORDER_UP:         result = step;
      ORDER_DOWN:       result = ~step;
      ORDER_COMPLEMENT: result = step[0] ? ~half : half;
      default:          result = rotated;
    endcase
    return result;
  endfunction

  // RUN SETTINGS
  logic                                 diagnosis;
  logic                                 raw_view;
  logic                                 ecc_view;
  background_e                          background;
  word_t                                background_word;
  logic        [ELEMENT_COUNT_BITS-1:0] element_count;
  logic        [       STRIDE_BITS-1:0] stride;
  logic                                 final_valid;  // some element has operations
  logic        [      ELEMENT_BITS-1:0] final_element;  // last element with operations

  logic                                 final_found;
  logic        [      ELEMENT_BITS-1:0] final_index;

  always_comb begin
    final_found = 1'b0;
    final_index = '0;
    for (int i = 0; i < MAX_ELEMENTS; i++) begin
      if (ELEMENT_COUNT_BITS'(i) < ctrl.element_count && !ctrl.elements[i].pause) begin
        final_found = 1'b1;
        final_index = ELEMENT_BITS'(i);
      end
    end
  end

  // STATE
  array_state_e        state;
  logic                granted;
  logic                stop_pending;  // stop requested during a pause
  stop_cause_e         pending_cause;
  stop_cause_e         stop_cause;
  logic                address_stop;  // the stop came from an address breakpoint
  logic                bp0_behind;  // the hitting read also awaits a breakpoint 0 compare
  logic                fail_seen;
  logic         [31:0] run_cycles;
  logic                started;
  logic                start_accept;
  logic                clear_accept;

  assign started = state == ARRAY_WAITING || state == ARRAY_RUNNING ||
      state == ARRAY_STOPPING || state == ARRAY_STOPPED;
  assign start_accept = ctrl.start && (state == ARRAY_IDLE || state == ARRAY_DONE);
  assign clear_accept = ctrl.clear &&
      (state == ARRAY_IDLE || state == ARRAY_DONE || state == ARRAY_STOPPED);

  // POSITION
  logic           [ ELEMENT_BITS-1:0] element_index;
  // verilator lint_off UNUSEDSIGNAL
  // The reserved bits of the element word are carried but never looked at.
  march_element_t                     element_word;
  // verilator lint_on UNUSEDSIGNAL
  march_element_t                     next_word;
  logic           [OP_INDEX_BITS-1:0] op_index;
  addr_t                              step;
  addr_t                              row;
  logic                               paired_row;  // raw view and a row with a spare partner
  pause_t                             pause_left;
  logic                               at_end;  // every operation has been issued

  march_op_t                          current_op;
  op_kind_e                           issue_kind;
  logic                               issue_polarity;
  logic                               in_pause;
  logic                               row_done;
  logic                               element_done;
  logic                               next_is_end;
  logic                               pause_done;

  assign current_op   = element_word.ops[op_index];
  assign in_pause     = element_word.pause;
  assign row_done     = op_index == element_word.last_op;
  assign element_done = row_done && (&step);
  assign next_is_end  = ({1'b0, element_index} + ELEMENT_COUNT_BITS'(1)) >= element_count;

  // A pause of zero clocks still takes one, because the element change needs a cycle
  assign pause_done   = pause_left[PAUSE_BITS-1:1] == '0;

  // Single-port arrays run read-during-write as a plain read of the old value
  always_comb begin
    issue_kind     = current_op.kind;
    issue_polarity = current_op.polarity;
    if (!TWO_PORT && current_op.kind == OP_KIND_RDW) begin
      issue_kind     = OP_KIND_READ;
      issue_polarity = !current_op.polarity;
    end
  end

  // Stop on fail acts in the fail capture, which raises halt
  // verilator lint_off UNUSEDSIGNAL
  logic unused_flags;
  assign unused_flags = ^{ctrl.flags.stop_on_fail, ctrl.flags.reserved};
  // verilator lint_on UNUSEDSIGNAL

  // STOP REQUESTS
  logic        stop_request;
  stop_cause_e request_cause;
  logic        fail_halt;

  assign stop_request  = ctrl.stop || fail_fb.halt;
  assign request_cause = fail_fb.halt ? fail_fb.halt_cause : STOP_COMMAND;
  assign fail_halt     = fail_fb.halt && fail_fb.halt_cause == STOP_FAIL;

  // BREAKPOINTS
  logic        [BREAKPOINTS-1:0] row_match;
  logic        [BREAKPOINTS-1:0] address_hit;
  stop_cause_e                   address_cause;

  always_comb begin
    for (int i = 0; i < BREAKPOINTS; i++) begin
      row_match[i] = ctrl.bp_valid[i] &&
          (((ROW_BITS'(row) ^ ctrl.bp_row[i]) & ctrl.bp_row_mask[i]) == '0);
    end
  end

  assign address_hit   = row_match & ~ctrl.bp_data;
  assign address_cause = address_hit[0] ? STOP_BREAKPOINT0 : STOP_BREAKPOINT1;

  // ISSUE
  logic       op_ready;
  logic       is_read;
  logic [1:0] slots_needed;
  logic       slots_ok;
  logic       issue;
  logic       pause_active;
  logic       pause_end;
  logic       element_advance;

  assign op_ready = state == ARRAY_RUNNING && !at_end && !in_pause;
  assign is_read = issue_kind != OP_KIND_WRITE;
  assign slots_needed = !is_read ? 2'd0 : paired_row ? 2'd2 : 2'd1;
  assign slots_ok = !diagnosis || fail_fb.free_slots >= {2'b00, slots_needed};
  assign issue = op_ready && slots_ok && !stop_request;

  assign pause_active = state == ARRAY_RUNNING && !at_end && in_pause;
  assign pause_end = pause_active && pause_done;
  assign element_advance = (issue && element_done) || pause_end;

  // RUN END
  // A pause after the final operation leaves nothing to stop in front of, so a stop request that
  // meets it is kept as the cause for DONE, the same as one that meets the drain.
  logic final_issue;
  logic trailing_pause;
  logic run_closing;

  assign final_issue = final_valid && element_index == final_element && element_done;
  assign trailing_pause = in_pause && (!final_valid || element_index > final_element);
  assign run_closing = at_end || trailing_pause;

  // DRAIN
  // DONE and STOPPED wait one clock more than the wrapper's busy. The fail capture registers the
  // halt of the last compare once, so the stop cause is complete in the clock that enters them.
  logic drained;
  logic quiet;
  logic finish;

  always_ff @(posedge clk) begin
    if (rst) begin
      drained <= 1'b0;
    end else begin
      drained <= !test.busy;
    end
  end

  assign quiet  = !test.busy && drained;
  assign finish = at_end && quiet;

  // LATE CAUSES
  // A fail drained after an address hit comes from an operation at or before the hit, so it takes
  // over as the stop cause. A breakpoint 0 halt takes over only from the hitting read itself. That
  // read is the last one in the pipeline, so its halt is the one in the clock the drain completes.
  logic fail_takeover;
  logic bp0_takeover;

  assign fail_takeover = address_stop && fail_halt;
  assign bp0_takeover = address_stop && bp0_behind && quiet && fail_fb.halt &&
      fail_fb.halt_cause == STOP_BREAKPOINT0;

  // POSITION UPDATE
  // A raw-view read of main row 0 or 1 also reads its spare row. The flag is registered with the
  // row, so the wide raw-view net and the row decode stay off the issue path.
  addr_t start_row;
  addr_t element_row;
  addr_t step_row;

  function automatic logic has_spare_partner(logic view, addr_t value);
    return view && ((value >> 1) == '0);
  endfunction

  assign start_row   = order_row(ctrl.elements[0].order, '0, ctrl.stride_log2);
  assign element_row = order_row(next_word.order, '0, stride);
  assign step_row    = order_row(element_word.order, step + 1'b1, stride);

  always_ff @(posedge clk) begin
    if (rst) begin
      element_index <= '0;
      element_word  <= '0;
      next_word     <= '0;
      op_index      <= '0;
      step          <= '0;
      row           <= '0;
      paired_row    <= 1'b0;
      pause_left    <= '0;
      at_end        <= 1'b0;
    end else if (start_accept) begin
      element_index <= '0;
      element_word  <= ctrl.elements[0];
      next_word     <= ctrl.elements[1];
      op_index      <= '0;
      step          <= '0;
      row           <= start_row;
      paired_row    <= has_spare_partner(ctrl.flags.raw_view, start_row);
      pause_left    <= ctrl.elements[0][PAUSE_BITS-1:0];
      at_end        <= ctrl.element_count == '0;
    end else if (element_advance) begin
      op_index <= '0;
      step     <= '0;
      if (next_is_end) begin
        at_end <= 1'b1;
      end else begin
        element_index <= element_index + 1'b1;
        element_word  <= next_word;
        next_word     <= ctrl.elements[element_index+ELEMENT_BITS'(2)];
        row           <= element_row;
        paired_row    <= has_spare_partner(raw_view, element_row);
        pause_left    <= next_word[PAUSE_BITS-1:0];
      end
    end else if (issue) begin
      if (row_done) begin
        op_index   <= '0;
        step       <= step + 1'b1;
        row        <= step_row;
        paired_row <= has_spare_partner(raw_view, step_row);
      end else begin
        op_index <= op_index + 1'b1;
      end
    end else if (pause_active) begin
      pause_left <= pause_left - 1'b1;
    end
  end

  // RUN SETTINGS CAPTURE
  always_ff @(posedge clk) begin
    if (rst) begin
      diagnosis       <= 1'b0;
      raw_view        <= 1'b0;
      ecc_view        <= 1'b0;
      background      <= BG_SOLID;
      background_word <= '0;
      element_count   <= '0;
      stride          <= '0;
      final_valid     <= 1'b0;
      final_element   <= '0;
    end else if (start_accept) begin
      diagnosis       <= ctrl.flags.diagnosis;
      raw_view        <= ctrl.flags.raw_view;
      ecc_view        <= ctrl.flags.ecc_view;
      background      <= ctrl.flags.background;
      background_word <= ctrl.background_word;
      element_count   <= ctrl.element_count;
      stride          <= ctrl.stride_log2;
      final_valid     <= final_found;
      final_element   <= final_index;
    end
  end

  // STATE MACHINE
  always_ff @(posedge clk) begin
    if (rst) begin
      state         <= ARRAY_IDLE;
      granted       <= 1'b0;
      stop_pending  <= 1'b0;
      pending_cause <= STOP_NONE;
      stop_cause    <= STOP_NONE;
      address_stop  <= 1'b0;
      bp0_behind    <= 1'b0;
      fail_seen     <= 1'b0;
    end else begin
      if (fail_takeover) begin
        stop_cause   <= STOP_FAIL;
        address_stop <= 1'b0;
      end else if (bp0_takeover) begin
        stop_cause   <= STOP_BREAKPOINT0;
        address_stop <= 1'b0;
      end
      if (fail_halt && state != ARRAY_IDLE) begin
        fail_seen <= 1'b1;
      end
      if (ctrl.grant && state == ARRAY_STOPPED) begin
        granted <= 1'b1;
      end

      unique case (state)
        ARRAY_IDLE, ARRAY_DONE: begin
          if (ctrl.start) begin
            state        <= ARRAY_WAITING;
            granted      <= 1'b0;
            stop_pending <= 1'b0;
            stop_cause   <= STOP_NONE;
            address_stop <= 1'b0;
            bp0_behind   <= 1'b0;
            fail_seen    <= 1'b0;
          end else if (ctrl.clear) begin
            state        <= ARRAY_IDLE;
            stop_cause   <= STOP_NONE;
            address_stop <= 1'b0;
            bp0_behind   <= 1'b0;
            fail_seen    <= 1'b0;
          end
        end

        ARRAY_WAITING: begin
          if (ctrl.grant) begin
            granted <= 1'b1;
          end
          if (stop_request) begin
            state      <= ARRAY_STOPPED;
            stop_cause <= request_cause;
          end else if (ctrl.grant || granted) begin
            state <= ARRAY_RUNNING;
          end
        end

        ARRAY_RUNNING: begin
          if (run_closing) begin
            if (stop_request && stop_cause == STOP_NONE) begin
              stop_cause <= request_cause;
            end
            if (finish) begin
              state <= ARRAY_DONE;
            end
          end else if (in_pause) begin
            if (pause_done) begin
              stop_pending <= 1'b0;
              if (stop_pending || stop_request) begin
                stop_cause <= stop_pending ? pending_cause : request_cause;
                state <= ARRAY_STOPPING;
              end
            end else if (stop_request && !stop_pending) begin
              stop_pending  <= 1'b1;
              pending_cause <= request_cause;
            end
          end else if (stop_request) begin
            state      <= ARRAY_STOPPING;
            stop_cause <= request_cause;
          end else if (issue && (|address_hit)) begin
            stop_cause   <= address_cause;
            address_stop <= 1'b1;
            bp0_behind   <= is_read && row_match[0] && ctrl.bp_data[0];
            if (!final_issue) begin
              state <= ARRAY_STOPPING;
            end
          end
        end

        ARRAY_STOPPING: begin
          if (quiet) begin
            state <= ARRAY_STOPPED;
          end
        end

        ARRAY_STOPPED: begin
          if (ctrl.resume) begin
            state        <= (granted || ctrl.grant) ? ARRAY_RUNNING : ARRAY_WAITING;
            stop_cause   <= STOP_NONE;
            address_stop <= 1'b0;
            bp0_behind   <= 1'b0;
          end else if (ctrl.clear) begin
            state        <= ARRAY_IDLE;
            stop_cause   <= STOP_NONE;
            address_stop <= 1'b0;
            bp0_behind   <= 1'b0;
            fail_seen    <= 1'b0;
          end
        end

        default: state <= ARRAY_IDLE;
      endcase
    end
  end

  // RUN CYCLES
  always_ff @(posedge clk) begin
    if (rst) begin
      run_cycles <= '0;
    end else if (start_accept || clear_accept) begin
      run_cycles <= '0;
    end else if (granted && (state == ARRAY_RUNNING || state == ARRAY_STOPPING ||
                             state == ARRAY_STOPPED) && run_cycles != '1) begin
      run_cycles <= run_cycles + 1'b1;
    end
  end

  // REPORTED STOP
  // The status keeps the cause and point of the latest stop of the run, and zero before the first.
  // A stop whose point lies past the last operation ends the run and reports a point of zero.
  stop_cause_e reported_cause;
  logic [ELEMENT_BITS-1:0] reported_element;
  logic [OP_INDEX_BITS-1:0] reported_op;
  logic [ROW_BITS-1:0] reported_row;
  logic entering_stopped;
  logic entering_done;

  assign entering_stopped = (state == ARRAY_STOPPING && quiet)
      || (state == ARRAY_WAITING && stop_request);
  assign entering_done = state == ARRAY_RUNNING && finish;

  // A request or a late cause in the clock of DONE or STOPPED sets stop_cause at the same edge, so
  // it is taken directly
  stop_cause_e done_cause;
  stop_cause_e stopped_cause;

  assign done_cause = fail_takeover ? STOP_FAIL : bp0_takeover ? STOP_BREAKPOINT0 :
      (stop_cause != STOP_NONE) ? stop_cause : stop_request ? request_cause : STOP_NONE;
  assign stopped_cause = (state == ARRAY_WAITING) ? request_cause :
      fail_takeover ? STOP_FAIL : bp0_takeover ? STOP_BREAKPOINT0 : stop_cause;

  always_ff @(posedge clk) begin
    if (rst || start_accept || clear_accept) begin
      reported_cause <= STOP_NONE;
      reported_element <= '0;
      reported_op <= '0;
      reported_row <= '0;
    end else begin
      if (entering_stopped) begin
        reported_element <= element_index;
        reported_op <= op_index;
        reported_row <= ROW_BITS'(row);
      end
      if (entering_stopped) begin
        reported_cause <= stopped_cause;
      end else if (state == ARRAY_STOPPED) begin
        reported_cause <= stop_cause;
      end
      if (entering_done && done_cause != STOP_NONE) begin
        reported_cause <= done_cause;
        reported_element <= '0;
        reported_op <= '0;
        reported_row <= '0;
      end
    end
  end

  // TILE HANDOVER
  // test_active gates the functional requests in front of every RAM enable of the wrapper, so it
  // comes from a flop that takes the next value of started instead of a decode of the state.
  logic taken;
  logic leaving;

  assign leaving = entering_done || (state == ARRAY_STOPPED && !ctrl.resume && ctrl.clear);

  always_ff @(posedge clk) begin
    if (rst) begin
      taken <= 1'b0;
    end else begin
      taken <= start_accept || (started && !leaving);
    end
  end

  // CONTROL OUTPUTS
  // The request rises with the start pulse to save a clock on the way to the scheduler
  assign ctrl.power_request = started || start_accept;
  // A stop taken during a pause waits in RUNNING for the pause to end, but reports STOPPING at once
  assign ctrl.state = (state == ARRAY_RUNNING && stop_pending) ? ARRAY_STOPPING : state;
  assign ctrl.fail_seen = fail_seen;
  assign ctrl.stop_cause = reported_cause;
  assign ctrl.stop_element = reported_element;
  assign ctrl.stop_op = reported_op;
  assign ctrl.stop_row = reported_row;
  assign ctrl.run_cycles = run_cycles;

  // TEST OUTPUTS
  assign test.active = taken;
  assign test.raw_view = raw_view;
  assign test.ecc_view = ecc_view;
  assign test.background = background;
  assign test.background_word = background_word;
  assign test.valid = issue;
  assign test.kind = issue_kind;
  assign test.polarity = issue_polarity;
  assign test.row = ROW_BITS'(row);
  assign test.element = element_index;
  assign test.op = op_index;
  assign test.bp_pending = row_match & ctrl.bp_data;
  assign test.last = final_issue;

  // FAIL CAPTURE FEEDBACK
  assign fail_fb.reserve = (issue && diagnosis) ? slots_needed : 2'd0;

endmodule
