// Serial engine for the fuse macro: one read or program transaction per request.
module tmb_fuse_port
  import tmb_pkg::*;
#(
    localparam int CODE_BITS = 39,
    localparam int FUSE_ADDR_BITS = 6,
    localparam int HEADER_BITS = 2 + FUSE_ADDR_BITS,
    localparam int COUNT_BITS = 6,
    localparam int BUSY_LIMIT_BITS = 16
) (
    input logic clk,
    input logic rst,

    // REQUEST AND RESULT
    input  logic                      request,
    input  logic                      request_program,
    input  logic [FUSE_ADDR_BITS-1:0] request_address,
    input  logic [     CODE_BITS-1:0] request_code,
    output logic                      idle,
    output logic                      done,
    output logic                      timed_out,
    output logic [     CODE_BITS-1:0] read_code,

    // FUSE MACRO
    output logic fuse_clk,
    output logic fuse_select,
    output logic fuse_data_out,
    input  logic fuse_data_in,
    input  logic fuse_busy
);

  localparam logic [1:0] OPERATION_READ = 2'd1;
  localparam logic [1:0] OPERATION_PROGRAM = 2'd2;
  localparam logic [1:0] PHASE_LAST = 2'd3;

  typedef enum logic [2:0] {
    FUSE_IDLE,
    FUSE_START,
    FUSE_HEADER,
    FUSE_READ,
    FUSE_WRITE,
    FUSE_BUSY,
    FUSE_GAP
  } fuse_state_e;

  // FUSE CLOCK
  // fuse_clk is bit 1 of a free-running phase count. Outputs change and inputs are sampled in the
  // clock where the phase wraps, so both sit two clocks away from the macro's rising edge.
  logic [1:0] phase;
  logic step;

  always_ff @(posedge clk) begin
    if (rst) begin
      phase <= '0;
    end else begin
      phase <= phase + 1'b1;
    end
  end

  assign fuse_clk = phase[1];
  assign step = (phase == PHASE_LAST);

  // TRANSACTION
  fuse_state_e state;
  logic program_request;
  logic [HEADER_BITS-1:0] header;
  logic [CODE_BITS-1:0] write_code;
  logic [COUNT_BITS-1:0] count;
  logic [BUSY_LIMIT_BITS-1:0] busy_count;

  assign idle = (state == FUSE_IDLE);

  always_ff @(posedge clk) begin
    if (rst) begin
      state <= FUSE_IDLE;
      program_request <= 1'b0;
      header <= '0;
      write_code <= '0;
      count <= '0;
      busy_count <= '0;
      read_code <= '0;
      done <= 1'b0;
      timed_out <= 1'b0;
      fuse_select <= 1'b0;
      fuse_data_out <= 1'b0;
    end else begin
      done <= 1'b0;
      unique case (state)
        FUSE_IDLE: begin
          if (request) begin
            program_request <= request_program;
            header <= {request_address, request_program ? OPERATION_PROGRAM : OPERATION_READ};
            write_code <= request_code;
            timed_out <= 1'b0;
            busy_count <= '0;
            state <= FUSE_START;
          end
        end

        // A program cut off by a core reset leaves the macro busy, so every transaction waits for
        // fuse_busy to fall and gives up after the same limit as a program
        FUSE_START: begin
          if (step) begin
            if (!fuse_busy) begin
              fuse_select <= 1'b1;
              fuse_data_out <= header[0];
              count <= COUNT_BITS'(1);
              state <= FUSE_HEADER;
            end else begin
              busy_count <= busy_count + 1'b1;
              if (&busy_count) begin
                timed_out <= 1'b1;
                state <= FUSE_GAP;
              end
            end
          end
        end
        FUSE_HEADER: begin
          if (step) begin
            if (count < COUNT_BITS'(HEADER_BITS)) begin
              fuse_data_out <= header[count[2:0]];
              count <= count + 1'b1;
            end else if (program_request) begin
              fuse_data_out <= write_code[0];
              count <= COUNT_BITS'(1);
              state <= FUSE_WRITE;
            end else begin
              fuse_data_out <= 1'b0;
              count <= '0;
              state <= FUSE_READ;
            end
          end
        end
        FUSE_READ: begin
          if (step) begin
            read_code <= {fuse_data_in, read_code[CODE_BITS-1:1]};
            count <= count + 1'b1;
            if (count == COUNT_BITS'(CODE_BITS - 1)) begin
              fuse_select <= 1'b0;
              state <= FUSE_GAP;
            end
          end
        end
        FUSE_WRITE: begin
          if (step) begin
            if (count < COUNT_BITS'(CODE_BITS)) begin
              fuse_data_out <= write_code[count];
              count <= count + 1'b1;
            end else begin
              fuse_data_out <= 1'b0;
              busy_count <= '0;
              state <= FUSE_BUSY;
            end
          end
        end
        FUSE_BUSY: begin
          if (step) begin
            busy_count <= busy_count + 1'b1;
            if (!fuse_busy || (&busy_count)) begin
              timed_out <= fuse_busy;
              fuse_select <= 1'b0;
              state <= FUSE_GAP;
            end
          end
        end
        default: begin
          if (step) begin
            done  <= 1'b1;
            state <= FUSE_IDLE;
          end
        end
      endcase
    end
  end

endmodule
