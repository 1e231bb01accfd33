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
- ``trst_n`` reaches only the asynchronous clear pins of the TAP, and its paths are false. The host
  must hold TMS high while ``trst_n`` rises and at the next rising edge of TCK (interface
  specification, Top-level ports), so the controller stays in Test-Logic-Reset whichever TCK edge
  first sees the release.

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
build fits in the time and memory of one synthesis run (see Results), so we synthesize it whole and
need no runs per unit.

An endpoint belongs to the unit in whose instance path it lies. Endpoints of ``tmb_top`` and
``tmb_node`` themselves are counted as glue. Two slack figures come out of a run:

- The unit table times the netlist with ideal clocks, loads wires by fan-out and leaves every net
  unbuffered. A net of large fan-out, which placement will buffer, is slow there, so the figure is
  pessimistic for such nets.
- The synthesis tool also estimates the layout (wire lengths, the clock tree and the buffers that layout
  adds) and synthesizes against that. It gives one slack for the whole build.

We sign off the RTL on the unit table, because the estimate leaves little margin (see Results) and
cannot show which unit is short.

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

The large build's figures come from one run of ``make synth-large`` with ``SYNTH_THREADS=2`` on the
current RTL. The small build's figures come from the synthesis step of ``make pnr`` on 3 threads (see
Layout). A separate run of ``make synth-small`` with ``SYNTH_THREADS=2`` wrote an identical netlist
and unit table, and its times and peak memory are the ones given below. The three runs shared the
machine with other jobs, at a load of 10 to 23. Slacks are in ps, from the unit table. The
redundancy analysis and the syndrome log have no instance name of their own in the table, so their
endpoints are counted as glue.

.. list-table:: Worst setup slack per unit
   :header-rows: 1

   * - unit
     - large slack
     - large failing / endpoints
     - small slack
     - small failing / endpoints
   * - framer
     - 177.8
     - 0 / 5,707
     - 133.5
     - 0 / 5,707
   * - inject
     - 559.9
     - 0 / 266
     - 445.4
     - 0 / 266
   * - merge
     - 685.5
     - 0 / 1,538
     - 639.3
     - 0 / 1,536
   * - egress
     - 232.5
     - 0 / 8,724
     - 216.7
     - 0 / 8,724
   * - root_ctrl
     - 897.6
     - 0 / 816
     - 1,051.4
     - 0 / 706
   * - power_sched
     - 423.5
     - 0 / 2,782
     - 941.2
     - 0 / 360
   * - repair_ctrl
     - 293.2
     - 0 / 4,294
     - 200.0
     - 0 / 2,154
   * - tap
     - 2,077.8
     - 0 / 171
     - 2,080.1
     - 0 / 171
   * - tap_bridge
     - 1,025.5
     - 0 / 784
     - 886.6
     - 0 / 784
   * - ring_router
     - 160.0
     - 0 / 31,083
     - 215.3
     - 0 / 7,623
   * - node_ctrl
     - 508.9
     - 0 / 55,584
     - 688.6
     - 0 / 13,732
   * - fail_capture
     - 404.0
     - 0 / 73,792
     - 563.2
     - 0 / 11,812
   * - march_seq
     - 404.0
     - 0 / 14,304
     - 759.7
     - 0 / 3,544
   * - mem_wrap
     - 256.5
     - 0 / 98,512
     - 335.0
     - 0 / 38,488
   * - glue
     - 176.3
     - 0 / 75,696
     - 220.1
     - 0 / 29,148

The worst paths of the TAP are crossings from the core clock, which are held to one core period.

.. list-table:: Builds
   :header-rows: 1

   * - figure
     - large
     - small
   * - cells, registers and macros included
     - 1,539,785
     - 518,128
   * - registers
     - 341,103
     - 123,805
   * - macros
     - 208
     - 8
   * - area (um²)
     - 667,241
     - 100,571
   * - worst slack, unit table (ps)
     - 160.0
     - 133.5
   * - total negative slack, unit table (ps)
     - 0.0
     - 0.0
   * - worst slack, layout estimate (ps)
     - 19.7
     - 11.2
   * - wall time of the make target
     - 10 min 25 s
     - 3 min 28 s
   * - processor time of synthesis (s)
     - 398
     - 126
   * - processor time of the make target (s)
     - 623
     - 186
   * - peak memory of synthesis (GB)
     - 4.3
     - 1.5

