// Cover points of tmb_tap_bridge: the first PACKET word written after each reset.
module tmb_tap_bridge_cover (
    input logic clk,
    input logic rst,
    input logic tck,
    input logic tap_in_reset,
    input logic packet_write
);

  // CORE RESETS SEEN FROM TCK
  // Each core reset flips a bit on clk, and the TCK side takes any change of it as a reset. The
  // TCK copy of boot_done cannot serve, because the TAP reset clears it too.
  logic rst_last;
  logic core_toggle;
  logic toggle_sample;
  logic toggle_seen;
  logic core_reset_event;

  always_ff @(posedge clk) begin
    rst_last <= rst;
    if (rst && !rst_last) begin
      core_toggle <= !core_toggle;
    end
  end

  always_ff @(posedge tck) begin
    toggle_sample <= core_toggle;
    toggle_seen   <= toggle_sample;
  end

  assign core_reset_event = toggle_sample != toggle_seen;

  // LATEST RESET BEFORE A WORD
  logic after_tap_reset;
  logic after_core_reset;

  always_ff @(posedge tck) begin
    if (tap_in_reset) begin
      after_tap_reset  <= 1'b1;
      after_core_reset <= 1'b0;
    end else if (core_reset_event) begin
      after_tap_reset  <= 1'b0;
      after_core_reset <= 1'b1;
    end else if (packet_write) begin
      after_tap_reset  <= 1'b0;
      after_core_reset <= 1'b0;
    end
  end

  // FIRST WORD AFTER A RESET
  cp_first_word_after_tap_reset :
  cover property (@(posedge tck) packet_write && after_tap_reset);

  cp_first_word_after_core_reset :
  cover property (@(posedge tck) packet_write && after_core_reset);

endmodule

bind tmb_tap_bridge tmb_tap_bridge_cover cover_points (
    .clk         (clk),
    .rst         (rst),
    .tck         (tck),
    .tap_in_reset(tap_in_reset),
    .packet_write(packet_write)
);
