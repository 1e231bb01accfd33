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
    output logic irq_fail
);

endmodule