Both builds meet the clock of 2,353 ps in the unit table, with no failing endpoint. The worst path of
the large build is in the command buffer of the ring router of node 11, from its forward index to
``forward_packets[4]``, and that of the small build is the TAP framer's CRC, from the staged word to
``tap_framer.crc[19]``. The latest path of synthesis's layout estimate is the ECC decode of node 1 in
both builds, from ``spare_select`` to a status bit of the decode register. The registered port holds
are endpoints of the injection and keep at least the slack of its row.

The processor time and peak memory of synthesis are the figures the tool reports once the netlist is
written, and the make target spends the rest of its time on the unit table and its path reports. For
the make targets, ``time`` reported 618 s of user and 5 s of system time in the large build and 185 s
and 1.5 s in the small one, and no peak memory. In ``make pnr``, synthesis of the small build with its
stages and the RTL reference for equivalence checking took 213 s of processor time and 3.2 GB at its
peak.

The 200 worst endpoints of the large build reach 335.5 ps. They are 58 bits of the summaries of three
redundancy intakes (267.0 ps and up) and 23 bits of the repair controller's signature, all from the
fuse port's read code (300.5 ps and up). The rest are 53 bits of the syndrome logs' counts and event
numbers, most of them from the node controller's payload register, 32 CRC bits of the two framers, 16
bits of two ring routers' command buffers and credits, all from their forward index, 12 more bits of
the repair controller, all from its word index, 4 bits of an ECC decode register and 2 CRC bits of the
egress, each group led by the worst endpoint of its row in the table. The 200 worst endpoints of the
small build reach 323.6 ps. They are 74 bits of the repair controller's signature, all from the fuse
port's read code (271.3 ps and up), 29 bits of the TAP framer's packet store output from the
injection's flit register (284.6 ps and up) and 19 bits of one packet store word from the framer's
idle count (323.5 ps and up). The rest are 29 CRC bits of the two framers, 24 bits of the syndrome
logs' counts and event numbers, 12 more bits of the repair controller, all from its word index, 7 CRC
bits of the egress and 6 bits of two ring routers' command buffers, each group led by the worst
endpoint of its row in the table.

The ECC arrays (slot 2 of every node) add the longest new paths of the memory wrapper:

- The functional read decode. The worst endpoint of the memory wrapper in both builds is a status bit
  of the ECC decode register, reached from the spare-row select (``spare_select``) through the read
  steering and the decoder. All but two of the wrapper's 20 worst endpoints are decode register bits
  in the large build, the 20th with 428.5 ps, and all 20 in the small build, the 20th with 547.6 ps.
- The write into an ECC array, from the functional write data through the write data select, the
  encoder and the column selects to the write data of a main RAM macro. In the large build two of the
  wrapper's 20 worst endpoints are such macro inputs (bit 28 of two macros of node 14, 352.8 ps), and
  in the small build none is. After routing these are the worst setup paths from the core inputs,
  and the worst setup paths of the small build at ``BC`` (see Layout).
- The syndrome log. Its worst endpoint in the large build is a bit of the count of events that slot 2
  of node 6 could not log, reached from the node controller's payload register over 22 cells. In the
  small build it is the count of entries returned by a READ_ECC, from the same register. After
  routing this count has the worst setup slack of the small build at ``WC``.

