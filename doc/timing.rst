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
to the flop and the wire outside the block. Their flops hang on the same chip clock tree as the block's
own, so their clock arrives with a comparable insertion delay. The delays of the core ports therefore
count from the clock at a leaf of the block's tree, the clock pin of the last flop of the core reset
synchronizer (``-reference_pin``), and not from the clock port. With ideal clocks, as in synthesis and
placement, that is the clock edge itself. After the clock tree is built, the launch of an input and the
capture of an output take that pin's latency at each corner. The host drives TMS and TDI after the
falling edge of TCK and samples TDO on the rising edge, over up to 4 ns of board trace and probe card
each way. Inputs are driven by a ``BUFx2`` cell and outputs carry 4 fF.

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

We sign off the RTL on the unit table, because the estimate leaves little margin (8 ps in the large
build and 63 ps in the small one) and cannot show which unit is short.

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

The figures below come from one run of ``make synth-large`` and one of ``make synth-small`` on the
current RTL, with two threads and the macro mapping in the RAM wrappers. Slacks are in ps, from the
unit table. The redundancy analysis has no instance name of its own in the table, so its endpoints
are counted as glue.

.. list-table:: Worst setup slack per unit
   :header-rows: 1

   * - unit
     - large slack
     - large failing / endpoints
     - small slack
     - small failing / endpoints
   * - framer
     - 30.6
     - 0 / 5,707
     - 131.1
     - 0 / 5,707
   * - inject
     - 372.7
     - 0 / 266
     - 543.7
     - 0 / 266
   * - merge
     - 536.2
     - 0 / 1,538
     - 157.9
     - 0 / 1,536
   * - egress
     - -9.9
     - 37 / 8,512
     - 253.3
     - 0 / 8,512
   * - root_ctrl
     - 535.9
     - 0 / 816
     - 725.0
     - 0 / 706
   * - power_sched
     - 528.0
     - 0 / 2,782
     - 915.1
     - 0 / 360
   * - repair_ctrl
     - 147.6
     - 0 / 4,294
     - 240.2
     - 0 / 2,154
   * - tap
     - 2,064.0
     - 0 / 171
     - 2,067.1
     - 0 / 171
   * - tap_bridge
     - 997.9
     - 0 / 756
     - 897.8
     - 0 / 756
   * - ring_router
     - 194.3
     - 0 / 31,083
     - 131.4
     - 0 / 7,623
   * - node_ctrl
     - 555.2
     - 0 / 53,087
     - 533.4
     - 0 / 13,259
   * - fail_capture
     - 383.4
     - 0 / 70,912
     - 660.5
     - 0 / 11,452
   * - march_seq
     - 289.6
     - 0 / 14,224
     - 697.7
     - 0 / 3,524
   * - mem_wrap
     - 608.6
     - 0 / 93,712
     - 773.6
     - 0 / 37,744
   * - glue
     - -25.2
     - 20 / 62,350
     - 293.2
     - 0 / 26,338

The worst paths of the TAP are crossings from the core clock, which are held to one core period.

.. list-table:: Builds
   :header-rows: 1

   * - figure
     - large
     - small
   * - cells, registers and macros included
     - 1,414,694
     - 496,629
   * - registers
     - 317,260
     - 119,158
   * - macros
     - 208
     - 8
   * - area (um²)
     - 649,926
     - 97,472
   * - worst slack, unit table (ps)
     - -25.2
     - 131.1
   * - total negative slack, unit table (ps)
     - -571.2
     - 0.0
   * - worst slack, layout estimate (ps)
     - 8
     - 63

The small build meets the clock in the unit table. The large build misses by 25.2 ps at 20 endpoints
in the redundancy intake, on the one-clock update of the summary from the registered row of the
intake's second stage (``stage_row``, which fans out to every row match of the table), and by 9.9 ps
at 37 endpoints in the egress, from a port's CRC register to its response buffer. Neither unit
changed since runs in which they met. Synthesis's layout estimate meets the clock in both builds. The
worst path of each unit is listed below for the large build.

