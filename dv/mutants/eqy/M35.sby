[tasks]
two_port
single_port

[options]
mode prove
depth 2
timeout 300

[engines]
smtbmc yices

# Both copies start from zero and a reset, as mcy's miter does. From then on every output
# and every register but granted is compared at every clock, which makes the check inductive, and
# granted may differ only while the array is idle or done.
[script]
two_port: read_slang --allow-toplevel-iface-ports -G TWO_PORT=1 -G DEPTH=64 -G ADDR_BITS=6 -G WIDTH=32 -G LATENCY=1 gold/tmb_pkg.sv gold/tmb_seq_ctrl_if.sv gold/tmb_test_if.sv gold/tmb_fail_fb_if.sv gold/tmb_march_seq.sv --top tmb_march_seq
single_port: read_slang --allow-toplevel-iface-ports -G TWO_PORT=0 -G DEPTH=1024 -G ADDR_BITS=10 -G WIDTH=72 -G LATENCY=2 gold/tmb_pkg.sv gold/tmb_seq_ctrl_if.sv gold/tmb_test_if.sv gold/tmb_fail_fb_if.sv gold/tmb_march_seq.sv --top tmb_march_seq
hierarchy -top tmb_march_seq
proc
flatten
rename tmb_march_seq gold_sequencer
design -stash gold
two_port: read_slang --allow-toplevel-iface-ports -G TWO_PORT=1 -G DEPTH=64 -G ADDR_BITS=6 -G WIDTH=32 -G LATENCY=1 gate/tmb_pkg.sv gate/tmb_seq_ctrl_if.sv gate/tmb_test_if.sv gate/tmb_fail_fb_if.sv gate/tmb_march_seq.sv --top tmb_march_seq
single_port: read_slang --allow-toplevel-iface-ports -G TWO_PORT=0 -G DEPTH=1024 -G ADDR_BITS=10 -G WIDTH=72 -G LATENCY=2 gate/tmb_pkg.sv gate/tmb_seq_ctrl_if.sv gate/tmb_test_if.sv gate/tmb_fail_fb_if.sv gate/tmb_march_seq.sv --top tmb_march_seq
hierarchy -top tmb_march_seq
proc
flatten
rename tmb_march_seq gate_sequencer
design -copy-from gold -as gold_sequencer gold_sequencer
memory_map
expose -dff gold_sequencer/w:* gold_sequencer/w:granted %d
expose -dff gate_sequencer/w:* gate_sequencer/w:granted %d
miter -equiv -flatten -make_outputs gold_sequencer gate_sequencer miter
expose miter/w:gold.granted miter/w:gate.granted miter/w:gold.state
read_verilog -formal -sv reset_first.sv
hierarchy -top reset_first
proc
setundef -undriven -anyseq
setundef -zero -init
prep -top reset_first

[file reset_first.sv]
module reset_first (
    input logic clk,
    input logic rst
);
  logic       trigger;
  logic       gold_granted;
  logic       gate_granted;
  logic [2:0] state;
  logic       active;

  miter check (
      .in_clk        (clk),
      .in_rst        (rst),
      .trigger       (trigger),
      .\gold.granted (gold_granted),
      .\gate.granted (gate_granted),
      .\gold.state   (state)
  );

  // Waiting, running, stopping or stopped
  assign active = state >= 3'd1 && state <= 3'd4;

  always_comb begin
    if ($initstate) begin
      assume (rst);
    end else begin
      assert (!trigger);
      assert (!active || gold_granted == gate_granted);
    end
  end
endmodule

[files]
gold/tmb_pkg.sv gold/rtl/pkg/tmb_pkg.sv
gold/tmb_seq_ctrl_if.sv gold/rtl/if/tmb_seq_ctrl_if.sv
gold/tmb_test_if.sv gold/rtl/if/tmb_test_if.sv
gold/tmb_fail_fb_if.sv gold/rtl/if/tmb_fail_fb_if.sv
gold/tmb_march_seq.sv gold/rtl/array/tmb_march_seq.sv
gate/tmb_pkg.sv gate/rtl/pkg/tmb_pkg.sv
gate/tmb_seq_ctrl_if.sv gate/rtl/if/tmb_seq_ctrl_if.sv
gate/tmb_test_if.sv gate/rtl/if/tmb_test_if.sv
gate/tmb_fail_fb_if.sv gate/rtl/if/tmb_fail_fb_if.sv
gate/tmb_march_seq.sv gate/rtl/array/tmb_march_seq.sv