.. list-table:: Worst path per unit, large build
   :header-rows: 1

   * - unit
     - slack
     - depth
     - start
     - end
   * - framer
     - 177.8
     - 16
     - ``tap_framer.staged[6]``
     - ``tap_framer.crc[19]``
   * - inject
     - 559.9
     - 21
     - ``inject.a_flit[12]``
     - ``inject.lock_valid``
   * - merge
     - 685.5
     - 15
     - ``inject.a_flit[12]``
     - ``merge.entry[5][26]``
   * - egress
     - 232.5
     - 17
     - ``egress.g_port[1].crc[4]``
     - ``egress.g_port[1].crc[22]``
   * - root_ctrl
     - 897.6
     - 13
     - ``inject.outstanding[5]``
     - ``root_ctrl.idle_words[32]``
   * - power_sched
     - 423.5
     - 13
     - ``root_ctrl.rank_write_index[0]``
     - ``power_sched.g_beats[7].g_pair[59].lower_first``
   * - repair_ctrl
     - 293.2
     - 23
     - ``repair_ctrl.word_index[4]``
     - ``repair_ctrl.state[2]``
   * - tap
     - 2,077.8
     - 4
     - ``tap_bridge.outbound_fifo.storage[5][24]``
     - ``tap.dr_shift[26]``
   * - tap_bridge
     - 1,025.5
     - 19
     - ``core_reset.chain[1]``
     - ``tap_bridge.outbound_answers[3]``
   * - ring_router
     - 160.0
     - 26
     - ``g_node[11].node.router.cmd_buffer.forward_index[5]``
     - ``g_node[11].node.router.cmd_buffer.forward_packets[4]``
   * - node_ctrl
     - 508.9
     - 12
     - ``core_reset.chain[1]``
     - ``g_node[9].node.ctrl.elements[132]``
   * - fail_capture
     - 404.0
     - 14
     - ``g_node[4].node.g_slice[0].wrapper.compare.cmp.main_fail``
     - ``g_node[4].node.fail_capture.g_slot[0].slot.feedback.free_slots[3]``
   * - march_seq
     - 404.0
     - 18
     - ``g_node[10].node.g_slice[2].sequencer.state[2]``
     - ``g_node[10].node.g_slice[2].sequencer.pause_left[0]``
   * - mem_wrap
     - 256.5
     - 22
     - ``g_node[1].node.g_slice[2].wrapper.spare_select``
     - ``g_node[1].node.g_slice[2].wrapper.g_ecc_read.decoder.decode_status[8]``
   * - glue
     - 176.3
     - 22
     - ``g_node[6].node.ctrl.payload[4]``
     - ``g_node[6].node.ecc_log.g_slot[2].g_ecc.not_logged_count[11]``

.. list-table:: Worst path per unit, small build
   :header-rows: 1

   * - unit
     - slack
     - depth
     - start
     - end
   * - framer
     - 133.5
     - 17
     - ``tap_framer.staged[0]``
     - ``tap_framer.crc[19]``
   * - inject
     - 445.4
     - 21
     - ``inject.a_flit[11]``
     - ``inject.a_flit[2]``
   * - merge
     - 639.3
     - 21
     - ``egress.g_port[0].source[0]``
     - ``merge.out_flit[7]``
   * - egress
     - 216.7
     - 18
     - ``egress.g_port[0].crc[0]``
     - ``egress.g_port[0].crc[19]``
   * - root_ctrl
     - 1,051.4
     - 13
     - ``inject.outstanding[5]``
     - ``root_ctrl.rank_write_data[0]``
   * - power_sched
     - 941.2
     - 12
     - ``root_ctrl.rank_write_index[1]``
     - ``power_sched.g_beats[2].g_pair[11].lower_first``
   * - repair_ctrl
     - 200.0
     - 23
     - ``repair_ctrl.word_index[2]``
     - ``repair_ctrl.word_index[2]``
   * - tap
     - 2,080.1
     - 3
     - ``tap_bridge.outbound_fifo.storage[0][23]``
     - ``tap.dr_shift[25]``
   * - tap_bridge
     - 886.6
     - 11
     - ``core_reset.chain[1]``
     - ``tap_bridge.outbound_fifo.storage[0][4]``
   * - ring_router
     - 215.3
     - 28
     - ``g_node[1].node.router.cmd_buffer.forward_index[4]``
     - ``g_node[1].node.router.cmd_buffer.forward_packets[4]``
   * - node_ctrl
     - 688.6
     - 19
     - ``g_node[0].node.ctrl.payload[4]``
     - ``g_node[0].node.ctrl.run_flags[68]``
   * - fail_capture
     - 563.2
     - 28
     - ``g_node[0].node.g_slice[2].wrapper.compare.cmp.main_fail``
     - ``g_node[0].node.fail_capture.g_slot[2].slot.fail_rows[14]``
   * - march_seq
     - 759.7
     - 21
     - ``g_node[1].node.g_slice[1].sequencer.op_index[0]``
     - ``g_node[1].node.g_slice[1].sequencer.next_word[0]``
   * - mem_wrap
     - 335.0
     - 20
     - ``g_node[1].node.g_slice[2].wrapper.spare_select``
     - ``g_node[1].node.g_slice[2].wrapper.g_ecc_read.decoder.decode_status[9]``
   * - glue
     - 220.1
     - 29
     - ``g_node[3].node.ctrl.payload[1]``
     - ``g_node[3].node.ecc_log.ctrl.entries_returned[1]``

Twelve paths missed the clock in earlier runs and were fixed in the RTL.

