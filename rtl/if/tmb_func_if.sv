// Functional access to one array from the tile.
interface tmb_func_if #(
    parameter int ADDR_BITS = 12,
    parameter int DATA_BITS = 144
);
  logic                 read;
  logic [ADDR_BITS-1:0] read_addr;
  logic [DATA_BITS-1:0] read_data;
  logic                 read_corrected;
  logic                 read_uncorrectable;
  logic                 write;
  logic [ADDR_BITS-1:0] write_addr;
  logic [DATA_BITS-1:0] write_data;
  logic                 test_active;

  modport tile(
      output read,
      output read_addr,
      input read_data,
      input read_corrected,
      input read_uncorrectable,
      output write,
      output write_addr,
      output write_data,
      input test_active
  );
  modport array(
      input read,
      input read_addr,
      output read_data,
      output read_corrected,
      output read_uncorrectable,
      input write,
      input write_addr,
      input write_data,
      output test_active
  );
endinterface
