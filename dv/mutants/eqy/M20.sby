[options]
mode prove
depth 2
timeout 300

[engines]
smtbmc yices

# Both copies start from zero and a reset, as mcy's miter does. From then on every output
# and every register but held_records is compared at every clock, which makes the check inductive,
# and held_records may differ only while no response is being built.
[script]
read_slang --allow-toplevel-iface-ports gold/tmb_pkg.sv gold/tmb_stream_if.sv gold/tmb_fifo.sv gold/tmb_node_response.sv --top tmb_node_response
hierarchy -top tmb_node_response
proc
flatten
rename tmb_node_response gold_response
design -stash gold
read_slang --allow-toplevel-iface-ports gate/tmb_pkg.sv gate/tmb_stream_if.sv gate/tmb_fifo.sv gate/tmb_node_response.sv --top tmb_node_response
hierarchy -top tmb_node_response
proc
flatten
rename tmb_node_response gate_response
design -copy-from gold -as gold_response gold_response
memory_map
expose -dff gold_response/w:* gold_response/w:held_records %d
expose -dff gate_response/w:* gate_response/w:held_records %d
miter -equiv -flatten -make_outputs gold_response gate_response miter
expose miter/w:gold.held_records miter/w:gate.held_records miter/w:gold.busy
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
  logic       gold_held;
  logic       gate_held;
  logic       busy;

  miter check (
      .in_clk              (clk),
      .in_rst              (rst),
      .trigger             (trigger),
      .\gold.held_records  (gold_held),
      .\gate.held_records  (gate_held),
      .\gold.busy          (busy)
  );

  always_comb begin
    if ($initstate) begin
      assume (rst);
    end else begin
      assert (!trigger);
      assert (!busy || gold_held == gate_held);
    end
  end
endmodule

[files]
gold/tmb_pkg.sv gold/rtl/pkg/tmb_pkg.sv
gold/tmb_stream_if.sv gold/rtl/if/tmb_stream_if.sv
gold/tmb_fifo.sv gold/rtl/common/tmb_fifo.sv
gold/tmb_node_response.sv gold/rtl/node/tmb_node_response.sv
gate/tmb_pkg.sv gate/rtl/pkg/tmb_pkg.sv
gate/tmb_stream_if.sv gate/rtl/if/tmb_stream_if.sv
gate/tmb_fifo.sv gate/rtl/common/tmb_fifo.sv
gate/tmb_node_response.sv gate/rtl/node/tmb_node_response.sv
