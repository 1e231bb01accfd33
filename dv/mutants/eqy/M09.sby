[options]
mode prove
depth 4
multiclock on
timeout 300

[engines]
smtbmc yices

[script]
read_slang gold/tmb_pkg.sv gold/tmb_tap.sv --top tmb_tap
rename tmb_tap gold_tmb_tap
read_slang gate/tmb_pkg.sv gate/tmb_tap.sv --top tmb_tap
rename tmb_tap gate_tmb_tap
proc
expose -dff gold_tmb_tap gate_tmb_tap
read_verilog -formal -sv miter.sv
prep -top miter

[file miter.sv]
// Both copies of the TAP from a TRST reset, with every output compared at every step. The
// registers are compared too, which makes the check inductive: the mutated one may differ only in
// Test-Logic-Reset.
module miter (
    input logic        tck,
    input logic        trst_n,
    input logic        tms,
    input logic        tdi,
    input logic        packet_in_ready,
    input logic        packet_out_valid,
    input logic [31:0] packet_out_data,
    input logic [31:0] status
);

  logic [1:0]  gold_tdo;
  logic [1:0]  gate_tdo;
  logic        gold_in_reset;
  logic        gate_in_reset;
  logic [33:0] gold_packet;
  logic [33:0] gate_packet;
  logic [3:0]  gold_state;
  logic [3:0]  gate_state;
  logic [48:0] gold_registers;
  logic [48:0] gate_registers;
  logic        gold_captured_in_ready;
  logic        gate_captured_in_ready;

  gold_tmb_tap gold (
      .tck              (tck),
      .trst_n           (trst_n),
      .tms              (tms),
      .tdi              (tdi),
      .tdo              (gold_tdo[0]),
      .tdo_enable       (gold_tdo[1]),
      .tap_in_reset     (gold_in_reset),
      .packet_in_ready  (packet_in_ready),
      .packet_out_valid (packet_out_valid),
      .packet_out_data  (packet_out_data),
      .packet_write     (gold_packet[0]),
      .packet_write_data(gold_packet[32:1]),
      .packet_read      (gold_packet[33]),
      .status           (status),
      .state            (gold_state),
      .ir_shift         (gold_registers[3:0]),
      .instruction      (gold_registers[7:4]),
      .dr_shift         (gold_registers[41:8]),
      .captured_out_valid(gold_registers[42]),
      .shift_count      (gold_registers[48:43]),
      .captured_in_ready(gold_captured_in_ready)
  );

  gate_tmb_tap gate (
      .tck              (tck),
      .trst_n           (trst_n),
      .tms              (tms),
      .tdi              (tdi),
      .tdo              (gate_tdo[0]),
      .tdo_enable       (gate_tdo[1]),
      .tap_in_reset     (gate_in_reset),
      .packet_in_ready  (packet_in_ready),
      .packet_out_valid (packet_out_valid),
      .packet_out_data  (packet_out_data),
      .packet_write     (gate_packet[0]),
      .packet_write_data(gate_packet[32:1]),
      .packet_read      (gate_packet[33]),
      .status           (status),
      .state            (gate_state),
      .ir_shift         (gate_registers[3:0]),
      .instruction      (gate_registers[7:4]),
      .dr_shift         (gate_registers[41:8]),
      .captured_out_valid(gate_registers[42]),
      .shift_count      (gate_registers[48:43]),
      .captured_in_ready(gate_captured_in_ready)
  );

  logic start = 1'b1;

  always_ff @($global_clock) begin
    start <= 1'b0;
  end

  always_comb begin
    if (start) begin
      assume (!trst_n);
    end
    assert (gold_tdo == gate_tdo);
    assert (gold_in_reset == gate_in_reset);
    assert (gold_packet == gate_packet);
    assert (gold_state == gate_state);
    assert (gold_registers == gate_registers);
    assert (gold_captured_in_ready == gate_captured_in_ready || gold_state == 4'hF);
  end

endmodule

[files]
gold/tmb_pkg.sv gold/rtl/pkg/tmb_pkg.sv
gold/tmb_tap.sv gold/rtl/tap/tmb_tap.sv
gate/tmb_pkg.sv gate/rtl/pkg/tmb_pkg.sv
gate/tmb_tap.sv gate/rtl/tap/tmb_tap.sv
