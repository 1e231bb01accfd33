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

We sign off the RTL on the unit table, because the estimate leaves little margin (10 ps in the large
build and 49 ps in the small one) and cannot show which unit is short.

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

The figures below come from ``make synth-large`` and ``make synth-small`` with two threads on the
current RTL, with the macro mapping in the RAM wrappers. Slacks are in ps, from the unit table. The
redundancy analysis has no instance name of its own in the table, so its endpoints are counted as
glue.

.. list-table:: Worst setup slack per unit
   :header-rows: 1

   * - unit
     - large slack
     - large failing / endpoints
     - small slack
     - small failing / endpoints
   * - framer
     - -29.1
     - 7 / 5,711
     - 6.6
     - 0 / 5,711
   * - inject
     - 482.3
     - 0 / 264
     - 803.1
     - 0 / 264
   * - merge
     - 252.8
     - 0 / 1,513
     - 286.1
     - 0 / 1,511
   * - egress
     - 240.0
     - 0 / 8,512
     - 65.5
     - 0 / 8,512
   * - root_ctrl
     - 591.9
     - 0 / 816
     - 689.6
     - 0 / 706
   * - power_sched
     - 475.1
     - 0 / 2,782
     - 916.2
     - 0 / 360
   * - repair_ctrl
     - 187.6
     - 0 / 4,229
     - 210.7
     - 0 / 2,089
   * - tap
     - 2,065.2
     - 0 / 171
     - 2,082.0
     - 0 / 171
   * - tap_bridge
     - 1,018.7
     - 0 / 758
     - 930.3
     - 0 / 758
   * - ring_router
     - 228.3
     - 0 / 31,083
     - 208.1
     - 0 / 7,623
   * - node_ctrl
     - 495.7
     - 0 / 53,087
     - 731.2
     - 0 / 13,256
   * - fail_capture
     - 132.0
     - 0 / 70,912
     - 561.6
     - 0 / 11,452
   * - march_seq
     - 206.7
     - 0 / 14,224
     - 618.3
     - 0 / 3,524
   * - mem_wrap
     - -43.2
     - 316 / 93,648
     - 678.9
     - 0 / 37,712
   * - glue
     - 0.1
     - 0 / 62,351
     - 242.3
     - 0 / 26,338

The worst paths of the TAP are crossings from the core clock, which are held to one core period.

.. list-table:: Builds
   :header-rows: 1

   * - figure
     - large
     - small
   * - cells, registers and macros included
     - 1,417,396
     - 495,695
   * - registers
     - 317,111
     - 119,037
   * - macros
     - 208
     - 8
   * - area (um²)
     - 650,207
     - 97,387
   * - of which macros (um²)
     - 434,797
     - 26,831
   * - worst slack, unit table (ps)
     - -43.2
     - 6.6
   * - total negative slack, unit table (ps)
     - -12,771.5
     - 0.0
   * - worst slack, layout estimate (ps)
     - 64
     - 7

The small build meets setup in the unit table and the large build misses it in two units. The
memory wrapper misses by 43.2 ps at 316 endpoints, on paths from the functional write inputs to the
flops of the spare rows, and the TAP framer by 29.1 ps at 7 endpoints, from the inbound FIFO's read
pointer to its CRC. Neither unit's path changed in the RTL since the last run, in which the wrapper
had 138.0 ps and the framer 36.5 ps, though the FIFO's read side gained its clear logic. Synthesis's
layout estimate meets the clock in both builds. The worst path of each unit is listed below for the
large build.

