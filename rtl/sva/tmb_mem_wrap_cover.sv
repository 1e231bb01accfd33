// Cover points of tmb_mem_wrap: spare rows and spare columns in use by test and functional accesses.
module tmb_mem_wrap_cover
  import tmb_pkg::*;
(
    input logic       clk,
    input logic       rst,
    input logic       request_valid,
    input logic       request_read,
    input logic       request_write,
    input logic       request_raw,
    input logic       read_hit,
    input logic       read_index,
    input logic       write_hit,
    input logic       write_index,
    input logic       active,
    input logic       func_read,
    input logic       func_write,
    input logic [1:0] column_valid
);

  localparam int SPARES = 2;

  logic repaired_read;
  logic repaired_write;
  logic functional_read;
  logic functional_write;

  assign repaired_read = request_valid && request_read && !request_raw;
  assign repaired_write = request_valid && request_write && !request_raw;
  assign functional_read = !request_valid && !active && func_read;
  assign functional_write = !request_valid && !active && func_write;

  // SPARE ROWS
  for (genvar spare = 0; spare < SPARES; spare++) begin : g_spare_row
    cp_test_read :
    cover property (@(posedge clk) disable iff (rst)
        repaired_read && read_hit && read_index == 1'(spare));

    cp_test_write :
    cover property (@(posedge clk) disable iff (rst)
        repaired_write && write_hit && write_index == 1'(spare));

    cp_functional_read :
    cover property (@(posedge clk) disable iff (rst)
        functional_read && read_hit && read_index == 1'(spare));

    cp_functional_write :
    cover property (@(posedge clk) disable iff (rst)
        functional_write && write_hit && write_index == 1'(spare));
  end

  // SPARE COLUMNS
  for (genvar spare = 0; spare < SPARES; spare++) begin : g_spare_column
    cp_test_read :
    cover property (@(posedge clk) disable iff (rst) repaired_read && column_valid[spare]);

    cp_test_write :
    cover property (@(posedge clk) disable iff (rst) repaired_write && column_valid[spare]);

    cp_functional_read :
    cover property (@(posedge clk) disable iff (rst) functional_read && column_valid[spare]);

    cp_functional_write :
    cover property (@(posedge clk) disable iff (rst) functional_write && column_valid[spare]);
  end

endmodule

bind tmb_mem_wrap tmb_mem_wrap_cover cover_points (
    .clk          (clk),
    .rst          (rst),
    .request_valid(request_valid),
    .request_read (request_read),
    .request_write(request_write),
    .request_raw  (request_raw),
    .read_hit     (read_hit),
    .read_index   (read_index),
    .write_hit    (write_hit),
    .write_index  (write_index),
    .active       (active),
    .func_read    (func_read),
    .func_write   (func_write),
    .column_valid ({repair.col1.valid, repair.col0.valid})
);
