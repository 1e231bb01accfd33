// Check bits of one (72,64) code word.
module tmb_ecc_encode
  import tmb_pkg::*;
  import tmb_ecc_pkg::*;
(
    input  logic [ ECC_DATA_BITS-1:0] data,
    output logic [ECC_CHECK_BITS-1:0] check
);

  typedef logic [ECC_DATA_BITS-1:0] data_mask_t;

  // Data bits covered by each check bit, from the column table
  function automatic data_mask_t covered(logic [$clog2(ECC_CHECK_BITS)-1:0] check_bit);
    data_mask_t mask;
    for (int column = 0; column < ECC_DATA_BITS; column++) begin
      mask[column] = ECC_COLUMN_SYNDROME[column][check_bit];
    end
    return mask;
  endfunction

  for (genvar j = 0; j < ECC_CHECK_BITS; j++) begin : g_check
    localparam data_mask_t Mask = covered(3'(j));
    assign check[j] = ^(data & Mask);
  end

endmodule
