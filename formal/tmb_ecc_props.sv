module tmb_ecc_props
  import tmb_pkg::*;
#(
    localparam int COLUMN_BITS = $clog2(ECC_CODE_BITS)
) (
    input logic                     clk,
    input logic [ECC_DATA_BITS-1:0] data,
    input logic [  COLUMN_BITS-1:0] first_column,
    input logic [  COLUMN_BITS-1:0] second_column
);

  // Column syndromes copied from the specification's code table, so that a wrong entry in the
  // design's own table shows as a wrong syndrome
  localparam logic [ECC_CHECK_BITS-1:0] COLUMN_SYNDROME[ECC_CODE_BITS] = '{
      8'b00000111,  // column 0
      8'b00001011,  // column 1
      8'b00001101,  // column 2
      8'b00001110,  // column 3
      8'b00010011,  // column 4
      8'b00010101,  // column 5
      8'b00010110,  // column 6
      8'b00011001,  // column 7
      8'b00011010,  // column 8
      8'b00011100,  // column 9
      8'b00100011,  // column 10
      8'b00100101,  // column 11
      8'b00100110,  // column 12
      8'b00101001,  // column 13
      8'b00101010,  // column 14
      8'b00101100,  // column 15
      8'b00110001,  // column 16
      8'b00110010,  // column 17
      8'b00110100,  // column 18
      8'b00111000,  // column 19
      8'b01000011,  // column 20
      8'b01000101,  // column 21
      8'b01000110,  // column 22
      8'b01001001,  // column 23
      8'b01001010,  // column 24
      8'b01001100,  // column 25
      8'b01010001,  // column 26
      8'b01010010,  // column 27
      8'b01010100,  // column 28
      8'b01011000,  // column 29
      8'b01100001,  // column 30
      8'b01100010,  // column 31
      8'b01100100,  // column 32
      8'b01101000,  // column 33
      8'b01110000,  // column 34
      8'b10000011,  // column 35
      8'b10000101,  // column 36
      8'b10000110,  // column 37
      8'b10001001,  // column 38
      8'b10001010,  // column 39
      8'b10001100,  // column 40
      8'b10010001,  // column 41
      8'b10010010,  // column 42
      8'b10010100,  // column 43
      8'b10011000,  // column 44
      8'b10100001,  // column 45
      8'b10100010,  // column 46
      8'b10100100,  // column 47
      8'b10101000,  // column 48
      8'b10110000,  // column 49
      8'b11000001,  // column 50
      8'b11000010,  // column 51
      8'b11000100,  // column 52
      8'b11001000,  // column 53
      8'b11010000,  // column 54
      8'b11100000,  // column 55
      8'b00011111,  // column 56
      8'b00111110,  // column 57
      8'b01111100,  // column 58
      8'b11111000,  // column 59
      8'b11110001,  // column 60
      8'b11100011,  // column 61
      8'b11000111,  // column 62
      8'b10001111,  // column 63
      8'b00000001,  // column 64
      8'b00000010,  // column 65
      8'b00000100,  // column 66
      8'b00001000,  // column 67
      8'b00010000,  // column 68
      8'b00100000,  // column 69
      8'b01000000,  // column 70
      8'b10000000  // column 71
  };

  // Bit j of a syndrome is the parity of the set columns whose table syndrome has bit j set. The
  // check bits of a data word follow the same rule over the data columns.
  function automatic logic [ECC_CHECK_BITS-1:0] expected_syndrome(logic [ECC_CODE_BITS-1:0] word);
    logic [ECC_CHECK_BITS-1:0] syndrome;
    logic [ ECC_CODE_BITS-1:0] columns;
    for (int j = 0; j < ECC_CHECK_BITS; j++) begin
      for (int column = 0; column < ECC_CODE_BITS; column++) begin
        columns[column] = COLUMN_SYNDROME[column][j];
      end
      syndrome[j] = ^(word & columns);
    end
    return syndrome;
  endfunction

  // ENCODE
  logic [ECC_CHECK_BITS-1:0] check;
  logic [ ECC_CODE_BITS-1:0] code;

  tmb_ecc_encode encoder (
      .data (data),
      .check(check)
  );

  assign code = {check, data};

  // ERRORS
  logic [ECC_CODE_BITS-1:0] first_error;
  logic [ECC_CODE_BITS-1:0] second_error;
  logic [ECC_CODE_BITS-1:0] single_code;
  logic [ECC_CODE_BITS-1:0] double_code;
  logic                     columns_valid;
  logic                     columns_distinct;

  assign first_error = ECC_CODE_BITS'(1) << first_column;
  assign second_error = ECC_CODE_BITS'(1) << second_column;
  assign single_code = code ^ first_error;
  assign double_code = code ^ first_error ^ second_error;
  assign columns_valid = (first_column < COLUMN_BITS'(ECC_CODE_BITS))
      && (second_column < COLUMN_BITS'(ECC_CODE_BITS));
  assign columns_distinct = first_column != second_column;

  // DECODE
  logic             [ECC_DATA_BITS-1:0] clean_data;
  logic             [ECC_DATA_BITS-1:0] single_data;
  logic             [ECC_DATA_BITS-1:0] double_data;
  ecc_code_status_t                     clean_status;
  ecc_code_status_t                     single_status;
  ecc_code_status_t                     double_status;

  tmb_ecc_decode clean_decoder (
      .code  (code),
      .data  (clean_data),
      .status(clean_status)
  );

  tmb_ecc_decode single_decoder (
      .code  (single_code),
      .data  (single_data),
      .status(single_status)
  );

  tmb_ecc_decode double_decoder (
      .code  (double_code),
      .data  (double_data),
      .status(double_status)
  );

  // EXPECTED VALUES
  logic [ECC_CHECK_BITS-1:0] data_check;
  logic [ECC_CHECK_BITS-1:0] first_syndrome;
  logic [ECC_CHECK_BITS-1:0] double_syndrome;

  assign data_check = expected_syndrome(ECC_CODE_BITS'(data));
  assign first_syndrome = COLUMN_SYNDROME[first_column];
  assign double_syndrome = expected_syndrome(first_error ^ second_error);

`ifdef FORMAL
  // PROOF FORM
  always_comb begin
    assume (columns_valid);

    assert (check == data_check);

    assert (clean_status.result == ECC_NONE);
    assert (clean_status.syndrome == '0);
    assert (clean_data == data);

    assert (single_status.result == ECC_CORRECTED);
    assert (single_status.syndrome == first_syndrome);
    assert (single_status.syndrome != '0);
    assert (single_data == data);

    if (columns_distinct) begin
      assert (double_status.result == ECC_UNCORRECTABLE);
      assert (double_status.syndrome == double_syndrome);
      assert (double_status.syndrome != '0);
      assert (double_data == double_code[ECC_DATA_BITS-1:0]);
    end
  end
`else
  // SIMULATION FORM
  default clocking @(posedge clk);
  endclocking

  check_rule :
  assert property (check == data_check);

  clean_result :
  assert property (clean_status.result == ECC_NONE && clean_status.syndrome == '0);
  clean_word :
  assert property (clean_data == data);

  single_result :
  assert property (columns_valid |-> single_status.result == ECC_CORRECTED);
  single_syndrome_match :
  assert property (columns_valid |-> single_status.syndrome == first_syndrome
                   && single_status.syndrome != '0);
  single_word :
  assert property (columns_valid |-> single_data == data);

  double_result :
  assert property (columns_valid && columns_distinct |-> double_status.result == ECC_UNCORRECTABLE);
  double_syndrome_match :
  assert property (columns_valid && columns_distinct
                   |-> double_status.syndrome == double_syndrome && double_status.syndrome != '0);
  double_word :
  assert property (columns_valid && columns_distinct
                   |-> double_data == double_code[ECC_DATA_BITS-1:0]);
`endif

endmodule
