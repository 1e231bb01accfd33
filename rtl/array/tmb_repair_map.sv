// Spare-column steering between logical data bits and physical columns.
module tmb_repair_map
  import tmb_pkg::*;
#(
    parameter int WIDTH = 16
) (
    input  spare_col_t             col0,
    input  spare_col_t             col1,
    input  logic       [WIDTH-1:0] write_logical,
    output logic       [WIDTH+1:0] write_physical,
    input  logic       [WIDTH+1:0] read_physical,
    output logic       [WIDTH-1:0] read_logical
);

  logic [WIDTH-1:0] select0;
  logic [WIDTH-1:0] select1;

  always_comb begin
    for (int i = 0; i < WIDTH; i++) begin
      select0[i] = col0.valid && col0.col == COL_BITS'(i);
      select1[i] = col1.valid && col1.col == COL_BITS'(i);
    end
  end

  // WRITE
  assign write_physical[WIDTH-1:0] = write_logical;
  assign write_physical[WIDTH]     = |(write_logical & select0);
  assign write_physical[WIDTH+1]   = |(write_logical & select1);

  // READ, spare column 0 first
  always_comb begin
    for (int i = 0; i < WIDTH; i++) begin
      if (select0[i]) begin
        read_logical[i] = read_physical[WIDTH];
      end else if (select1[i]) begin
        read_logical[i] = read_physical[WIDTH+1];
      end else begin
        read_logical[i] = read_physical[i];
      end
    end
  end

endmodule