.. list-table:: Worst path per unit, large build
   :header-rows: 1

   * - unit
     - slack
     - depth
     - start
     - end
   * - framer
     - -29.1
     - 20
     - ``tap_bridge.inbound_fifo.read_pointer[0]``
     - ``tap_framer.crc[25]``
   * - inject
     - 482.3
     - 21
     - ``inject.a_flit[12]``
     - ``inject.lock_port``
   * - merge
     - 252.8
     - 26
     - ``tap_framer.error_phase``
     - ``merge.out_flit[29]``
   * - egress
     - 240.0
     - 21
     - ``tap_framer.error_phase``
     - ``egress.g_port[1].buffer.storage[26][3]``
   * - root_ctrl
     - 591.9
     - 25
     - ``tap_framer.error_phase``
     - ``root_ctrl.out_flit[30]``
   * - power_sched
     - 475.1
     - 13
     - ``root_ctrl.rank_write_index[3]``
     - ``power_sched.g_beats[3].g_pair[39].lower_first``
   * - repair_ctrl
     - 187.6
     - 21
     - ``repair_ctrl.array_index[0]``
     - ``repair_ctrl.signature[72]``
   * - tap
     - 2,065.2
     - 5
     - ``tap_bridge.outbound_fifo.storage[7][29]``
     - ``tap.dr_shift[31]``
   * - tap_bridge
     - 1,018.7
     - 14
     - ``core_reset.chain[1]``
     - ``tap_bridge.outbound_fifo.storage[2][0]``
   * - ring_router
     - 228.3
     - 22
     - ``g_node[5].node.router.cmd_buffer.forward_index[3]``
     - ``g_node[5].node.router.forward_tails[4]``
   * - node_ctrl
     - 495.7
     - 32
     - ``g_node[12].node.ctrl.request_slots[0]``
     - ``g_node[12].node.ctrl.verdict_length[6]``
   * - fail_capture
     - 132.0
     - 18
     - ``g_node[4].node.g_slice[1].wrapper.compare.cmp.valid``
     - ``g_node[4].node.fail_capture.g_slot[1].slot.feedback.free_slots[3]``
   * - march_seq
     - 206.7
     - 22
     - ``g_node[6].node.g_slice[2].sequencer.step[0]``
     - ``g_node[6].node.g_slice[2].sequencer.next_word[10]``
   * - mem_wrap
     - -43.2
     - 10
     - ``func_write[22]``
     - ``g_node[5].node.g_slice[2].wrapper.g_single_port.spare_ram.g_flops.memory[0][0]``
   * - glue
     - 0.1
     - 23
     - ``g_node[2].node.g_ra[2].intake.stage_row[0]``
     - ``g_node[2].node.g_ra[2].intake.summary[275]``

Four paths missed the clock in earlier runs and were fixed in the RTL. The redundancy intake of the
144-bit array decoded its 146-bit syndrome in one clock (-201.2 ps) and now takes two. The power
scheduler picked through a tree of rank comparisons behind the fit check (-20.8 ps) and now compares
every pair of ranks a clock ahead. The merge table added a part's count as one 32-bit ripple chain
behind the part index (-142.8 ps) and now adds it in two halves a clock ahead of the commit. The fail
FIFO decoded its write enables from the compare's fail flag over nets of fan-out up to 139 (-188.4 ps)
and now writes from a registered stage.

A run is repeatable, but the slack of one unit moves by up to about 300 ps when the RTL of another unit
changes, because the worst paths run through nets of high fan-out, which the unit table leaves
unbuffered, or through adders and XOR trees that one run maps into slow chains. The framer moved from
-70.7 to +36.5 ps between the last two large runs with no change of its own. A slack within about
300 ps of zero is therefore not settled by one run. The memory wrapper moved from +138.0 to -43.2 ps
between the last two large runs with no change of its own.

Depth counts the cells after the launching register. The netlist before layout also has 8,325 nets
over the library's slew limit and 242 over its capacitance limit in the large build (2,666 and 82 in the
small build), all of them left to layout's buffering.

Not yet run
-----------

- Hold, which synthesis does not time, and the fast corner. Both come with layout.
- Layout and equivalence of the netlist with the RTL. The small build's netlist is simulated (see
  the test plan), the large build's is not.
- The macros at the slow corner, for which the PDK has no Liberty view.

Layout
------

