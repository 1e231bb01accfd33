// Syndrome, class and single-bit correction of one (72,64) code word.
module tmb_ecc_decode
  import tmb_pkg::*;
  import tmb_ecc_pkg::*;
(
    input  logic             [ECC_CODE_BITS-1:0] code,   // stored columns 0 to 71
    output logic             [ECC_DATA_BITS-1:0] data,   // corrected
    output ecc_code_status_t                     status
);

  typedef logic [ECC_CODE_BITS-1:0] code_mask_t;

  // Stored columns in the parity check of each syndrome bit
  function automatic code_mask_t checked(logic [$clog2(ECC_CHECK_BITS)-1:0] check_bit);
    code_mask_t mask;
    for (int column = 0; column < ECC_CODE_BITS; column++) begin
      mask[column] = ECC_COLUMN_SYNDROME[column][check_bit];
    end
    return mask;
  endfunction

  // SYNDROME
  logic [ECC_CHECK_BITS-1:0] syndrome;

  for (genvar j = 0; j < ECC_CHECK_BITS; j++) begin : g_syndrome
    localparam code_mask_t Mask = checked(3'(j));
    assign syndrome[j] = ^(code & Mask);
  end

  // COLUMN MATCH AND CORRECTION
  logic [ECC_CODE_BITS-1:0] match;

  for (genvar c = 0; c < ECC_CODE_BITS; c++) begin : g_match
    assign match[c] = syndrome == ECC_COLUMN_SYNDROME[c];
  end

  assign data = code[ECC_DATA_BITS-1:0] ^ match[ECC_DATA_BITS-1:0];

  // CLASS
  always_comb begin
    status.syndrome = syndrome;
    if (syndrome == '0) begin
      status.result = ECC_NONE;
    end else if (|match) begin
      status.result = ECC_CORRECTED;
    end else begin
      status.result = ECC_UNCORRECTABLE;
    end
  end

endmodule
