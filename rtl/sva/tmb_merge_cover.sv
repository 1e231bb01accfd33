// Cover points of tmb_merge: multicasts of one, several and all nodes, and a full table.
module tmb_merge_cover
  import tmb_pkg::*;
  import tmb_build_pkg::*;
#(
    parameter int ENTRIES = 8
) (
    input logic                      clk,
    input logic                      rst,
    input logic                      alloc_valid,
    input logic                      alloc_ready,
    input logic [NODE_MASK_BITS-1:0] alloc_mask,
    input logic [       ENTRIES-1:0] entry_valid
);

  localparam logic [NODE_MASK_BITS-1:0] ALL_NODES = NODE_MASK_BITS'((1 << NODES) - 1);

  logic allocate;
  logic table_full;

  assign allocate   = alloc_valid && alloc_ready;
  assign table_full = &entry_valid;

  // MULTICAST SIZES
  cp_multicast_one :
  cover property (@(posedge clk) disable iff (rst) allocate && $onehot(alloc_mask));

  cp_multicast_several :
  cover property (@(posedge clk) disable iff (rst) allocate && !$onehot(
      alloc_mask
  ) && alloc_mask != ALL_NODES);

  cp_multicast_all :
  cover property (@(posedge clk) disable iff (rst) allocate && alloc_mask == ALL_NODES);

  // FULL TABLE
  cp_table_full :
  cover property (@(posedge clk) disable iff (rst) table_full);

  // A multicast waits at the injection while every entry is taken
  cp_multicast_held_full :
  cover property (@(posedge clk) disable iff (rst) alloc_valid && !alloc_ready && table_full);

endmodule

bind tmb_merge tmb_merge_cover #(
    .ENTRIES(ENTRIES)
) cover_points (
    .clk        (clk),
    .rst        (rst),
    .alloc_valid(alloc_valid),
    .alloc_ready(alloc_ready),
    .alloc_mask (alloc_mask),
    .entry_valid(entry_valid)
);