We lay out the small build whole, from the same constraints and one flow configuration
(``syn/config.mk``), with ``make pnr``. The small build is the reduced size of the design: it holds
every unit and the slot whose array is built from ``fakeram7_2048x39`` macros, and its netlist has
494,918 cells, 119,037 of them registers, and 8 macros. Setup is signed off at the slow corner (``WC``)
and hold at the fast one (``BC``), and both are checked at both corners on the routed, extracted
layout. The floorplan starts at 40% utilization, and hold is repaired to a margin of 20 ps
(``HOLD_SLACK_MARGIN``). The tools and the reports that ``make pnr`` reads are described with the
tools.

Results
~~~~~~~

One run of ``make pnr`` on the current RTL, on 3 cores of a shared and heavily loaded machine, routed
the whole small build. Its figures, from the final report on the extracted parasitics, are:

.. list-table:: Small build after routing
   :header-rows: 1

   * - figure
     - value
     - target
   * - instances, fill and tap cells included
     - 1,443,450
     - 
   * - cell area
     - 111,425 um²
     - 
   * - utilization
     - 45.7%
     - 
   * - worst setup slack at ``WC``
     - -91.36 ps (missed)
     - no negative slack
   * - worst hold slack at ``WC``
     - +15.38 ps
     - no negative slack
   * - worst setup slack at ``BC``
     - +1,001.07 ps
     - no negative slack
   * - worst hold slack at ``BC``
     - +13.03 ps
     - no negative slack
   * - router DRC violations
     - 0
     - 0
   * - unrouted nets
     - 0 of 641,070
     - 0
   * - ports without a minimum or maximum delay, untimed endpoints
     - 0
     - 0

Setup at the slow corner is missed. The ten worst endpoints of ``clk`` are bit 15 of rows of the flop
RAM ``main_ram`` of node 1, slot 0 (``memory[49][15]`` at -91.36 ps). We have not yet traced the start
of that path. Before detailed routing the same run met setup by 0.10 ps with global-route parasitics,
so the routed wires took about 91 ps.

Hold needed most of the layout's buffers. After the clock tree 32,897 endpoints missed hold (worst
-553.9 ps), most of them on paths from the functional array ports (``func_read``, ``func_write`` and
their address and data). Their minimum input delay of 40 ps is measured from the ideal clock at the
port, while the clock reaches the registers behind them some 400 ps later at ``BC`` (the tree of
``clk`` has 118,611 sinks, a latency of 417.7 to 680.9 ps and a skew of 263.2 ps). The worst at ``BC``
ran from ``func_read[14]`` to ``read_done`` of slot 2's memory wrapper in node 3 (-335.3 ps). The repair
after the clock tree inserted 108,188 hold buffers and stopped at its buffer limit. The repair after
global routing inserted 10,159 more and met hold with its margin of 20 ps, and the routed layout keeps
at least 13 ps at both corners. Setup was +0.07 ps after the clock tree and +0.10 ps after global
routing, so the layout went into detailed routing with no setup margin.

The scan clock outputs were first driven by a clock gate. In a run on that RTL, 4 endpoints missed
setup after the clock tree, the worst ``scan_clk[0]`` by 256.6 ps. We stopped that run there, so its
other endpoints and its hold were not looked at. ``scan_clk`` is now a register beside ``scan_in`` and
``scan_enable``, and no ``scan_clk`` path appears among the violations of the routed run.

Equivalence was proved for the layout step only. The routed netlist is equal to the synthesized one
(55 s). The proof of the synthesized netlist against the RTL was left undecided when its wall-clock
budget of 4,000 s ran out, so the routed netlist is not yet proved equal to the RTL.

.. list-table:: Wall time of each step, on the loaded machine
   :header-rows: 1

   * - step
     - time (s)
   * - synthesis with its stages and reference
     - 535
   * - floorplan, macros, taps and power grid
     - 107
   * - global placement
     - 1,168
   * - resizing and detailed placement
     - 419
   * - clock tree and its repair
     - 1,076
   * - global routing and its repair
     - 923
   * - detailed routing
     - 459
   * - fill and final report
     - 191
   * - equivalence, synthesized netlist against the RTL
     - 4,002, undecided
   * - equivalence, routed netlist against the synthesized one
     - 55
