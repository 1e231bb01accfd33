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

We sign off the RTL on the unit table, because the estimate leaves little margin (9 ps in the large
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

The figures below come from two runs of ``make synth-large`` and one of ``make synth-small`` on the
current RTL, with three threads and the macro mapping in the RAM wrappers. The two large runs gave the
same netlist and the same figures. Slacks are in ps, from the unit table. The redundancy analysis has no
instance name of its own in the table, so its endpoints are counted as glue.

.. list-table:: Worst setup slack per unit
   :header-rows: 1

   * - unit
     - large slack
     - large failing / endpoints
     - small slack
     - small failing / endpoints
   * - framer
     - 105.3
     - 0 / 5,707
     - 157.9
     - 0 / 5,707
   * - inject
     - 295.6
     - 0 / 264
     - 783.7
     - 0 / 264
   * - merge
     - 330.0
     - 0 / 1,538
     - 61.2
     - 0 / 1,536
   * - egress
     - 107.9
     - 0 / 8,512
     - 117.8
     - 0 / 8,512
   * - root_ctrl
     - 407.7
     - 0 / 816
     - 602.2
     - 0 / 706
   * - power_sched
     - 511.7
     - 0 / 2,782
     - 863.2
     - 0 / 360
   * - repair_ctrl
     - 44.7
     - 0 / 4,229
     - 210.1
     - 0 / 2,089
   * - tap
     - 2,057.0
     - 0 / 171
     - 2,082.0
     - 0 / 171
   * - tap_bridge
     - 899.2
     - 0 / 756
     - 849.7
     - 0 / 756
   * - ring_router
     - 22.9
     - 0 / 31,083
     - -64.1
     - 4 / 7,623
   * - node_ctrl
     - 495.5
     - 0 / 53,087
     - 663.0
     - 0 / 13,259
   * - fail_capture
     - 239.3
     - 0 / 70,912
     - 607.6
     - 0 / 11,452
   * - march_seq
     - 235.2
     - 0 / 14,224
     - 667.3
     - 0 / 3,524
   * - mem_wrap
     - 524.9
     - 0 / 93,712
     - 677.5
     - 0 / 37,744
   * - glue
     - -37.7
     - 5 / 62,351
     - 77.4
     - 0 / 26,338

The worst paths of the TAP are crossings from the core clock, which are held to one core period.

.. list-table:: Builds
   :header-rows: 1

   * - figure
     - large
     - small
   * - cells, registers and macros included
     - 1,415,603
     - 495,132
   * - registers
     - 317,194
     - 119,091
   * - macros
     - 208
     - 8
   * - area (um²)
     - 649,949
     - 97,342
   * - of which macros (um²)
     - 449,474
     - 26,831
   * - worst slack, unit table (ps)
     - -37.7
     - -64.1
   * - total negative slack, unit table (ps)
     - -112.5
     - -183.9
   * - worst slack, layout estimate (ps)
     - 9
     - 49

Both builds miss setup in the unit table, each in one place. The large build misses by 37.7 ps at 5
endpoints in the redundancy intake, on the one-clock update of the summary from the registered row of
the intake's second stage (``stage_row``, which fans out to every row match of the table). The small
build misses by 64.1 ps at 4 endpoints in the ring router, from the command buffer's forward index to
its count of forwarded packets (depth 30). Neither unit changed since the runs in which they had 44.8 ps
and 147.0 ps. Synthesis's layout estimate meets the clock in both builds. The worst path of each unit is
listed below for the large build.

.. list-table:: Worst path per unit, large build
   :header-rows: 1

   * - unit
     - slack
     - depth
     - start
     - end
   * - framer
     - 105.3
     - 13
     - ``parallel_framer.staged[1]``
     - ``parallel_framer.crc[5]``
   * - inject
     - 295.6
     - 22
     - ``inject.a_flit[12]``
     - ``inject.lock_port``
   * - merge
     - 330.0
     - 18
     - ``egress.state[0][0]``
     - ``merge.out_flit[26]``
   * - egress
     - 107.9
     - 16
     - ``egress.g_port[1].crc[0]``
     - ``egress.g_port[1].buffer.storage[38][19]``
   * - root_ctrl
     - 407.7
     - 18
     - ``egress.state[0][0]``
     - ``root_ctrl.out_flit[3]``
   * - power_sched
     - 511.7
     - 12
     - ``root_ctrl.rank_write``
     - ``power_sched.g_beats[2].g_pair[13].lower_first``
   * - repair_ctrl
     - 44.7
     - 24
     - ``repair_ctrl.word_index[1]``
     - ``repair_ctrl.word_index[5]``
   * - tap
     - 2,057.0
     - 4
     - ``tap_bridge.outbound_fifo.storage[5][4]``
     - ``tap.dr_shift[6]``
   * - tap_bridge
     - 899.2
     - 13
     - ``core_reset.chain[1]``
     - ``tap_bridge.outbound_fifo.storage[0][1]``
   * - ring_router
     - 22.9
     - 25
     - ``g_node[9].node.router.cmd_buffer.forward_index[4]``
     - ``g_node[9].node.router.cmd_buffer.forward_lead[5]``
   * - node_ctrl
     - 495.5
     - 12
     - ``g_node[11].node.ctrl.request_opcode[4]``
     - ``g_node[11].node.ctrl.elements[260]``
   * - fail_capture
     - 239.3
     - 14
     - ``g_node[15].node.g_slice[1].wrapper.compare.cmp.main_fail``
     - ``g_node[15].node.fail_capture.g_slot[1].slot.feedback.free_slots[3]``
   * - march_seq
     - 235.2
     - 19
     - ``g_node[10].node.g_slice[1].sequencer.op_index[0]``
     - ``g_node[10].node.g_slice[1].sequencer.next_word[12]``
   * - mem_wrap
     - 524.9
     - 12
     - ``g_node[2].node.g_slice[1].wrapper.request_valid``
     - ``g_node[2].node.g_slice[1].wrapper.g_two_port.spare_ram.g_flops.memory[1][46]``
   * - glue
     - -37.7
     - 23
     - ``g_node[12].node.g_ra[2].intake.stage_row[0]``
     - ``g_node[12].node.g_ra[2].intake.summary[163]``

Seven paths missed the clock in earlier runs and were fixed in the RTL.

- The redundancy intake of the 144-bit array decoded its 146-bit syndrome in one clock (-201.2 ps) and
  now takes two, ahead of the one-clock update of the summary.
- The power scheduler picked through a tree of rank comparisons behind the fit check (-20.8 ps) and now
  compares every pair of ranks a clock ahead.
- The merge table added a part's count as one 32-bit ripple chain behind the part index (-142.8 ps)
  and now adds it in two halves a clock ahead of the commit.
- The merge table also decoded a part's take, completion and new fields from the table at the commit,
  which missed by about 300 ps in one run. They are now formed when the part's command word is taken,
  and the commit only writes them.
- The fail FIFO decoded its write enables from the compare's fail flag over nets of fan-out up to 139
  (-188.4 ps) and now writes from a registered stage.
- The memory wrapper wrote the spare-row RAM of the 4,096 x 146 array from the functional write inputs
  through the spare-row CAM in one clock (-43.2 ps at 316 endpoints, depth 10). On latency-2 arrays
  the spare-row RAM now runs a clock behind the main RAM from registered CAM decisions, and its read
  data takes the place of the output register, so the read latency is unchanged.
- The TAP framer's CRC took the word from the inbound FIFO's read pointer in the same clock (-29.1 ps,
  and -83.9 ps in a later run from the parallel framer's header register). The CRC now runs on the
  staged word a clock behind the input, and the CRC word is folded in as it arrives, so the framer
  has 105.3 ps.

A run is repeatable, but the slack of one unit moves by up to about 300 ps when the RTL of another unit
changes, because the worst paths run through nets of high fan-out, which the unit table leaves
unbuffered, or through adders and XOR trees that one run maps into slow chains. A slack within about
300 ps of zero is therefore not settled by one RTL state. In the large build this holds for the ring
router (22.9 ps), the repair controller (44.7 ps), the framer (105.3 ps) and the egress (107.9 ps), and
in the small build for the merge table's output register (61.2 ps) and the redundancy intake (77.4 ps).

Depth counts the cells after the launching register. The netlist before layout also has 8,291 nets
over the library's slew limit and 245 over its capacitance limit in the large build (2,885 and 74 in
the small build), all of them left to layout's buffering.

Not yet run
-----------

- Hold, which synthesis does not time, and the fast corner, for the large build. Both come with
  layout.
- Layout of the large build, which is synthesized only. The small build is laid out whole, below.
- Simulation of the large build's netlist. The small build's netlist is simulated (see the test
  plan).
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

One run of ``make pnr``, on 3 cores of a shared and heavily loaded machine, routed the whole small
build. It ran on the RTL before the latest changes to the framer, the TAP bridge, the march sequencer,
the memory wrapper and the merge table, so its figures are not those of the current RTL. Its figures, from the final report on the extracted parasitics, are:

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
