[options]
mode prove
depth 2
timeout 300

[engines]
smtbmc bitwuzla

# Both copies start from zero and a reset, as mcy's miter does. From then on every output
# and every register but verdict_flag_response is compared at every clock, which makes the check
# inductive, and that register may differ only before a decode and while no response is built.
[script]
read_slang --allow-toplevel-iface-ports gold/tmb_pkg.sv gold/tmb_build_pkg.sv gold/tmb_ra_pkg.sv gold/tmb_stream_if.sv gold/tmb_seq_ctrl_if.sv gold/tmb_wrap_ctrl_if.sv gold/tmb_fail_ctrl_if.sv gold/tmb_ecc_ctrl_if.sv gold/tmb_fifo.sv gold/tmb_node_response.sv gold/tmb_node_decode.sv gold/tmb_node_readout.sv gold/tmb_node_ctrl.sv --top tmb_node_ctrl
hierarchy -top tmb_node_ctrl
proc
flatten
rename tmb_node_ctrl gold_controller
design -stash gold
read_slang --allow-toplevel-iface-ports gate/tmb_pkg.sv gate/tmb_build_pkg.sv gate/tmb_ra_pkg.sv gate/tmb_stream_if.sv gate/tmb_seq_ctrl_if.sv gate/tmb_wrap_ctrl_if.sv gate/tmb_fail_ctrl_if.sv gate/tmb_ecc_ctrl_if.sv gate/tmb_fifo.sv gate/tmb_node_response.sv gate/tmb_node_decode.sv gate/tmb_node_readout.sv gate/tmb_node_ctrl.sv --top tmb_node_ctrl
hierarchy -top tmb_node_ctrl
proc
flatten
rename tmb_node_ctrl gate_controller
design -copy-from gold -as gold_controller gold_controller
memory_map
expose -dff gold_controller/w:* gold_controller/w:verdict_flag_response %d
expose -dff gate_controller/w:* gate_controller/w:verdict_flag_response %d
miter -equiv -flatten -make_outputs gold_controller gate_controller miter
expose miter/w:gold.verdict_flag_response miter/w:gate.verdict_flag_response miter/w:gold.ctrl_state miter/w:gold.response.busy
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
  logic       gold_flag;
  logic       gate_flag;
  logic [1:0] ctrl_state;
  logic       response_busy;
  logic       before_decode;

  miter check (
      .in_clk                      (clk),
      .in_rst                      (rst),
      .trigger                     (trigger),
      .\gold.verdict_flag_response (gold_flag),
      .\gate.verdict_flag_response (gate_flag),
      .\gold.ctrl_state            (ctrl_state),
      .\gold.response.busy         (response_busy)
  );

  // Receive or decode, with no response being built
  assign before_decode = ctrl_state <= 2'd1 && !response_busy;

  always_comb begin
    if ($initstate) begin
      assume (rst);
    end else begin
      assert (!trigger);
      assert (before_decode || gold_flag == gate_flag);
    end
  end
endmodule

[files]
gold/tmb_pkg.sv gold/rtl/pkg/tmb_pkg.sv
gold/tmb_build_pkg.sv gold/rtl/pkg/small/tmb_build_pkg.sv
gold/tmb_ra_pkg.sv gold/rtl/ra/tmb_ra_pkg.sv
gold/tmb_stream_if.sv gold/rtl/if/tmb_stream_if.sv
gold/tmb_seq_ctrl_if.sv gold/rtl/if/tmb_seq_ctrl_if.sv
gold/tmb_wrap_ctrl_if.sv gold/rtl/if/tmb_wrap_ctrl_if.sv
gold/tmb_fail_ctrl_if.sv gold/rtl/if/tmb_fail_ctrl_if.sv
gold/tmb_ecc_ctrl_if.sv gold/rtl/if/tmb_ecc_ctrl_if.sv
gold/tmb_fifo.sv gold/rtl/common/tmb_fifo.sv
gold/tmb_node_response.sv gold/rtl/node/tmb_node_response.sv
gold/tmb_node_decode.sv gold/rtl/node/tmb_node_decode.sv
gold/tmb_node_readout.sv gold/rtl/node/tmb_node_readout.sv
gold/tmb_node_ctrl.sv gold/rtl/node/tmb_node_ctrl.sv
gate/tmb_pkg.sv gate/rtl/pkg/tmb_pkg.sv
gate/tmb_build_pkg.sv gate/rtl/pkg/small/tmb_build_pkg.sv
gate/tmb_ra_pkg.sv gate/rtl/ra/tmb_ra_pkg.sv
gate/tmb_stream_if.sv gate/rtl/if/tmb_stream_if.sv
gate/tmb_seq_ctrl_if.sv gate/rtl/if/tmb_seq_ctrl_if.sv
gate/tmb_wrap_ctrl_if.sv gate/rtl/if/tmb_wrap_ctrl_if.sv
gate/tmb_fail_ctrl_if.sv gate/rtl/if/tmb_fail_ctrl_if.sv
gate/tmb_ecc_ctrl_if.sv gate/rtl/if/tmb_ecc_ctrl_if.sv
gate/tmb_fifo.sv gate/rtl/common/tmb_fifo.sv
gate/tmb_node_response.sv gate/rtl/node/tmb_node_response.sv
gate/tmb_node_decode.sv gate/rtl/node/tmb_node_decode.sv
gate/tmb_node_readout.sv gate/rtl/node/tmb_node_readout.sv
gate/tmb_node_ctrl.sv gate/rtl/node/tmb_node_ctrl.sv
