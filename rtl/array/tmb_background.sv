// Data background of one row, one bit per column.
module tmb_background
  import tmb_pkg::*;
#(
    parameter int BITS = 18
) (
    input  background_e            background,
    input  word_t                  background_word,
    input  logic                   row_odd,
    input  logic                   polarity,
    output logic        [BITS-1:0] pattern
);

  always_comb begin
    for (int b = 0; b < BITS; b++) begin
      unique case (background)
        BG_SOLID:         pattern[b] = 1'b0;
        BG_CHECKERBOARD:  pattern[b] = row_odd ^ b[0];
        BG_ROW_STRIPE:    pattern[b] = row_odd;
        BG_COLUMN_STRIPE: pattern[b] = b[0];
        BG_WORD:          pattern[b] = background_word[b&(WORD_BITS-1)];
        default:          pattern[b] = 1'b0;
      endcase
      pattern[b] = pattern[b] ^ polarity;
    end
  end

endmodule
