// Root controller: executes root commands one at a time and answers each with one response.
module tmb_root_ctrl
  import tmb_pkg::*;
  import tmb_build_pkg::*;
#(
    localparam int RANK_WORDS = ARRAYS / 4,
    localparam int RANK_INDEX_BITS = $clog2(RANK_WORDS),
    localparam int MERGE_COUNT_BITS = 4,
    localparam int FUSE_ADDR_BITS = 6
) (
    input logic clk,
    input logic rst,

    // COMMANDS AND RESPONSES
           tmb_stream_if.sink   command,
           tmb_stream_if.source response,
    output logic                busy,

    // REPAIR AND FUSE CONTROLLER
    input  logic                       boot_done,
    input  logic                       boot_error,
    input  logic                       arrays_busy,
    output logic                       repair_request,
    output logic  [   OPCODE_BITS-1:0] repair_opcode,
    output logic  [FUSE_ADDR_BITS-1:0] repair_address,
    input  logic                       repair_ready,
    input  logic                       repair_response,
    input  logic  [   STATUS_BITS-1:0] repair_status,
    input  word_t [               1:0] repair_data,

    // SCAN CAPTURE
    input  logic             scan_quiet,
    input  logic [NODES-1:0] scan_idle,
    output logic             capture_strobe,

    // COUNTERS
    input port_counters_t [                 1:0]                   port_counters,
    input logic           [                 1:0][COUNTER_BITS-1:0] stale_drops,
    input logic           [MERGE_COUNT_BITS-1:0]                   merge_entries,

    // INGRESS SETTINGS
    output idle_config_t [1:0] idle_config,

    // POWER SCHEDULER
    output logic                        budget_write,
    output logic  [    WEIGHT_BITS-1:0] budget_write_value,
    input  logic                        budget_write_done,
    input  logic                        budget_write_accepted,
    output logic                        rank_write,
    output logic  [RANK_INDEX_BITS-1:0] rank_write_index,
    output word_t                       rank_write_data,
    input  logic  [    WEIGHT_BITS-1:0] budget,
    input  logic  [    WEIGHT_BITS-1:0] weight_used,
    input  logic  [         ARRAYS-1:0] granted,
    input  logic  [         ARRAYS-1:0] waiting
);

  localparam int BITMAP_WORDS = (ARRAYS + WORD_BITS - 1) / WORD_BITS;
  localparam int COUNTERS_PER_PORT = 9;
  localparam int COUNTER_WORDS = 2 * COUNTERS_PER_PORT + 2;
  localparam int STATUS_WORDS = 4;
  localparam int POWER_WORDS = 2 + 2 * BITMAP_WORDS;
  localparam int IDLE_WORDS = 2;
  localparam int INDEX_BITS = LEN_BITS + 1;

  typedef enum logic [2:0] {
    ROOT_RECEIVE,
    ROOT_EXECUTE,
    ROOT_BUDGET,
    ROOT_REPAIR_ISSUE,
    ROOT_REPAIR_WAIT,
    ROOT_SCAN,
    ROOT_RESPOND
  } root_state_e;

  // REQUEST INTAKE
  root_state_e state;
  logic [INDEX_BITS-1:0] in_index;
  port_e request_port;
  epoch_t request_epoch;
  logic [OPCODE_BITS-1:0] request_opcode;
  len_t request_length;
  seq_t request_seq;
  word_t [IDLE_WORDS-1:0] idle_words;
  logic [WEIGHT_BITS-1:0] budget_request;
  logic budget_valid;  // one payload word with reserved bits 31:16 clear
  word_t fuse_request_word;
  logic in_take;
  logic [INDEX_BITS-1:0] payload_index;

  // The framer has already checked the reserved and status fields
  // verilator lint_off UNUSEDSIGNAL
  command_t in_command;
  // verilator lint_on UNUSEDSIGNAL

  assign command.ready = (state == ROOT_RECEIVE) && !rst;
  assign in_take = command.valid && command.ready;
  assign in_command = command_t'(command.flit.data);
  assign payload_index = in_index - INDEX_BITS'(HEADER_WORDS);

  always_ff @(posedge clk) begin
    if (rst) begin
      in_index <= '0;
      request_port <= PORT_PARALLEL;
      request_epoch <= '0;
      request_opcode <= '0;
      request_length <= '0;
      request_seq <= '0;
      rank_write <= 1'b0;
      rank_write_index <= '0;
      rank_write_data <= '0;
    end else begin
      rank_write <= 1'b0;
      if (in_take) begin
        in_index <= command.flit.last ? '0 : in_index + 1'b1;
        if (command.flit.first) begin
          request_port <= command.flit.port;
          request_epoch <= command.flit.epoch;
          in_index <= command.flit.last ? '0 : INDEX_BITS'(1);
        end else if (in_index == INDEX_BITS'(1)) begin
          request_opcode <= in_command.opcode;
          request_length <= in_command.length;
          request_seq <= in_command.seq;
        end else if (request_opcode == OP_SET_RANKS &&
                     request_length == LEN_BITS'(RANK_WORDS)) begin
          // Ranks are written as they arrive, because the packet passed every check at the framer
          rank_write <= 1'b1;
          rank_write_index <= payload_index[RANK_INDEX_BITS-1:0];
          rank_write_data <= command.flit.data;
        end
      end
    end
  end

  // Payload words kept until execution
  always_ff @(posedge clk) begin
    if (rst) begin
      idle_words <= '0;
      budget_request <= '0;
      budget_valid <= 1'b0;
      fuse_request_word <= '0;
    end else if (in_take && command.flit.first) begin
      budget_valid <= 1'b0;
    end else if (in_take && in_index >= INDEX_BITS'(HEADER_WORDS)) begin
      if (payload_index < INDEX_BITS'(IDLE_WORDS)) begin
        idle_words[payload_index[0]] <= command.flit.data;
      end
      if (payload_index == '0) begin
        budget_request <= command.flit.data[WEIGHT_BITS-1:0];
        budget_valid <= command.flit.data[WORD_BITS-1:WEIGHT_BITS] == '0;
        fuse_request_word <= command.flit.data;
      end
    end
  end

  // EXECUTION
  logic [STATUS_BITS-1:0] response_status;
  len_t response_length;
  logic [WEIGHT_BITS-1:0] power_budget;
  logic [WEIGHT_BITS-1:0] power_used;
  logic [ARRAYS-1:0] power_granted;
  logic [ARRAYS-1:0] power_waiting;
  logic response_last_sent;
  logic [INDEX_BITS-1:0] out_index;
  logic out_load;
  logic out_load_last;
  logic respond_start;
  logic repair_opcode_match;
  logic repair_refused;
  logic [STATUS_BITS-1:0] repair_refusal;
  word_t [1:0] repair_words;

  // SCAN CAPTURE
  // The idle flags are taken only after the tail of every scan packet injected ahead of the capture
  // is back, and only once they have held for IDLE_SETTLE clocks. That covers their two-register
  // sideband delay and a node that is between two words of a packet still in its router. Scan
  // packets injected after the capture may arrive meanwhile, and the nodes leave them out of the
  // idle flags.
  localparam int IDLE_SETTLE = 4;
  localparam int SETTLE_BITS = $clog2(IDLE_SETTLE + 1);

  logic [NODES-1:0] scan_idle_q;
  logic [SETTLE_BITS-1:0] idle_clocks;
  logic scan_settled;

  assign scan_settled = idle_clocks == SETTLE_BITS'(IDLE_SETTLE);

  always_ff @(posedge clk) begin
    if (rst) begin
      scan_idle_q <= '0;
      idle_clocks <= '0;
      capture_strobe <= 1'b0;
    end else begin
      scan_idle_q <= scan_idle;
      capture_strobe <= (state == ROOT_SCAN) && scan_settled;
      if (state != ROOT_SCAN || !scan_quiet || scan_idle_q != '1) begin
        idle_clocks <= '0;
      end else if (!scan_settled) begin
        idle_clocks <= idle_clocks + 1'b1;
      end
    end
  end

  // Commands that reload repair registers are refused while any array is started and not done
  always_comb begin
    repair_opcode_match = 1'b0;
    repair_refusal = ST_OK;
    unique case (request_opcode)
      OP_CHAIN_LOAD, OP_FUSE_PROGRAM, OP_FUSE_BOOT: begin
        repair_opcode_match = 1'b1;
        if (arrays_busy) begin
          repair_refusal = ST_STATE_ERROR;
        end else if (request_length != '0) begin
          repair_refusal = ST_PARAM_ERROR;
        end
      end
      OP_CHAIN_CAPTURE, OP_FUSE_VERIFY: begin
        repair_opcode_match = 1'b1;
        if (request_length != '0) begin
          repair_refusal = ST_PARAM_ERROR;
        end
      end
      OP_FUSE_READ: begin
        repair_opcode_match = 1'b1;
        if (request_length != LEN_BITS'(1) ||
            fuse_request_word[WORD_BITS-1:FUSE_ADDR_BITS] != '0) begin
          repair_refusal = ST_PARAM_ERROR;
        end
      end
      default: repair_opcode_match = 1'b0;
    endcase
  end

  assign repair_refused = (repair_refusal != ST_OK);
  assign repair_request = (state == ROOT_REPAIR_ISSUE);
  assign repair_opcode = request_opcode;
  assign repair_address = fuse_request_word[FUSE_ADDR_BITS-1:0];

  assign respond_start = ((state == ROOT_EXECUTE) &&
                          !(request_opcode == OP_SET_BUDGET && budget_valid) &&
                          !(repair_opcode_match && !repair_refused) &&
                          !(request_opcode == OP_SCAN_CAPTURE)) ||
      ((state == ROOT_SCAN) && scan_settled) ||
      ((state == ROOT_BUDGET) && budget_write_done) ||
      ((state == ROOT_REPAIR_WAIT) && repair_response);

  always_ff @(posedge clk) begin
    if (rst) begin
      state <= ROOT_RECEIVE;
      response_status <= ST_OK;
      response_length <= '0;
      budget_write <= 1'b0;
      budget_write_value <= '0;
      idle_config[PORT_PARALLEL] <= '{
          limit: IDLE_LIMIT_RESET,
          command_enable: 1'b0,
          scan_enable: 1'b1
      };
      idle_config[PORT_TAP] <= '{
          limit: IDLE_LIMIT_RESET,
          command_enable: 1'b0,
          scan_enable: 1'b1
      };
      power_budget <= '0;
      power_used <= '0;
      power_granted <= '0;
      power_waiting <= '0;
      repair_words <= '0;
    end else begin
      budget_write <= 1'b0;
      unique case (state)
        ROOT_RECEIVE: begin
          if (in_take && command.flit.last) begin
            state <= ROOT_EXECUTE;
          end
        end
        ROOT_EXECUTE: begin
          state <= ROOT_RESPOND;
          response_status <= ST_OK;
          response_length <= '0;
          unique case (request_opcode)
            OP_ROOT_STATUS: begin
              response_length <= LEN_BITS'(STATUS_WORDS);
            end
            OP_READ_COUNTERS: begin
              response_length <= LEN_BITS'(COUNTER_WORDS);
            end
            OP_SET_IDLE: begin
              if ((request_length == LEN_BITS'(IDLE_WORDS)) && (idle_words[0][29:IDLE_BITS] == '0)
                  && (idle_words[1][29:IDLE_BITS] == '0)) begin
                for (int p = 0; p < 2; p++) begin
                  idle_config[p].limit <= idle_words[p][IDLE_BITS-1:0];
                  idle_config[p].command_enable <= idle_words[p][30];
                  idle_config[p].scan_enable <= idle_words[p][31];
                end
              end else begin
                response_status <= ST_PARAM_ERROR;
              end
            end
            OP_SET_BUDGET: begin
              response_length <= LEN_BITS'(1);
              if (!budget_valid) begin
                response_status <= ST_PARAM_ERROR;
              end else begin
                budget_write <= 1'b1;
                budget_write_value <= budget_request;
                state <= ROOT_BUDGET;
              end
            end
            OP_SET_RANKS: begin
              if (request_length != LEN_BITS'(RANK_WORDS)) begin
                response_status <= ST_PARAM_ERROR;
              end
            end
            OP_READ_POWER: begin
              response_length <= LEN_BITS'(POWER_WORDS);
              power_budget <= budget;
              power_used <= weight_used;
              power_granted <= granted;
              power_waiting <= waiting;
            end
            OP_CHAIN_LOAD, OP_CHAIN_CAPTURE, OP_FUSE_PROGRAM, OP_FUSE_VERIFY, OP_FUSE_BOOT,
                OP_FUSE_READ: begin
              if (repair_refused) begin
                response_status <= repair_refusal;
              end else begin
                state <= ROOT_REPAIR_ISSUE;
              end
            end
            OP_SCAN_CAPTURE: begin
              state <= ROOT_SCAN;
            end
            default: begin
              response_status <= ST_NOT_SUPPORTED;
            end
          endcase
        end
        ROOT_SCAN: begin
          if (scan_settled) begin
            state <= ROOT_RESPOND;
          end
        end
        ROOT_BUDGET: begin
          if (budget_write_done) begin
            state <= ROOT_RESPOND;
            response_status <= budget_write_accepted ? ST_OK : ST_BUDGET_ERROR;
          end
        end
        ROOT_REPAIR_ISSUE: begin
          if (repair_ready) begin
            state <= ROOT_REPAIR_WAIT;
          end
        end
        ROOT_REPAIR_WAIT: begin
          if (repair_response) begin
            state <= ROOT_RESPOND;
            response_status <= repair_status;
            repair_words <= repair_data;
            if (repair_status == ST_OK) begin
              response_length <= LEN_BITS'((request_opcode == OP_FUSE_READ) ? 2 : 1);
            end
          end
        end
        default: begin
          if (response_last_sent) begin
            state <= ROOT_RECEIVE;
          end
        end
      endcase
    end
  end

  // RESPONSE WORDS
  word_t payload_word;
  logic [INDEX_BITS-1:0] out_payload_index;
  route_t out_route;
  command_t out_command;
  word_t [COUNTER_WORDS-1:0] counter_words;
  word_t [POWER_WORDS-1:0] power_words;
  word_t [STATUS_WORDS-1:0] status_words;

  assign out_payload_index = out_index - INDEX_BITS'(HEADER_WORDS);

  // COUNTER SNAPSHOT
  // Every counter of a READ_COUNTERS response comes from the clock the command executes in.
  logic [COUNTER_WORDS-1:0][COUNTER_BITS-1:0] counter_live;
  logic [COUNTER_WORDS-1:0][COUNTER_BITS-1:0] counter_snapshot;

  always_comb begin
    for (int p = 0; p < 2; p++) begin
      for (int c = 0; c < COUNTERS_PER_PORT; c++) begin
        counter_live[COUNTERS_PER_PORT*p+c] =
            port_counters[p][COUNTER_BITS*(COUNTERS_PER_PORT-1-c)+:COUNTER_BITS];
      end
      counter_live[2*COUNTERS_PER_PORT+p] = stale_drops[p];
    end
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      counter_snapshot <= '0;
    end else if (state == ROOT_EXECUTE && request_opcode == OP_READ_COUNTERS) begin
      counter_snapshot <= counter_live;
    end
  end

  always_comb begin
    for (int w = 0; w < COUNTER_WORDS; w++) begin
      counter_words[w] = WORD_BITS'(counter_snapshot[w]);
    end
  end

  always_comb begin
    power_words[0] = WORD_BITS'(power_budget);
    power_words[1] = WORD_BITS'(power_used);
    for (int w = 0; w < BITMAP_WORDS; w++) begin
      power_words[2+w] = WORD_BITS'(power_granted >> (WORD_BITS * w));
      power_words[2+BITMAP_WORDS+w] = WORD_BITS'(power_waiting >> (WORD_BITS * w));
    end
  end

  assign status_words[0] = {30'd0, boot_error, boot_done};
  assign status_words[1] = {8'd0, 8'(CHAINS), 8'(ARRAYS), 8'(NODES)};
  assign status_words[2] = WORD_BITS'(budget);
  assign status_words[3] = WORD_BITS'(merge_entries);

  always_comb begin
    payload_word = '0;
    unique case (request_opcode)
      OP_ROOT_STATUS: begin
        if (out_payload_index < INDEX_BITS'(STATUS_WORDS)) begin
          payload_word = status_words[out_payload_index[1:0]];
        end
      end
      OP_READ_COUNTERS: begin
        for (int w = 0; w < COUNTER_WORDS; w++) begin
          if (out_payload_index == INDEX_BITS'(w)) begin
            payload_word = counter_words[w];
          end
        end
      end
      OP_SET_BUDGET: begin
        payload_word = WORD_BITS'(budget);
      end
      OP_READ_POWER: begin
        for (int w = 0; w < POWER_WORDS; w++) begin
          if (out_payload_index == INDEX_BITS'(w)) begin
            payload_word = power_words[w];
          end
        end
      end
      OP_CHAIN_LOAD, OP_CHAIN_CAPTURE, OP_FUSE_PROGRAM, OP_FUSE_VERIFY, OP_FUSE_BOOT,
          OP_FUSE_READ: begin
        payload_word = repair_words[out_payload_index[0]];
      end
      default: begin
        payload_word = '0;
      end
    endcase
  end

  always_comb begin
    out_route = '0;
    out_route.dest = DEST_ROOT;
    out_command = '0;
    out_command.opcode = request_opcode | RESPONSE_BIT;
    out_command.length = response_length;
    out_command.seq = request_seq;
    out_command.status = response_status;
  end

  // RESPONSE OUTPUT
  // Flits leave from a register, loaded when it is empty or being taken.
  logic  out_valid;
  flit_t out_flit;
  logic  out_pending;
  flit_t next_flit;

  assign out_load = out_pending && (!out_valid || response.ready);
  assign out_load_last = (out_index == INDEX_BITS'(response_length) + INDEX_BITS'(1));

  always_comb begin
    next_flit = '0;
    next_flit.port = request_port;
    next_flit.epoch = request_epoch;
    next_flit.verdict = VERDICT_NONE;
    next_flit.first = (out_index == '0);
    next_flit.last = out_load_last;
    if (out_index == '0) begin
      next_flit.data = out_route;
    end else if (out_index == INDEX_BITS'(1)) begin
      next_flit.data = out_command;
    end else begin
      next_flit.data = payload_word;
    end
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      out_pending <= 1'b0;
      out_index <= '0;
      out_valid <= 1'b0;
      out_flit <= '0;
    end else begin
      if (respond_start) begin
        out_pending <= 1'b1;
        out_index   <= '0;
      end else if (out_load) begin
        out_index <= out_index + 1'b1;
        if (out_load_last) begin
          out_pending <= 1'b0;
        end
      end
      if (out_load) begin
        out_valid <= 1'b1;
        out_flit  <= next_flit;
      end else if (response.ready) begin
        out_valid <= 1'b0;
      end
    end
  end

  assign response.valid = out_valid;
  assign response.flit = out_flit;
  assign response_last_sent = out_valid && response.ready && out_flit.last;

  // FENCE
  always_ff @(posedge clk) begin
    if (rst) begin
      busy <= 1'b0;
    end else if (in_take && command.flit.first) begin
      busy <= 1'b1;
    end else if (response_last_sent) begin
      busy <= 1'b0;
    end
  end

endmodule