- The redundancy intake of the 144-bit array decoded its 146-bit syndrome in one clock (-201.2 ps) and
  now takes two, ahead of the one-clock update of the summary.
- The redundancy intake then compared the registered row of its second stage (``stage_row``, which
  fans out to every row match) with the failing-cell table and the must-repair rows in the clock of
  the summary update (-25.2 ps at 20 endpoints in the large build). The compare now runs in the second
  decode stage, a clock ahead of the update. The record ahead can only fill free entries in that
  clock, so a free entry is taken to match when the two records have the same row.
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
  staged word a clock behind the input, and the CRC word is folded in as it arrives.
- The egress wrote a port's CRC word into its response buffer straight from the CRC register
  (-9.9 ps at 37 endpoints in the large build). The CRC word is now registered ahead of the buffer,
  so the buffer's write data always comes from a register.
- A first version of that egress fix made the small build miss by 26.2 ps at one endpoint in the
  merge, on a path from the parallel framer's error phase through the egress arbiter's pick and take
  to the merge's output register. A stale response is now taken in the clock after its pick, and the
  sources' ready comes from the registered source.
- The syndrome log's READ_ECC snapshot registers took their load enable from the node controller's
  read pulse, late in the decode clock (-10.1 ps in the small build and -95.2 ps in the large one).
  The snapshot now loads in every clock and holds no entries, and the log presents the entries from
  its storage in the clock after the read.

A run is repeatable, but the slack of one unit moves by up to about 450 ps when the RTL of another unit
changes, because the worst paths run through nets of high fan-out, which the unit table leaves
unbuffered, or through adders and XOR trees that one run maps into slow chains. A slack within about
450 ps of zero is therefore not settled by one RTL state, and a change of the constraints redraws
the netlist in the same way. In the large build this holds for every unit but the injection, the
merge, the root controller, the node controller, the TAP and the TAP bridge. In the small build it
holds for the framer, the repair controller, the ring router, the egress, the syndrome log in the glue
row, the memory wrapper and the injection.

Depth counts the cells after the launching register. The netlist before layout also has 8,936 nets
over the library's slew limit and 221 over its capacitance limit in the large build (2,795 and 66 in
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
every unit and the slot whose array is built from ``fakeram7_2048x39`` macros. Setup is signed off at
the slow corner (``WC``) and hold at the fast one (``BC``), and both are checked at both corners on
the routed, extracted layout. The floorplan starts at 40% utilization, and hold is repaired to a
margin of 20 ps (``HOLD_SLACK_MARGIN``). The tools and the reports that ``make pnr`` reads are
described with the tools.

Results after routing
~~~~~~~~~~~~~~~~~~~~~

The figures below come from one run of ``make pnr PNR_CORES=3`` as one command, on the current RTL.
It shared the machine with other jobs, at a load of 10 to 23. In one build folder it ran synthesis,
the layout to ``finish`` with the GDS merge, the report, and then the two jobs of equivalence, one
after the other. The synthesized netlist is the small build's under Results above. The timing
figures come from the final report on the extracted parasitics.

.. list-table:: Small build after routing
   :header-rows: 1

   * - figure
     - value
     - target
   * - instances, fill and tap cells included
     - 1,417,272
     - 
   * - cell area, fill excluded
     - 104,534 um²
     - 
   * - utilization
     - 41.5%
     - 
   * - worst setup slack at ``WC``
     - +813.97 ps
     - no negative slack
   * - worst hold slack at ``WC``
     - +30.42 ps
     - no negative slack
   * - worst setup slack at ``BC``
     - +1,349.77 ps
     - no negative slack
   * - worst hold slack at ``BC``
     - +18.62 ps
     - no negative slack
   * - router DRC violations
     - 0
     - 0
   * - unrouted nets
     - 0 of 548,257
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

