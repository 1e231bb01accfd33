// Synchronous first-word-fall-through FIFO in flops.
module tmb_fifo #(
    parameter int WIDTH = 32,
    parameter int DEPTH = 4,
    localparam int COUNT_BITS = $clog2(DEPTH + 1),
    localparam int INDEX_BITS = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic                  clk,
    input  logic                  rst,
    input  logic                  flush,
    input  logic                  push,
    input  logic [     WIDTH-1:0] push_data,
    output logic                  full,
    input  logic                  pop,
    output logic [     WIDTH-1:0] pop_data,
    output logic                  empty,
    output logic [COUNT_BITS-1:0] count
);

  localparam int SLOTS = 2 ** INDEX_BITS;

  // Entries past DEPTH are tied off, so the read mux never reaches past the end of the storage
  logic [WIDTH-1:0] storage[SLOTS];
  logic [INDEX_BITS-1:0] write_index;
  logic [INDEX_BITS-1:0] read_index;
  logic do_push;
  logic do_pop;

  assign full = (count == COUNT_BITS'(DEPTH));
  assign empty = (count == '0);
  assign do_push = push && !full;
  assign do_pop = pop && !empty;
  assign pop_data = storage[read_index];

  // POINTERS
  always_ff @(posedge clk) begin
    if (rst || flush) begin
      write_index <= '0;
      read_index <= '0;
      count <= '0;
    end else begin
      if (do_push) begin
        write_index <= (write_index == INDEX_BITS'(DEPTH - 1)) ? '0 : write_index + 1'b1;
      end
      if (do_pop) begin
        read_index <= (read_index == INDEX_BITS'(DEPTH - 1)) ? '0 : read_index + 1'b1;
      end
      count <= count + COUNT_BITS'(do_push) - COUNT_BITS'(do_pop);
    end
  end

  // STORAGE
  for (genvar entry = 0; entry < SLOTS; entry++) begin : g_entry
    if (entry < DEPTH) begin : g_used
      always_ff @(posedge clk) begin
        if (do_push && write_index == INDEX_BITS'(entry)) begin
          storage[entry] <= push_data;
        end
      end
    end else begin : g_unused
      assign storage[entry] = '0;
    end
  end

endmodule
