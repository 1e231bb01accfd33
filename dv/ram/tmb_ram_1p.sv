module tmb_ram_1p
  import tmb_ram_dpi_pkg::*;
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

  int handle;

  // REGISTRATION
  initial begin
    if (WIDTH > DPI_BITS || DEPTH > (1 << ADDR_BITS)) begin
      $fatal(1, "%m: unsupported RAM shape %0d x %0d", DEPTH, WIDTH);
    end
    handle = tmb_ram_register($sformatf("%m"), DEPTH, WIDTH, 0);
  end

  function automatic logic [WIDTH-1:0] fetch(input int address);
    // The model returns a whole DPI row, of which only WIDTH bits are used
    /* verilator lint_off UNUSEDSIGNAL */
    dpi_row_t row;
    /* verilator lint_on UNUSEDSIGNAL */
    tmb_ram_read(handle, address, row);
    return row[WIDTH-1:0];
  endfunction

  // ACCESS
  always_ff @(posedge clk) begin
    if (enable) begin
      if (write) begin
        tmb_ram_write(handle, 32'(addr), dpi_row_t'(write_data));
      end else begin
        read_data <= fetch(32'(addr));
      end
    end
  end

endmodule