.. list-table:: Worst path per unit, large build
   :header-rows: 1

   * - unit
     - slack
     - depth
     - start
     - end
   * - framer
     - 30.6
     - 15
     - ``parallel_framer.staged[6]``
     - ``parallel_framer.crc[21]``
   * - inject
     - 372.7
     - 21
     - ``inject.a_flit[13]``
     - ``inject.last_port``
   * - merge
     - 536.2
     - 16
     - ``egress.state[0][0]``
     - ``merge.out_flit[26]``
   * - egress
     - -9.9
     - 16
     - ``egress.g_port[1].crc[4]``
     - ``egress.g_port[1].buffer.storage[115][19]``
   * - root_ctrl
     - 535.9
     - 17
     - ``egress.state[0][0]``
     - ``root_ctrl.out_flit[30]``
   * - power_sched
     - 528.0
     - 11
     - ``root_ctrl.rank_write``
     - ``power_sched.g_beats[3].g_pair[63].lower_first``
   * - repair_ctrl
     - 147.6
     - 24
     - ``repair_ctrl.word_index[1]``
     - ``repair_ctrl.state[2]``
   * - tap
     - 2,064.0
     - 4
     - ``tap_bridge.outbound_fifo.storage[2][29]``
     - ``tap.dr_shift[31]``
   * - tap_bridge
     - 997.9
     - 13
     - ``core_reset.chain[1]``
     - ``tap_bridge.outbound_fifo.storage[0][0]``
   * - ring_router
     - 194.3
     - 25
     - ``g_node[9].node.router.cmd_buffer.forward_index[4]``
     - ``g_node[9].node.router.cmd_buffer.forward_lead[5]``
   * - node_ctrl
     - 555.2
     - 12
     - ``core_reset.chain[1]``
     - ``g_node[5].node.ctrl.elements[320]``
   * - fail_capture
     - 383.4
     - 14
     - ``g_node[15].node.g_slice[0].wrapper.compare.cmp.main_fail``
     - ``g_node[15].node.fail_capture.g_slot[0].slot.feedback.free_slots[3]``
   * - march_seq
     - 289.6
     - 20
     - ``g_node[15].node.g_slice[0].sequencer.op_index[0]``
     - ``g_node[15].node.g_slice[0].sequencer.next_word[3]``
   * - mem_wrap
     - 608.6
     - 12
     - ``g_node[4].node.g_slice[0].wrapper.request_valid``
     - ``g_node[4].node.g_slice[0].wrapper.g_two_port.spare_ram.g_flops.memory[0][3]``
   * - glue
     - -25.2
     - 21
     - ``g_node[15].node.g_ra[2].intake.stage_row[0]``
     - ``g_node[15].node.g_ra[2].intake.summary[146]``

Eight paths missed the clock in earlier runs and were fixed in the RTL.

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
- The repair controller read a fuse entry's two words through the signature mux into the write
  decode of the chain image in one clock (-141.6 ps at 691 endpoints in the large build, after a
  change of the port constraints redrew the netlist). The words are now registered a clock before
  the write.
