// Spare-row lookup of one logical row in the two-entry repair CAM.
module tmb_spare_cam
  import tmb_pkg::*;
#(
    parameter int ADDR_BITS = 6
) (
    input  spare_row_t                 row0,
    input  spare_row_t                 row1,
    input  logic       [ADDR_BITS-1:0] row,
    output logic                       hit,
    output logic                       index
);

  logic hit0;
  logic hit1;

  assign hit0  = row0.valid && row0.row == ROW_BITS'(row);
  assign hit1  = row1.valid && row1.row == ROW_BITS'(row);

  // Spare row 0 wins when both entries name the row
  assign hit   = hit0 || hit1;
  assign index = !hit0;

endmodule
