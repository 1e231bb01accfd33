// Two-stage compare of read data with the expected background, results in issue order.
module tmb_compare
  import tmb_pkg::*;
#(
    parameter  int WIDTH      = 16,
    parameter  int ADDR_BITS  = 6,
    parameter  bit ECC        = 1'b0,
    localparam int CODE_WORDS = ECC ? WIDTH / ECC_CODE_BITS : 1,
    localparam int DATA_BITS  = ECC ? CODE_WORDS * ECC_DATA_BITS : WIDTH
) (
    input logic clk,
    input logic rst,

    // RUN SETTINGS
    input logic        raw_view,
    input logic        ecc_view,
    input background_e background,
    input word_t       background_word,

    // READ ALIGNED WITH ITS DATA
    input logic                     read_valid,
    input logic                     polarity,     // expected polarity
    input logic [    ADDR_BITS-1:0] row,
    input logic [ ELEMENT_BITS-1:0] element,
    input logic [OP_INDEX_BITS-1:0] op,
    input logic [  BREAKPOINTS-1:0] bp_pending,
    input logic                     last,
    input logic                     spare_hit,
    input logic                     spare_valid,
    input logic [        WIDTH+1:0] main_data,
    input logic [        WIDTH+1:0] spare_data,
    input logic [        WIDTH-1:0] logical_data,

    // ECC-VIEW READ, ONE CLOCK AFTER ITS DATA
    input logic             [     DATA_BITS-1:0] decoded_data,
    input ecc_code_status_t [MAX_CODE_WORDS-1:0] decoded_status,

    output logic           busy,
           tmb_cmp_if.wrap cmp
);

  localparam int PHYS_BITS = WIDTH + 2;

  // RUN SETTINGS COPY
  // The settings only change between runs, so the compare keeps its own copy and the wide muxes
  // below load this register instead of the sequencer's.
  logic        view_raw;
  background_e expect_background;
  word_t       expect_word;

  always_ff @(posedge clk) begin
    if (rst) begin
      view_raw          <= 1'b0;
      expect_background <= BG_SOLID;
      expect_word       <= '0;
    end else begin
      view_raw          <= raw_view;
      expect_background <= background;
      expect_word       <= background_word;
    end
  end

  logic view_ecc;

  if (ECC) begin : g_ecc_setting
    always_ff @(posedge clk) begin
      if (rst) begin
        view_ecc <= 1'b0;
      end else begin
        view_ecc <= ecc_view;
      end
    end
  end else begin : g_plain_setting
    assign view_ecc = 1'b0;

    // verilator lint_off UNUSEDSIGNAL
    logic unused_ecc;
    assign unused_ecc = ^{ecc_view, decoded_data, decoded_status};
    // verilator lint_on UNUSEDSIGNAL
  end

  // EXPECTED DATA
  logic [PHYS_BITS-1:0] expected;

  tmb_background #(
      .BITS(PHYS_BITS)
  ) expected_background (
      .background(expect_background),
      .background_word(expect_word),
      .row_odd(row[0]),
      .polarity(polarity),
      .pattern(expected)
  );

  // XOR STAGE
  logic                     xor_valid;
  logic [    ADDR_BITS-1:0] xor_row;
  logic [ ELEMENT_BITS-1:0] xor_element;
  logic [OP_INDEX_BITS-1:0] xor_op;
  logic [  BREAKPOINTS-1:0] xor_bp_pending;
  logic                     xor_last;
  logic                     xor_spare_hit;
  logic                     xor_spare_valid;
  logic [    PHYS_BITS-1:0] xor_main;
  logic [    PHYS_BITS-1:0] xor_spare;
  logic [        WIDTH-1:0] xor_data;
  logic [    PHYS_BITS-1:0] compare_word;
  logic [        WIDTH-1:0] read_word;

  // The repaired view compares the steered logical bits, the raw view every physical column and
  // the ECC view the corrected data bits
  always_comb begin
    if (view_ecc) begin
      compare_word = PHYS_BITS'(decoded_data);
      read_word    = WIDTH'(decoded_data);
    end else if (view_raw) begin
      compare_word = main_data;
      read_word    = main_data[WIDTH-1:0];
    end else begin
      compare_word = {2'b00, logical_data};
      read_word    = logical_data;
    end
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      xor_valid <= 1'b0;
    end else begin
      xor_valid <= read_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (read_valid) begin
      xor_row         <= row;
      xor_element     <= element;
      xor_op          <= op;
      xor_bp_pending  <= bp_pending;
      xor_last        <= last;
      xor_spare_hit   <= spare_hit && !view_raw;
      xor_spare_valid <= spare_valid && view_raw;
      xor_main        <= compare_word ^ expected;
      xor_spare       <= spare_data ^ expected;
      xor_data        <= read_word;
    end
  end

  // ECC-VIEW CODE WORDS
  // An uncorrectable code word fails the read even when its data bits match
  logic xor_uncorrectable;

  if (ECC) begin : g_ecc_result
    logic                                  decoded_uncorrectable;
    ecc_code_status_t [MAX_CODE_WORDS-1:0] xor_code;

    always_comb begin
      decoded_uncorrectable = 1'b0;
      for (int k = 0; k < MAX_CODE_WORDS; k++) begin
        decoded_uncorrectable = decoded_uncorrectable ||
            decoded_status[k].result == ECC_UNCORRECTABLE;
      end
    end

    always_ff @(posedge clk) begin
      if (read_valid) begin
        xor_uncorrectable <= view_ecc && decoded_uncorrectable;
        xor_code          <= view_ecc ? decoded_status : '0;
      end
    end

    always_ff @(posedge clk) begin
      if (xor_valid) begin
        cmp.ecc_view <= view_ecc;
        cmp.ecc_code <= xor_code;
      end
    end
  end else begin : g_plain_result
    assign xor_uncorrectable = 1'b0;
    assign cmp.ecc_view      = 1'b0;
    assign cmp.ecc_code      = '0;
  end

  // MASK AND REDUCE STAGE
  logic [PHYS_BITS-1:0] valid_mask;
  logic [PHYS_BITS-1:0] main_syndrome;
  logic [PHYS_BITS-1:0] spare_syndrome;

  assign valid_mask = view_raw ? '1 :
      view_ecc ? PHYS_BITS'({DATA_BITS{1'b1}}) : {2'b00, {WIDTH{1'b1}}};
  assign main_syndrome = xor_main & valid_mask;
  assign spare_syndrome = xor_spare_valid ? xor_spare : '0;

  always_ff @(posedge clk) begin
    if (rst) begin
      cmp.valid <= 1'b0;
    end else begin
      cmp.valid <= xor_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (xor_valid) begin
      cmp.element        <= xor_element;
      cmp.op             <= xor_op;
      cmp.row            <= ROW_BITS'(xor_row);
      cmp.spare_hit      <= xor_spare_hit;
      cmp.last           <= xor_last;
      cmp.bp_pending     <= xor_bp_pending;
      cmp.main_fail      <= |main_syndrome || xor_uncorrectable;
      cmp.main_syndrome  <= MAX_PHYS_BITS'(main_syndrome);
      cmp.spare_valid    <= xor_spare_valid;
      cmp.spare_fail     <= |spare_syndrome;
      cmp.spare_syndrome <= MAX_PHYS_BITS'(spare_syndrome);
      cmp.read_data      <= MAX_DATA_BITS'(xor_data);
    end
  end

  // The result on the output is complete, so only the XOR stage keeps the wrapper busy
  assign busy = xor_valid;

endmodule
