module tb_ra
  import tmb_pkg::*;
  import tmb_build_pkg::*;
  import tmb_ra_pkg::*;
(
    input logic clk,
    input logic rst,

    input logic [SLOTS-1:0]                    clear,
    input logic [SLOTS-1:0]                    valid,
    input logic [SLOTS-1:0][     ROW_BITS-1:0] row,
    input logic [SLOTS-1:0]                    main_fail,
    input logic [SLOTS-1:0][MAX_PHYS_BITS-1:0] main_syndrome,
    input logic [SLOTS-1:0]                    spare_valid,
    input logic [SLOTS-1:0]                    spare_fail,
    input logic [SLOTS-1:0][MAX_PHYS_BITS-1:0] spare_syndrome,

    input  logic    [SLOTS-1:0]      run,
    output logic                     busy,
    output logic    [SLOTS-1:0][1:0] result,
    output repair_t [SLOTS-1:0]      repair,
    output logic    [SLOTS-1:0][1:0] rows_used,
    output logic    [SLOTS-1:0][1:0] cols_used,

    // Slot shapes of the build, read by the driver
    output logic [SLOTS-1:0][15:0] slot_width,
    output logic [SLOTS-1:0][15:0] slot_depth
);

  tmb_cmp_if cmp[SLOTS] ();
  ra_summary_t [SLOTS-1:0] summary;
  logic        [SLOTS-1:0] intake_busy;
  ra_result_e  [SLOTS-1:0] search_result;

  for (genvar s = 0; s < SLOTS; s++) begin : g_slot
    assign cmp[s].valid = valid[s];
    assign cmp[s].element = '0;
    assign cmp[s].op = '0;
    assign cmp[s].row = row[s];
    assign cmp[s].spare_hit = 1'b0;
    assign cmp[s].last = 1'b0;
    assign cmp[s].bp_pending = '0;
    assign cmp[s].main_fail = main_fail[s];
    assign cmp[s].main_syndrome = main_syndrome[s];
    assign cmp[s].spare_valid = spare_valid[s];
    assign cmp[s].spare_fail = spare_fail[s];
    assign cmp[s].spare_syndrome = spare_syndrome[s];
    assign cmp[s].read_data = '0;
    assign result[s] = search_result[s];
    assign slot_width[s] = 16'(SLOT_WIDTH[s]);
    assign slot_depth[s] = 16'(SLOT_DEPTH[s]);

    tmb_ra_intake #(
        .WIDTH(SLOT_WIDTH[s])
    ) intake (
        .clk    (clk),
        .rst    (rst),
        .clear  (clear[s]),
        .cmp    (cmp[s]),
        .summary(summary[s]),
        .busy   (intake_busy[s])
    );
  end

  tmb_ra_search search (
      .clk        (clk),
      .rst        (rst),
      .summary    (summary),
      .intake_busy(intake_busy),
      .clear      (clear),
      .run        (run),
      .busy       (busy),
      .result     (search_result),
      .repair     (repair),
      .rows_used  (rows_used),
      .cols_used  (cols_used)
  );

endmodule
