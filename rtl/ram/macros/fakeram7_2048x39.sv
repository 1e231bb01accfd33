// Simulation model of the 2048 x 39 single-port SRAM macro of the PDK.
module fakeram7_2048x39 (
    input  logic        clk,
    input  logic        ce_in,
    input  logic        we_in,
    input  logic [10:0] addr_in,
    input  logic [38:0] wd_in,
    output logic [38:0] rd_out
);

  logic [38:0] memory[2048];

  // The Liberty view gives no function for rd_out in a write cycle. The model holds it, as the
  // RAM wrappers promise read data until the next read.
  always_ff @(posedge clk) begin
    if (ce_in) begin
      if (we_in) begin
        memory[addr_in] <= wd_in;
      end else begin
        rd_out <= memory[addr_in];
      end
    end
  end

endmodule
