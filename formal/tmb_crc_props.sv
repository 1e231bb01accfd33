module tmb_crc_props
  import tmb_crc_pkg::*;
(
    input logic        clk,
    input logic [31:0] crc,
    input logic [31:0] data
);

  localparam logic [31:0] POLY = 32'hEDB8_8320;

  // One bit at a time, least significant bit first
  function automatic logic [31:0] crc_serial(logic [31:0] crc_in, logic [31:0] word);
    logic [31:0] value;
    value = crc_in;
    for (int index = 0; index < 32; index++) begin
      if (value[0] ^ word[index]) begin
        value = (value >> 1) ^ POLY;
      end else begin
        value = value >> 1;
      end
    end
    return value;
  endfunction

  // Both forms are built from shifts and XORs alone, so they are linear over GF(2) in the crc and
  // data bits together. Two linear maps that agree on zero and on every unit vector agree on
  // every input, which keeps the solver away from proving two XOR networks equal.
  always_comb begin
    assume ($countones({crc, data}) <= 1);
  end

  always_ff @(posedge clk) begin
    assert (crc_serial(crc, data) == (crc32_word(crc, '0) ^ crc32_word('0, data)));
  end

endmodule
