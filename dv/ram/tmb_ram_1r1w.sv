module tmb_ram_1r1w
  import tmb_ram_dpi_pkg::*;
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

  int handle;

  // REGISTRATION
  initial begin
    if (WIDTH > DPI_BITS || DEPTH > (1 << ADDR_BITS)) begin
      $fatal(1, "%m: unsupported RAM shape %0d x %0d", DEPTH, WIDTH);
    end
    handle = tmb_ram_register($sformatf("%m"), DEPTH, WIDTH, 1);
  end

  function automatic logic [WIDTH-1:0] fetch(input int address);
    // The model returns a whole DPI row, of which only WIDTH bits are used
    /* verilator lint_off UNUSEDSIGNAL */
    dpi_row_t row;
    /* verilator lint_on UNUSEDSIGNAL */
    tmb_ram_read(handle, address, row);
    return row[WIDTH-1:0];
  endfunction

  // Read and write of one cycle go to the model as one call, which returns the old data.
  function automatic logic [WIDTH-1:0] fetch_and_store(
      input int read_address, input int write_address, input logic [WIDTH-1:0] data);
    // The model returns a whole DPI row, of which only WIDTH bits are used
    /* verilator lint_off UNUSEDSIGNAL */
    dpi_row_t row;
    /* verilator lint_on UNUSEDSIGNAL */
    tmb_ram_read_write(handle, read_address, write_address, dpi_row_t'(data), row);
    return row[WIDTH-1:0];
  endfunction

  // ACCESS
  always_ff @(posedge clk) begin
    if (read && write) begin
      read_data <= fetch_and_store(32'(read_addr), 32'(write_addr), write_data);
    end else if (read) begin
      read_data <= fetch(32'(read_addr));
    end else if (write) begin
      tmb_ram_write(handle, 32'(write_addr), dpi_row_t'(write_data));
    end
  end

endmodule
