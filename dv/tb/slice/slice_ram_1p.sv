module tmb_ram_1p
  import slice_pkg::*;
#(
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

  logic     [WIDTH-1:0] memory [DEPTH];
  fault_set             faults;

  initial faults = fault_lookup($sformatf("%m"));

  always @(posedge clk) begin
    if (enable) begin
      if (write) begin
        memory[addr] <= write_data;
      end else begin
        read_data <= WIDTH'(faults.apply(int'(addr), phys_word_t'(memory[addr])));
      end
    end
  end

endmodule
