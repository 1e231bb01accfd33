// Two-port RAM wrapper, one read and one write port, with one-cycle read data.
module tmb_ram_1r1w #(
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

  // MACRO SELECTION
  // Synthesis defines TMB_RAM_MACROS. An array over 4,096 bits is then built from the PDK's
  // 64 x 64 register file macro, which has one read and one write port.
`ifdef TMB_RAM_MACROS
  localparam bit USE_MACRO = DEPTH * WIDTH > 4096;
`else
  localparam bit USE_MACRO = 1'b0;
`endif
  localparam int MACRO_DEPTH = 64;
  localparam int MACRO_WIDTH = 64;
  localparam int MACRO_ADDR_BITS = 6;
  localparam int BANKS = (DEPTH + MACRO_DEPTH - 1) / MACRO_DEPTH;
  localparam int COLUMNS = (WIDTH + MACRO_WIDTH - 1) / MACRO_WIDTH;
  localparam int TILE_BITS = COLUMNS * MACRO_WIDTH;
  localparam int BANK_BITS = BANKS > 1 ? $clog2(BANKS) : 1;

  if (USE_MACRO) begin : g_macro
    logic [MACRO_ADDR_BITS-1:0] macro_read_addr;
    logic [MACRO_ADDR_BITS-1:0] macro_write_addr;
    logic [BANK_BITS-1:0] read_bank;
    logic [BANK_BITS-1:0] write_bank;
    logic [BANK_BITS-1:0] last_read_bank;
    logic [TILE_BITS-1:0] tile_write;
    // Tiles are padded to whole macros, so the columns above WIDTH are never read
    // verilator lint_off UNUSEDSIGNAL
    logic [BANKS-1:0][TILE_BITS-1:0] tile_read;
    // verilator lint_on UNUSEDSIGNAL

    assign macro_read_addr = MACRO_ADDR_BITS'(read_addr);
    assign macro_write_addr = MACRO_ADDR_BITS'(write_addr);
    assign tile_write = TILE_BITS'(write_data);

    if (BANKS > 1) begin : g_banks
      assign read_bank  = BANK_BITS'(read_addr >> MACRO_ADDR_BITS);
      assign write_bank = BANK_BITS'(write_addr >> MACRO_ADDR_BITS);

      always_ff @(posedge clk) begin
        if (read) begin
          last_read_bank <= read_bank;
        end
      end
    end else begin : g_one_bank
      assign read_bank = '0;
      assign write_bank = '0;
      assign last_read_bank = '0;
    end

    // The macro's two clocks are both the core clock
    for (genvar b = 0; b < BANKS; b++) begin : g_bank
      for (genvar c = 0; c < COLUMNS; c++) begin : g_column
        fakeregfile_64x64 macro (
            .rclk     (clk),
            .ren_in   (read && read_bank == BANK_BITS'(b)),
            .raddr_in (macro_read_addr),
            .rdata_out(tile_read[b][c*MACRO_WIDTH+:MACRO_WIDTH]),
            .wclk     (clk),
            .wen_in   (write && write_bank == BANK_BITS'(b)),
            .waddr_in (macro_write_addr),
            .wdata_in (tile_write[c*MACRO_WIDTH+:MACRO_WIDTH]),
            .wmask_in ('1)
        );
      end
    end

    assign read_data = tile_read[last_read_bank][WIDTH-1:0];
  end else begin : g_flops
    logic [WIDTH-1:0] memory[DEPTH];

    // A read and a write of one address in one cycle return the old data
    always_ff @(posedge clk) begin
      if (read) begin
        read_data <= memory[read_addr];
      end
      if (write) begin
        memory[write_addr] <= write_data;
      end
    end
  end

endmodule
