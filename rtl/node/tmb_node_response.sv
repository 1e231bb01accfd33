// Response packet builder of the node controller, one word per clock with a small output queue.
module tmb_node_response
  import tmb_pkg::*;
#(
    parameter int QUEUE_DEPTH = 4
) (
    input logic clk,
    input logic rst,

    // PACKET DESCRIPTION, taken at start
    input  logic     start,
    input  route_t   route,
    input  command_t command,
    input  port_e    port,
    input  epoch_t   epoch,
    input  logic     records,  // payload word 0 then records from the fail capture
    output logic     done,     // one cycle, the last word has been issued

    // PAYLOAD WORDS
    output logic [RSP_INDEX_BITS-1:0] payload_index,
    input word_t payload_word,  // combinational for payload_index
    output logic [RECORD_INDEX_BITS-1:0] read_record,
    output logic [RECORD_WORD_BITS-1:0] read_word,
    input word_t read_data,  // one cycle after read_record and read_word

    tmb_stream_if.source rsp_out
);

  localparam int QUEUE_COUNT_BITS = $clog2(QUEUE_DEPTH + 1);
  localparam int WORD_COUNT_BITS = $clog2(HEADER_WORDS + MAX_RSP_PAYLOAD);
  localparam int ROUTE_WORD = 0;
  localparam int COMMAND_WORD = 1;

  logic busy;

  // PACKET HEADER
  route_t held_route;
  command_t held_command;
  port_e held_port;
  epoch_t held_epoch;
  logic held_records;

  always_ff @(posedge clk) begin
    if (rst) begin
      held_route <= '0;
      held_command <= '0;
      held_port <= PORT_PARALLEL;
      held_epoch <= '0;
      held_records <= 1'b0;
    end else if (start && !busy) begin
      held_route <= route;
      held_command <= command;
      held_port <= port;
      held_epoch <= epoch;
      held_records <= records;
    end
  end

  // WORD SEQUENCING
  logic [WORD_COUNT_BITS-1:0] word_index;
  logic [WORD_COUNT_BITS-1:0] word_total;
  logic issue;
  logic record_word;
  logic last_word;
  word_t local_word;

  logic stage_valid;
  logic stage_from_record;
  logic stage_first;
  logic stage_last;
  word_t stage_word;

  // The issue rule already keeps the queue from filling
  /* verilator lint_off UNUSEDSIGNAL */
  logic queue_full;
  /* verilator lint_on UNUSEDSIGNAL */
  logic queue_empty;
  logic [QUEUE_COUNT_BITS-1:0] queue_count;
  flit_t queue_in;
  flit_t queue_out;

  assign word_total = WORD_COUNT_BITS'(held_command.length) + WORD_COUNT_BITS'(HEADER_WORDS);
  assign last_word = word_index == word_total - 1'b1;
  assign record_word = held_records && word_index > WORD_COUNT_BITS'(HEADER_WORDS);
  assign payload_index = RSP_INDEX_BITS'(word_index - WORD_COUNT_BITS'(HEADER_WORDS));

  // Issue only when the queue can take every word already in flight
  assign issue = busy && (32'(queue_count) + 32'(stage_valid) < QUEUE_DEPTH);

  always_comb begin
    case (word_index)
      WORD_COUNT_BITS'(ROUTE_WORD): local_word = held_route;
      WORD_COUNT_BITS'(COMMAND_WORD): local_word = held_command;
      default: local_word = payload_word;
    endcase
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      busy <= 1'b0;
      done <= 1'b0;
      word_index <= '0;
      read_record <= '0;
      read_word <= '0;
    end else begin
      done <= 1'b0;
      if (start && !busy) begin
        busy <= 1'b1;
        word_index <= '0;
        read_record <= '0;
        read_word <= '0;
      end else if (issue) begin
        word_index <= word_index + 1'b1;
        if (record_word) begin
          if (read_word == RECORD_WORD_BITS'(RECORD_WORDS - 1)) begin
            read_word   <= '0;
            read_record <= read_record + 1'b1;
          end else begin
            read_word <= read_word + 1'b1;
          end
        end
        if (last_word) begin
          busy <= 1'b0;
          done <= 1'b1;
        end
      end
    end
  end

  // READ STAGE
  always_ff @(posedge clk) begin
    if (rst) begin
      stage_valid <= 1'b0;
      stage_from_record <= 1'b0;
      stage_first <= 1'b0;
      stage_last <= 1'b0;
      stage_word <= '0;
    end else begin
      stage_valid <= issue;
      if (issue) begin
        stage_from_record <= record_word;
        stage_first <= word_index == '0;
        stage_last <= last_word;
        stage_word <= local_word;
      end
    end
  end

  // OUTPUT QUEUE
  assign queue_in = '{
          first: stage_first,
          last: stage_last,
          port: held_port,
          epoch: held_epoch,
          verdict: VERDICT_NONE,
          data: stage_from_record ? read_data : stage_word
      };

  tmb_fifo #(
      .WIDTH($bits(flit_t)),
      .DEPTH(QUEUE_DEPTH)
  ) queue (
      .clk      (clk),
      .rst      (rst),
      .flush    (1'b0),
      .push     (stage_valid),
      .push_data(queue_in),
      .full     (queue_full),
      .pop      (rsp_out.valid && rsp_out.ready),
      .pop_data (queue_out),
      .empty    (queue_empty),
      .count    (queue_count)
  );

  assign rsp_out.valid = !rst && !queue_empty;
  assign rsp_out.flit  = queue_out;

endmodule
