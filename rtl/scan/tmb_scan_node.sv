// Scan delivery of one node: staging of its slice, chain shift, capture and unload.
module tmb_scan_node
  import tmb_pkg::*;
  import tmb_build_pkg::*;
#(
    parameter int NODE_ID = 0
) (
    input logic clk,
    input logic rst,

    // SCAN FLITS FROM THE ROUTER
    tmb_stream_if.sink scan_flits,

    // SETTINGS FROM THE NODE CONTROLLER
    input logic                          config_write,
    input logic [  SCAN_LENGTH_BITS-1:0] config_chain_length,   // unload shifts after a capture
    input logic [CAPTURE_COUNT_BITS-1:0] config_capture_count,
    input logic                          config_compare,
    input logic [   CHAINS_PER_NODE-1:0] config_compare_mask,

    // ROOT SIDEBAND
    input  logic capture_strobe,
    output logic scan_idle,

    // RESULTS
    output word_t [SCAN_REPORT_WORDS-1:0] report,

    // CHAINS
    output logic                       scan_clk,
    output logic                       scan_enable,
    output logic [CHAINS_PER_NODE-1:0] scan_in,
    input  logic [CHAINS_PER_NODE-1:0] scan_out
);

  localparam int ENTRIES = MAX_SCAN_PAYLOAD / VECTOR_WORDS;
  localparam int ENTRY_BITS = $clog2(ENTRIES + 1);
  localparam int INDEX_BITS = $clog2(ENTRIES);
  localparam int WORD_INDEX_BITS = (VECTOR_WORDS > 1) ? $clog2(VECTOR_WORDS) : 1;
  localparam int NODE_WORD = (NODE_ID * CHAINS_PER_NODE) / WORD_BITS;
  localparam int NODE_SHIFT = (NODE_ID * CHAINS_PER_NODE) % WORD_BITS;
  localparam int COUNT_BITS = SCAN_LENGTH_BITS;
  localparam int SHIFT_PHASES = 4;
  // A node takes one entry per vector, so with a vector of at least SHIFT_PHASES words its slice
  // of a packet arrives no faster than the engine shifts. The next packet may then fill the half
  // that is shifting, behind the engine.
  localparam bit FILL_BEHIND = VECTOR_WORDS >= SHIFT_PHASES;
  localparam logic [31:0] MISR_TAPS = 32'h0040_0007;  // x^22 + x^2 + x + 1 below x^32

  // Clocks of one scan clock period
  localparam logic [1:0] PHASE_SETUP = 2'd0;
  localparam logic [1:0] PHASE_RISE = 2'd1;  // the scan clock rises at its end
  localparam logic [1:0] PHASE_UNLOAD = 2'd2;
  localparam logic [1:0] PHASE_ADVANCE = 2'd3;

  typedef logic [CHAINS_PER_NODE-1:0] slice_t;

  typedef enum logic [1:0] {
    SLOT_EMPTY    = 2'd0,
    SLOT_FILLING  = 2'd1,
    SLOT_READY    = 2'd2,
    SLOT_SHIFTING = 2'd3
  } slot_state_e;

  typedef enum logic [1:0] {
    INPUT_ROUTE   = 2'd0,
    INPUT_COMMAND = 2'd1,
    INPUT_PAYLOAD = 2'd2
  } input_state_e;

  typedef enum logic [1:0] {
    ENGINE_IDLE    = 2'd0,
    ENGINE_SHIFT   = 2'd1,
    ENGINE_CAPTURE = 2'd2
  } engine_state_e;

  // SETTINGS
  logic [SCAN_LENGTH_BITS-1:0] chain_length;
  logic [CAPTURE_COUNT_BITS-1:0] capture_count;
  logic compare_mode;
  slice_t compare_mask;

  always_ff @(posedge clk) begin
    if (rst) begin
      chain_length  <= '0;
      capture_count <= CAPTURE_COUNT_BITS'(1);
      compare_mode  <= 1'b0;
      compare_mask  <= '0;
    end else if (config_write) begin
      chain_length  <= config_chain_length;
      capture_count <= config_capture_count;
      compare_mode  <= config_compare;
      compare_mask  <= config_compare_mask;
    end
  end

  // CAPTURE EPOCH
  // A scan packet's epoch tag counts the captures accepted before it was injected. A packet whose
  // tag differs from the strobes seen here was injected after a SCAN_CAPTURE that has not strobed
  // yet, so it is staged for the next pattern. The tag is never more than one capture ahead.
  epoch_t strobe_epoch;

  always_ff @(posedge clk) begin
    if (rst) begin
      strobe_epoch <= '0;
    end else if (capture_strobe) begin
      strobe_epoch <= strobe_epoch + 1'b1;
    end
  end

  // STAGING SLOTS
  slot_state_e [1:0] slot_state;
  epoch_t [1:0] slot_epoch;
  logic [1:0] slot_late;
  logic [1:0][ENTRY_BITS-1:0] slot_count;
  slice_t stage[2][ENTRIES];

  logic fill_slot;
  logic shift_slot;
  input_state_e input_state;
  logic [ENTRY_BITS-1:0] fill_count;
  logic [WORD_INDEX_BITS-1:0] word_index;
  logic fill_free;
  logic accept;
  logic take_first;
  logic take_tail;
  logic take_payload;
  logic take_slice;
  slice_t flit_slice;

  assign fill_free = slot_state[fill_slot] == SLOT_EMPTY || slot_state[fill_slot] == SLOT_FILLING ||
      (FILL_BEHIND && slot_state[fill_slot] == SLOT_SHIFTING);
  assign scan_flits.ready = !rst && (!scan_flits.flit.first || fill_free);
  assign accept = scan_flits.valid && scan_flits.ready;

  assign take_first = accept && scan_flits.flit.first;
  assign take_tail = accept && !scan_flits.flit.first && scan_flits.flit.last &&
      input_state != INPUT_ROUTE;
  // The last payload word arrives on the flit that carries the verdict. An aborted tail carries no
  // payload, but its slice is dropped with the rest of the packet.
  assign take_payload = accept && !scan_flits.flit.first && input_state == INPUT_PAYLOAD;
  assign take_slice = take_payload && 32'(word_index) == NODE_WORD &&
      fill_count < ENTRY_BITS'(ENTRIES);
  assign flit_slice = scan_flits.flit.data[NODE_SHIFT+:CHAINS_PER_NODE];

  // Engine side of the slots
  logic release_slot;
  logic start_shift;
  logic start_slot;

  always_ff @(posedge clk) begin
    if (rst) begin
      input_state <= INPUT_ROUTE;
      fill_slot   <= 1'b0;
      fill_count  <= '0;
      word_index  <= '0;
      slot_state  <= {SLOT_EMPTY, SLOT_EMPTY};
      slot_epoch  <= '0;
      slot_count  <= '0;
    end else begin
      // Fill side
      if (take_first) begin
        input_state <= scan_flits.flit.last ? INPUT_ROUTE : INPUT_COMMAND;
        slot_state[fill_slot] <= scan_flits.flit.last ? SLOT_EMPTY : SLOT_FILLING;
        slot_epoch[fill_slot] <= scan_flits.flit.epoch;
        fill_count <= '0;
        word_index <= '0;
      end else begin
        if (accept && input_state == INPUT_COMMAND) begin
          input_state <= INPUT_PAYLOAD;
        end
        if (take_payload) begin
          word_index <= (32'(word_index) == VECTOR_WORDS - 1) ? '0 : word_index + 1'b1;
          if (take_slice) begin
            fill_count <= fill_count + 1'b1;
          end
        end
        if (take_tail) begin
          input_state <= INPUT_ROUTE;
          if (scan_flits.flit.verdict == VERDICT_PASS && input_state == INPUT_PAYLOAD &&
              (fill_count != '0 || take_slice)) begin
            slot_state[fill_slot] <= SLOT_READY;
            slot_count[fill_slot] <= fill_count + ENTRY_BITS'(take_slice);
            fill_slot <= !fill_slot;
          end else begin
            slot_state[fill_slot] <= SLOT_EMPTY;
          end
        end
      end

      // Shift side
      if (release_slot) begin
        slot_state[shift_slot] <= SLOT_EMPTY;
      end
      if (start_shift) begin
        slot_state[start_slot] <= SLOT_SHIFTING;
      end
    end
  end

  assign slot_late[0] = slot_epoch[0] != strobe_epoch;
  assign slot_late[1] = slot_epoch[1] != strobe_epoch;

  always_ff @(posedge clk) begin
    if (take_slice) begin
      stage[fill_slot][fill_count[INDEX_BITS-1:0]] <= flit_slice;
    end
  end

  // SHIFT ENGINE
  engine_state_e engine_state;
  logic [1:0] phase;
  logic [ENTRY_BITS-1:0] shift_index;
  logic [ENTRY_BITS-1:0] shift_next;
  logic [CAPTURE_COUNT_BITS-1:0] pulses_left;
  logic capture_pending;
  logic capture_go;
  logic shift_ready;
  logic step_last;
  logic gate_enable;
  logic [ENTRY_BITS-1:0] shift_count;
  logic engine_free;
  logic engine_quiet;

  // Step state carried to the MISR and compare phases
  logic step_unload;
  logic step_compare;
  slice_t step_expected;
  slice_t step_out;
  logic [SCAN_LENGTH_BITS-1:0] unload_left;

  // The engine goes from the end of a shift or capture straight into the next ready packet, so
  // back-to-back packets and a capture followed by the next pattern lose no clock.
  assign engine_quiet = engine_state == ENGINE_SHIFT && phase == PHASE_ADVANCE && step_last;
  assign engine_free = engine_state == ENGINE_IDLE || engine_quiet ||
      (engine_state == ENGINE_CAPTURE && phase == PHASE_ADVANCE &&
      pulses_left <= CAPTURE_COUNT_BITS'(1));
  assign start_slot = (engine_state == ENGINE_SHIFT) ? !shift_slot : shift_slot;
  assign shift_ready = slot_state[start_slot] == SLOT_READY && !slot_late[start_slot];
  assign capture_go = engine_state == ENGINE_IDLE && (capture_pending || capture_strobe);
  assign start_shift = engine_free && !capture_pending && !capture_strobe && shift_ready;

  // In compare mode a stimulus entry is followed by its expected entry. A packet with an odd
  // number of vectors shifts its last stimulus without a compare.
  assign shift_next = shift_index + ((compare_mode && shift_index + 1'b1 < shift_count) ?
      ENTRY_BITS'(2) : ENTRY_BITS'(1));
  assign step_last = shift_next >= shift_count;
  // A half that the next packet has started to fill behind the engine is not released
  assign release_slot = engine_quiet && slot_state[shift_slot] == SLOT_SHIFTING &&
      !(take_first && fill_slot == shift_slot);

  always_ff @(posedge clk) begin
    if (rst) begin
      engine_state <= ENGINE_IDLE;
      phase <= '0;
      shift_index <= '0;
      shift_slot <= 1'b0;
      shift_count <= '0;
      pulses_left <= '0;
      capture_pending <= 1'b0;
      gate_enable <= 1'b0;
      scan_enable <= 1'b0;
      scan_in <= '0;
      step_unload <= 1'b0;
      step_compare <= 1'b0;
      step_expected <= '0;
      unload_left <= '0;
    end else begin
      if (capture_strobe && !capture_go) begin
        capture_pending <= 1'b1;
      end

      unique case (engine_state)
        // The first capture pulse starts in the clock of the strobe
        ENGINE_IDLE: begin
          phase <= PHASE_SETUP;
          if (capture_go) begin
            capture_pending <= 1'b0;
            engine_state <= ENGINE_CAPTURE;
            pulses_left <= capture_count;
            phase <= PHASE_RISE;
            gate_enable <= 1'b1;
            scan_enable <= 1'b0;
          end else if (start_shift) begin
            engine_state <= ENGINE_SHIFT;
          end
        end

        ENGINE_SHIFT: begin
          phase <= phase + 1'b1;
          unique case (phase)
            PHASE_SETUP: begin
              gate_enable <= 1'b1;
              scan_enable <= 1'b1;
              scan_in <= stage[shift_slot][shift_index[INDEX_BITS-1:0]];
              step_compare <= compare_mode && shift_index + 1'b1 < shift_count;
              step_expected <= stage[shift_slot][INDEX_BITS'(shift_index+1'b1)];
              step_unload <= unload_left != '0;
              if (unload_left != '0) unload_left <= unload_left - 1'b1;
            end
            PHASE_RISE:   gate_enable <= 1'b0;
            PHASE_UNLOAD: ;
            default: begin
              shift_index <= shift_next;
              if (step_last) begin
                engine_state <= start_shift ? ENGINE_SHIFT : ENGINE_IDLE;
                shift_slot   <= !shift_slot;
              end
            end
          endcase
        end

        default: begin
          phase <= phase + 1'b1;
          unique case (phase)
            PHASE_SETUP: begin
              gate_enable <= 1'b1;
              scan_enable <= 1'b0;
            end
            PHASE_RISE:   gate_enable <= 1'b0;
            PHASE_UNLOAD: ;
            default: begin
              pulses_left <= pulses_left - 1'b1;
              if (pulses_left <= CAPTURE_COUNT_BITS'(1)) begin
                engine_state <= start_shift ? ENGINE_SHIFT : ENGINE_IDLE;
                unload_left  <= chain_length;
              end
            end
          endcase
        end
      endcase

      if (start_shift) begin
        shift_index <= '0;
        shift_count <= slot_count[start_slot];
      end

      if (config_write) begin
        unload_left <= '0;
      end
    end
  end

  // The scan clock rises at the edge that ends PHASE_RISE, so the chain outputs sampled there are
  // the bits leaving the chains.
  always_ff @(posedge clk) begin
    if (engine_state == ENGINE_SHIFT && phase == PHASE_RISE) begin
      step_out <= scan_out;
    end
  end

  // SCAN CLOCK
  // The scan clock is a register beside scan_in and scan_enable rather than a gated clk, so all
  // three leave the block one clock-to-output delay after the same edge and are timed as data. A
  // gated clock on this port missed hold at the fast corner after layout.
  always_ff @(posedge clk) begin
    if (rst) begin
      scan_clk <= 1'b0;
    end else begin
      scan_clk <= gate_enable;
    end
  end

  // UNLOAD
  function automatic logic [31:0] misr_step(logic [31:0] state, slice_t bits);
    logic [31:0] next;
    next = state;
    for (int c = 0; c < CHAINS_PER_NODE; c++) begin
      next = {next[30:0], 1'b0} ^ ((next[31] ^ bits[c]) ? MISR_TAPS : 32'd0);
    end
    return next;
  endfunction

  logic [31:0] misr;
  logic [COUNT_BITS-1:0] fail_count;
  logic [COUNT_BITS-1:0] unload_index;
  logic [COUNT_BITS-1:0] first_fail;
  logic fail_seen;
  slice_t fail_chains;
  slice_t step_diff;
  logic unload_now;

  assign unload_now = engine_state == ENGINE_SHIFT && phase == PHASE_UNLOAD && step_unload;
  assign step_diff  = (step_out ^ step_expected) & compare_mask;

  always_ff @(posedge clk) begin
    if (rst || config_write) begin
      misr <= '0;
      fail_count <= '0;
      unload_index <= '0;
      first_fail <= '0;
      fail_seen <= 1'b0;
      fail_chains <= '0;
    end else if (unload_now) begin
      if (unload_index != '1) unload_index <= unload_index + 1'b1;
      if (!compare_mode) begin
        misr <= misr_step(misr, step_out);
      end else if (step_compare && step_diff != '0) begin
        if (fail_count != '1) fail_count <= fail_count + 1'b1;
        if (!fail_seen) begin
          fail_seen  <= 1'b1;
          first_fail <= unload_index;
        end
        fail_chains <= fail_chains | step_diff;
      end
    end
  end

  assign report[0] = misr;
  assign report[1] = WORD_BITS'(fail_count);
  assign report[2] = {fail_seen, 15'd0, first_fail};
  assign report[3] = WORD_BITS'(fail_chains);

  // IDLE FLAG
  // Packets of the next pattern do not keep the node busy, so the capture ahead of them can go.
  // The flag rises in the last clock of the final shift, whose scan clock edge has passed.
  logic [1:0] slot_busy;
  logic flit_due;

  assign slot_busy[0] = (slot_state[0] == SLOT_FILLING || slot_state[0] == SLOT_READY) &&
      !slot_late[0];
  assign slot_busy[1] = (slot_state[1] == SLOT_FILLING || slot_state[1] == SLOT_READY) &&
      !slot_late[1];
  assign flit_due = scan_flits.valid && scan_flits.flit.epoch == strobe_epoch;
  assign scan_idle = (engine_state == ENGINE_IDLE || engine_quiet) && !capture_pending &&
      !capture_strobe && slot_busy == '0 && !flit_due;

endmodule
