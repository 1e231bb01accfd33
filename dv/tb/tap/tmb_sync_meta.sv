module tmb_sync #(
    parameter int WIDTH = 1,
    parameter int STAGES = 2,
    parameter logic [WIDTH-1:0] RESET_VALUE = '0
) (
    input  logic             clk,
    input  logic             rst,
    input  logic [WIDTH-1:0] async_in,
    output logic [WIDTH-1:0] sync_out
);

  // A bit that changed within the aperture before the edge is taken as its old or new value at
  // random, as a flop leaving metastability would.
  localparam time APERTURE = 1500ps;

  logic [WIDTH-1:0] stage[STAGES];
  logic [WIDTH-1:0] previous;
  time changed[WIDTH];

  initial begin
    for (int b = 0; b < WIDTH; b++) begin
      changed[b] = 0;
    end
  end

  always @(async_in) begin
    for (int b = 0; b < WIDTH; b++) begin
      if (async_in[b] !== previous[b]) begin
        changed[b] = $time;
      end
    end
    previous = async_in;
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      for (int i = 0; i < STAGES; i++) begin
        stage[i] <= RESET_VALUE;
      end
    end else begin
      for (int b = 0; b < WIDTH; b++) begin
        if ($time - changed[b] < APERTURE && $urandom_range(1, 0) == 0) begin
          stage[0][b] <= ~async_in[b];
        end else begin
          stage[0][b] <= async_in[b];
        end
      end
      for (int i = 1; i < STAGES; i++) begin
        stage[i] <= stage[i-1];
      end
    end
  end

  assign sync_out = stage[STAGES-1];

endmodule
