module tmb_fuse_model #(
    parameter int PROGRAM_CLOCKS = 12  // fuse_clk rising edges with busy high per program
) (
    input  logic fuse_clk,
    input  logic fuse_select,
    input  logic fuse_data_out,
    output logic fuse_data_in,
    output logic fuse_busy
);

  localparam int WORDS = 64;
  localparam int CODE_BITS = 39;
  localparam int HEADER_BITS = 8;

  logic [CODE_BITS-1:0] fuse_words[WORDS];
  logic [HEADER_BITS-1:0] header;
  logic [CODE_BITS-1:0] program_code;
  int edge_count;
  int busy_left;
  int program_clocks;
  int reads;
  int programs;
  int protocol_errors;
  int cuts;  // programs whose select fell before busy did
  logic cut_open;

  // HOOKS
  function automatic void clear();
    for (int w = 0; w < WORDS; w++) begin
      fuse_words[w] = '0;
    end
  endfunction

  // Writes a word directly, as an already programmed part would hold it
  function automatic void preload(int word, logic [CODE_BITS-1:0] value);
    fuse_words[word] = value;
  endfunction

  // Flips one stored bit in either direction, the damage a programmed part can show at boot
  function automatic void flip_bit(int word, int bit_index);
    fuse_words[word][bit_index] = ~fuse_words[word][bit_index];
  endfunction

  function automatic logic [CODE_BITS-1:0] peek(int word);
    return fuse_words[word];
  endfunction

  // Busy time of the programs that start after the call, for a test that needs a slow macro
  function automatic void set_program_clocks(int clocks);
    program_clocks = clocks;
  endfunction

  // STARTUP
  initial begin
    string image_file;
    int flip_word;
    int flip_index;
    clear();
    fuse_data_in = 1'b0;
    fuse_busy = 1'b0;
    edge_count = 0;
    busy_left = 0;
    program_clocks = PROGRAM_CLOCKS;
    reads = 0;
    programs = 0;
    protocol_errors = 0;
    cuts = 0;
    cut_open = 1'b0;
    if ($value$plusargs("fuse_image=%s", image_file)) begin
      $readmemh(image_file, fuse_words);
    end
    if ($value$plusargs(
            "fuse_flip_word=%d", flip_word
        ) && $value$plusargs(
            "fuse_flip_bit=%d", flip_index
        )) begin
      flip_bit(flip_word, flip_index);
    end
  end

  // SERIAL PROTOCOL
  // Select may fall while a program is busy, as a core reset does, but no transaction may begin
  // until busy has fallen
  always @(posedge fuse_clk) begin
    if (busy_left > 0) begin
      busy_left <= busy_left - 1;
      if (busy_left == 1) begin
        fuse_busy <= 1'b0;
      end
      if (!fuse_select && !cut_open) begin
        cuts <= cuts + 1;
        cut_open <= 1'b1;
        $display("fuse model: select fell while programming");
      end else if (fuse_select && cut_open) begin
        protocol_errors <= protocol_errors + 1;
        $display("fuse model: transaction began while programming");
      end
    end else if (!fuse_select) begin
      cut_open <= 1'b0;
      edge_count <= 0;
      fuse_data_in <= 1'b0;
    end else begin
      cut_open   <= 1'b0;
      edge_count <= edge_count + 1;
      if (edge_count < HEADER_BITS) begin
        header[edge_count] <= fuse_data_out;
        if (edge_count == 2 && !(header[1:0] inside {2'd1, 2'd2})) begin
          protocol_errors <= protocol_errors + 1;
          $display("fuse model: unknown operation");
        end
      end else if (edge_count < HEADER_BITS + CODE_BITS) begin
        if (header[1:0] == 2'd1) begin
          fuse_data_in <= fuse_words[header[7:2]][edge_count-HEADER_BITS];
          if (edge_count == HEADER_BITS) begin
            reads <= reads + 1;
          end
        end else if (header[1:0] == 2'd2) begin
          program_code[edge_count-HEADER_BITS] = fuse_data_out;
          if (edge_count == HEADER_BITS + CODE_BITS - 1) begin
            // Programming only blows fuses, so a stored one never returns to zero
            fuse_words[header[7:2]] <= fuse_words[header[7:2]] | program_code;
            programs <= programs + 1;
            fuse_busy <= 1'b1;
            busy_left <= program_clocks;
          end
        end
      end else begin
        fuse_data_in <= 1'b0;
      end
    end
  end

endmodule
