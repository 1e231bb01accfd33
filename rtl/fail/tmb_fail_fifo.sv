// Fail record store of one array with two writes and a multi-record release per clock.
module tmb_fail_fifo #(
    parameter  int WIDTH      = 64,
    parameter  int DEPTH      = 8,
    localparam int COUNT_BITS = $clog2(DEPTH + 1),
    localparam int INDEX_BITS = $clog2(DEPTH)
) (
    input  logic                  clk,
    input  logic                  rst,
    input  logic                  flush,
    input  logic [           1:0] push_count,   // records written, the first at the tail
    input  logic [     WIDTH-1:0] push_first,
    input  logic [     WIDTH-1:0] push_second,
    input  logic [COUNT_BITS-1:0] pop_count,    // records removed from the head
    input  logic [INDEX_BITS-1:0] read_offset,
    output logic [     WIDTH-1:0] read_data,
    output logic [COUNT_BITS-1:0] count
);

  logic [WIDTH-1:0] storage[DEPTH];
  logic [INDEX_BITS-1:0] head;
  logic [INDEX_BITS-1:0] tail;
  logic [INDEX_BITS-1:0] tail_next_slot;
  logic [INDEX_BITS-1:0] read_index;

  // Pointers wrap by truncation, so DEPTH must be a power of two
  if (DEPTH != (1 << INDEX_BITS)) begin : g_depth_check
    $error("tmb_fail_fifo: DEPTH must be a power of two");
  end

  assign tail_next_slot = tail + 1'b1;
  assign read_index = head + read_offset;
  assign read_data = storage[read_index];

  // POINTERS
  always_ff @(posedge clk) begin
    if (rst || flush) begin
      head  <= '0;
      tail  <= '0;
      count <= '0;
    end else begin
      head  <= head + INDEX_BITS'(pop_count);
      tail  <= tail + INDEX_BITS'(push_count);
      count <= count + COUNT_BITS'(push_count) - pop_count;
    end
  end

  // STORAGE
  always_ff @(posedge clk) begin
    if (push_count != 2'd0) begin
      storage[tail] <= push_first;
    end
    if (push_count == 2'd2) begin
      storage[tail_next_slot] <= push_second;
    end
  end

endmodule
