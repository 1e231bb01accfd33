// Cover points of tmb_framer: accepted opcodes, every check, giving up and resets by state.
module tmb_framer_cover
  import tmb_pkg::*;
  import tmb_build_pkg::*;
#(
    parameter port_e PORT = PORT_PARALLEL
) (
    input logic       clk,
    input logic       rst,
    input logic       port_reset,
    input logic [3:0] state,
    input logic       accept,
    input logic [5:0] route_reserved,
    input logic [7:0] opcode,
    input len_t       length,
    input logic [2:0] command_reserved,
    input logic [3:0] command_status,
    input logic       header_ok,
    input logic       route_sync,
    input logic       command_sync,
    input logic       scan,
    // verilator lint_off UNUSEDSIGNAL
    // Only the parallel port has cut-through packets
    input logic       open,
    // verilator lint_on UNUSEDSIGNAL
    input logic       timeout,
    input logic [3:0] check_status
);

  // Framer state codes
  localparam int STATES = 9;
  localparam logic [3:0] S_ROUTE = 4'd1;
  localparam logic [3:0] S_HEADER = 4'd3;
  localparam logic [3:0] S_RESERVE = 4'd4;
  localparam logic [3:0] S_PAYLOAD = 4'd5;
  localparam logic [3:0] S_CRC = 4'd6;
  localparam logic [3:0] S_CHECK = 4'd7;

  // verilator lint_off UNUSEDSIGNAL
  opcode_info_t info;  // only the class and limit fields matter here
  // verilator lint_on UNUSEDSIGNAL
  logic header_fail;
  logic decided;  // the check state gives its verdict
  logic accepted;

  assign info = opcode_info(opcode);
  assign header_fail = (state == S_HEADER) && !header_ok && !port_reset;
  assign decided = (state == S_CHECK) && !port_reset;
  assign accepted = decided && (check_status == ST_OK);

  // The port number enters every point name through this one-pass loop, so the points of the two
  // framers stay apart when the coverage of their instances is merged.
  for (genvar port = int'(PORT); port == int'(PORT); port++) begin : g_port

    // ACCEPTED OPCODES
    // Scan data is an address error on the TAP port, so it is never accepted there.
    for (genvar code = 0; code < 128; code++) begin : g_opcode
      localparam logic [OPCODE_BITS-1:0] OPCODE = OPCODE_BITS'(code);
      localparam logic KNOWN = opcode_info(OPCODE).known;

      if (KNOWN && !(PORT == PORT_TAP && OPCODE == OP_SCAN_DATA)) begin : g_known
        cp_accepted :
        cover property (@(posedge clk) disable iff (rst) accepted && (opcode == OPCODE));
      end
    end

    // HEADER CHECKS
    cp_header_reserved :
    cover property (@(posedge clk) disable iff (rst)
        header_fail && ((route_reserved != '0) || (command_reserved != '0) ||
        (command_status != '0)));

    cp_header_response_bit :
    cover property (@(posedge clk) disable iff (rst) header_fail && opcode[OPCODE_BITS-1]);

    cp_header_unknown_opcode :
    cover property (@(posedge clk) disable iff (rst)
        header_fail && !opcode[OPCODE_BITS-1] && !info.known);

    cp_header_length :
    cover property (@(posedge clk) disable iff (rst)
        header_fail && info.known && (length > info.max_payload));

    cp_header_scan_vectors :
    cover property (@(posedge clk) disable iff (rst)
        header_fail && info.scan_data && ((length == '0) ||
        ((length & len_t'(VECTOR_WORDS - 1)) != '0)));

    // Where hunting restarts after a header error
    cp_header_resync_route :
    cover property (@(posedge clk) disable iff (rst) header_fail && route_sync);

    cp_header_resync_command :
    cover property (@(posedge clk) disable iff (rst) header_fail && !route_sync && command_sync);

    cp_header_resync_hunt :
    cover property (@(posedge clk) disable iff (rst) header_fail && !route_sync && !command_sync);

    // LATER CHECKS
    // Indexed by status code: DUPLICATE, CRC_ERROR, SEQ_ERROR and ADDR_ERROR
    for (genvar code = int'(ST_DUPLICATE); code <= int'(ST_ADDR_ERROR); code++) begin : g_check
      if (code != int'(ST_HEADER_ERROR)) begin : g_later
        cp_command :
        cover property (@(posedge clk) disable iff (rst)
            decided && !scan && (check_status == 4'(code)));

        cp_scan :
        cover property (@(posedge clk) disable iff (rst)
            decided && scan && (check_status == 4'(code)));
      end
    end

    // GIVING UP
    // Indexed by state code: route, command, payload and CRC
    for (genvar code = int'(S_ROUTE); code <= int'(S_CRC); code++) begin : g_timeout
      if (code != int'(S_HEADER) && code != int'(S_RESERVE)) begin : g_idle
        cp_timeout :
        cover property (@(posedge clk) disable iff (rst)
            (state == 4'(code)) && timeout && !accept && !port_reset);
      end

      // The class is known from the command word on
      if (code == int'(S_PAYLOAD) || code == int'(S_CRC)) begin : g_class
        cp_command :
        cover property (@(posedge clk) disable iff (rst)
            (state == 4'(code)) && timeout && !accept && !port_reset && !scan);

        cp_scan :
        cover property (@(posedge clk) disable iff (rst)
            (state == 4'(code)) && timeout && !accept && !port_reset && scan);
      end
    end

    // CUT-THROUGH TAILS
    // Scan data fails its address check on the TAP port, so no scan packet starts to leave there
    if (PORT == PORT_PARALLEL) begin : g_cut_through
      cp_crc_tail :
      cover property (@(posedge clk) disable iff (rst)
          decided && open && (check_status == ST_CRC_ERROR));

      cp_aborted_tail :
      cover property (@(posedge clk) disable iff (rst) open && timeout && !accept && !port_reset);
    end

    // RESETS BY STATE
    // The reset clock is the only one in which a state other than hunt meets the reset. Two clocks
    // out of reset come first, so the power-up reset, which meets a state of random origin, is not
    // counted.
    for (genvar code = 0; code < STATES; code++) begin : g_state
      cp_core_reset :
      cover property (@(posedge clk) !rst ##1 !rst ##1 (rst && state == 4'(code)));

      if (PORT == PORT_TAP) begin : g_tap
        cp_port_reset :
        cover property (@(posedge clk) !rst ##1 (!rst && port_reset && state == 4'(code)));
      end
    end

    // FIRST WORD AFTER A RESET
    cp_word_after_core_reset :
    cover property (@(posedge clk) rst ##1 (!rst && accept));

    if (PORT == PORT_TAP) begin : g_tap
      cp_word_after_port_reset :
      cover property (@(posedge clk) disable iff (rst) port_reset ##1 accept);
    end
  end

endmodule

bind tmb_framer tmb_framer_cover #(
    .PORT(PORT)
) cover_points (
    .clk             (clk),
    .rst             (rst),
    .port_reset      (port_reset),
    .state           (state),
    .accept          (accept),
    .route_reserved  (route.reserved),
    .opcode          (command.opcode),
    .length          (command.length),
    .command_reserved(command.reserved),
    .command_status  (command.status),
    .header_ok       (header_ok),
    .route_sync      (route_sync),
    .command_sync    (command_sync),
    .scan            (scan),
    .open            (open),
    .timeout         (timeout),
    .check_status    (check_status)
);