- The TAP framer's CRC took the word from the inbound FIFO's read pointer in the same clock (-29.1 ps,
  and -83.9 ps in a later run from the parallel framer's header register). The CRC now runs on the
  staged word a clock behind the input, and the CRC word is folded in as it arrives, so the framer
  has 105.3 ps.

A run is repeatable, but the slack of one unit moves by up to about 300 ps when the RTL of another unit
changes, because the worst paths run through nets of high fan-out, which the unit table leaves
unbuffered, or through adders and XOR trees that one run maps into slow chains. A slack within about
300 ps of zero is therefore not settled by one RTL state. The change of the port constraints between
the two layout runs redrew the netlist in the same way. In the large build this holds for the framer
(30.6 ps), the repair controller (147.6 ps), the ring router (194.3 ps) and the march sequencer
(289.6 ps) beside the two misses, and in the small build for the framer (131.1 ps), the ring router
(131.4 ps), the merge table (157.9 ps), the repair controller (240.2 ps), the egress (253.3 ps) and
the redundancy intake (293.2 ps).

Depth counts the cells after the launching register. The netlist before layout also has 8,233 nets
over the library's slew limit and 247 over its capacitance limit in the large build (2,911 and 42 in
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
every unit and the slot whose array is built from ``fakeram7_2048x39`` macros, and its netlist in the
second run below has 494,801 cells, 119,091 of them registers, and 8 macros. Setup is signed off at
the slow corner (``WC``) and hold at the fast one (``BC``), and both are checked at both corners on
the routed, extracted layout. The floorplan starts at 40% utilization, and hold is repaired to a
margin of 20 ps (``HOLD_SLACK_MARGIN``). The tools and the reports that ``make pnr`` reads are
described with the tools.

Results
~~~~~~~

The figures below come from the second run of ``make pnr``, on the RTL before the latest changes to
the fuse port and the repair controller, on 3 cores of a shared machine. Its steps ran through their
own make rules in one build folder: the layout, the RTL job of equivalence while the layout ran, then
the report and the layout job of equivalence. The flow ran to ``finish``, the GDS merge included. The
timing figures come from the final report on the extracted parasitics.

.. list-table:: Small build after routing
   :header-rows: 1

   * - figure
     - value
     - target
   * - instances, fill and tap cells included
     - 1,352,515
     - 
   * - cell area
     - 100,959 um²
     - 
   * - utilization
     - 41.4%
     - 
   * - worst setup slack at ``WC``
     - +836.53 ps
     - no negative slack
   * - worst hold slack at ``WC``
     - +25.46 ps
     - no negative slack
   * - worst setup slack at ``BC``
     - +1,371.58 ps
     - no negative slack
   * - worst hold slack at ``BC``
     - +17.45 ps
     - no negative slack
   * - router DRC violations
     - 0
     - 0
   * - unrouted nets
     - 0 of 522,247
     - 0
   * - ports without a minimum or maximum delay, untimed endpoints
     - 0
     - 0
   * - equivalence, synthesized netlist against the RTL
     - proved
     - proved
   * - equivalence, routed netlist against the synthesized one
     - proved
     - proved

The worst setup endpoint at ``WC`` is ``repair_ctrl.state[2]``, and the worst hold endpoint at both
corners is ``power_grant[0]`` of node 0. The tree of ``clk`` has 118,676 sinks. After routing its
rising edge reaches the registers and macros 259.7 to 520.6 ps after the clock port at ``WC`` and
155.4 to 307.9 ps at ``BC``. The reference pin of the core port delays sits at 473.8 to 504.4 ps at
``WC`` and 275.9 to 294.2 ps at ``BC``, in the upper half of that range.

.. list-table:: Worst core port paths after routing (ps)
   :header-rows: 1

   * - check
     - ``WC``
     - ``BC``
   * - input setup
     - +906.80
     - +1,371.58
   * - input hold
     - +32.96
     - +29.09
   * - output setup
     - +959.02
     - +1,415.79
   * - output hold
     - +88.54
     - +30.49

Both equivalence jobs passed with exit 0, with registers free (``mode: replace``), ``control_rule: off``
and the 8 macros compared at their pins. The synthesized netlist was proved against the RTL in 1,283 s
on 2 threads, with ``golden_x: dont_care`` and the stages of synthesis as hints, and took 12.7 GB of
memory at its peak. The routed netlist was proved against the synthesized one in 38 s. Together they
prove the routed netlist equal to the RTL.

Changes since the first run
~~~~~~~~~~~~~~~~~~~~~~~~~~~

The first run of ``make pnr``, on the RTL before the latest changes to the framer, the TAP bridge, the
march sequencer, the memory wrapper and the merge table, missed setup at ``WC`` by 91.36 ps. Its
worst path ran from the input ``func_write_data[591]`` to ``memory[49][15]`` of the flop RAM of node 1,
slot 0. Of its 2,964.5 ps of arrival, 55 hold buffers took 2,163.6 ps. The core port delays then
counted from the ideal clock at the port, while the clock reached the registers behind them 417.7 to
680.9 ps later, so the hold repair padded every functional input by about the insertion delay. After
the clock tree 32,897 endpoints missed hold (worst -553.9 ps), and the repair inserted 108,188 hold
buffers there and 10,159 after global routing. The routed layout met hold by 13.03 ps and kept every
net routed with no router DRC violation, but setup had only 0.10 ps left before detailed routing.

That port timing was wrong on its own terms. The flops on the far side of the core ports are on the same
chip clock tree as the block's, so their clock also arrives after an insertion delay. Between the two
runs we changed the constraints, and the core port delays now count from the clock at the last flop of
the core reset synchronizer, a leaf of the block's own tree (see Constraints above). The values of the
delays (470.6 ps maximum, 40 ps and -20 ps minimum) did not change, and neither did any clock or layout
setting. The RTL did change, as said above.

With the change, 824 endpoints missed hold after the clock tree (worst -48.5 ps). The repair inserted
1,450 hold buffers there and 1,400 after global routing. Setup had 838.4 ps to spare after the clock
tree and 820.4 ps after global routing.

The change also moves synthesis, which reads the same file. The netlist is drawn anew, and the unit
table of ``make synth`` on 3 threads moves as below, while the RTL stays the same. We ran the small
build under both sets of constraints and took the large build's former figure from the known issues.
The miss of the small build is inside the repair controller, from ``entry_index`` to
``chain_driver.image`` over unbuffered nets of fan-out 44 to 65, and layout met it. The netlist of
``make synth-small`` under the current constraints is the one laid out, and it passes ``make gate-small``
(``smoke`` and ``diag_full_rate``, and the release from reset from X with every control output known).

.. list-table:: Unit table of the RTL of the second run under each set of constraints
   :header-rows: 1

   * - build
     - former constraints
     - current constraints
   * - large
     - -37.7 ps at 5 endpoints, redundancy intake (known issues)
     - +16.5 ps, framer
   * - small
     - -64.1 ps at 4 endpoints, ring router
     - -77.4 ps at 44 endpoints, repair controller

The RTL job of equivalence ran the same job file in both runs. In the first run it had a budget of
4,000 s and ran beside the flow on a loaded machine. Its guide through the stages of synthesis passed
its share of time, memory or disk, the job started again without it, and the budget ran out with no
answer. In the second run, with the default budget of 5,400 s, the guide finished and the proof closed.
We did not find which share the first job passed.

.. list-table:: Wall time of each step (s)
   :header-rows: 1

   * - step
     - first run
     - second run
   * - synthesis with its stages and reference
     - 535
     - 345
   * - floorplan, macros, taps and power grid
     - 107
     - 105
   * - global placement
     - 1,168
     - 535
   * - resizing and detailed placement
     - 419
     - 404
   * - clock tree and its repair
     - 1,076
     - 674
   * - global routing and its repair
     - 923
     - 136
   * - detailed routing
     - 459
     - 296
   * - fill and final report
     - 191
     - 183
   * - GDS merge
     - stopped
     - 109
   * - equivalence, synthesized netlist against the RTL
     - 4,002, no answer
     - 1,283
   * - equivalence, routed netlist against the synthesized one
     - 55
     - 38

Not run on the layout:

- ``make pnr`` as one command. Its three steps ran through their own rules on the same results.
- A DRC of the GDS beyond the router's own check, for which the flow has no ASAP7 sign-off deck.
- Simulation of the routed netlist.