Nine of the ten worst setup endpoints of ``clk`` at ``WC`` are bits of the syndrome logs of nodes 3
and 1 (the count of entries returned by a READ_ECC and the log count). The worst of them,
``ecc_log.ctrl.entries_returned[1]`` of node 3, is reached from the log's head number through two
chains of full adders. The tenth is ``repair_ctrl.word_index[2]`` with 845.59 ps. At ``BC`` the worst
setup endpoint is bit 34 of the write data of a main RAM macro of slot 2 in node 2, where the array is
protected by ECC, reached from the input ``func_write_data[1499]`` through the encoder. The worst
endpoint of the netlist in synthesis, ``tap_framer.crc[19]``, is not among the ten worst endpoints of
``clk`` at ``WC`` after routing. The worst hold endpoint at ``WC`` is ``scan.step_out[1]`` of node 2,
from the input ``scan_out[17]``, and on ``tck`` the worst keeps 96.40 ps. At ``BC`` the worst hold
endpoint is a bit of the expected background in the compare of slot 2 in node 3, from the march
sequencer's background register, and on ``tck`` it is ``tap_bridge.snapshot[16]`` (+19.67 ps). The
tree of ``clk`` has 123,388 sinks. After routing its rising edge reaches the registers and macros
339.4 to 546.3 ps after the clock port at ``WC`` and 201.1 to 320.3 ps at ``BC``. The reference pin of
the core port delays sits at 478.9 to 502.6 ps at ``WC`` and 283.1 to 296.1 ps at ``BC``, in the upper
half of that range.

.. list-table:: Worst core port paths after routing (ps)
   :header-rows: 1

   * - check
     - ``WC``
     - ``BC``
   * - input setup
     - +860.76
     - +1,349.77
   * - input hold
     - +30.42
     - +30.90
   * - output setup
     - +1,046.85
     - +1,472.03
   * - output hold
     - +108.15
     - +34.95

After the clock tree no endpoint was short of setup, with 653.8 ps to spare. The setup repair sizes
cells for area as well as slack, so it still resized 10,490 cells, replaced 2,219 buffers by 1,184 new
ones, swapped the pins of 686 cells and rebuilt 814 cones of logic, and left 805.3 ps. The hold repair
then found 702 endpoints short of the hold margin (worst -15.5 ps) and inserted 1,062 hold buffers.
After global routing no endpoint missed setup, with 807.5 ps to spare. The setup repair there was
taken back, because timed in full it ended worse than it began. 150 endpoints were short of the hold
margin but none below zero (worst +10.9 ps), and the repair inserted 723 more hold buffers and resized
225 cells.

Both equivalence jobs passed with exit 0. They leave the registers free rather than pairing them one
to one, do not look for glitches on clocks and resets, and compare the 8 macros at their pins. The
synthesized netlist was proved against the RTL on 2 threads, with an X of the RTL free to take any
value and the stages of synthesis as hints, and took 12.1 GB of memory at its peak. The routed
netlist was proved against the synthesized one with 1.7 GB at its peak. Together they prove the
routed netlist equal to the RTL.

.. list-table:: Wall time of each step (s)
   :header-rows: 1

   * - step
     - time
   * - synthesis with its stages and reference
     - 153
   * - netlist read, floorplan, macros, taps and power grid
     - 59
   * - global placement
     - 127
   * - resizing and detailed placement
     - 103
   * - clock tree and its repair
     - 235
   * - global routing and its repair
     - 102
   * - detailed routing
     - 162
   * - fill and final report
     - 110
   * - GDS merge
     - 73
   * - layout in all, steps above from the netlist read on
     - 1,052
   * - equivalence, synthesized netlist against the RTL
     - 456
   * - equivalence, routed netlist against the synthesized one
     - 46

The layout steps above take 972.1 s together. The rest of the layout's time is spent between them, in
the make rules and the setup of the GDS merge. The whole command took 28 min 28 s (1,708 s) of wall
time, 1,707 s of it in its four timed steps, and ``time`` reported 2,267 s of user and 158 s of
system time.

Port delays and the clock tree
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The first layout runs counted the core port delays from the ideal clock at the port, while the clock
reached the registers behind the ports an insertion delay later. The hold repair then padded every
functional input by about that delay, and the padding cost setup, which the first run missed at
``WC``. That port timing was wrong on its own terms, because the flops on the far side of the core
ports are on the same chip clock tree as the block's. The core port delays now count from the clock
at the last flop of the core reset synchronizer, a leaf of the block's own tree (see Constraints
above). The values of the delays and every clock and layout setting stayed as they were.

An RTL job of equivalence in an earlier run, with a shorter budget on a loaded machine, ended with
no answer after its guide through the stages of synthesis gave up. We did not find which share of
time, memory or disk the guide passed. The job of this run closed with the guide.

Not run on the layout:

- A DRC of the GDS beyond the router's own check, for which the flow has no ASAP7 sign-off deck.
- Simulation of the routed netlist.
