// One lane partition: ring router, node controller, fail capture and four array slices.
module tmb_node
  import tmb_pkg::*;
  import tmb_build_pkg::*;
#(
    parameter int NODE_ID = 0
) (
    input logic clk,
    input logic rst,
    input logic events_enable, // boot is done, so syndrome events count

    // RING
    tmb_ring_if.rx cmd_in,
    tmb_ring_if.tx cmd_out,
    tmb_ring_if.rx rsp_in,
    tmb_ring_if.tx rsp_out,

    // ROOT SIDEBAND
    input  logic [WEIGHT_BITS-1:0] sideband_budget,
    input  logic [      SLOTS-1:0] sideband_grant,
    input  logic                   sideband_capture_strobe,
    output logic [      SLOTS-1:0] sideband_request,
    output logic                   sideband_scan_idle,

    // REPAIR CHAIN
    tmb_chain_if.segment chain_in,
    tmb_chain_if.driver  chain_out,

    // ARRAYS
    input  logic [SLOTS-1:0]                    func_read,
    input  logic [SLOTS-1:0][     ROW_BITS-1:0] func_read_addr,
    output logic [SLOTS-1:0][MAX_DATA_BITS-1:0] func_read_data,
    input  logic [SLOTS-1:0]                    func_write,
    input  logic [SLOTS-1:0][     ROW_BITS-1:0] func_write_addr,
    input  logic [SLOTS-1:0][MAX_DATA_BITS-1:0] func_write_data,
    output logic [SLOTS-1:0]                    test_active,
    output logic [SLOTS-1:0]                    func_read_corrected,
    output logic [SLOTS-1:0]                    func_read_uncorrectable,

    // ARRAY STATUS
    output logic [SLOTS-1:0] array_running,
    output logic [SLOTS-1:0] array_done,
    output logic [SLOTS-1:0] array_failed,
    output logic             ecc_alarm,
    output logic             ecc_uncorrectable,

    // SCAN
    output logic                       scan_clk,
    output logic                       scan_enable,
    output logic [CHAINS_PER_NODE-1:0] scan_in,
    input  logic [CHAINS_PER_NODE-1:0] scan_out
);

  tmb_stream_if local_cmd ();
  tmb_stream_if local_scan ();
  tmb_stream_if local_rsp ();
  tmb_seq_ctrl_if seq_ctrl[SLOTS] ();
  tmb_wrap_ctrl_if wrap_ctrl[SLOTS] ();
  tmb_test_if test[SLOTS] ();
  tmb_cmp_if cmp[SLOTS] ();
  tmb_fail_fb_if fail_fb[SLOTS] ();
  tmb_fail_ctrl_if fail_ctrl ();
  tmb_ecc_if ecc[SLOTS] ();
  tmb_ecc_ctrl_if ecc_ctrl ();
  logic [SLOTS-1:0] last_issue;

  tmb_ra_pkg::ra_summary_t [SLOTS-1:0] ra_summary;
  logic [SLOTS-1:0] ra_intake_busy;
  tmb_ra_pkg::ra_result_e [SLOTS-1:0] ra_result;
  repair_t [SLOTS-1:0] ra_repair;
  logic [SLOTS-1:0][tmb_ra_pkg::RA_SPARE_COUNT_BITS-1:0] ra_rows_used;
  logic [SLOTS-1:0][tmb_ra_pkg::RA_SPARE_COUNT_BITS-1:0] ra_cols_used;
  logic [SLOTS-1:0] ra_run;
  logic ra_busy;

  logic scan_hold;
  logic scan_config_write;
  logic [SCAN_LENGTH_BITS-1:0] scan_chain_length;
  logic [CAPTURE_COUNT_BITS-1:0] scan_capture_count;
  logic scan_compare;
  logic [CHAINS_PER_NODE-1:0] scan_compare_mask;
  word_t [SCAN_REPORT_WORDS-1:0] scan_report;
  logic scan_idle;

  // ROOT SIDEBAND REGISTERS
  logic [WEIGHT_BITS-1:0] budget;
  logic [SLOTS-1:0] power_grant;
  logic [SLOTS-1:0] power_request;
  logic capture_strobe;

  always_ff @(posedge clk) begin
    if (rst) begin
      budget <= WEIGHT_BITS'(BUDGET_RESET);
      power_grant <= '0;
      capture_strobe <= 1'b0;
      sideband_request <= '0;
      sideband_scan_idle <= 1'b0;
    end else begin
      budget <= sideband_budget;
      power_grant <= sideband_grant;
      capture_strobe <= sideband_capture_strobe;
      sideband_request <= power_request;
      sideband_scan_idle <= scan_idle;
    end
  end

  // RING ROUTER
  tmb_ring_router #(
      .NODE_ID(NODE_ID)
  ) router (
      .clk       (clk),
      .rst       (rst),
      .cmd_in    (cmd_in),
      .cmd_out   (cmd_out),
      .rsp_in    (rsp_in),
      .rsp_out   (rsp_out),
      .local_cmd (local_cmd),
      .local_scan(local_scan),
      .local_rsp (local_rsp),
      .scan_hold (scan_hold)
  );

  // NODE CONTROLLER
  tmb_node_ctrl #(
      .NODE_ID(NODE_ID)
  ) ctrl (
      .clk               (clk),
      .rst               (rst),
      .cmd_in            (local_cmd),
      .rsp_out           (local_rsp),
      .scan_hold         (scan_hold),
      .scan_config_write (scan_config_write),
      .scan_chain_length (scan_chain_length),
      .scan_capture_count(scan_capture_count),
      .scan_compare      (scan_compare),
      .scan_compare_mask (scan_compare_mask),
      .scan_report       (scan_report),
      .budget            (budget),
      .power_grant       (power_grant),
      .power_request     (power_request),
      .seq_ctrl          (seq_ctrl),
      .last_issue        (last_issue),
      .ecc               (ecc_ctrl),
      .wrap_ctrl         (wrap_ctrl),
      .fail_ctrl         (fail_ctrl),
      .ra_run            (ra_run),
      .ra_busy           (ra_busy),
      .ra_result         (ra_result),
      .ra_repair         (ra_repair),
      .ra_rows_used      (ra_rows_used),
      .ra_cols_used      (ra_cols_used)
  );

  // FAIL CAPTURE
  tmb_fail_capture #(
      .NODE_ID(NODE_ID)
  ) fail_capture (
      .clk     (clk),
      .rst     (rst),
      .cmp     (cmp),
      .feedback(fail_fb),
      .ctrl    (fail_ctrl)
  );

  // SYNDROME LOG
  tmb_ecc_log ecc_log (
      .clk          (clk),
      .rst          (rst),
      .events_enable(events_enable),
      .ecc          (ecc),
      .ctrl         (ecc_ctrl)
  );

  always_ff @(posedge clk) begin
    if (rst) begin
      ecc_alarm <= 1'b0;
      ecc_uncorrectable <= 1'b0;
    end else begin
      ecc_alarm <= ecc_ctrl.alarm;
      ecc_uncorrectable <= ecc_ctrl.uncorrectable_seen;
    end
  end

  // REDUNDANCY ANALYSIS
  for (genvar s = 0; s < SLOTS; s++) begin : g_ra
    tmb_ra_intake #(
        .WIDTH(SLOT_WIDTH[s])
    ) intake (
        .clk    (clk),
        .rst    (rst),
        .clear  (fail_ctrl.clear[s]),
        .cmp    (cmp[s]),
        .summary(ra_summary[s]),
        .busy   (ra_intake_busy[s])
    );
  end

  tmb_ra_search ra_search (
      .clk        (clk),
      .rst        (rst),
      .summary    (ra_summary),
      .intake_busy(ra_intake_busy),
      .clear      (fail_ctrl.clear),
      .run        (ra_run),
      .busy       (ra_busy),
      .result     (ra_result),
      .repair     (ra_repair),
      .rows_used  (ra_rows_used),
      .cols_used  (ra_cols_used)
  );

  // REPAIR CHAIN STAGE
  // Controls and data are registered together on entry, so every node delays the whole chain by
  // one clock and no chain net spans more than one node.
  logic chain_shift;
  logic chain_update;
  logic chain_capture;
  logic [SLOTS:0] chain_link;

  always_ff @(posedge clk) begin
    if (rst) begin
      chain_shift   <= 1'b0;
      chain_update  <= 1'b0;
      chain_capture <= 1'b0;
      chain_link[0] <= 1'b0;
    end else begin
      chain_shift   <= chain_in.shift;
      chain_update  <= chain_in.update;
      chain_capture <= chain_in.capture;
      chain_link[0] <= chain_in.data;
    end
  end

  assign chain_out.shift = chain_shift;
  assign chain_out.update = chain_update;
  assign chain_out.capture = chain_capture;
  assign chain_out.data = chain_link[SLOTS];

  // ARRAY SLICES

  for (genvar s = 0; s < SLOTS; s++) begin : g_slice
    tmb_march_seq #(
        .TWO_PORT (SLOT_TWO_PORT[s]),
        .DEPTH    (SLOT_DEPTH[s]),
        .ADDR_BITS(SLOT_ADDR_BITS[s]),
        .WIDTH    (SLOT_WIDTH[s]),
        .LATENCY  (SLOT_LATENCY[s])
    ) sequencer (
        .clk    (clk),
        .rst    (rst),
        .ctrl   (seq_ctrl[s]),
        .test   (test[s]),
        .fail_fb(fail_fb[s])
    );

    assign last_issue[s] = test[s].valid && test[s].last;

    tmb_mem_wrap #(
        .TWO_PORT (SLOT_TWO_PORT[s]),
        .DEPTH    (SLOT_DEPTH[s]),
        .ADDR_BITS(SLOT_ADDR_BITS[s]),
        .WIDTH    (SLOT_WIDTH[s]),
        .LATENCY  (SLOT_LATENCY[s]),
        .ECC      (SLOT_ECC[s])
    ) wrapper (
        .clk                    (clk),
        .rst                    (rst),
        .test                   (test[s]),
        .cmp                    (cmp[s]),
        .ctrl                   (wrap_ctrl[s]),
        .ecc                    (ecc[s]),
        .chain_shift            (chain_shift),
        .chain_update           (chain_update),
        .chain_capture          (chain_capture),
        .chain_in               (chain_link[s]),
        .chain_out              (chain_link[s+1]),
        .func_read              (func_read[s]),
        .func_read_addr         (func_read_addr[s]),
        .func_read_data         (func_read_data[s]),
        .func_write             (func_write[s]),
        .func_write_addr        (func_write_addr[s]),
        .func_write_data        (func_write_data[s]),
        .test_active            (test_active[s]),
        .func_read_corrected    (func_read_corrected[s]),
        .func_read_uncorrectable(func_read_uncorrectable[s])
    );

    always_ff @(posedge clk) begin
      if (rst) begin
        array_running[s] <= 1'b0;
        array_done[s] <= 1'b0;
        array_failed[s] <= 1'b0;
      end else begin
        array_running[s] <= seq_ctrl[s].state == ARRAY_RUNNING ||
            seq_ctrl[s].state == ARRAY_STOPPING;
        array_done[s] <= seq_ctrl[s].state == ARRAY_DONE;
        array_failed[s] <= fail_ctrl.fail_reads[s] != '0;
      end
    end
  end

  // SCAN DELIVERY
  tmb_scan_node #(
      .NODE_ID(NODE_ID)
  ) scan (
      .clk                 (clk),
      .rst                 (rst),
      .scan_flits          (local_scan),
      .config_write        (scan_config_write),
      .config_chain_length (scan_chain_length),
      .config_capture_count(scan_capture_count),
      .config_compare      (scan_compare),
      .config_compare_mask (scan_compare_mask),
      .capture_strobe      (capture_strobe),
      .scan_idle           (scan_idle),
      .report              (scan_report),
      .scan_clk            (scan_clk),
      .scan_enable         (scan_enable),
      .scan_in             (scan_in),
      .scan_out            (scan_out)
  );

endmodule
