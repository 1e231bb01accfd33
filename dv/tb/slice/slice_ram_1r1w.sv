module tmb_ram_1r1w
  import slice_pkg::*;
#(
    parameter int DEPTH     = 64,
    parameter int WIDTH     = 16,
    parameter int ADDR_BITS = 6
) (
    input  logic                 clk,
    input  logic                 read,
    input  logic [ADDR_BITS-1:0] read_addr,
    output logic [    WIDTH-1:0] read_data,
    input  logic                 write,
    input  logic [ADDR_BITS-1:0] write_addr,
    input  logic [    WIDTH-1:0] write_data
);

  logic     [WIDTH-1:0] memory [DEPTH];
  fault_set             faults;

  initial faults = fault_lookup($sformatf("%m"));

  // Old data on a read and a write of one address in one cycle
  always @(posedge clk) begin
    if (read) begin
      read_data <= WIDTH'(faults.apply(int'(read_addr), phys_word_t'(memory[read_addr])));
    end
    if (write) begin
      memory[write_addr] <= write_data;
    end
  end

endmodule
