Timing
======

Both builds are synthesized at full size against the ASAP7 PDK at its slow corner (SS, 0.63 V,
100 °C, RVT cells), with the core clock ``clk`` at 425 MHz (2,353 ps) and TCK at 50 MHz. Arrays over
4,096 bits are built from the PDK's SRAM macros, and everything else from standard cells.

Constraints
-----------

The constraints are in ``syn/tmb_top.sdc``, in ps. Layout reads the same file.

.. list-table:: Clocks
   :header-rows: 1

   * - clock
     - port
     - period (ps)
     - setup uncertainty (ps)
     - hold uncertainty (ps)
   * - ``clk``
     - ``clk``
     - 2,353
     - 25
     - 10
   * - ``tck``
     - ``tck``
     - 20,000
     - 200
     - 50

The uncertainty covers source jitter only. The clock tree is estimated by synthesis and built by
layout.

.. list-table:: Port delays
   :header-rows: 1

   * - ports
     - clock
     - input max / min (ps)
     - output max / min (ps)
   * - parallel port, functional array ports, scan, fuse, status
     - ``clk``
     - 470.6 / 40
     - 470.6 / -20
   * - ``tms``, ``tdi``
     - falling edge of ``tck``
     - 4,000 / 500
     - 
   * - ``tdo``, ``tdo_enable``
     - ``tck``
     - 
     - 4,000 / 0
   * - ``rst_n``
     - ``clk``
     - 470.6 / 40
     - 
   * - ``trst_n``
     - falling edge of ``tck``
     - 4,000 / 500
     - 

The tile and the tester logic register both sides of the core ports, so a fifth of the period is left
to the flop and the wire outside the block. The host drives TMS and TDI after the falling edge of TCK
and samples TDO on the rising edge, over up to 4 ns of board trace and probe card each way. Inputs are
driven by a ``BUFx2`` cell and outputs carry 4 fF.

Every exception and its reason:

- Paths between ``clk`` and ``tck`` are held to one core period, without clock latency, instead of
  being cut. Each of them starts at a flop and ends at a synchronizer or at a FIFO read behind a
  synchronized gray pointer, so the bound keeps the pointer bits within one core clock of each other,
  and FIFO data settles before the pointer that announces it. Hold is not checked between the two
  clocks, as their phase drifts.
- ``rst_n`` reaches only the asynchronous clear pins of the two flops of the core reset synchronizer,
  and its paths are false. The two flops release one clock apart, so a late release of the first one
  costs a clock and never a bad state.
- ``trst_n`` reaches only the asynchronous clear pins of the TAP, and its paths are false. The
  standard has TMS held high while TRST* is released, so the controller stays in Test-Logic-Reset
  whichever TCK edge first sees the release.

Before placement the reset nets have no buffer tree, so only data pins are timed. The synchronized core
reset ``rst`` enters every register through its data pin and is timed like any other data path. Its
buffer tree is left to placement. There is no multicycle path.

Running synthesis
-----------------

``make synth`` synthesizes both builds, and ``make synth-large`` or ``make synth-small`` one of them.
The variable ``FLOW_HOME`` must name the flow folder of OpenROAD-flow-scripts, which holds the ASAP7
platform. Results go to ``build/synth/<build>/`` and the target prints, for every unit, the number of
setup endpoints, how many fail, the worst slack and the logic depth, start and end of the worst path,
followed by the cell count of the build. ``make synth`` fails when either build misses setup. The large
build takes about six and a half minutes on four threads and 3.4 GB of memory, the small one a little
over a minute, so we synthesize the large build whole and need no runs per unit.

An endpoint belongs to the unit in whose instance path it lies. Endpoints of ``tmb_top`` and
``tmb_node`` themselves are counted as glue. Two slack figures come out of a run:

- The unit table times the netlist with ideal clocks, loads wires by fan-out and leaves every net
  unbuffered. A net of large fan-out, which placement will buffer, is slow there, so the figure is
  pessimistic for such nets.
- The synthesis tool also estimates the layout (wire lengths, the clock tree and the buffers that layout
  adds) and synthesizes against that. It gives one slack for the whole build.

We sign off the RTL on the unit table, because the estimate leaves under 30 ps of margin in both builds
and cannot show which unit is short.

RAM macros
----------

With ``TMB_RAM_MACROS`` defined, as synthesis and layout do, the RAM wrappers build every array over
4,096 bits from tiles of one macro, chosen by port type and depth. Single-port arrays of more than 256
words take ``fakeram7_2048x39`` and shorter ones ``fakeram7_256x32``. 1R1W arrays take
``fakeregfile_64x64``, whose write mask is held at all ones. Words beyond the array's depth and columns
beyond its width are left unused. Smaller arrays and every spare-row RAM stay registers. Simulation
models of the three macros, with the macros' own port names, are in ``rtl/ram/macros/``. The macros'
Liberty views have a single typical corner, so the macro delays are not those of the slow corner.

.. list-table:: Arrays built from macros
   :header-rows: 1

   * - build
     - slot
     - ports
     - words x bits
     - macro
     - tiles per array
   * - large
     - 0, 1
     - 1R1W
     - 64 x 66
     - ``fakeregfile_64x64``
     - 2
   * - large
     - 2
     - single
     - 4,096 x 146
     - ``fakeram7_2048x39``
     - 8
   * - large
     - 3
     - single
     - 256 x 18
     - ``fakeram7_256x32``
     - 1
   * - small
     - 2
     - single
     - 1,024 x 74
     - ``fakeram7_2048x39``
     - 2

