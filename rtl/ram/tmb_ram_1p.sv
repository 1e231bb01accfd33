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

  // MACRO SELECTION
  // Synthesis defines TMB_RAM_MACROS. An array over 4,096 bits is then built from the PDK's
  // single-port macros, 2048 x 39 above 256 words and 256 x 32 up to that.
`ifdef TMB_RAM_MACROS
  localparam bit USE_MACRO = DEPTH * WIDTH > 4096;
`else
  localparam bit USE_MACRO = 1'b0;
`endif
  localparam bit DEEP = DEPTH > 256;
  localparam int MACRO_DEPTH = DEEP ? 2048 : 256;
  localparam int MACRO_WIDTH = DEEP ? 39 : 32;
  localparam int MACRO_ADDR_BITS = DEEP ? 11 : 8;
  localparam int BANKS = (DEPTH + MACRO_DEPTH - 1) / MACRO_DEPTH;
  localparam int COLUMNS = (WIDTH + MACRO_WIDTH - 1) / MACRO_WIDTH;
  localparam int TILE_BITS = COLUMNS * MACRO_WIDTH;
  localparam int BANK_BITS = BANKS > 1 ? $clog2(BANKS) : 1;

  if (USE_MACRO) begin : g_macro
    logic [MACRO_ADDR_BITS-1:0] macro_addr;
    logic [BANK_BITS-1:0] bank;
    logic [BANK_BITS-1:0] read_bank;
    logic [TILE_BITS-1:0] tile_write;
    // Tiles are padded to whole macros, so the columns above WIDTH are never read
    // verilator lint_off UNUSEDSIGNAL
    logic [BANKS-1:0][TILE_BITS-1:0] tile_read;
    // verilator lint_on UNUSEDSIGNAL

    // Address bits below the macro depth pick the word, the bits above pick the bank
    assign macro_addr = MACRO_ADDR_BITS'(addr);
    assign tile_write = TILE_BITS'(write_data);

    if (BANKS > 1) begin : g_banks
      assign bank = BANK_BITS'(addr >> MACRO_ADDR_BITS);

      // The bank of the last read steers the output, so read data holds through writes
      always_ff @(posedge clk) begin
        if (enable && !write) begin
          read_bank <= bank;
        end
      end
    end else begin : g_one_bank
      assign bank = '0;
      assign read_bank = '0;
    end

    for (genvar b = 0; b < BANKS; b++) begin : g_bank
      for (genvar c = 0; c < COLUMNS; c++) begin : g_column
        if (DEEP) begin : g_deep
          fakeram7_2048x39 macro (
              .clk    (clk),
              .ce_in  (enable && bank == BANK_BITS'(b)),
              .we_in  (write),
              .addr_in(macro_addr),
              .wd_in  (tile_write[c*MACRO_WIDTH+:MACRO_WIDTH]),
              .rd_out (tile_read[b][c*MACRO_WIDTH+:MACRO_WIDTH])
          );
        end else begin : g_shallow
          fakeram7_256x32 macro (
              .clk    (clk),
              .ce_in  (enable && bank == BANK_BITS'(b)),
              .we_in  (write),
              .addr_in(macro_addr),
              .wd_in  (tile_write[c*MACRO_WIDTH+:MACRO_WIDTH]),
              .rd_out (tile_read[b][c*MACRO_WIDTH+:MACRO_WIDTH])
          );
        end
      end
    end

    assign read_data = tile_read[read_bank][WIDTH-1:0];
  end else begin : g_flops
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
  end

endmodule
