// Top level of the memory test, diagnosis and repair subsystem.
module tmb_top
  import tmb_pkg::*;
  import tmb_build_pkg::*;
#(
    parameter logic [31:0] IDCODE = IDCODE_DEFAULT
) (
    // CLOCKS AND RESETS
    input logic clk,
    input logic rst_n,
    input logic tck,
    input logic trst_n,

    // TAP
    input  logic tms,
    input  logic tdi,
    output logic tdo,
    output logic tdo_enable,

    // PARALLEL TEST PORT
    input  logic        port_in_valid,
    output logic        port_in_ready,
    input  logic [31:0] port_in_data,
    output logic        port_out_valid,
    input  logic        port_out_ready,
    output logic [31:0] port_out_data,

    // ARRAYS, index node * SLOTS + slot
    input  logic [ARRAYS-1:0]                    func_read,
    input  logic [ARRAYS-1:0][     ROW_BITS-1:0] func_read_addr,
    output logic [ARRAYS-1:0][MAX_DATA_BITS-1:0] func_read_data,
    input  logic [ARRAYS-1:0]                    func_write,
    input  logic [ARRAYS-1:0][     ROW_BITS-1:0] func_write_addr,
    input  logic [ARRAYS-1:0][MAX_DATA_BITS-1:0] func_write_data,
    output logic [ARRAYS-1:0]                    test_active,
    output logic [ARRAYS-1:0]                    func_read_corrected,
    output logic [ARRAYS-1:0]                    func_read_uncorrectable,

    // SCAN
    output logic [NODES-1:0]                      scan_clk,
    output logic [NODES-1:0]                      scan_enable,
    output logic [NODES-1:0][CHAINS_PER_NODE-1:0] scan_in,
    input  logic [NODES-1:0][CHAINS_PER_NODE-1:0] scan_out,

    // FUSE MACRO
    output logic fuse_clk,
    output logic fuse_select,
    output logic fuse_data_out,
    input  logic fuse_data_in,
    input  logic fuse_busy,

    // STATUS
    output logic boot_done,
    output logic boot_error,
    output logic irq_done,
    output logic irq_fail,
    output logic irq_ecc
);

  localparam int ERROR_SUM_BITS = COUNTER_BITS + 3;
  localparam int TAP_FIFO_DEPTH = 8;

  // RESETS
  logic rst;
  logic tap_in_reset;
  logic tap_reset;

  tmb_reset_sync core_reset (
      .clk  (clk),
      .rst_n(rst_n),
      .rst  (rst)
  );

  // TAP AND CROSSING
  logic  packet_in_ready;
  logic  packet_out_valid;
  word_t packet_out_data;
  logic  packet_write;
  word_t packet_write_data;
  logic  packet_read;
  word_t status_snapshot;
  word_t status_word;

  tmb_word_if tap_words ();
  tmb_word_if tap_responses ();
  logic tap_response_last;
  logic [$clog2(TAP_FIFO_DEPTH):0] tap_outbound_words;
  logic [$clog2(TAP_FIFO_DEPTH):0] tap_outbound_answers;

  tmb_tap #(
      .IDCODE(IDCODE)
  ) tap (
      .tck              (tck),
      .trst_n           (trst_n),
      .tms              (tms),
      .tdi              (tdi),
      .tdo              (tdo),
      .tdo_enable       (tdo_enable),
      .tap_in_reset     (tap_in_reset),
      .packet_in_ready  (packet_in_ready),
      .packet_out_valid (packet_out_valid),
      .packet_out_data  (packet_out_data),
      .packet_write     (packet_write),
      .packet_write_data(packet_write_data),
      .packet_read      (packet_read),
      .status           (status_snapshot)
  );

  tmb_tap_bridge #(
      .FIFO_DEPTH(TAP_FIFO_DEPTH)
  ) tap_bridge (
      .tck              (tck),
      .tap_in_reset     (tap_in_reset),
      .packet_in_ready  (packet_in_ready),
      .packet_out_valid (packet_out_valid),
      .packet_out_data  (packet_out_data),
      .packet_write     (packet_write),
      .packet_write_data(packet_write_data),
      .packet_read      (packet_read),
      .status_snapshot  (status_snapshot),
      .clk              (clk),
      .rst              (rst),
      .boot_done        (boot_done),
      .status           (status_word),
      .tap_reset        (tap_reset),
      .to_framer        (tap_words),
      .from_egress      (tap_responses),
      .from_egress_last (tap_response_last),
      .outbound_words   (tap_outbound_words),
      .outbound_answers (tap_outbound_answers)
  );

  // PARALLEL PORT
  // The port takes no word until boot is done, so nothing reaches a framer that is in reset.
  tmb_word_if parallel_words ();
  tmb_word_if parallel_responses ();

  assign parallel_words.valid = port_in_valid && boot_done;
  assign parallel_words.data = port_in_data;
  assign port_in_ready = parallel_words.ready && boot_done;

  assign port_out_valid = parallel_responses.valid;
  assign port_out_data = parallel_responses.data;
  assign parallel_responses.ready = port_out_ready;

  // FRAMERS
  idle_config_t   [1:0] idle_config;
  port_counters_t [1:0] port_counters;

  tmb_stream_if parallel_packets ();
  tmb_stream_if tap_packets ();
  tmb_stream_if parallel_errors ();
  tmb_stream_if tap_errors ();
  tmb_reserve_if parallel_reserve ();
  tmb_reserve_if tap_reserve ();

  tmb_framer #(
      .PORT(PORT_PARALLEL)
  ) parallel_framer (
      .clk        (clk),
      .rst        (rst),
      .port_reset (1'b0),
      .word_in    (parallel_words),
      .idle_config(idle_config[PORT_PARALLEL]),
      .packet_out (parallel_packets),
      .error_out  (parallel_errors),
      .reserve    (parallel_reserve),
      .counters   (port_counters[PORT_PARALLEL])
  );

  tmb_framer #(
      .PORT(PORT_TAP)
  ) tap_framer (
      .clk        (clk),
      .rst        (rst),
      .port_reset (tap_reset),
      .word_in    (tap_words),
      .idle_config(idle_config[PORT_TAP]),
      .packet_out (tap_packets),
      .error_out  (tap_errors),
      .reserve    (tap_reserve),
      .counters   (port_counters[PORT_TAP])
  );

  // INJECTION
  tmb_stream_if root_commands ();
  tmb_stream_if root_responses ();
  tmb_stream_if merged_responses ();
  tmb_ring_if ring_command[NODES+1] ();
  tmb_ring_if ring_response[NODES+1] ();

  logic                                        root_busy;
  logic                                        alloc_valid;
  logic                                        alloc_ready;
  port_e                                       alloc_port;
  epoch_t                                      alloc_epoch;
  seq_t                                        alloc_seq;
  logic   [NODE_MASK_BITS-1:0]                 alloc_mask;
  logic                                        ring_answered;
  logic   [               1:0][EPOCH_BITS-1:0] port_epoch;
  logic                                        tap_epoch_wait;
  logic                                        tap_retire_valid;
  epoch_t                                      tap_retire_epoch;
  logic                                        scan_quiet;

  tmb_inject inject (
      .clk             (clk),
      .rst             (rst),
      .tap_reset       (tap_reset),
      .framer_parallel (parallel_packets),
      .framer_tap      (tap_packets),
      .root_command    (root_commands),
      .root_busy       (root_busy),
      .ring_command    (ring_command[0]),
      .ring_return     (ring_command[NODES]),
      .alloc_valid     (alloc_valid),
      .alloc_ready     (alloc_ready),
      .alloc_port      (alloc_port),
      .alloc_epoch     (alloc_epoch),
      .alloc_seq       (alloc_seq),
      .alloc_mask      (alloc_mask),
      .ring_answered   (ring_answered),
      .tap_retire_valid(tap_retire_valid),
      .tap_retire_epoch(tap_retire_epoch),
      .port_epoch      (port_epoch),
      .tap_epoch_wait  (tap_epoch_wait),
      .scan_quiet      (scan_quiet)
  );

  // NODES
  tmb_chain_if repair_chain[NODES+1] ();
  logic [ARRAYS-1:0] power_request;
  logic [ARRAYS-1:0] power_grant;
  logic [WEIGHT_BITS-1:0] budget;
  logic [ARRAYS-1:0] array_running;
  logic [ARRAYS-1:0] array_done;
  logic [ARRAYS-1:0] array_failed;
  logic [NODES-1:0] ecc_alarm;
  logic [NODES-1:0] ecc_uncorrectable;
  logic ecc_events_enable;
  logic [NODES-1:0] scan_idle;
  logic capture_strobe;

  // Root side of the sideband: one register each way, the node holds the other
  logic [ARRAYS-1:0] request_sampled;
  logic [ARRAYS-1:0] grant_sent;
  logic [WEIGHT_BITS-1:0] budget_sent;

  // Reads presented while boot is done and the core is out of reset give syndrome events
  assign ecc_events_enable = boot_done && !rst;

  always_ff @(posedge clk) begin
    if (rst) begin
      request_sampled <= '0;
      grant_sent <= '0;
      budget_sent <= WEIGHT_BITS'(BUDGET_RESET);
    end else begin
      request_sampled <= power_request;
      grant_sent <= power_grant;
      budget_sent <= budget;
    end
  end

  // The response channel starts empty at the first node
  assign ring_response[0].valid = 1'b0;
  assign ring_response[0].flit  = '0;

  for (genvar n = 0; n < NODES; n++) begin : g_node
    tmb_node #(
        .NODE_ID(n)
    ) node (
        .clk                    (clk),
        .rst                    (rst),
        .events_enable          (ecc_events_enable),
        .cmd_in                 (ring_command[n]),
        .cmd_out                (ring_command[n+1]),
        .rsp_in                 (ring_response[n]),
        .rsp_out                (ring_response[n+1]),
        .sideband_budget        (budget_sent),
        .sideband_grant         (grant_sent[n*SLOTS+:SLOTS]),
        .sideband_capture_strobe(capture_strobe),
        .sideband_request       (power_request[n*SLOTS+:SLOTS]),
        .sideband_scan_idle     (scan_idle[n]),
        .chain_in               (repair_chain[n]),
        .chain_out              (repair_chain[n+1]),
        .func_read              (func_read[n*SLOTS+:SLOTS]),
        .func_read_addr         (func_read_addr[n*SLOTS+:SLOTS]),
        .func_read_data         (func_read_data[n*SLOTS+:SLOTS]),
        .func_write             (func_write[n*SLOTS+:SLOTS]),
        .func_write_addr        (func_write_addr[n*SLOTS+:SLOTS]),
        .func_write_data        (func_write_data[n*SLOTS+:SLOTS]),
        .test_active            (test_active[n*SLOTS+:SLOTS]),
        .func_read_corrected    (func_read_corrected[n*SLOTS+:SLOTS]),
        .func_read_uncorrectable(func_read_uncorrectable[n*SLOTS+:SLOTS]),
        .array_running          (array_running[n*SLOTS+:SLOTS]),
        .array_done             (array_done[n*SLOTS+:SLOTS]),
        .array_failed           (array_failed[n*SLOTS+:SLOTS]),
        .ecc_alarm              (ecc_alarm[n]),
        .ecc_uncorrectable      (ecc_uncorrectable[n]),
        .scan_clk               (scan_clk[n]),
        .scan_enable            (scan_enable[n]),
        .scan_in                (scan_in[n]),
        .scan_out               (scan_out[n])
    );
  end

  // MERGE
  logic [3:0] merge_entries;

  tmb_merge merge (
      .clk            (clk),
      .rst            (rst),
      .ring_response  (ring_response[NODES]),
      .alloc_valid    (alloc_valid),
      .alloc_ready    (alloc_ready),
      .alloc_port     (alloc_port),
      .alloc_epoch    (alloc_epoch),
      .alloc_seq      (alloc_seq),
      .alloc_mask     (alloc_mask),
      .egress_response(merged_responses),
      .ring_answered  (ring_answered),
      .entries_used   (merge_entries)
  );

  // ROOT CONTROLLER AND POWER
  logic budget_write;
  logic [WEIGHT_BITS-1:0] budget_write_value;
  logic budget_write_done;
  logic budget_write_accepted;
  logic rank_write;
  logic [$clog2(ARRAYS/4)-1:0] rank_write_index;
  word_t rank_write_data;
  logic [WEIGHT_BITS-1:0] weight_used;
  logic [ARRAYS-1:0] granted;
  logic [ARRAYS-1:0] waiting;
  logic [1:0][COUNTER_BITS-1:0] stale_drops;
  logic arrays_busy;
  logic repair_request;
  logic [OPCODE_BITS-1:0] repair_opcode;
  logic [5:0] repair_address;
  logic repair_ready;
  logic repair_response;
  logic [STATUS_BITS-1:0] repair_status;
  word_t [1:0] repair_data;

  // A started array holds its power request until it is done, so the requests show every array that
  // a chain load would disturb.
  assign arrays_busy = |{power_request, array_running};

  tmb_root_ctrl root_ctrl (
      .clk                  (clk),
      .rst                  (rst),
      .command              (root_commands),
      .response             (root_responses),
      .busy                 (root_busy),
      .boot_done            (boot_done),
      .boot_error           (boot_error),
      .arrays_busy          (arrays_busy),
      .repair_request       (repair_request),
      .repair_opcode        (repair_opcode),
      .repair_address       (repair_address),
      .repair_ready         (repair_ready),
      .repair_response      (repair_response),
      .repair_status        (repair_status),
      .repair_data          (repair_data),
      .port_counters        (port_counters),
      .stale_drops          (stale_drops),
      .scan_quiet           (scan_quiet),
      .scan_idle            (scan_idle),
      .capture_strobe       (capture_strobe),
      .merge_entries        (merge_entries),
      .idle_config          (idle_config),
      .budget_write         (budget_write),
      .budget_write_value   (budget_write_value),
      .budget_write_done    (budget_write_done),
      .budget_write_accepted(budget_write_accepted),
      .rank_write           (rank_write),
      .rank_write_index     (rank_write_index),
      .rank_write_data      (rank_write_data),
      .budget               (budget),
      .weight_used          (weight_used),
      .granted              (granted),
      .waiting              (waiting)
  );

  tmb_power_sched power_sched (
      .clk                  (clk),
      .rst                  (rst),
      .request              (request_sampled),
      .grant                (power_grant),
      .budget               (budget),
      .budget_write         (budget_write),
      .budget_write_value   (budget_write_value),
      .budget_write_done    (budget_write_done),
      .budget_write_accepted(budget_write_accepted),
      .rank_write           (rank_write),
      .rank_write_index     (rank_write_index),
      .rank_write_data      (rank_write_data),
      .weight_used          (weight_used),
      .granted              (granted),
      .waiting              (waiting)
  );

  // REPAIR CHAIN AND FUSES
  tmb_repair_ctrl #(
      .CHAIN_STAGES(NODES)
  ) repair_ctrl (
      .clk            (clk),
      .rst            (rst),
      .request        (repair_request),
      .request_opcode (repair_opcode),
      .request_address(repair_address),
      .ready          (repair_ready),
      .response       (repair_response),
      .response_status(repair_status),
      .response_data  (repair_data),
      .boot_done      (boot_done),
      .boot_error     (boot_error),
      .chain_shift    (repair_chain[0].shift),
      .chain_update   (repair_chain[0].update),
      .chain_capture  (repair_chain[0].capture),
      .chain_out      (repair_chain[0].data),
      .chain_in       (repair_chain[NODES].data),
      .fuse_clk       (fuse_clk),
      .fuse_select    (fuse_select),
      .fuse_data_out  (fuse_data_out),
      .fuse_data_in   (fuse_data_in),
      .fuse_busy      (fuse_busy)
  );

  // EGRESS
  logic [$clog2(128 + TAP_FIFO_DEPTH + 2)-1:0] tap_words_waiting;

  tmb_egress #(
      .TAP_FIFO_DEPTH(TAP_FIFO_DEPTH)
  ) egress (
      .clk              (clk),
      .rst              (rst),
      .tap_reset        (tap_reset),
      .port_epoch       (port_epoch),
      .tap_epoch_wait   (tap_epoch_wait),
      .merge_response   (merged_responses),
      .root_response    (root_responses),
      .parallel_error   (parallel_errors),
      .tap_error        (tap_errors),
      .parallel_reserve (parallel_reserve),
      .tap_reserve      (tap_reserve),
      .parallel_out     (parallel_responses),
      .tap_out          (tap_responses),
      .tap_out_last     (tap_response_last),
      .tap_fifo_words   (tap_outbound_words),
      .tap_fifo_answers (tap_outbound_answers),
      .tap_retire_valid (tap_retire_valid),
      .tap_retire_epoch (tap_retire_epoch),
      .stale_drops      (stale_drops),
      .tap_words_waiting(tap_words_waiting)
  );

  // STATUS
  logic [ERROR_SUM_BITS-1:0] tap_error_sum;
  logic [7:0] tap_errors_saturated;
  logic [7:0] tap_waiting_saturated;
  logic ecc_uncorrectable_seen;

  always_ff @(posedge clk) begin
    if (rst) begin
      tap_error_sum <= '0;
      irq_done <= 1'b0;
      irq_fail <= 1'b0;
      irq_ecc <= 1'b0;
      ecc_uncorrectable_seen <= 1'b0;
    end else begin
      tap_error_sum <= ERROR_SUM_BITS'(port_counters[PORT_TAP].crc_errors)
          + ERROR_SUM_BITS'(port_counters[PORT_TAP].header_errors)
          + ERROR_SUM_BITS'(port_counters[PORT_TAP].seq_errors)
          + ERROR_SUM_BITS'(port_counters[PORT_TAP].duplicates)
          + ERROR_SUM_BITS'(port_counters[PORT_TAP].addr_errors)
          + ERROR_SUM_BITS'(port_counters[PORT_TAP].timeouts);
      irq_done <= |array_done;
      irq_fail <= |array_failed;
      irq_ecc <= |ecc_alarm;
      ecc_uncorrectable_seen <= |ecc_uncorrectable;
    end
  end

  assign tap_errors_saturated = (tap_error_sum > ERROR_SUM_BITS'(255)) ? 8'hFF : tap_error_sum[7:0];
  assign tap_waiting_saturated = (tap_words_waiting > 255) ? 8'hFF : 8'(tap_words_waiting);

  assign status_word = {
    8'h00,
    tap_waiting_saturated,
    tap_errors_saturated,
    ecc_uncorrectable_seen,
    irq_ecc,
    irq_done,
    irq_fail,
    |array_running,
    boot_done,
    boot_error,
    boot_done
  };

endmodule
