// (39,32) SECDED encoder for fuse words, {check[6:0], data[31:0]}.
module tmb_secded_encode
  import tmb_pkg::*;
#(
    localparam int CODE_BITS = 39,
    localparam int POSITIONS = 38
) (
    input  word_t                 data,
    output logic  [CODE_BITS-1:0] code
);

  logic [POSITIONS:1] hamming;
  logic [6:0] check;

  // DATA POSITIONS
  always_comb begin
    int data_index;
    data_index = 0;
    hamming = '0;
    for (int position = 1; position <= POSITIONS; position++) begin
      if ((position & (position - 1)) != 0) begin
        hamming[position] = data[data_index];
        data_index++;
      end
    end
  end

  // CHECK BITS
  always_comb begin
    check = '0;
    for (int i = 0; i < 6; i++) begin
      for (int position = 1; position <= POSITIONS; position++) begin
        if (((position >> i) & 1) != 0) begin
          check[i] = check[i] ^ hamming[position];
        end
      end
    end
    check[6] = ^{data, check[5:0]};
  end

  assign code = {check, data};

endmodule
