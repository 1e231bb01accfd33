# CLOCKS
# Times are in ps, the unit of the standard cell libraries.
set core_period 2353
set tck_period 20000

create_clock -name clk -period $core_period [get_ports clk]
create_clock -name tck -period $tck_period [get_ports tck]

# Source jitter only, the clock tree is estimated by synthesis and built by layout
set_clock_uncertainty -setup 25 [get_clocks clk]
set_clock_uncertainty -hold 10 [get_clocks clk]
set_clock_uncertainty -setup 200 [get_clocks tck]
set_clock_uncertainty -hold 50 [get_clocks tck]

# CLOCK CROSSINGS
# clk and tck are asynchronous. Every path between them starts at a flop and ends at a synchronizer
# or at a FIFO read behind a synchronized gray pointer, so it is held to one core period instead of
# being cut. That keeps the gray pointer bits within one core clock of each other, and FIFO data
# settles before the pointer that announces it.
set_max_delay $core_period -ignore_clock_latency -from [get_clocks clk] -to [get_clocks tck]
set_max_delay $core_period -ignore_clock_latency -from [get_clocks tck] -to [get_clocks clk]

# Hold between the two clocks has no meaning, as their phase drifts
set_false_path -hold -from [get_clocks clk] -to [get_clocks tck]
set_false_path -hold -from [get_clocks tck] -to [get_clocks clk]

# PORT GROUPS
set core_inputs [get_ports {
  port_in_valid port_in_data[*] port_out_ready
  func_read[*] func_read_addr[*] func_write[*] func_write_addr[*] func_write_data[*]
  scan_out[*] fuse_data_in fuse_busy
}]
set core_outputs [get_ports {
  port_in_ready port_out_valid port_out_data[*]
  func_read_data[*] func_read_corrected[*] func_read_uncorrectable[*] test_active[*]
  scan_clk[*] scan_enable[*] scan_in[*]
  fuse_clk fuse_select fuse_data_out
  boot_done boot_error irq_done irq_fail irq_ecc
}]
set tap_inputs [get_ports {tms tdi}]
set tap_outputs [get_ports {tdo tdo_enable}]

# CORE PORTS
# The tile and the tester logic register both sides, so a fifth of the period goes to the flop and
# wire outside the block. The minimum is the fastest clock-to-output of the driving flop.
set core_io_max [expr {0.2 * $core_period}]
set core_input_min 40
set core_output_min -20

# The flops on the far side hang on the same chip clock tree as ours, so their clock arrives with a
# comparable insertion delay. The delays therefore count from the clock at a leaf of this block's
# tree, the last flop of the core reset synchronizer, instead of from the clock port. With ideal
# clocks that is the clock edge itself.
set core_port_reference [get_pins {core_reset.chain[1]$_DFF_PN1_/CLK}]

set_input_delay -clock clk -reference_pin $core_port_reference -max $core_io_max $core_inputs
set_input_delay -clock clk -reference_pin $core_port_reference -min $core_input_min $core_inputs
set_output_delay -clock clk -reference_pin $core_port_reference -max $core_io_max $core_outputs
set_output_delay -clock clk -reference_pin $core_port_reference -min $core_output_min $core_outputs

# TAP PORTS
# The host drives TMS and TDI after the falling edge of TCK and samples TDO on the rising edge,
# with a board trace and probe card of up to 4 ns each way.
set tap_io_max 4000
set tap_input_min 500
set tap_output_min 0

set_input_delay -clock tck -clock_fall -max $tap_io_max $tap_inputs
set_input_delay -clock tck -clock_fall -min $tap_input_min $tap_inputs
set_output_delay -clock tck -max $tap_io_max $tap_outputs
set_output_delay -clock tck -min $tap_output_min $tap_outputs

# RESETS
# Both reset ports carry delays like the data ports but reach only asynchronous clear pins, which
# are not timed, because the reset nets have no buffer tree before placement and their release is
# safe without a timing check:
# - rst_n clears the two flops of the core reset synchronizer, which release the core one clock
#   after each other, so a late release of the first flop costs one clock and never a bad state.
# - trst_n clears the TAP, and the host holds TMS high while trst_n rises and at the next rising
#   edge of TCK, so the controller stays in Test-Logic-Reset whichever TCK edge first sees the
#   release.
set_input_delay -clock clk -max $core_io_max [get_ports rst_n]
set_input_delay -clock clk -min $core_input_min [get_ports rst_n]
set_input_delay -clock tck -clock_fall -max $tap_io_max [get_ports trst_n]
set_input_delay -clock tck -clock_fall -min $tap_input_min [get_ports trst_n]

set_false_path -from [get_ports rst_n]
set_false_path -from [get_ports trst_n]

# DRIVE AND LOAD
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y [concat $core_inputs $tap_inputs]
set_load 4 [concat $core_outputs $tap_outputs]
