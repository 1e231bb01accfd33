// IEEE 1149.1 test access port with the IDCODE, BYPASS, PACKET and STATUS registers.
module tmb_tap
  import tmb_pkg::*;
#(
    parameter logic [31:0] IDCODE = IDCODE_DEFAULT
) (
    // TEST PINS
    input  logic tck,
    input  logic trst_n,
    input  logic tms,
    input  logic tdi,
    output logic tdo,
    output logic tdo_enable,

    // TAP RESET, set asynchronously by trst_n
    output logic tap_in_reset,

    // PACKET REGISTER
    input  logic  packet_in_ready,
    input  logic  packet_out_valid,
    input  word_t packet_out_data,
    output logic  packet_write,
    output word_t packet_write_data,
    output logic  packet_read,

    // STATUS REGISTER
    input word_t status
);

  // Encoding of the controller states as commonly used for 1149.1 controllers
  typedef enum logic [3:0] {
    EXIT2_DR         = 4'h0,
    EXIT1_DR         = 4'h1,
    SHIFT_DR         = 4'h2,
    PAUSE_DR         = 4'h3,
    SELECT_IR_SCAN   = 4'h4,
    UPDATE_DR        = 4'h5,
    CAPTURE_DR       = 4'h6,
    SELECT_DR_SCAN   = 4'h7,
    EXIT2_IR         = 4'h8,
    EXIT1_IR         = 4'h9,
    SHIFT_IR         = 4'hA,
    PAUSE_IR         = 4'hB,
    RUN_TEST_IDLE    = 4'hC,
    UPDATE_IR        = 4'hD,
    CAPTURE_IR       = 4'hE,
    TEST_LOGIC_RESET = 4'hF
  } tap_state_e;

  typedef enum logic [1:0] {
    DR_BYPASS,
    DR_IDCODE,
    DR_PACKET,
    DR_STATUS
  } dr_select_e;

  localparam logic [IR_BITS-1:0] IR_CAPTURE = 4'b0101;
  localparam int SHIFT_COUNT_BITS = $clog2(PACKET_DR_BITS + 1);

  tap_state_e state;
  tap_state_e state_next;
  logic [IR_BITS-1:0] ir_shift;
  logic [IR_BITS-1:0] instruction;
  dr_select_e dr_select;
  logic [PACKET_DR_BITS-1:0] dr_shift;
  logic [PACKET_DR_BITS-1:0] dr_shifted;
  logic [PACKET_DR_BITS-1:0] dr_capture;
  logic captured_in_ready;
  logic captured_out_valid;
  logic [SHIFT_COUNT_BITS-1:0] shift_count;
  logic packet_complete;

  // CONTROLLER
  always_comb begin
    unique case (state)
      TEST_LOGIC_RESET: state_next = tms ? TEST_LOGIC_RESET : RUN_TEST_IDLE;
      RUN_TEST_IDLE:    state_next = tms ? SELECT_DR_SCAN : RUN_TEST_IDLE;
      SELECT_DR_SCAN:   state_next = tms ? SELECT_IR_SCAN : CAPTURE_DR;
      CAPTURE_DR:       state_next = tms ? EXIT1_DR : SHIFT_DR;
      SHIFT_DR:         state_next = tms ? EXIT1_DR : SHIFT_DR;
      EXIT1_DR:         state_next = tms ? UPDATE_DR : PAUSE_DR;
      PAUSE_DR:         state_next = tms ? EXIT2_DR : PAUSE_DR;
      EXIT2_DR:         state_next = tms ? UPDATE_DR : SHIFT_DR;
      UPDATE_DR:        state_next = tms ? SELECT_DR_SCAN : RUN_TEST_IDLE;
      SELECT_IR_SCAN:   state_next = tms ? TEST_LOGIC_RESET : CAPTURE_IR;
      CAPTURE_IR:       state_next = tms ? EXIT1_IR : SHIFT_IR;
      SHIFT_IR:         state_next = tms ? EXIT1_IR : SHIFT_IR;
      EXIT1_IR:         state_next = tms ? UPDATE_IR : PAUSE_IR;
      PAUSE_IR:         state_next = tms ? EXIT2_IR : PAUSE_IR;
      EXIT2_IR:         state_next = tms ? UPDATE_IR : SHIFT_IR;
      default:          state_next = tms ? SELECT_DR_SCAN : RUN_TEST_IDLE;
    endcase
  end

  always_ff @(posedge tck or negedge trst_n) begin
    if (!trst_n) begin
      state <= TEST_LOGIC_RESET;
    end else begin
      state <= state_next;
    end
  end

  // A flop of its own, so the reset level seen by the crossing never glitches on a state change.
  always_ff @(posedge tck or negedge trst_n) begin
    if (!trst_n) begin
      tap_in_reset <= 1'b1;
    end else begin
      tap_in_reset <= (state_next == TEST_LOGIC_RESET);
    end
  end

  // INSTRUCTION REGISTER
  always_ff @(posedge tck or negedge trst_n) begin
    if (!trst_n) begin
      ir_shift <= IR_CAPTURE;
    end else if (state == CAPTURE_IR) begin
      ir_shift <= IR_CAPTURE;
    end else if (state == SHIFT_IR) begin
      ir_shift <= {tdi, ir_shift[IR_BITS-1:1]};
    end
  end

  // The instruction changes on the falling edge in Update-IR, as the standard requires.
  always_ff @(negedge tck or negedge trst_n) begin
    if (!trst_n) begin
      instruction <= IR_IDCODE;
    end else if (state == TEST_LOGIC_RESET) begin
      instruction <= IR_IDCODE;
    end else if (state == UPDATE_IR) begin
      instruction <= ir_shift;
    end
  end

  always_comb begin
    unique case (instruction)
      IR_IDCODE: dr_select = DR_IDCODE;
      IR_PACKET: dr_select = DR_PACKET;
      IR_STATUS: dr_select = DR_STATUS;
      default:   dr_select = DR_BYPASS;
    endcase
  end

  // DATA REGISTERS
  // One shift register serves every data register. Bit 0 drives TDO and TDI enters at the top bit
  // of the selected register.
  always_comb begin
    dr_capture = '0;
    dr_shifted = {1'b0, dr_shift[PACKET_DR_BITS-1:1]};
    unique case (dr_select)
      DR_IDCODE: begin
        dr_capture[31:0] = IDCODE;
        dr_shifted[31]   = tdi;
      end
      DR_PACKET: begin
        dr_capture = {packet_out_data, packet_out_valid, packet_in_ready};
        dr_shifted[PACKET_DR_BITS-1] = tdi;
      end
      DR_STATUS: begin
        dr_capture[STATUS_DR_BITS-1:0] = status;
        dr_shifted[STATUS_DR_BITS-1]   = tdi;
      end
      default: begin
        dr_shifted[0] = tdi;
      end
    endcase
  end

  always_ff @(posedge tck or negedge trst_n) begin
    if (!trst_n) begin
      dr_shift <= '0;
    end else if (state == CAPTURE_DR) begin
      dr_shift <= dr_capture;
    end else if (state == SHIFT_DR) begin
      dr_shift <= dr_shifted;
    end
  end

  // PACKET CAPTURE AND UPDATE
  always_ff @(posedge tck or negedge trst_n) begin
    if (!trst_n) begin
      captured_in_ready  <= 1'b0;
      captured_out_valid <= 1'b0;
    end else if (state == TEST_LOGIC_RESET || state == UPDATE_DR) begin
      captured_in_ready  <= 1'b0;
      captured_out_valid <= 1'b0;
    end else if (state == CAPTURE_DR && dr_select == DR_PACKET) begin
      captured_in_ready  <= packet_in_ready;
      captured_out_valid <= packet_out_valid;
    end else begin
      // Only a reset of the crossing takes either bit low during a scan. The slot or response word
      // captured is then gone, and a word written into a reopened FIFO would reach a new session.
      captured_in_ready  <= captured_in_ready && packet_in_ready;
      captured_out_valid <= captured_out_valid && packet_out_valid;
    end
  end

  // A scan shorter than the register would leave response bits in the word, so it writes nothing
  always_ff @(posedge tck or negedge trst_n) begin
    if (!trst_n) begin
      shift_count <= '0;
    end else if (state == CAPTURE_DR) begin
      shift_count <= '0;
    end else if (state == SHIFT_DR && !packet_complete) begin
      shift_count <= shift_count + 1'b1;
    end
  end

  assign packet_complete = (shift_count == SHIFT_COUNT_BITS'(PACKET_DR_BITS));
  assign packet_write = (state == UPDATE_DR) && (dr_select == DR_PACKET) && captured_in_ready &&
      packet_in_ready && packet_complete && dr_shift[1];
  assign packet_write_data = dr_shift[PACKET_DR_BITS-1:2];
  assign packet_read = (state == UPDATE_DR) && (dr_select == DR_PACKET) && captured_out_valid &&
      packet_out_valid;

  // TEST DATA OUTPUT
  always_ff @(negedge tck or negedge trst_n) begin
    if (!trst_n) begin
      tdo <= 1'b0;
      tdo_enable <= 1'b0;
    end else begin
      tdo <= (state == SHIFT_IR) ? ir_shift[0] : dr_shift[0];
      tdo_enable <= (state == SHIFT_IR) || (state == SHIFT_DR);
    end
  end

endmodule
