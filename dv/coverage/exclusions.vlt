`verilator_config

// Each entry names the text of its first line, which the coverage report checks, because the
// entries go by line number and must move with the code.

// The search state is reset to SEARCH_IDLE and only named states are ever assigned, so encodings 5
// to 7 never occur and the default arm cannot be reached.
// line: default: state <= SEARCH_IDLE;
coverage_off -file "*rtl/ra/tmb_ra_search.sv" -lines 378

// The array state is reset to ARRAY_IDLE and only named states are ever assigned, so encodings 6
// and 7 never occur and the default arm cannot be reached.
// line: default: state <= ARRAY_IDLE;
coverage_off -file "*rtl/array/tmb_march_seq.sv" -lines 432

// The root controller enters ROOT_REPAIR_ISSUE only for the six repair opcodes that it matches
// (CHAIN_LOAD, CHAIN_CAPTURE, FUSE_PROGRAM, FUSE_VERIFY, FUSE_BOOT, FUSE_READ), and each has its
// own arm here, so the unsupported-opcode arm cannot be reached in the design.
// line: default: begin
coverage_off -file "*rtl/repair/tmb_repair_ctrl.sv" -lines 428-431

// The command state machine names all four encodings of its two bits, so the default arm cannot
// be reached.
// line: default:      ctrl_state <= CTRL_RECEIVE;
coverage_off -file "*rtl/node/tmb_node_ctrl.sv" -lines 175

// Constant functions that only set localparams. They run at elaboration and never in simulation.
// line: function automatic logic [SLOTS-1:0] two_port_slots();
coverage_off -file "*rtl/node/tmb_node_decode.sv" -lines 72-78
// line: function automatic int min_addr_bits();
coverage_off -file "*rtl/node/tmb_node_decode.sv" -lines 88-95
