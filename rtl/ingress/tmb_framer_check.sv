// Header, sequence and address rules of one framer, evaluated on the held header words.
module tmb_framer_check
  import tmb_pkg::*;
  import tmb_build_pkg::*;
#(
    parameter port_e PORT = PORT_PARALLEL
) (
    input  route_t         route,
    input  command_t       command,
    input  seq_t           expected_seq,
    input  logic           previous_valid,
    output logic           header_ok,
    output logic           scan_data,
    output logic           seq_ok,
    output logic           duplicate,
    output logic           address_ok,
    output logic     [6:0] reserve_words
);

  localparam int RESERVE_BITS = 7;
  localparam int RESPONSE_OVERHEAD = 4;  // sync, route, command and CRC
  localparam int VECTOR_MASK = VECTOR_WORDS - 1;
  localparam logic [SLOT_MASK_BITS-1:0] SLOTS_NONE = '0;
  localparam logic [NODE_MASK_BITS-1:0] NODES_PRESENT = NODE_MASK_BITS'((1 << NODES) - 1);

  // verilator lint_off UNUSEDSIGNAL
  opcode_info_t info;  // the scan class flag is the node's concern
  // verilator lint_on UNUSEDSIGNAL
  len_t payload_limit;
  logic [RESERVE_BITS-1:0] response_limit;  // at most 64 words
  logic reserved_clear;
  logic length_ok;
  logic vector_ok;
  logic dest_ok;
  logic root_ok;
  logic node_ok;
  logic mask_ok;
  logic slots_ok;
  logic port_ok;

  assign info = opcode_info(command.opcode);

  // OPCODE LIMITS
  assign payload_limit = info.max_payload;
  assign response_limit = RESERVE_BITS'(info.max_response);

  // HEADER
  assign reserved_clear = (route.reserved == '0) && (command.reserved == '0) &&
      (command.status == '0);
  assign length_ok = (command.length <= payload_limit);
  assign vector_ok = !info.scan_data ||
      ((command.length != '0) && ((command.length & len_t'(VECTOR_MASK)) == '0));
  assign header_ok = reserved_clear && !command.opcode[OPCODE_BITS-1] && info.known && length_ok &&
      vector_ok;
  assign scan_data = info.scan_data;

  // SEQUENCE
  assign seq_ok = (command.seq == expected_seq);
  assign duplicate = previous_valid && (command.seq == seq_t'(expected_seq - 1'b1));

  // ADDRESS
  assign dest_ok = route.broadcast ? (route.dest == '0) :
      ((route.dest == DEST_ROOT) || (32'(route.dest) < NODES));
  assign root_ok = (route.dest == DEST_ROOT) && !route.broadcast && (route.slot_mask == SLOTS_NONE);
  assign node_ok = route.broadcast ? info.multicast_ok : (route.dest != DEST_ROOT);
  assign mask_ok = route.broadcast ?
      ((route.node_mask != '0) && ((route.node_mask & ~NODES_PRESENT) == '0)) :
      (route.node_mask == '0);

  always_comb begin
    unique case (info.slot_rule)
      SLOTS_ANY: slots_ok = (route.slot_mask != SLOTS_NONE);
      SLOTS_ONE: slots_ok = $onehot(route.slot_mask);
      default:   slots_ok = (route.slot_mask == SLOTS_NONE);
    endcase
  end

  assign port_ok = !(info.scan_data && (PORT == PORT_TAP));
  assign address_ok = dest_ok && mask_ok && slots_ok && port_ok && (info.root ? root_ok : node_ok);

  // RESERVATION
  assign reserve_words = response_limit + RESERVE_BITS'(RESPONSE_OVERHEAD);

endmodule
