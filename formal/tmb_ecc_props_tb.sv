module tmb_ecc_props_tb;
  import tmb_pkg::*;

  localparam int COLUMN_BITS = $clog2(ECC_CODE_BITS);
  localparam int WORDS_PER_PAIR = 4;  // zero, ones and two random words

  logic                     clk;
  logic [ECC_DATA_BITS-1:0] data;
  logic [  COLUMN_BITS-1:0] first_column;
  logic [  COLUMN_BITS-1:0] second_column;
  int                       words;

  tmb_ecc_props props (
      .clk          (clk),
      .data         (data),
      .first_column (first_column),
      .second_column(second_column)
  );

  initial begin
    clk = 1'b0;
    forever #1 clk = !clk;
  end

  // Every ordered column pair, the equal pairs giving single errors only
  initial begin
    words = 0;
    data = '0;
    first_column = '0;
    second_column = '0;

    for (int first = 0; first < ECC_CODE_BITS; first++) begin
      for (int second = 0; second < ECC_CODE_BITS; second++) begin
        for (int word = 0; word < WORDS_PER_PAIR; word++) begin
          @(negedge clk);
          first_column  = COLUMN_BITS'(first);
          second_column = COLUMN_BITS'(second);
          case (word)
            0: data = '0;
            1: data = '1;
            default: data = {$urandom(), $urandom()};
          endcase
          words++;
        end
      end
    end

    @(negedge clk);
    $display("ecc props: %0d words checked over every column pair", words);
    $finish;
  end

endmodule
