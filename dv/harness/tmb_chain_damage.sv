module tmb_chain_damage (
    input logic clk,
    input logic rst,
    input logic chain_shift
);

  import "DPI-C" function int tmb_chain_damage_due(input int shift);

  int shifts;  // chain shifts since the core reset
  bit forced;

  // SHIFT COUNT
  always @(posedge clk) begin
    if (rst) begin
      shifts <= 0;
    end else if (chain_shift) begin
      shifts <= shifts + 1;
    end
  end

  // DAMAGE
  // The return is forced from one falling edge to the next, so the root samples exactly one inverted
  // bit. The value is read while nothing forces it, one half period after the chain last moved.
  always @(negedge clk) begin
    if (forced) begin
      release tmb_repair_ctrl.chain_in;
      forced = 1'b0;
    end else if (!rst && chain_shift && tmb_chain_damage_due(shifts) != 0) begin
      if (tmb_repair_ctrl.chain_in) begin
        force tmb_repair_ctrl.chain_in = 1'b0;
      end else begin
        force tmb_repair_ctrl.chain_in = 1'b1;
      end
      forced = 1'b1;
    end
  end

endmodule

bind tmb_repair_ctrl tmb_chain_damage u_chain_damage (
    .clk        (clk),
    .rst        (rst),
    .chain_shift(chain_shift)
);
