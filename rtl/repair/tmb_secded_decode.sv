// (39,32) SECDED decoder for fuse words: corrects one bit, flags two.
module tmb_secded_decode
  import tmb_pkg::*;
#(
    localparam int CODE_BITS = 39,
    localparam int POSITIONS = 38
) (
    input  logic  [CODE_BITS-1:0] code,
    output word_t                 data,
    output logic                  corrected,
    output logic                  uncorrectable
);

  logic [POSITIONS:1] hamming;
  logic [5:0] syndrome;
  logic parity;

  // CODEWORD POSITIONS
  always_comb begin
    int data_index;
    data_index = 0;
    hamming = '0;
    for (int position = 1; position <= POSITIONS; position++) begin
      if ((position & (position - 1)) != 0) begin
        hamming[position] = code[data_index];
        data_index++;
      end
    end
    for (int i = 0; i < 6; i++) begin
      hamming[1<<i] = code[32+i];
    end
  end

  // SYNDROME
  always_comb begin
    syndrome = '0;
    for (int i = 0; i < 6; i++) begin
      for (int position = 1; position <= POSITIONS; position++) begin
        if (((position >> i) & 1) != 0) begin
          syndrome[i] = syndrome[i] ^ hamming[position];
        end
      end
    end
  end

  assign parity = ^code;

  // CORRECTION
  // A single error whose syndrome points past position 38 cannot come from one flipped bit, so it is
  // reported as uncorrectable.
  always_comb begin
    int data_index;
    data_index = 0;
    data = code[31:0];
    corrected = 1'b0;
    uncorrectable = 1'b0;
    if (parity) begin
      corrected = 1'b1;
      if (syndrome > 6'(POSITIONS)) begin
        corrected = 1'b0;
        uncorrectable = 1'b1;
      end
      for (int position = 1; position <= POSITIONS; position++) begin
        if ((position & (position - 1)) != 0) begin
          if (syndrome == 6'(position)) begin
            data[data_index] = ~code[data_index];
          end
          data_index++;
        end
      end
    end else if (syndrome != '0) begin
      uncorrectable = 1'b1;
    end
  end

endmodule
