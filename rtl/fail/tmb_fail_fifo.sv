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

  // WRITE STAGE
  // Records are written one clock after their push from registered word enables, because the push
  // count comes late from the compare and each enable drives a whole record. A read of a word still
  // in the write stage is taken from the stage.
  logic [DEPTH-1:0] write_enable;
  logic [DEPTH-1:0] write_second;
  logic [WIDTH-1:0] stage_first;
  logic [WIDTH-1:0] stage_second;
  logic [WIDTH-1:0] word_view[DEPTH];

  always_ff @(posedge clk) begin
    if (rst || flush) begin
      write_enable <= '0;
      write_second <= '0;
    end else begin
      for (int i = 0; i < DEPTH; i++) begin
        write_enable[i] <= (push_count != 2'd0 && tail == INDEX_BITS'(i))
            || (push_count == 2'd2 && tail_next_slot == INDEX_BITS'(i));
        write_second[i] <= (push_count == 2'd2 && tail_next_slot == INDEX_BITS'(i));
      end
    end
  end

  always_ff @(posedge clk) begin
    stage_first  <= push_first;
    stage_second <= push_second;
  end

  // STORAGE
  always_ff @(posedge clk) begin
    for (int i = 0; i < DEPTH; i++) begin
      if (write_enable[i]) begin
        storage[i] <= write_second[i] ? stage_second : stage_first;
      end
    end
  end

  // READ PORT
  always_comb begin
    for (int i = 0; i < DEPTH; i++) begin
      if (write_enable[i]) begin
        word_view[i] = write_second[i] ? stage_second : stage_first;
      end else begin
        word_view[i] = storage[i];
      end
    end
  end

  assign read_data = word_view[read_index];

endmodule
