// Behavioural model of a latch-based integrated clock gate.
module tmb_clock_gate (
    input  logic clk,
    input  logic enable,
    input  logic test_enable,
    output logic gated_clk
);

  logic enable_latched;

  // The latch is open while clk is low, so the enable cannot change during the high phase.
  always_latch begin
    if (!clk) begin
      enable_latched = enable || test_enable;
    end
  end

  assign gated_clk = clk && enable_latched;

endmodule
