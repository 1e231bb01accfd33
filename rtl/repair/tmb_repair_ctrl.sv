// Repair and fuse controller: boot, fuse program, verify and read, and root requests on the chain.
module tmb_repair_ctrl
  import tmb_pkg::*;
  import tmb_build_pkg::*;
#(
    parameter int CHAIN_STAGES = NODES,  // register stages of the chain outside its segments
    localparam int CODE_BITS = 39,
    localparam int FUSE_ADDR_BITS = 6,
    localparam int SIGNATURE_WORDS = 32,
    localparam int MAX_ENTRIES = (SIGNATURE_WORDS - 1) / 2,
    localparam int WORD_INDEX_BITS = 6,
    localparam int INDEX_BITS = $clog2(ARRAYS)
) (
    input logic clk,
    input logic rst,

    // ROOT REQUESTS
    input  logic                       request,
    input  logic  [   OPCODE_BITS-1:0] request_opcode,
    input  logic  [FUSE_ADDR_BITS-1:0] request_address,
    output logic                       ready,
    output logic                       response,
    output logic  [   STATUS_BITS-1:0] response_status,
    output word_t [               1:0] response_data,

    // BOOT
    output logic boot_done,
    output logic boot_error,

    // REPAIR CHAIN
    output logic chain_shift,
    output logic chain_update,
    output logic chain_capture,
    output logic chain_out,
    input  logic chain_in,

    // FUSE MACRO
    output logic fuse_clk,
    output logic fuse_select,
    output logic fuse_data_out,
    input  logic fuse_data_in,
    input  logic fuse_busy
);

  localparam int SIGNATURE_INDEX_BITS = $clog2(SIGNATURE_WORDS);
  localparam int ENTRY_COUNT_BITS = SIGNATURE_INDEX_BITS;
  localparam logic [7:0] SIGNATURE_MARK = 8'hA5;
  localparam int CORRECTION_COUNT_BITS = 8;

  // SIGNATURE WORDS
  // Word 0 is the header, and each repaired array takes a rows word and a columns word after it
  typedef struct packed {
    logic [7:0]  mark;
    logic [15:0] reserved;
    logic [7:0]  entries;
  } signature_header_t;

  typedef struct packed {
    logic [5:0] array;
    spare_row_t row1;
    spare_row_t row0;
  } signature_rows_t;

  // Word 0 of the FUSE_PROGRAM, FUSE_VERIFY and FUSE_BOOT responses
  typedef struct packed {
    logic [7:0]                       reserved_high;
    logic [CORRECTION_COUNT_BITS-1:0] copy_b_words;
    logic [CORRECTION_COUNT_BITS-1:0] corrected_bits;
    logic [1:0]                       reserved_low;
    logic [WORD_INDEX_BITS-1:0]       signature_length;
  } fuse_result_word_t;

  localparam logic [SIGNATURE_INDEX_BITS-1:0] ENTRY_ROWS_WORD = 1;
  localparam logic [SIGNATURE_INDEX_BITS-1:0] ENTRY_COLUMNS_WORD = 2;

  function automatic logic [SIGNATURE_INDEX_BITS-1:0] entry_base(
      logic [ENTRY_COUNT_BITS-1:0] entry);
    return SIGNATURE_INDEX_BITS'({entry, 1'b0});
  endfunction

  typedef enum logic [4:0] {
    REPAIR_BOOT,
    REPAIR_READ_A,
    REPAIR_WAIT_A,
    REPAIR_READ_B,
    REPAIR_WAIT_B,
    REPAIR_STORE,
    REPAIR_EXPAND,
    REPAIR_LOAD,
    REPAIR_WAIT_LOAD,
    REPAIR_BOOT_END,
    REPAIR_IDLE,
    REPAIR_CAPTURE,
    REPAIR_WAIT_CAPTURE,
    REPAIR_COMPRESS,
    REPAIR_HEADER,
    REPAIR_PROGRAM,
    REPAIR_WAIT_PROGRAM,
    REPAIR_VERIFY,
    REPAIR_WAIT_VERIFY,
    REPAIR_FUSE_READ,
    REPAIR_WAIT_READ,
    REPAIR_RESPOND
  } repair_state_e;

  // FUSE PORT
  logic fuse_request;
  logic fuse_program;
  logic [FUSE_ADDR_BITS-1:0] fuse_address;
  logic [CODE_BITS-1:0] fuse_write_code;
  logic fuse_idle;
  logic fuse_done;
  logic fuse_timed_out;
  logic [CODE_BITS-1:0] fuse_read_code;

  tmb_fuse_port fuse_port (
      .clk            (clk),
      .rst            (rst),
      .request        (fuse_request),
      .request_program(fuse_program),
      .request_address(fuse_address),
      .request_code   (fuse_write_code),
      .idle           (fuse_idle),
      .done           (fuse_done),
      .timed_out      (fuse_timed_out),
      .read_code      (fuse_read_code),
      .fuse_clk       (fuse_clk),
      .fuse_select    (fuse_select),
      .fuse_data_out  (fuse_data_out),
      .fuse_data_in   (fuse_data_in),
      .fuse_busy      (fuse_busy)
  );

  // CHAIN DRIVER
  logic chain_start;
  logic chain_start_load;
  logic chain_idle;
  logic chain_done;
  logic chain_passed;
  word_t chain_crc;
  logic image_clear;
  logic image_write;
  logic [INDEX_BITS-1:0] image_write_index;
  repair_t image_write_value;
  logic [INDEX_BITS-1:0] image_read_index;
  repair_t image_read_value;

  tmb_chain_driver #(
      .STAGES(CHAIN_STAGES)
  ) chain_driver (
      .clk              (clk),
      .rst              (rst),
      .start            (chain_start),
      .start_load       (chain_start_load),
      .idle             (chain_idle),
      .done             (chain_done),
      .passed           (chain_passed),
      .chain_crc        (chain_crc),
      .image_clear      (image_clear),
      .image_write      (image_write),
      .image_write_index(image_write_index),
      .image_write_value(image_write_value),
      .image_read_index (image_read_index),
      .image_read_value (image_read_value),
      .chain_shift      (chain_shift),
      .chain_update     (chain_update),
      .chain_capture    (chain_capture),
      .chain_out        (chain_out),
      .chain_in         (chain_in)
  );

  // SIGNATURE CODING
  word_t [SIGNATURE_WORDS-1:0] signature;
  logic [WORD_INDEX_BITS-1:0] word_index;
  logic [CODE_BITS-1:0] encoded_word;
  word_t decoded_word;
  logic decode_corrected;
  logic decode_uncorrectable;

  tmb_secded_encode encode (
      .data(signature[word_index[SIGNATURE_INDEX_BITS-1:0]]),
      .code(encoded_word)
  );

  tmb_secded_decode decode (
      .code         (fuse_read_code),
      .data         (decoded_word),
      .corrected    (decode_corrected),
      .uncorrectable(decode_uncorrectable)
  );

  // SEQUENCER
  repair_state_e state;
  logic [OPCODE_BITS-1:0] operation;
  logic [FUSE_ADDR_BITS-1:0] read_address;
  logic copy_b;
  logic [WORD_INDEX_BITS-1:0] signature_length;
  logic [WORD_INDEX_BITS-1:0] header_length;
  logic header_valid;
  logic [ENTRY_COUNT_BITS-1:0] entry_count;
  logic [ENTRY_COUNT_BITS-1:0] entry_index;
  logic entry_fetched;
  logic [INDEX_BITS:0] array_index;
  logic entry_overflow;
  logic [CORRECTION_COUNT_BITS-1:0] corrected_bits;
  logic [CORRECTION_COUNT_BITS-1:0] copy_b_words;
  logic [STATUS_BITS-1:0] failure;
  signature_rows_t entry_word;
  repair_cols_word_t entry_columns;
  logic entry_repaired;
  logic store_word;

  assign ready = (state == REPAIR_IDLE);
  assign store_word = fuse_done && !fuse_timed_out && !decode_uncorrectable &&
      ((state == REPAIR_WAIT_A) || (state == REPAIR_WAIT_B));

  // Header of the word just stored, checked in the following clock
  signature_header_t stored_header;

  assign stored_header = signature_header_t'(signature[0]);

  always_comb begin
    header_valid  = 1'b0;
    header_length = WORD_INDEX_BITS'(1);
    if (signature[0] == '0) begin
      header_valid = 1'b1;
    end else if (stored_header.mark == SIGNATURE_MARK && stored_header.reserved == '0 &&
                 stored_header.entries <= 8'(MAX_ENTRIES)) begin
      header_valid  = 1'b1;
      header_length = WORD_INDEX_BITS'(1) + {stored_header.entries[ENTRY_COUNT_BITS-1:0], 1'b0};
    end
  end

  // Fuse requests
  always_comb begin
    fuse_request = 1'b0;
    fuse_program = 1'b0;
    fuse_address = {copy_b, word_index[SIGNATURE_INDEX_BITS-1:0]};
    fuse_write_code = encoded_word;
    unique case (state)
      REPAIR_READ_A, REPAIR_VERIFY: fuse_request = fuse_idle;
      REPAIR_READ_B: begin
        fuse_request = fuse_idle;
        fuse_address = {1'b1, word_index[SIGNATURE_INDEX_BITS-1:0]};
      end
      REPAIR_PROGRAM: begin
        fuse_request = fuse_idle;
        fuse_program = 1'b1;
      end
      REPAIR_FUSE_READ: begin
        fuse_request = fuse_idle;
        fuse_address = read_address;
      end
      default: fuse_request = 1'b0;
    endcase
  end

  // Chain requests and the root copy
  assign chain_start = chain_idle && ((state == REPAIR_LOAD) || (state == REPAIR_CAPTURE));
  assign chain_start_load = (state == REPAIR_LOAD);
  assign image_clear = (state == REPAIR_BOOT);

  // The entry's two words are registered a clock before their write, which keeps the signature
  // mux off the image's write decode
  always_ff @(posedge clk) begin
    entry_word <= signature[entry_base(entry_index)+ENTRY_ROWS_WORD];
    entry_columns <= signature[entry_base(entry_index)+ENTRY_COLUMNS_WORD];
  end

  assign image_write = (state == REPAIR_EXPAND) && entry_fetched && (entry_index < entry_count) &&
      ({1'b0, entry_word.array} < 7'(ARRAYS)) && (entry_columns.reserved == '0);
  assign image_write_index = INDEX_BITS'(entry_word.array);
  assign image_write_value = '{
          col1: entry_columns.col1,
          col0: entry_columns.col0,
          row1: entry_word.row1,
          row0: entry_word.row0
      };
  assign image_read_index = array_index[INDEX_BITS-1:0];

  // Signature words written by the compression
  signature_rows_t   compressed_rows;
  repair_cols_word_t compressed_cols;
  signature_header_t compressed_header;

  assign compressed_rows = '{
          array: 6'(array_index[INDEX_BITS-1:0]),
          row1: image_read_value.row1,
          row0: image_read_value.row0
      };
  assign compressed_cols = '{
          reserved: '0,
          col1: image_read_value.col1,
          col0: image_read_value.col0
      };
  assign compressed_header = '{mark: SIGNATURE_MARK, reserved: '0, entries: 8'(entry_count)};
  assign entry_repaired = image_read_value.col1.valid || image_read_value.col0.valid ||
      image_read_value.row1.valid || image_read_value.row0.valid;

  always_ff @(posedge clk) begin
    if (rst) begin
      state <= REPAIR_BOOT;
      operation <= OP_FUSE_BOOT;
      read_address <= '0;
      copy_b <= 1'b0;
      word_index <= '0;
      signature_length <= WORD_INDEX_BITS'(1);
      entry_count <= '0;
      entry_index <= '0;
      entry_fetched <= 1'b0;
      array_index <= '0;
      entry_overflow <= 1'b0;
      corrected_bits <= '0;
      copy_b_words <= '0;
      failure <= ST_OK;
      signature <= '0;
      boot_done <= 1'b0;
      boot_error <= 1'b0;
      response <= 1'b0;
      response_status <= ST_OK;
      response_data <= '0;
    end else begin
      response <= 1'b0;

      if (store_word) begin
        signature[word_index[SIGNATURE_INDEX_BITS-1:0]] <= decoded_word;
      end

      unique case (state)
        // BOOT
        REPAIR_BOOT: begin
          copy_b <= 1'b0;
          word_index <= '0;
          signature_length <= WORD_INDEX_BITS'(1);
          entry_count <= '0;
          entry_index <= '0;
          corrected_bits <= '0;
          copy_b_words <= '0;
          failure <= ST_OK;
          state <= REPAIR_READ_A;
        end
        REPAIR_READ_A, REPAIR_READ_B: begin
          if (fuse_idle) begin
            state <= (state == REPAIR_READ_A) ? REPAIR_WAIT_A : REPAIR_WAIT_B;
          end
        end
        REPAIR_WAIT_A, REPAIR_WAIT_B: begin
          if (fuse_done) begin
            if (fuse_timed_out) begin
              failure <= ST_FUSE_ERROR;
              state   <= REPAIR_BOOT_END;
            end else if (!decode_uncorrectable) begin
              corrected_bits <= corrected_bits + CORRECTION_COUNT_BITS'(decode_corrected);
              copy_b_words <= copy_b_words + CORRECTION_COUNT_BITS'(state == REPAIR_WAIT_B);
              state <= REPAIR_STORE;
            end else if (state == REPAIR_WAIT_A) begin
              state <= REPAIR_READ_B;
            end else begin
              failure <= ST_FUSE_ERROR;
              state   <= REPAIR_BOOT_END;
            end
          end
        end
        REPAIR_STORE: begin
          if (word_index == '0) begin
            signature_length <= header_length;
            entry_count <= ENTRY_COUNT_BITS'((header_length - 1'b1) >> 1);
          end
          if (word_index == '0 && !header_valid) begin
            failure <= ST_FUSE_ERROR;
            state   <= REPAIR_BOOT_END;
          end else if (word_index + 1'b1 == ((word_index == '0) ? header_length : signature_length))
          begin
            state <= REPAIR_EXPAND;
          end else begin
            word_index <= word_index + 1'b1;
            state <= REPAIR_READ_A;
          end
        end
        REPAIR_EXPAND: begin
          if (entry_index == entry_count) begin
            state <= REPAIR_LOAD;
          end else if (!entry_fetched) begin
            entry_fetched <= 1'b1;
          end else if (!image_write) begin
            entry_fetched <= 1'b0;
            failure <= ST_FUSE_ERROR;
            state <= REPAIR_BOOT_END;
          end else begin
            entry_fetched <= 1'b0;
            entry_index   <= entry_index + 1'b1;
          end
        end
        REPAIR_LOAD, REPAIR_CAPTURE: begin
          if (chain_idle) begin
            state <= (state == REPAIR_LOAD) ? REPAIR_WAIT_LOAD : REPAIR_WAIT_CAPTURE;
          end
        end
        REPAIR_WAIT_LOAD: begin
          if (chain_done) begin
            if (!chain_passed) begin
              failure <= ST_CHAIN_ERROR;
            end
            state <= (operation == OP_CHAIN_LOAD) ? REPAIR_RESPOND : REPAIR_BOOT_END;
          end
        end
        REPAIR_BOOT_END: begin
          boot_done <= 1'b1;
          boot_error <= (failure != ST_OK);
          state <= boot_done ? REPAIR_RESPOND : REPAIR_IDLE;
        end

        // ROOT REQUESTS
        REPAIR_IDLE: begin
          if (request) begin
            operation <= request_opcode;
            read_address <= request_address;
            failure <= ST_OK;
            corrected_bits <= '0;
            copy_b_words <= '0;
            copy_b <= 1'b0;
            word_index <= '0;
            unique case (request_opcode)
              OP_CHAIN_LOAD: state <= REPAIR_LOAD;
              OP_CHAIN_CAPTURE, OP_FUSE_PROGRAM, OP_FUSE_VERIFY: state <= REPAIR_CAPTURE;
              OP_FUSE_BOOT: state <= REPAIR_BOOT;
              OP_FUSE_READ: state <= REPAIR_FUSE_READ;
              default: begin
                failure <= ST_NOT_SUPPORTED;
                state   <= REPAIR_RESPOND;
              end
            endcase
          end
        end
        REPAIR_WAIT_CAPTURE: begin
          if (chain_done) begin
            array_index <= '0;
            entry_count <= '0;
            entry_overflow <= 1'b0;
            if (!chain_passed) begin
              failure <= ST_CHAIN_ERROR;
              state   <= REPAIR_RESPOND;
            end else begin
              state <= (operation == OP_CHAIN_CAPTURE) ? REPAIR_RESPOND : REPAIR_COMPRESS;
            end
          end
        end

        // COMPRESSION
        REPAIR_COMPRESS: begin
          if (entry_repaired) begin
            if (entry_count == ENTRY_COUNT_BITS'(MAX_ENTRIES)) begin
              entry_overflow <= 1'b1;
            end else begin
              signature[entry_base(entry_count)+ENTRY_ROWS_WORD] <= compressed_rows;
              signature[entry_base(entry_count)+ENTRY_COLUMNS_WORD] <= compressed_cols;
              entry_count <= entry_count + 1'b1;
            end
          end
          array_index <= array_index + 1'b1;
          if (array_index == (INDEX_BITS + 1)'(ARRAYS - 1)) begin
            state <= REPAIR_HEADER;
          end
        end
        REPAIR_HEADER: begin
          signature[0] <= compressed_header;
          signature_length <= WORD_INDEX_BITS'(1) + {entry_count, 1'b0};
          if (entry_overflow) begin
            failure <= ST_FUSE_ERROR;
            state   <= REPAIR_RESPOND;
          end else begin
            state <= (operation == OP_FUSE_PROGRAM) ? REPAIR_PROGRAM : REPAIR_VERIFY;
          end
        end

        // PROGRAM AND VERIFY
        REPAIR_PROGRAM, REPAIR_VERIFY: begin
          if (fuse_idle) begin
            state <= (state == REPAIR_PROGRAM) ? REPAIR_WAIT_PROGRAM : REPAIR_WAIT_VERIFY;
          end
        end
        REPAIR_WAIT_PROGRAM: begin
          if (fuse_done) begin
            if (fuse_timed_out) begin
              failure <= ST_FUSE_ERROR;
              state   <= REPAIR_RESPOND;
            end else if (word_index + 1'b1 != signature_length) begin
              word_index <= word_index + 1'b1;
              state <= REPAIR_PROGRAM;
            end else begin
              word_index <= '0;
              copy_b <= !copy_b;
              state <= copy_b ? REPAIR_VERIFY : REPAIR_PROGRAM;
            end
          end
        end
        REPAIR_WAIT_VERIFY: begin
          if (fuse_done) begin
            if (fuse_timed_out || (fuse_read_code != encoded_word)) begin
              failure <= ST_FUSE_ERROR;
              state   <= REPAIR_RESPOND;
            end else if (word_index + 1'b1 != signature_length) begin
              word_index <= word_index + 1'b1;
              state <= REPAIR_VERIFY;
            end else begin
              word_index <= '0;
              copy_b <= !copy_b;
              state <= copy_b ? REPAIR_RESPOND : REPAIR_VERIFY;
            end
          end
        end

        // FUSE READ
        REPAIR_FUSE_READ: begin
          if (fuse_idle) begin
            state <= REPAIR_WAIT_READ;
          end
        end
        REPAIR_WAIT_READ: begin
          if (fuse_done) begin
            if (fuse_timed_out) begin
              failure <= ST_FUSE_ERROR;
            end
            state <= REPAIR_RESPOND;
          end
        end

        // RESPONSE
        default: begin
          response <= 1'b1;
          response_status <= failure;
          response_data <= '0;
          unique case (operation)
            OP_CHAIN_LOAD, OP_CHAIN_CAPTURE: response_data[0] <= chain_crc;
            OP_FUSE_READ: begin
              response_data[0] <= fuse_read_code[WORD_BITS-1:0];
              response_data[1] <= WORD_BITS'(fuse_read_code[CODE_BITS-1:WORD_BITS]);
            end
            default: begin
              response_data[0] <= fuse_result_word_t'{
                  reserved_high: '0,
                  copy_b_words: copy_b_words,
                  corrected_bits: corrected_bits,
                  reserved_low: '0,
                  signature_length: signature_length
              };
            end
          endcase
          state <= REPAIR_IDLE;
        end
      endcase
    end
  end

endmodule
