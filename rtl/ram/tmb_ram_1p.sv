// Single-port RAM wrapper with one-cycle read data.
module tmb_ram_1p #(
    parameter int DEPTH     = 64,
    parameter int WIDTH     = 16,
    parameter int ADDR_BITS = 6
) (
    input  logic                 clk,
    input  logic                 enable,
    input  logic                 write,
    input  logic [ADDR_BITS-1:0] addr,
    input  logic [    WIDTH-1:0] write_data,
    output logic [    WIDTH-1:0] read_data
);

  logic [WIDTH-1:0] memory[DEPTH];

  // Read data is held until the next read
  always_ff @(posedge clk) begin
    if (enable) begin
      if (write) begin
        memory[addr] <= write_data;
      end else begin
        read_data <= memory[addr];
      end
    end
  end

endmodule
