// Dual-clock FIFO with gray-coded pointers and a clearing handshake between its two sides.
module tmb_async_fifo #(
    parameter int WIDTH = 32,
    parameter int DEPTH = 8,
    parameter int STAGES = 2,
    localparam int INDEX_BITS = $clog2(DEPTH),
    localparam int POINTER_BITS = INDEX_BITS + 1
) (
    // WRITE SIDE
    input  logic                    write_clk,
    input  logic                    write_rst,
    input  logic                    write_flush,
    input  logic                    write_valid,
    output logic                    write_ready,
    input  logic [       WIDTH-1:0] write_data,
    output logic                    write_active,
    output logic [POINTER_BITS-1:0] write_count,   // words held, as the write side sees the reads

    // READ SIDE
    input  logic             read_clk,
    input  logic             read_rst,
    input  logic             read_flush,
    output logic             read_valid,
    input  logic             read_ready,
    output logic [WIDTH-1:0] read_data,
    output logic             read_active
);

  // A reset or flush on either side empties the whole FIFO. The side that clears raises its down flag,
  // zeroes its pointer and its synchronizer, and raises and drops its request twice. The peer zeroes
  // its own pointer and acknowledges each request it sees, and neither side moves its pointer again
  // until the other's down flag has dropped. Every field crosses as a flop output.
  // The acknowledge path holds at most three values from before a clear (the peer's acknowledge flop
  // and its two synchronizer stages), which can satisfy the first three phases but never the fourth.
  // So the second request is always acknowledged by a peer that saw it after the clear began, at any
  // ratio of the clocks and across resets of either side in any phase.
  // A clear zeroes the gray pointer in the clock that raises the down flag, and bits that leave one
  // clock can settle one clock apart. So the receiver takes the gray pointer one clock after its
  // synchronizer, and holds the down flag for that clock as it falls, so the pointer can never be
  // seen ahead of the down flag, at its rise or at its fall.
  typedef enum logic [2:0] {
    SIDE_START = 3'd0,  // wait for the peer's acknowledge to drop
    SIDE_RAISE = 3'd1,  // first request raised, wait for the acknowledge
    SIDE_LOWER = 3'd2,  // first request dropped, wait for the acknowledge to drop
    SIDE_RAISE_AGAIN = 3'd3,  // second request raised, wait for the acknowledge
    SIDE_LOWER_AGAIN = 3'd4,  // second request dropped, wait for the acknowledge to drop
    SIDE_RUN = 3'd5
  } side_state_e;

  typedef struct packed {
    logic                    request;
    logic                    acknowledge;
    logic                    down;
    logic [POINTER_BITS-1:0] gray;
  } crossing_t;

  // The pessimistic reset values make a side wait for real values from its peer.
  localparam crossing_t CROSSING_RESET = '{
      request: 1'b0,
      acknowledge: 1'b1,
      down: 1'b1,
      gray: '0
  };
  localparam logic [POINTER_BITS-1:0] FULL_PATTERN = POINTER_BITS'(3) << (POINTER_BITS - 2);

  function automatic logic [POINTER_BITS-1:0] to_gray(logic [POINTER_BITS-1:0] binary);
    return binary ^ (binary >> 1);
  endfunction

  function automatic logic [POINTER_BITS-1:0] to_binary(logic [POINTER_BITS-1:0] gray);
    logic [POINTER_BITS-1:0] binary;
    binary[POINTER_BITS-1] = gray[POINTER_BITS-1];
    for (int i = POINTER_BITS - 2; i >= 0; i--) begin
      binary[i] = binary[i+1] ^ gray[i];
    end
    return binary;
  endfunction

  logic [WIDTH-1:0] storage[DEPTH];

  side_state_e write_state;
  side_state_e write_state_next;
  crossing_t write_out;
  crossing_t read_synced;
  logic read_down_late;
  logic [POINTER_BITS-1:0] read_gray_late;
  crossing_t read_seen;
  logic [POINTER_BITS-1:0] write_pointer;
  logic write_respond;
  logic write_open;
  logic write_full;
  logic write_push;
  logic write_zero;
  logic write_clear;

  side_state_e read_state;
  side_state_e read_state_next;
  crossing_t read_out;
  crossing_t write_synced;
  logic write_down_late;
  logic [POINTER_BITS-1:0] write_gray_late;
  crossing_t write_seen;
  logic [POINTER_BITS-1:0] read_pointer;
  logic read_respond;
  logic read_open;
  logic read_empty;
  logic read_pop;
  logic read_zero;
  logic read_clear;

  // WRITE SIDE
  assign write_clear = write_rst || write_flush;

  tmb_sync #(
      .WIDTH($bits(crossing_t)),
      .STAGES(STAGES),
      .RESET_VALUE(CROSSING_RESET)
  ) write_sync (
      .clk(write_clk),
      .rst(write_clear),
      .async_in(read_out),
      .sync_out(read_synced)
  );

  always_ff @(posedge write_clk) begin
    if (write_clear) begin
      read_down_late <= CROSSING_RESET.down;
      read_gray_late <= CROSSING_RESET.gray;
    end else begin
      read_down_late <= read_synced.down;
      read_gray_late <= read_synced.gray;
    end
  end

  assign read_seen = '{
          request: read_synced.request,
          acknowledge: read_synced.acknowledge,
          down: read_synced.down || read_down_late,
          gray: read_gray_late
      };

  assign write_respond = read_seen.request && read_seen.down;
  assign write_open = (write_state == SIDE_RUN) && !read_seen.down && !write_respond &&
      !write_out.acknowledge && !write_clear;
  assign write_full = ((write_out.gray ^ read_seen.gray) == FULL_PATTERN);
  assign write_ready = write_open && !write_full;
  assign write_push = write_valid && write_ready;
  assign write_active = write_open;
  assign write_zero = (write_state != SIDE_RUN) || write_respond;

  // A FIFO that is being cleared holds nothing that will be read
  assign write_count = write_open ? write_pointer - to_binary(read_seen.gray) : '0;

  always_comb begin
    write_state_next = write_state;
    case (write_state)
      SIDE_START: begin
        if (!read_seen.acknowledge) begin
          write_state_next = SIDE_RAISE;
        end
      end
      SIDE_RAISE: begin
        if (read_seen.acknowledge) begin
          write_state_next = SIDE_LOWER;
        end
      end
      SIDE_LOWER: begin
        if (!read_seen.acknowledge) begin
          write_state_next = SIDE_RAISE_AGAIN;
        end
      end
      SIDE_RAISE_AGAIN: begin
        if (read_seen.acknowledge) begin
          write_state_next = SIDE_LOWER_AGAIN;
        end
      end
      SIDE_LOWER_AGAIN: begin
        if (!read_seen.acknowledge) begin
          write_state_next = SIDE_RUN;
        end
      end
      SIDE_RUN: begin
      end
      default: begin
        write_state_next = SIDE_START;
      end
    endcase
  end

  always_ff @(posedge write_clk) begin
    if (write_clear) begin
      write_state <= SIDE_START;
      write_out.request <= CROSSING_RESET.request;
      write_out.acknowledge <= CROSSING_RESET.acknowledge;
      write_out.down <= CROSSING_RESET.down;
      write_out.gray <= CROSSING_RESET.gray;
      write_pointer <= '0;
    end else begin
      write_state <= write_state_next;
      write_out.request <= (write_state_next == SIDE_RAISE) ||
          (write_state_next == SIDE_RAISE_AGAIN);
      write_out.acknowledge <= write_respond;
      write_out.down <= (write_state_next != SIDE_RUN);
      if (write_zero) begin
        write_pointer <= '0;
      end else if (write_push) begin
        write_pointer <= write_pointer + 1'b1;
      end
      if (write_respond) begin
        write_out.gray <= '0;
      end else if (write_push) begin
        write_out.gray <= to_gray(write_pointer + 1'b1);
      end
    end
  end

  always_ff @(posedge write_clk) begin
    if (write_push) begin
      storage[write_pointer[INDEX_BITS-1:0]] <= write_data;
    end
  end

  // READ SIDE
  assign read_clear = read_rst || read_flush;

  tmb_sync #(
      .WIDTH($bits(crossing_t)),
      .STAGES(STAGES),
      .RESET_VALUE(CROSSING_RESET)
  ) read_sync (
      .clk(read_clk),
      .rst(read_clear),
      .async_in(write_out),
      .sync_out(write_synced)
  );

  always_ff @(posedge read_clk) begin
    if (read_clear) begin
      write_down_late <= CROSSING_RESET.down;
      write_gray_late <= CROSSING_RESET.gray;
    end else begin
      write_down_late <= write_synced.down;
      write_gray_late <= write_synced.gray;
    end
  end

  assign write_seen = '{
          request: write_synced.request,
          acknowledge: write_synced.acknowledge,
          down: write_synced.down || write_down_late,
          gray: write_gray_late
      };

  assign read_respond = write_seen.request && write_seen.down;
  assign read_open = (read_state == SIDE_RUN) && !write_seen.down && !read_respond &&
      !read_out.acknowledge && !read_clear;
  assign read_empty = (read_out.gray == write_seen.gray);
  assign read_valid = read_open && !read_empty;
  assign read_pop = read_valid && read_ready;
  assign read_data = storage[read_pointer[INDEX_BITS-1:0]];
  assign read_active = read_open;
  assign read_zero = (read_state != SIDE_RUN) || read_respond;

  always_comb begin
    read_state_next = read_state;
    case (read_state)
      SIDE_START: begin
        if (!write_seen.acknowledge) begin
          read_state_next = SIDE_RAISE;
        end
      end
      SIDE_RAISE: begin
        if (write_seen.acknowledge) begin
          read_state_next = SIDE_LOWER;
        end
      end
      SIDE_LOWER: begin
        if (!write_seen.acknowledge) begin
          read_state_next = SIDE_RAISE_AGAIN;
        end
      end
      SIDE_RAISE_AGAIN: begin
        if (write_seen.acknowledge) begin
          read_state_next = SIDE_LOWER_AGAIN;
        end
      end
      SIDE_LOWER_AGAIN: begin
        if (!write_seen.acknowledge) begin
          read_state_next = SIDE_RUN;
        end
      end
      SIDE_RUN: begin
      end
      default: begin
        read_state_next = SIDE_START;
      end
    endcase
  end

  always_ff @(posedge read_clk) begin
    if (read_clear) begin
      read_state <= SIDE_START;
      read_out.request <= CROSSING_RESET.request;
      read_out.acknowledge <= CROSSING_RESET.acknowledge;
      read_out.down <= CROSSING_RESET.down;
      read_out.gray <= CROSSING_RESET.gray;
      read_pointer <= '0;
    end else begin
      read_state <= read_state_next;
      read_out.request <= (read_state_next == SIDE_RAISE) || (read_state_next == SIDE_RAISE_AGAIN);
      read_out.acknowledge <= read_respond;
      read_out.down <= (read_state_next != SIDE_RUN);
      if (read_zero) begin
        read_pointer <= '0;
      end else if (read_pop) begin
        read_pointer <= read_pointer + 1'b1;
      end
      if (read_respond) begin
        read_out.gray <= '0;
      end else if (read_pop) begin
        read_out.gray <= to_gray(read_pointer + 1'b1);
      end
    end
  end

endmodule
