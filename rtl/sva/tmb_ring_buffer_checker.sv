// Ordering, loss and store-and-forward properties of the router's command buffer.
module tmb_ring_buffer_checker
  import tmb_pkg::*;
#(
    parameter int DEPTH = 38,
    parameter int PACKETS = 20,
    parameter int PACKET_COUNT_BITS = 5,
    localparam int INDEX_BITS = $clog2(DEPTH),
    localparam int PACKET_INDEX_BITS = $clog2(PACKETS),
    localparam int SHADOW_BITS = $clog2(DEPTH) + 1,
    localparam int SHADOW = 2 ** SHADOW_BITS
) (
    input logic  clk,
    input logic  rst,
    input logic  write_valid,
    input flit_t write_flit,
    input logic  local_valid,
    input logic  local_take,
    input logic  local_move,
    input flit_t local_flit,
    input logic  forward_valid,
    input logic  forward_take,
    input logic  forward_move,
    input flit_t forward_flit,
    input logic  release_word,

    input logic [PACKET_COUNT_BITS-1:0] local_packets,
    input logic [PACKET_COUNT_BITS-1:0] forward_packets,

    input logic [       INDEX_BITS-1:0] write_index,
    input logic [       INDEX_BITS-1:0] local_index,
    input logic [       INDEX_BITS-1:0] forward_index,
    input logic [PACKET_INDEX_BITS-1:0] packet_write_index,
    input logic [PACKET_INDEX_BITS-1:0] packet_last_index,
    input logic [PACKET_INDEX_BITS-1:0] local_packet_index,
    input logic [PACKET_INDEX_BITS-1:0] forward_packet_index
);

  // SHADOW OF THE INPUT
  // Every written word and the class of every packet are kept here by running count, so each copy
  // can be compared with the input stream without the buffer's own pointers.
  flit_t       shadow             [SHADOW];
  logic        scan_class         [SHADOW];
  int unsigned written;
  int unsigned released;
  int unsigned local_moved;
  int unsigned forward_moved;
  int unsigned packets_classified;
  int unsigned tails_written;
  int unsigned local_tails;
  int unsigned forward_tails;
  logic        second_word;

  // Only the opcode of the command word is read.
  /* verilator lint_off UNUSEDSIGNAL */
  command_t    write_command;
  /* verilator lint_on UNUSEDSIGNAL */

  assign write_command = command_t'(write_flit.data);

  always_ff @(posedge clk) begin
    if (rst) begin
      written            <= 0;
      released           <= 0;
      local_moved        <= 0;
      forward_moved      <= 0;
      packets_classified <= 0;
      tails_written      <= 0;
      local_tails        <= 0;
      forward_tails      <= 0;
      second_word        <= 1'b0;
    end else begin
      if (write_valid) begin
        shadow[written[SHADOW_BITS-1:0]] <= write_flit;
        written <= written + 1;
        second_word <= write_flit.first && !write_flit.last;
        if (write_flit.last) begin
          tails_written <= tails_written + 1;
        end
        if (write_flit.first && write_flit.last) begin
          scan_class[packets_classified[SHADOW_BITS-1:0]] <= 1'b0;
          packets_classified <= packets_classified + 1;
        end else if (second_word) begin
          scan_class[packets_classified[SHADOW_BITS-1:0]] <= (write_command.opcode == OP_SCAN_DATA);
          packets_classified <= packets_classified + 1;
        end
      end
      if (release_word) begin
        released <= released + 1;
      end
      if (local_move) begin
        local_moved <= local_moved + 1;
        if (local_flit.last) begin
          local_tails <= local_tails + 1;
        end
      end
      if (forward_move) begin
        forward_moved <= forward_moved + 1;
        if (forward_flit.last) begin
          forward_tails <= forward_tails + 1;
        end
      end
    end
  end

  // WORD ORDER
  assert property (@(posedge clk) disable iff (rst) local_move |-> local_moved < written)
  else $error("tmb_ring_buffer: local copy read past the written words");

  assert property (@(posedge clk) disable iff (rst) forward_move |-> forward_moved < written)
  else $error("tmb_ring_buffer: forward copy read past the written words");

  assert property (@(posedge clk) disable iff (rst)
      local_move |-> local_flit == shadow[local_moved[SHADOW_BITS-1:0]])
  else $error("tmb_ring_buffer: local copy word lost, duplicated or corrupted");

  assert property (@(posedge clk) disable iff (rst)
      forward_move |-> forward_flit == shadow[forward_moved[SHADOW_BITS-1:0]])
  else $error("tmb_ring_buffer: forward copy word lost, duplicated or corrupted");

  // RELEASE AND OCCUPANCY
  assert property (@(posedge clk) disable iff (rst)
      release_word |-> released < local_moved && released < forward_moved)
  else $error("tmb_ring_buffer: word released before both copies passed it");

  assert property (@(posedge clk) disable iff (rst) written - released <= DEPTH)
  else $error("tmb_ring_buffer: more words held than the buffer has");

  // A packet entry is reused only after both copies have passed it.
  assert property (@(posedge clk) disable iff (rst)
      int'(local_packets) <= PACKETS && int'(forward_packets) <= PACKETS)
  else $error("tmb_ring_buffer: more packets held than entries");

  // POINTER RANGE
  // The index bound in the buffer must never act
  assert property (@(posedge clk) disable iff (rst)
      int'(write_index) < DEPTH && int'(local_index) < DEPTH && int'(forward_index) < DEPTH)
  else $error("tmb_ring_buffer: word pointer past the last entry");

  assert property (@(posedge clk) disable iff (rst)
      int'(packet_write_index) < PACKETS && int'(packet_last_index) < PACKETS &&
      int'(local_packet_index) < PACKETS && int'(forward_packet_index) < PACKETS)
  else $error("tmb_ring_buffer: packet pointer past the last entry");

  // DELIVERY
  assert property (@(posedge clk) disable iff (rst) local_take |-> local_valid)
  else $error("tmb_ring_buffer: local take without a valid word");

  assert property (@(posedge clk) disable iff (rst) forward_take |-> forward_valid)
  else $error("tmb_ring_buffer: forward take without a valid word");

  // The local copy may take a scan packet's route word in the clock its command word arrives, and
  // then reads the class from that word.
  logic local_class_scan;

  assign local_class_scan = (packets_classified == local_tails) ?
      (write_command.opcode == OP_SCAN_DATA) : scan_class[local_tails[SHADOW_BITS-1:0]];

  assert property (@(posedge clk) disable iff (rst)
      local_valid && local_take |->
      packets_classified + int'(write_valid && second_word) > local_tails)
  else $error("tmb_ring_buffer: local word delivered before its command word arrived");

  assert property (@(posedge clk) disable iff (rst)
      forward_valid && forward_take |-> packets_classified > forward_tails)
  else $error("tmb_ring_buffer: forward word sent before its command word arrived");

  assert property (@(posedge clk) disable iff (rst)
      local_valid && local_take && !local_class_scan |-> tails_written > local_tails)
  else $error("tmb_ring_buffer: command packet delivered before its last word arrived");

  assert property (@(posedge clk) disable iff (rst)
      forward_valid && forward_take && !scan_class[forward_tails[SHADOW_BITS-1:0]]
      |-> tails_written > forward_tails)
  else $error("tmb_ring_buffer: command packet forwarded before its last word arrived");

endmodule

bind tmb_ring_buffer tmb_ring_buffer_checker #(
    .DEPTH            (DEPTH),
    .PACKETS          (PACKETS),
    .PACKET_COUNT_BITS(PACKET_COUNT_BITS)
) buffer_checker (
    .clk                 (clk),
    .rst                 (rst),
    .write_valid         (write_valid),
    .write_flit          (write_flit),
    .local_valid         (local_valid),
    .local_take          (local_take),
    .local_move          (local_move),
    .local_flit          (local_flit),
    .forward_valid       (forward_valid),
    .forward_take        (forward_take),
    .forward_move        (forward_move),
    .forward_flit        (forward_flit),
    .release_word        (release_word),
    .local_packets       (local_packets),
    .forward_packets     (forward_packets),
    .write_index         (write_index),
    .local_index         (local_index),
    .forward_index       (forward_index),
    .packet_write_index  (packet_write_index),
    .packet_last_index   (packet_last_index),
    .local_packet_index  (local_packet_index),
    .forward_packet_index(forward_packet_index)
);
