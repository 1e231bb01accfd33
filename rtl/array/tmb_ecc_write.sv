// Encoder, injection and spare-column steering of an ECC array's write word.
module tmb_ecc_write
  import tmb_pkg::*;
#(
    parameter  int WIDTH      = 72,
    localparam int CODE_WORDS = WIDTH / ECC_CODE_BITS,
    localparam int DATA_BITS  = CODE_WORDS * ECC_DATA_BITS,
    localparam int POSITIONS  = 2
) (
    input spare_col_t col0,
    input spare_col_t col1,
    input logic [DATA_BITS-1:0] data,
    input logic [POSITIONS-1:0] inject_valid,
    input logic [POSITIONS-1:0][ECC_COLUMN_BITS-1:0] inject_column,
    input logic inject_write,  // this write takes the injection
    output logic [WIDTH+1:0] physical
);

  localparam int CHECK_BITS = CODE_WORDS * ECC_CHECK_BITS;
  localparam int SPARES = 2;

  if (WIDTH != CODE_WORDS * ECC_CODE_BITS || CODE_WORDS < 1 || CODE_WORDS > MAX_CODE_WORDS)
  begin : g_bad_width
    $error("tmb_ecc_write: WIDTH must be 72 or 144");
  end

  // ENCODE
  logic [CHECK_BITS-1:0] check;
  logic [     WIDTH-1:0] stored;

  for (genvar k = 0; k < CODE_WORDS; k++) begin : g_code_word
    tmb_ecc_encode encoder (
        .data (data[k*ECC_DATA_BITS+:ECC_DATA_BITS]),
        .check(check[k*ECC_CHECK_BITS+:ECC_CHECK_BITS])
    );

    assign stored[k*ECC_CODE_BITS+:ECC_DATA_BITS] = data[k*ECC_DATA_BITS+:ECC_DATA_BITS];
    assign stored[k*ECC_CODE_BITS+ECC_DATA_BITS+:ECC_CHECK_BITS] =
        check[k*ECC_CHECK_BITS+:ECC_CHECK_BITS];
  end

  // INJECTION
  // Positions are stored columns before the steering, so a flip also follows its column into a
  // spare column.
  function automatic logic injected(logic [POSITIONS-1:0] valid,
                                    logic [POSITIONS-1:0][ECC_COLUMN_BITS-1:0] position,
                                    logic [ECC_COLUMN_BITS-1:0] column);
    return (valid[0] && position[0] == column) || (valid[1] && position[1] == column);
  endfunction

  logic [WIDTH-1:0] flip;

  for (genvar c = 0; c < WIDTH; c++) begin : g_flip
    assign flip[c] = inject_write && injected(inject_valid, inject_column, ECC_COLUMN_BITS'(c));
  end

  assign physical[WIDTH-1:0] = stored ^ flip;

  // SPARE COLUMNS
  // The data columns are selected straight from the data, beside the encoder, and the check
  // columns join them at the last OR. The encoder then never feeds the wide select.
  spare_col_t [SPARES-1:0] spare;

  assign spare[0] = col0;
  assign spare[1] = col1;

  for (genvar k = 0; k < SPARES; k++) begin : g_spare
    logic [ DATA_BITS-1:0] data_select;
    logic [CHECK_BITS-1:0] check_select;
    logic                  spare_flip;

    for (genvar d = 0; d < DATA_BITS; d++) begin : g_data
      localparam int Column = (d / ECC_DATA_BITS) * ECC_CODE_BITS + d % ECC_DATA_BITS;
      assign data_select[d] = spare[k].valid && spare[k].col == COL_BITS'(Column);
    end

    for (genvar j = 0; j < CHECK_BITS; j++) begin : g_check
      localparam int Column =
          (j / ECC_CHECK_BITS) * ECC_CODE_BITS + ECC_DATA_BITS + j % ECC_CHECK_BITS;
      assign check_select[j] = spare[k].valid && spare[k].col == COL_BITS'(Column);
    end

    assign spare_flip = inject_write && spare[k].valid && injected(
        inject_valid, inject_column, spare[k].col
    );
    assign physical[WIDTH+k] = ((|(data & data_select)) || (|(check & check_select))) ^ spare_flip;
  end

endmodule
