// Framer packet store: a word FIFO whose tail can be committed or rolled back.
module tmb_packet_store
  import tmb_pkg::*;
#(
    parameter port_e PORT = PORT_PARALLEL,
    parameter int DEPTH = 2 * (HEADER_WORDS + MAX_CMD_PAYLOAD),
    localparam int INDEX_BITS = $clog2(DEPTH),
    localparam int COUNT_BITS = $clog2(DEPTH + 1)
) (
    input logic clk,
    input logic rst,
    input logic flush, // port reset: drop every packet that has not started to leave

    // WRITE SIDE
    input  logic     write,
    input  word_t    write_data,
    input  logic     write_last,
    input  verdict_e write_verdict,
    input  logic     commit,         // everything written so far, this cycle's word included
    input  logic     rollback,       // drops every word not yet committed
    output logic     almost_full,    // room for one word at most

    // READ SIDE
    tmb_stream_if.source packet_out
);

  typedef struct packed {
    logic     last;
    verdict_e verdict;
    word_t    data;
  } entry_t;

  entry_t storage[DEPTH];
  logic [INDEX_BITS-1:0] write_index;
  logic [INDEX_BITS-1:0] commit_index;
  logic [INDEX_BITS-1:0] read_index;
  logic [INDEX_BITS-1:0] write_index_next;
  logic [COUNT_BITS-1:0] used_count;  // written and not yet read
  logic [COUNT_BITS-1:0] ready_count;  // committed and not yet read
  logic [COUNT_BITS-1:0] used_less;
  logic [COUNT_BITS-1:0] used_more;
  logic [COUNT_BITS-1:0] ready_less;
  logic [COUNT_BITS-1:0] used_after_write;
  logic [COUNT_BITS-1:0] ready_after_pop;
  logic [COUNT_BITS-1:0] ready_next;
  logic [COUNT_BITS-1:0] stale_count;  // entries from before the last flush still unread
  logic finishing;  // a packet that had started to leave goes on after a flush
  logic dropping;
  logic withdraw;
  logic continuing;
  logic pop;
  logic at_start;
  logic out_valid;
  flit_t out_flit;
  entry_t head;

  function automatic logic [INDEX_BITS-1:0] advance(logic [INDEX_BITS-1:0] index);
    return (index == INDEX_BITS'(DEPTH - 1)) ? '0 : index + 1'b1;
  endfunction

  assign almost_full = (used_count >= COUNT_BITS'(DEPTH - 1));

  // Read mux over the used entries only, because DEPTH is not a power of two
  always_comb begin
    head = '0;
    for (int index = 0; index < DEPTH; index++) begin
      if (read_index == INDEX_BITS'(index)) begin
        head = storage[index];
      end
    end
  end

  // FLUSH
  // A first flit still waiting on the output is withdrawn. A packet whose first flit has been
  // taken goes on to its last flit, and every older entry behind it is then read and dropped.
  assign withdraw   = flush && out_valid && out_flit.first && !packet_out.ready;
  assign continuing = !at_start && !withdraw;
  assign dropping   = (stale_count != '0) && !finishing;

  always_comb begin
    pop = 1'b0;
    if (ready_count != '0) begin
      if (flush) begin
        pop = continuing && (!out_valid || packet_out.ready);
      end else if (dropping) begin
        pop = 1'b1;
      end else begin
        pop = !out_valid || packet_out.ready;
      end
    end
  end

  // POINTERS
  // Every count is formed from the registers alone, and pop and write only select among them,
  // because pop comes late from the read side and write from the framer's checks.
  assign used_less  = used_count - 1'b1;
  assign used_more  = used_count + 1'b1;
  assign ready_less = ready_count - 1'b1;

  always_comb begin
    unique case ({
      write, pop
    })
      2'b10:   used_after_write = used_more;
      2'b01:   used_after_write = used_less;
      default: used_after_write = used_count;
    endcase
  end

  assign ready_after_pop = pop ? ready_less : ready_count;
  assign ready_next = commit ? used_after_write : ready_after_pop;

  always_comb begin
    write_index_next = write_index;
    if (rollback) begin
      write_index_next = commit_index;
    end else if (write) begin
      write_index_next = advance(write_index);
    end
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      write_index  <= '0;
      commit_index <= '0;
      read_index   <= '0;
      used_count   <= '0;
      ready_count  <= '0;
    end else begin
      write_index <= write_index_next;
      if (commit) begin
        commit_index <= write_index_next;
      end
      if (pop) begin
        read_index <= advance(read_index);
      end
      if (rollback) begin
        used_count <= ready_after_pop;
      end else begin
        used_count <= used_after_write;
      end
      ready_count <= ready_next;
    end
  end

  // STORAGE
  always_ff @(posedge clk) begin
    if (write) begin
      storage[write_index] <= '{last: write_last, verdict: write_verdict, data: write_data};
    end
  end

  // READER
  always_ff @(posedge clk) begin
    if (rst) begin
      out_valid <= 1'b0;
      at_start <= 1'b1;
      finishing <= 1'b0;
      stale_count <= '0;
    end else begin
      if (flush) begin
        stale_count <= ready_next;
        finishing   <= continuing && !(pop && head.last);
      end else begin
        if (pop && (stale_count != '0)) begin
          stale_count <= stale_count - 1'b1;
        end
        if (pop && !dropping && head.last) begin
          finishing <= 1'b0;
        end
      end

      if (pop && !dropping) begin
        out_valid <= 1'b1;
        at_start  <= head.last;
      end else if (withdraw) begin
        out_valid <= 1'b0;
        at_start  <= 1'b1;
      end else if (packet_out.ready) begin
        out_valid <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (pop && !dropping) begin
      out_flit <= '{
          first: at_start,
          last: head.last,
          port: PORT,
          epoch: '0,
          verdict: head.verdict,
          data: head.data
      };
    end
  end

  assign packet_out.valid = out_valid;
  assign packet_out.flit  = out_flit;

endmodule
