package tmb_ram_dpi_pkg;

  localparam int DPI_BITS = 160;

  typedef bit [DPI_BITS-1:0] dpi_row_t;

  import "DPI-C" function int tmb_ram_register(
    input string path,
    input int    depth,
    input int    width,
    input int    two_port
  );

  import "DPI-C" function void tmb_ram_read(
    input  int       handle,
    input  int       addr,
    output dpi_row_t data
  );

  import "DPI-C" function void tmb_ram_write(
    input int       handle,
    input int       addr,
    input dpi_row_t data
  );

  import "DPI-C" function void tmb_ram_read_write(
    input  int       handle,
    input  int       read_addr,
    input  int       write_addr,
    input  dpi_row_t write_data,
    output dpi_row_t read_data
  );

endpackage
