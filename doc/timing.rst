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

The figures below come from ``make synth-large`` and ``make synth-small`` on the current RTL, with the
macro mapping in the RAM wrappers. Slacks are in ps, from the unit table. The redundancy analysis has
no instance name of its own in the table, so its endpoints are counted as glue.

.. list-table:: Worst setup slack per unit
   :header-rows: 1

   * - unit
     - large slack
     - large failing / endpoints
     - small slack
     - small failing / endpoints
   * - framer
     - 86.4
     - 0 / 5,711
     - 52.5
     - 0 / 5,711
   * - inject
     - 868.9
     - 0 / 177
     - 471.1
     - 0 / 177
   * - merge
     - 370.6
     - 0 / 1,511
     - 249.5
     - 0 / 1,509
   * - egress
     - 180.9
     - 0 / 8,512
     - 159.7
     - 0 / 8,512
   * - root_ctrl
     - 405.9
     - 0 / 815
     - 830.9
     - 0 / 705
   * - power_sched
     - -20.8
     - 2 / 990
     - 606.0
     - 0 / 296
   * - repair_ctrl
     - 167.0
     - 0 / 4,229
     - 306.2
     - 0 / 2,089
   * - tap
     - 2,082.8
     - 0 / 171
     - 2,088.8
     - 0 / 171
   * - tap_bridge
     - 615.7
     - 0 / 752
     - 1,192.6
     - 0 / 752
   * - ring_router
     - 308.8
     - 0 / 31,083
     - 386.1
     - 0 / 7,623
   * - node_ctrl
     - 314.8
     - 0 / 51,919
     - 617.2
     - 0 / 12,967
   * - fail_capture
     - 17.8
     - 0 / 59,360
     - 241.1
     - 0 / 9,664
   * - march_seq
     - 391.6
     - 0 / 14,160
     - 576.8
     - 0 / 3,508
   * - mem_wrap
     - 107.9
     - 0 / 93,648
     - 707.9
     - 0 / 37,712
   * - glue
     - -201.2
     - 32 / 55,583
     - 305.9
     - 0 / 25,306

The worst paths of the TAP are crossings from the core clock, which are held to one core period.

.. list-table:: Builds
   :header-rows: 1

   * - figure
     - large
     - small
   * - cells, registers and macros included
     - 1,358,767
     - 488,473
   * - registers
     - 295,671
     - 115,752
   * - macros
     - 208
     - 8
   * - area (um²)
     - 639,609
     - 96,017
   * - of which macros (um²)
     - 449,474
     - 26,831
   * - worst slack, unit table (ps)
     - -201.2
     - 52.5
   * - total negative slack, unit table (ps)
     - -2,655.8
     - 0
   * - worst slack, layout estimate (ps)
     - -144
     - 6

The small build meets setup at 425 MHz. The large build misses it in the redundancy intake and the
power scheduler.

Worst paths
-----------

Each row is the worst path of a unit that misses setup, and the worst path of the small build.

.. list-table:: Worst paths
   :header-rows: 1

   * - unit
     - slack
     - depth
     - start
     - end
     - cause
     - target
   * - redundancy intake (glue)
     - -201.2
     - 50
     - ``g_node[3].node.g_slice[2].wrapper.compare.cmp.spare_syndrome[139]``
     - ``g_node[3].node.g_ra[2].intake.stage_spare[18]``
     - the 146-bit syndrome of the 4,096 x 144 array is decoded into failing columns in one clock
     - ``make synth-large``
   * - power_sched
     - -20.8
     - 43
     - ``power_sched.slot_fits[0]``
     - ``power_sched.grant_weight[2]``
     - fit mask, 64-way rank tournament and the granted weight in one clock
     - ``make synth-large``
   * - framer (small)
     - 52.5
     - 15
     - ``parallel_framer.header_word``
     - ``parallel_framer.crc[17]``
     - header decode ahead of the CRC-32 update
     - ``make synth-small``

Depth counts the cells after the launching register. The netlist before layout also has 7,869 nets
over the library's slew limit and 188 over its capacitance limit in the large build (2,560 and 77 in the
small build), all of them left to layout's buffering.

Not yet run
-----------

- Hold, which synthesis does not time, and the fast corner. Both come with layout.
- Layout, equivalence of the netlist with the RTL, and simulation of the netlist.
- The macros at the slow corner, for which the PDK has no Liberty view.