Results
-------

The figures below come from ``make synth`` on the current RTL, with the macro mapping in the RAM
wrappers. Slacks are in ps, from the unit table.

.. list-table:: Worst setup slack per unit
   :header-rows: 1

   * - unit
     - large slack
     - large failing / endpoints
     - small slack
     - small failing / endpoints
   * - framer
     - -108.6
     - 11 / 5,431
     - 0.7
     - 0 / 5,431
   * - inject
     - 642.5
     - 0 / 143
     - 668.4
     - 0 / 143
   * - merge
     - 161.6
     - 0 / 1,511
     - 191.6
     - 0 / 1,509
   * - egress
     - -162.6
     - 35 / 8,446
     - 144.5
     - 0 / 8,446
   * - root_ctrl
     - 425.9
     - 0 / 422
     - 752.6
     - 0 / 348
   * - power_sched
     - -327.8
     - 32 / 405
     - 510.6
     - 0 / 141
   * - repair_ctrl
     - 167.7
     - 0 / 4,193
     - 216.9
     - 0 / 2,077
   * - tap
     - 2,078.1
     - 0 / 171
     - 2,077.0
     - 0 / 171
   * - tap_bridge
     - 1,056.7
     - 0 / 726
     - 1,080.2
     - 0 / 726
   * - ring_router
     - 708.2
     - 0 / 29,319
     - 733.0
     - 0 / 7,167
   * - node_ctrl
     - 443.4
     - 0 / 43,472
     - 606.1
     - 0 / 10,864
   * - fail_capture
     - -122.6
     - 299 / 59,232
     - 399.3
     - 0 / 9,271
   * - march_seq
     - -1.9
     - 2 / 11,504
     - 547.7
     - 0 / 2,166
   * - mem_wrap
     - -143.6
     - 609 / 90,128
     - 147.6
     - 0 / 34,494
   * - glue
     - 525.6
     - 0 / 443
     - 552.0
     - 0 / 149

The worst paths of the TAP are crossings from the core clock, which are held to one core period.

.. list-table:: Builds
   :header-rows: 1

   * - figure
     - large
     - small
   * - cells, registers and macros included
     - 967,084
     - 320,255
   * - registers
     - 222,596
     - 82,153
   * - macros
     - 208
     - 8
   * - area (um²)
     - 586,901
     - 73,092
   * - of which macros (um²)
     - 442,136
     - 26,831
   * - worst slack, unit table (ps)
     - -327.8
     - 0.7
   * - total negative slack, unit table (ps)
     - -82,373
     - 0
   * - worst slack, layout estimate (ps)
     - 9
     - 29

The small build meets setup at 425 MHz. The large build misses it in six units.

Worst paths
-----------

Each row is the worst path of a unit that misses setup, and the worst path of the small build. Every
one was measured by the target named in its row.

.. list-table:: Worst paths
   :header-rows: 1

   * - unit
     - slack
     - depth
     - start
     - end
     - cause
     - target
   * - power_sched
     - -327.8
     - 39
     - ``power_sched.slot_fits[0]``
     - ``power_sched.grant_pulse[0]``
     - fit mask, 64-way rank tournament and one-hot grant in one clock
     - ``make synth-large``
   * - egress
     - -162.6
     - 28
     - ``tap_bridge.tap_reset_sync.stage[1]``
     - ``egress.g_port[1].crc[17]``
     - flush and source select feeding the CRC-32 update in the same clock
     - ``make synth-large``
   * - mem_wrap
     - -143.6
     - 15
     - ``g_node[3].node.g_slice[2].sequencer.raw_view``
     - ``g_node[3].node.g_slice[2].wrapper.g_single_port.spare_ram.read_data[66]``
     - ``raw_view`` and its complement reach over 180 loads, then the spare-row select enables 148
       register bits
     - ``make synth-large``
   * - fail_capture
     - -122.6
     - 31
     - ``g_node[11].node.g_slice[1].wrapper.compare.cmp.main_fail``
     - ``g_node[11].node.fail_capture.g_slot[1].slot.dropped[0]``
     - the compare result is decoded into selects of 70 to 120 loads, then a ripple increment of the
       drop counter
     - ``make synth-large``
   * - framer
     - -108.6
     - 20
     - ``tap_framer.state[3]``
     - ``tap_framer.crc[20]``
     - state decode selects the CRC seed and word ahead of the CRC-32 update
     - ``make synth-large``
   * - march_seq
     - -1.9
     - 17
     - ``g_node[3].node.g_slice[2].sequencer.raw_view``
     - ``g_node[3].node.g_slice[2].sequencer.next_word[16]``
     - ``raw_view`` fan-out ahead of the next-word select
     - ``make synth-large``
   * - framer (small)
     - 0.7
     - 19
     - ``parallel_framer.state[0]``
     - ``parallel_framer.crc[21]``
     - as the large build's framer path
     - ``make synth-small``

Depth counts the cells after the launching register. The netlist before layout also has 7,052 nets
over the library's slew limit and 143 over its capacitance limit in the large build, all of them left
to layout's buffering.

Not yet run
-----------

- Hold, which synthesis does not time, and the fast corner. Both come with layout.
- Layout, equivalence of the netlist with the RTL, and simulation of the netlist.
- The macros at the slow corner, for which the PDK has no Liberty view.
