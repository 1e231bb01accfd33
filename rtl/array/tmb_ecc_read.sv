// Decoder, decode register and syndrome events of an ECC array's reads.
module tmb_ecc_read
  import tmb_pkg::*;
#(
    parameter  int ADDR_BITS  = 6,
    parameter  int WIDTH      = 72,
    parameter  int LATENCY    = 1,
    localparam int CODE_WORDS = WIDTH / ECC_CODE_BITS,
    localparam int DATA_BITS  = CODE_WORDS * ECC_DATA_BITS
) (
    input logic clk,
    input logic rst,

    // READS AT THE RAM
    input logic functional_read,  // a functional read enables the RAM
    input logic [ADDR_BITS-1:0] functional_row,
    input logic repair_change,  // the repair register is written in this clock
    input logic events_enable,  // a functional read presented now may give an event

    // READ DATA AFTER THE STEERING
    input logic [    WIDTH-1:0] read_data,
    input logic                 spare,      // a spare row served the read
    input logic                 test_read,  // the data of an ECC-view test read
    input logic [ADDR_BITS-1:0] test_row,

    // DECODE REGISTER
    output logic             [     DATA_BITS-1:0] data,
    output ecc_code_status_t [MAX_CODE_WORDS-1:0] status,

    // SYNDROME EVENT
    output logic       event_valid,
    output ecc_event_t event_data
);

  typedef logic [ADDR_BITS-1:0] addr_t;

  if (WIDTH != CODE_WORDS * ECC_CODE_BITS || CODE_WORDS < 1 || CODE_WORDS > MAX_CODE_WORDS)
  begin : g_bad_width
    $error("tmb_ecc_read: WIDTH must be 72 or 144");
  end

  // FUNCTIONAL READS IN FLIGHT
  // Functional reads keep their latency through a core reset, so these stages follow the RAM
  // enable without a reset, like the output stage of the wrapper.
  logic  [LATENCY:0] functional_stage;
  addr_t             functional_stage_row     [LATENCY+1];
  logic  [LATENCY:0] functional_stage_enabled;

  assign functional_stage[0]         = functional_read;
  assign functional_stage_row[0]     = functional_row;
  assign functional_stage_enabled[0] = events_enable;

  for (genvar k = 1; k <= LATENCY; k++) begin : g_stage
    always_ff @(posedge clk) begin
      functional_stage[k] <= functional_stage[k-1];
      if (functional_stage[k-1]) begin
        functional_stage_row[k] <= functional_stage_row[k-1];
        functional_stage_enabled[k] <= functional_stage_enabled[k-1];
      end
    end
  end

  // DECODE
  logic             [ DATA_BITS-1:0] decoded_data;
  ecc_code_status_t [CODE_WORDS-1:0] decoded_status;

  for (genvar k = 0; k < CODE_WORDS; k++) begin : g_code_word
    tmb_ecc_decode decoder (
        .code  (read_data[k*ECC_CODE_BITS+:ECC_CODE_BITS]),
        .data  (decoded_data[k*ECC_DATA_BITS+:ECC_DATA_BITS]),
        .status(decoded_status[k])
    );
  end

  // DECODE REGISTER
  // Loads only when a read's data arrives, so the functional outputs hold like a RAM's own.
  logic                              load;
  logic                              fresh;
  logic                              fresh_functional;
  logic                              fresh_enabled;  // presented after boot, outside reset
  logic                              decode_spare;
  addr_t                             decode_row;
  ecc_code_status_t [CODE_WORDS-1:0] decode_status;

  assign load = functional_stage[LATENCY] || test_read;

  always_ff @(posedge clk) begin
    if (load) begin
      data             <= decoded_data;
      decode_status    <= decoded_status;
      decode_spare     <= spare;
      decode_row       <= functional_stage[LATENCY] ? functional_stage_row[LATENCY] : test_row;
      fresh_functional <= functional_stage[LATENCY];
      fresh_enabled    <= !functional_stage[LATENCY] || functional_stage_enabled[LATENCY];
    end
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      fresh <= 1'b0;
    end else begin
      fresh <= load;
    end
  end

  always_comb begin
    status = '0;
    for (int k = 0; k < CODE_WORDS; k++) begin
      status[k] = decode_status[k];
    end
  end

  // REPAIR CHANGES
  // A functional read's event is dropped when the repair register is written in any clock from
  // its presentation to the clock its data leaves the decode register. A core reset clears the
  // register, so its clocks count as changes too.
  logic [LATENCY:0] recent_change;  // bit k: a change k + 1 clocks ago
  logic             changed;

  always_ff @(posedge clk) begin
    if (rst) begin
      recent_change <= '1;
    end else begin
      recent_change <= {recent_change[LATENCY-1:0], repair_change};
    end
  end

  assign changed = repair_change || (|recent_change);

  // SYNDROME EVENT
  logic syndrome_seen;

  always_comb begin
    syndrome_seen = 1'b0;
    for (int k = 0; k < CODE_WORDS; k++) begin
      syndrome_seen = syndrome_seen || decode_status[k].syndrome != '0;
    end
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      event_valid <= 1'b0;
    end else begin
      event_valid <= fresh && syndrome_seen && fresh_enabled && !(fresh_functional && changed);
    end
  end

  always_ff @(posedge clk) begin
    if (fresh) begin
      event_data <= '{
          row: ROW_BITS'(decode_row),
          source: fresh_functional ? ECC_SOURCE_FUNCTIONAL : ECC_SOURCE_TEST,
          spare: decode_spare,
          code: status
      };
    end
  end

endmodule
