// Cover points of tmb_mem_wrap: spare rows and columns in use, syndrome events and injection.
module tmb_mem_wrap_cover
  import tmb_pkg::*;
#(
    parameter bit ECC = 1'b0
) (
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
    input logic [1:0] column_valid,

    // ECC
    input logic                                  read_enable,
    input logic                                  repair_change,
    input logic                                  inject_taken,
    input logic                                  event_valid,
    input ecc_source_e                           event_source,
    input logic                                  event_spare,
    input ecc_code_status_t [MAX_CODE_WORDS-1:0] event_code,
    input logic                                  cmp_valid,
    input logic                                  cmp_ecc_view,
    input logic                                  main_fail,
    input ecc_code_status_t [MAX_CODE_WORDS-1:0] cmp_ecc_code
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

  // SYNDROME EVENTS AND INJECTION
  if (ECC) begin : g_ecc
    localparam int SOURCES = 2;

    for (genvar source = 0; source < SOURCES; source++) begin : g_source
      for (genvar word = 0; word < MAX_CODE_WORDS; word++) begin : g_code_word
        cp_corrected :
        cover property (@(posedge clk) disable iff (rst)
            event_valid && event_source == ecc_source_e'(source) &&
            event_code[word].result == ECC_CORRECTED);

        cp_uncorrectable :
        cover property (@(posedge clk) disable iff (rst)
            event_valid && event_source == ecc_source_e'(source) &&
            event_code[word].result == ECC_UNCORRECTABLE);
      end

      cp_spare_row :
      cover property (@(posedge clk) disable iff (rst)
          event_valid && event_source == ecc_source_e'(source) && event_spare);
    end

    cp_inject_functional :
    cover property (@(posedge clk) disable iff (rst) inject_taken && !request_valid);

    cp_inject_test :
    cover property (@(posedge clk) disable iff (rst) inject_taken && request_valid);

    // The repair register changes under a functional read, so its event is dropped
    cp_repair_change_in_flight :
    cover property (@(posedge clk) disable iff (rst)
        read_enable && !request_valid ##1 repair_change);

    cp_ecc_view_fail :
    cover property (@(posedge clk) disable iff (rst) cmp_valid && cmp_ecc_view && main_fail);

    // A corrected read is not a fail
    cp_ecc_view_corrected_pass :
    cover property (@(posedge clk) disable iff (rst)
        cmp_valid && cmp_ecc_view && !main_fail &&
        (cmp_ecc_code[0].result == ECC_CORRECTED || cmp_ecc_code[1].result == ECC_CORRECTED));
  end else begin : g_plain
    // verilator lint_off UNUSEDSIGNAL
    logic unused_ecc;
    assign unused_ecc = ^{
      read_enable,
      repair_change,
      inject_taken,
      event_valid,
      event_source,
      event_spare,
      event_code,
      cmp_valid,
      cmp_ecc_view,
      main_fail,
      cmp_ecc_code
    };
    // verilator lint_on UNUSEDSIGNAL
  end

endmodule

bind tmb_mem_wrap tmb_mem_wrap_cover #(
    .ECC(ECC)
) cover_points (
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
    .column_valid ({repair.col1.valid, repair.col0.valid}),
    .read_enable  (read_enable),
    .repair_change(ctrl.repair_write || chain_update),
    .inject_taken (ecc.inject_taken),
    .event_valid  (ecc.event_valid),
    .event_source (ecc.event_data.source),
    .event_spare  (ecc.event_data.spare),
    .event_code   (ecc.event_data.code),
    .cmp_valid    (cmp.valid),
    .cmp_ecc_view (cmp.ecc_view),
    .main_fail    (cmp.main_fail),
    .cmp_ecc_code (cmp.ecc_code)
);
