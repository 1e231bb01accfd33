// Repair chain driver: CRC-checked load and capture of the root's copy of every repair register.
module tmb_chain_driver
  import tmb_pkg::*;
  import tmb_build_pkg::*;
  import tmb_crc_pkg::*;
#(
    parameter int STAGES = NODES,  // chain register stages outside the segments
    localparam int CHAIN_BITS = ARRAYS * REPAIR_BITS,
    localparam int INDEX_BITS = $clog2(ARRAYS),
    localparam int COUNT_BITS = $clog2(CHAIN_BITS + 1)
) (
    input logic clk,
    input logic rst,

    // OPERATION
    input  logic  start,
    input  logic  start_load,
    output logic  idle,
    output logic  done,
    output logic  passed,
    output word_t chain_crc,

    // ROOT COPY
    input  logic                     image_clear,
    input  logic                     image_write,
    input  logic    [INDEX_BITS-1:0] image_write_index,
    input  repair_t                  image_write_value,
    input  logic    [INDEX_BITS-1:0] image_read_index,
    output repair_t                  image_read_value,

    // CHAIN
    output logic chain_shift,
    output logic chain_update,
    output logic chain_capture,
    output logic chain_out,
    input  logic chain_in
);

  typedef enum logic [3:0] {
    CHAIN_IDLE,
    CHAIN_SEND,
    CHAIN_CHECK,
    CHAIN_COMPARE,
    CHAIN_UPDATE,
    CHAIN_CAPTURE,
    CHAIN_VERIFY,
    CHAIN_FINISH,
    CHAIN_COLLECT_CAPTURE,
    CHAIN_COLLECT,
    CHAIN_COLLECTED,
    CHAIN_FAIL
  } chain_state_e;

  function automatic logic [31:0] crc_bit(logic [31:0] crc, logic bit_in);
    return (crc >> 1) ^ (CRC_POLY_REFLECTED & {32{crc[0] ^ bit_in}});
  endfunction

  // Array a sits at bits 44a+43:44a, so the last array's col1 valid bit leaves first and travels
  // furthest down the chain.
  logic [CHAIN_BITS-1:0] image;

  // The last segment shifts STAGES clocks after the root drives a shift, and the return register
  // adds one more before its bit is seen here.
  localparam int RETURN_DELAY = STAGES + 1;

  chain_state_e state;
  logic load_operation;
  logic retried;
  logic [COUNT_BITS-1:0] count;
  logic [31:0] crc_reference;
  logic [31:0] crc_return;
  logic pass_active;
  logic pass_end;
  logic rotate;
  logic issue;
  logic chain_return;
  logic [RETURN_DELAY:0] return_check;  // shift whose returning bit enters the CRC
  logic [RETURN_DELAY:0] return_collect;  // shift whose returning bit enters the root copy
  logic returning;

  assign idle = (state == CHAIN_IDLE);
  assign pass_active = (state == CHAIN_SEND) || (state == CHAIN_CHECK) ||
      (state == CHAIN_VERIFY) || (state == CHAIN_COLLECT);
  assign pass_end = pass_active && (count == COUNT_BITS'(CHAIN_BITS));
  assign issue = pass_active && !pass_end;
  assign rotate = issue && (state != CHAIN_COLLECT);
  assign returning = return_check != '0;
  assign image_read_value = image[image_read_index*REPAIR_BITS+:REPAIR_BITS];

  // ROOT COPY
  // A collect pass shifts the returning bits in at the far end, where the first bit to return
  // belongs.
  always_ff @(posedge clk) begin
    if (rst) begin
      image <= '0;
    end else if (image_clear) begin
      image <= '0;
    end else if (image_write) begin
      image[image_write_index*REPAIR_BITS+:REPAIR_BITS] <= image_write_value;
    end else if (rotate) begin
      image <= {image[CHAIN_BITS-2:0], image[CHAIN_BITS-1]};
    end else if (return_collect[RETURN_DELAY]) begin
      image <= {image[CHAIN_BITS-2:0], chain_return};
    end
  end

  // CHAIN OUTPUTS AND RETURN
  always_ff @(posedge clk) begin
    if (rst) begin
      chain_shift <= 1'b0;
      chain_out <= 1'b0;
      chain_return <= 1'b0;
      return_check <= '0;
      return_collect <= '0;
    end else begin
      chain_shift <= issue;
      chain_out <= rotate ? image[CHAIN_BITS-1] : 1'b0;
      chain_return <= chain_in;
      return_check <= {return_check[RETURN_DELAY-1:0], issue && state != CHAIN_SEND};
      return_collect <= {return_collect[RETURN_DELAY-1:0], issue && state == CHAIN_COLLECT};
    end
  end

  // SEQUENCE
  always_ff @(posedge clk) begin
    if (rst) begin
      state <= CHAIN_IDLE;
      load_operation <= 1'b0;
      retried <= 1'b0;
      count <= '0;
      crc_reference <= CRC_INIT;
      crc_return <= CRC_INIT;
      chain_update <= 1'b0;
      chain_capture <= 1'b0;
      done <= 1'b0;
      passed <= 1'b0;
      chain_crc <= '0;
    end else begin
      chain_update <= 1'b0;
      chain_capture <= 1'b0;
      done <= 1'b0;

      if (pass_active && !pass_end) begin
        count <= count + 1'b1;
      end
      if (state == CHAIN_SEND && !pass_end) begin
        crc_reference <= crc_bit(crc_reference, image[CHAIN_BITS-1]);
      end
      if (return_check[RETURN_DELAY]) begin
        crc_return <= crc_bit(crc_return, chain_return);
      end

      unique case (state)
        CHAIN_IDLE: begin
          if (start) begin
            load_operation <= start_load;
            retried <= 1'b0;
            count <= '0;
            crc_reference <= CRC_INIT;
            crc_return <= CRC_INIT;
            state <= start_load ? CHAIN_SEND : CHAIN_COLLECT_CAPTURE;
          end
        end

        // LOAD PASSES
        CHAIN_SEND: begin
          if (pass_end) begin
            count <= '0;
            state <= CHAIN_CHECK;
          end
        end
        CHAIN_CHECK: begin
          if (pass_end && !returning) begin
            state <= CHAIN_COMPARE;
          end
        end
        CHAIN_COMPARE: begin
          count <= '0;
          crc_return <= CRC_INIT;
          if (crc_return == crc_reference) begin
            chain_update <= 1'b1;
            state <= CHAIN_UPDATE;
          end else if (!retried) begin
            retried <= 1'b1;
            crc_reference <= CRC_INIT;
            state <= CHAIN_SEND;
          end else begin
            state <= CHAIN_FAIL;
          end
        end
        CHAIN_UPDATE: begin
          chain_capture <= 1'b1;
          state <= CHAIN_CAPTURE;
        end
        CHAIN_CAPTURE: begin
          state <= CHAIN_VERIFY;
        end

        // CAPTURE CHECK
        CHAIN_VERIFY: begin
          if (pass_end && !returning) begin
            state <= CHAIN_FINISH;
          end
        end
        CHAIN_FINISH: begin
          if (crc_return == crc_reference) begin
            done <= 1'b1;
            passed <= 1'b1;
            chain_crc <= ~crc_reference;
            state <= CHAIN_IDLE;
          end else if (!retried) begin
            retried <= 1'b1;
            count <= '0;
            crc_return <= CRC_INIT;
            if (load_operation) begin
              crc_reference <= CRC_INIT;
              state <= CHAIN_SEND;
            end else begin
              state <= CHAIN_COLLECT_CAPTURE;
            end
          end else begin
            done <= 1'b1;
            passed <= 1'b0;
            chain_crc <= ~crc_reference;
            state <= CHAIN_IDLE;
          end
        end

        // COLLECT PASS
        CHAIN_COLLECT_CAPTURE: begin
          chain_capture <= 1'b1;
          count <= '0;
          crc_return <= CRC_INIT;
          state <= CHAIN_COLLECT;
        end
        CHAIN_COLLECT: begin
          if (pass_end && !returning) begin
            state <= CHAIN_COLLECTED;
          end
        end
        CHAIN_FAIL: begin
          done <= 1'b1;
          passed <= 1'b0;
          chain_crc <= ~crc_reference;
          state <= CHAIN_IDLE;
        end
        default: begin
          crc_reference <= crc_return;
          crc_return <= CRC_INIT;
          count <= '0;
          chain_capture <= 1'b1;
          state <= CHAIN_CAPTURE;
        end
      endcase
    end
  end

endmodule
