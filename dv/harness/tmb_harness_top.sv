module tmb_harness_top
  import tmb_pkg::*;
  import tmb_build_pkg::*;
(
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

    // ARRAYS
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

  import "DPI-C" function void tmb_harness_build(
    input int nodes,
    input int slots,
    input int chains_per_node,
    input int vector_words,
    input int budget_reset,
    input int rf_vregs,
    input int rf_elements,
    input int idcode
  );

  import "DPI-C" function void tmb_harness_slot(
    input int slot,
    input int two_port,
    input int depth,
    input int addr_bits,
    input int width,
    input int latency,
    input int register_file,
    input int rf_bank,
    input int ecc
  );

  // BUILD CONSTANTS
  initial begin
    tmb_harness_build(NODES, SLOTS, CHAINS_PER_NODE, VECTOR_WORDS, BUDGET_RESET, RF_VREGS,
                      RF_ELEMENTS, IDCODE_DEFAULT);
    for (int slot = 0; slot < SLOTS; slot++) begin
      tmb_harness_slot(slot, 32'(SLOT_TWO_PORT[slot]), SLOT_DEPTH[slot], SLOT_ADDR_BITS[slot],
                       SLOT_WIDTH[slot], SLOT_LATENCY[slot], 32'(SLOT_RF[slot]), SLOT_RF_BANK[slot],
                       32'(SLOT_ECC[slot]));
    end
  end

  // FUSE MACRO
  // The model answers the fuse pins, so the harness-top inputs of the same name are not used.
  logic fuse_model_data;
  logic fuse_model_busy;
  logic unused_fuse_inputs;

  assign unused_fuse_inputs = ^{fuse_data_in, fuse_busy};

  tmb_fuse_model fuse_model (
      .fuse_clk     (fuse_clk),
      .fuse_select  (fuse_select),
      .fuse_data_out(fuse_data_out),
      .fuse_data_in (fuse_model_data),
      .fuse_busy    (fuse_model_busy)
  );

  // FUSE HOOKS
  // Exported so that a test can damage stored words between programming and boot, blank the macro
  // or slow its programs down.
  export "DPI-C" function tmb_fuse_flip;
  export "DPI-C" function tmb_fuse_peek;
  export "DPI-C" function tmb_fuse_clear;
  export "DPI-C" function tmb_fuse_program_clocks;
  export "DPI-C" function tmb_fuse_busy;

  function automatic void tmb_fuse_flip(input int word, input int bit_index);
    fuse_model.flip_bit(word, bit_index);
  endfunction

  function automatic longint tmb_fuse_peek(input int word);
    return longint'(fuse_model.peek(word));
  endfunction

  function automatic void tmb_fuse_clear();
    fuse_model.clear();
  endfunction

  function automatic void tmb_fuse_program_clocks(input int clocks);
    fuse_model.set_program_clocks(clocks);
  endfunction

  function automatic int tmb_fuse_busy();
    return int'(fuse_model_busy);
  endfunction

  // DEVICE UNDER TEST
  tmb_top u_top (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .tck                    (tck),
      .trst_n                 (trst_n),
      .tms                    (tms),
      .tdi                    (tdi),
      .tdo                    (tdo),
      .tdo_enable             (tdo_enable),
      .port_in_valid          (port_in_valid),
      .port_in_ready          (port_in_ready),
      .port_in_data           (port_in_data),
      .port_out_valid         (port_out_valid),
      .port_out_ready         (port_out_ready),
      .port_out_data          (port_out_data),
      .func_read              (func_read),
      .func_read_addr         (func_read_addr),
      .func_read_data         (func_read_data),
      .func_write             (func_write),
      .func_write_addr        (func_write_addr),
      .func_write_data        (func_write_data),
      .test_active            (test_active),
      .func_read_corrected    (func_read_corrected),
      .func_read_uncorrectable(func_read_uncorrectable),
      .scan_clk               (scan_clk),
      .scan_enable            (scan_enable),
      .scan_in                (scan_in),
      .scan_out               (scan_out),
      .fuse_clk               (fuse_clk),
      .fuse_select            (fuse_select),
      .fuse_data_out          (fuse_data_out),
      .fuse_data_in           (fuse_model_data),
      .fuse_busy              (fuse_model_busy),
      .boot_done              (boot_done),
      .boot_error             (boot_error),
      .irq_done               (irq_done),
      .irq_fail               (irq_fail),
      .irq_ecc                (irq_ecc)
  );

endmodule
