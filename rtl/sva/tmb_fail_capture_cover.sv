// Cover points of tmb_fail_slot: a full fail FIFO in each mode and records dropped in production.
module tmb_fail_capture_cover
  import tmb_pkg::*;
#(
    parameter int COUNT_BITS = 4
) (
    input logic                  clk,
    input logic                  rst,
    input logic                  clear,
    input logic                  diagnosis,
    input logic [COUNT_BITS-1:0] count,
    input logic [           1:0] offered,
    input logic [           1:0] lost,
    input logic                  ecc_record
);

  logic full;

  assign full = count == COUNT_BITS'(FAIL_FIFO_DEPTH);

  cp_full_diagnosis :
  cover property (@(posedge clk) disable iff (rst || clear) full && diagnosis);
  cp_full_production :
  cover property (@(posedge clk) disable iff (rst || clear) full && !diagnosis);

  // A record offered to a full FIFO in production mode is counted as dropped
  cp_dropped_production :
  cover property (@(posedge clk) disable iff (rst || clear) !diagnosis && lost != '0);

  // Main and spare-row records of one raw-view read arrive in one clock
  cp_two_records :
  cover property (@(posedge clk) disable iff (rst || clear) offered == 2'd2);

  // An ECC-view fail is stored with its code word results
  cp_ecc_record :
  cover property (@(posedge clk) disable iff (rst || clear) ecc_record);

endmodule

bind tmb_fail_slot tmb_fail_capture_cover #(
    .COUNT_BITS(COUNT_BITS)
) cover_points (
    .clk       (clk),
    .rst       (rst),
    .clear     (clear),
    .diagnosis (diagnosis),
    .count     (count),
    .offered   (offered),
    .lost      (lost),
    .ecc_record(main_record && cmp.ecc_view && accepted != 2'd0)
);
