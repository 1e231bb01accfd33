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
current RTL, with the TAP epoch mend. The small build's figures come from the synthesis step of
``make pnr`` on 3 threads (see Layout). A separate run of ``make synth-small`` with
``SYNTH_THREADS=2`` wrote an identical netlist and unit table, and its times and peak memory are the
ones given below. The three runs shared the machine with other jobs, at a load of about 10 to 20, and
the large build's run began while the equivalence jobs of ``make pnr`` were still running. Slacks are
in ps, from the unit table. The redundancy analysis and the syndrome log have no instance name of
their own in the table, so their endpoints are counted as glue.

.. list-table:: Worst setup slack per unit
   :header-rows: 1

   * - unit
     - large slack
     - large failing / endpoints
     - small slack
     - small failing / endpoints
   * - framer
     - 145.0
     - 0 / 5,707
     - 141.7
     - 0 / 5,707
   * - inject
     - 290.0
     - 0 / 291
     - 531.8
     - 0 / 291
   * - merge
     - 677.9
     - 0 / 1,538
     - 708.5
     - 0 / 1,536
   * - egress
     - 187.4
     - 0 / 8,727
     - 198.4
     - 0 / 8,727
   * - root_ctrl
     - 831.2
     - 0 / 816
     - 862.4
     - 0 / 706
   * - power_sched
     - 459.9
     - 0 / 2,782
     - 905.5
     - 0 / 360
   * - repair_ctrl
     - 237.4
     - 0 / 4,294
     - 203.6
     - 0 / 2,154
   * - tap
     - 2,079.1
     - 0 / 171
     - 2,079.6
     - 0 / 171
   * - tap_bridge
     - 949.8
     - 0 / 784
     - 1,010.8
     - 0 / 784
   * - ring_router
     - 258.8
     - 0 / 31,083
     - 367.5
     - 0 / 7,623
   * - node_ctrl
     - 465.5
     - 0 / 55,584
     - 785.8
     - 0 / 13,730
   * - fail_capture
     - 281.4
     - 0 / 73,792
     - 554.1
     - 0 / 11,812
   * - march_seq
     - 210.6
     - 0 / 14,304
     - 542.0
     - 0 / 3,544
   * - mem_wrap
     - 354.7
     - 0 / 98,512
     - 343.4
     - 0 / 38,488
   * - glue
     - 200.6
     - 0 / 75,696
     - 257.3
     - 0 / 29,148

The worst paths of the TAP are crossings from the core clock, which are held to one core period.

.. list-table:: Builds
   :header-rows: 1

   * - figure
     - large
     - small
   * - cells, registers and macros included
     - 1,541,898
     - 517,719
   * - registers
     - 341,131
     - 123,831
   * - macros
     - 208
     - 8
   * - area (um²)
     - 667,511
     - 100,551
   * - worst slack, unit table (ps)
     - 145.0
     - 141.7
   * - total negative slack, unit table (ps)
     - 0.0
     - 0.0
   * - worst slack, layout estimate (ps)
     - 10.0
     - 24.8
   * - wall time of the make target
     - 18 min 50 s
     - 6 min 14 s
   * - processor time of synthesis (s)
     - 663
     - 224
   * - processor time of the make target (s)
     - 950
     - 311
   * - peak memory of synthesis (GB)
     - 4.2
     - 1.6

Both builds meet the clock of 2,353 ps in the unit table, with no failing endpoint. The worst path of
both builds is the parallel framer's CRC, from the staged word to ``parallel_framer.crc[21]`` in the
large build and to ``parallel_framer.crc[19]`` in the small one. The latest path of synthesis's layout
estimate is the ECC decode of node 9 in the large build and of node 3 in the small one, from
``spare_select`` to a status bit of the decode register. The registered port holds
are endpoints of the injection and keep at least the slack of its row.

The processor time and peak memory of synthesis are the figures the tool reports once the netlist is
written, and the make target spends the rest of its time on the unit table and its path reports. For
the make targets, ``time`` reported 942 s of user and 8 s of system time in the large build and 307 s
and 3.2 s in the small one, and no peak memory. In ``make pnr``, synthesis of the small build with its
stages and the RTL reference for equivalence checking took 322 s of processor time and 3.0 GB at its
peak.

The 200 worst endpoints of the large build reach 277.4 ps. They are 142 bits of the summaries of the
redundancy intakes of slot 2 in nodes 1 and 7, all from the intake's second stage (209.9 ps and up).
The rest are 22 bits of the syndrome logs' counts and event numbers, the counts from the node
controller's payload register and the event numbers from a march sequencer's operation index, 18 CRC
bits of the two framers, 11 bits of the repair controller, all from its word index, 5 CRC bits of the
egress, one bit of a march sequencer's pause count and one bit of a ring router's command buffer, each
group led by the worst endpoint of its row in the table. The 200 worst endpoints of the small build
reach 367.1 ps. They are 87 bits of the repair controller's signature, all from the fuse port's read
code (341.9 ps and up). The rest are 46 CRC bits of the two framers, 21 CRC bits of the egress, 19
bits of the syndrome logs' counts and event numbers, 12 more bits of the repair controller, all from
its word index, and 2 status bits of an ECC decode register, each group led by the worst endpoint of
its row in the table, then 9 bits of a scan node's shift index (337.5 ps) and 4 bits of one redundancy
intake's summary (360.4 ps).

The ECC arrays (slot 2 of every node) add the longest new paths of the memory wrapper:

- The functional read decode. The worst endpoint of the memory wrapper in both builds is a status bit
  of the ECC decode register, reached from the spare-row select (``spare_select``) through the read
  steering and the decoder. 17 of the wrapper's 20 worst endpoints are decode register bits in the
  large build, and all 20 in the small build, the 20th with 542.5 ps.
- The write into an ECC array, from the functional write data through the write data select, the
  encoder and the column selects to the write data of a main RAM macro. In the large build three of
  the wrapper's 20 worst endpoints are such macro inputs (bits 19, 21 and 22 of one macro of node 7,
  435.2 ps, from the functional write strobe through the encoder's error injection), and in the small
  build none is. After routing these are the worst setup paths from the core inputs, and the worst
  setup paths of the small build at ``BC`` (see Layout).
- The syndrome log. Its worst endpoint in the large build is a bit of the next event number of the
  log of node 8, reached from the operation index of a march sequencer over 41 cells. In the small
  build it is the count of entries returned by a READ_ECC, from the node controller's payload
  register. After routing three bits of this count are among the ten worst setup endpoints of the
  small build at ``WC``.

.. list-table:: Worst path per unit, large build
   :header-rows: 1

   * - unit
     - slack
     - depth
     - start
     - end
   * - framer
     - 145.0
     - 15
     - ``parallel_framer.staged[0]``
     - ``parallel_framer.crc[21]``
   * - inject
     - 290.0
     - 22
     - ``inject.b_flit[34]``
     - ``inject.class_root``
   * - merge
     - 677.9
     - 16
     - ``inject.b_flit[34]``
     - ``merge.entry_complete[7]``
   * - egress
     - 187.4
     - 18
     - ``egress.g_port[1].crc[0]``
     - ``egress.g_port[1].crc[19]``
   * - root_ctrl
     - 831.2
     - 12
     - ``inject.outstanding[6]``
     - ``root_ctrl.idle_words[42]``
   * - power_sched
     - 459.9
     - 13
     - ``root_ctrl.rank_write``
     - ``power_sched.g_beats[27].g_pair[35].lower_first``
   * - repair_ctrl
     - 237.4
     - 21
     - ``repair_ctrl.word_index[1]``
     - ``repair_ctrl.word_index[5]``
   * - tap
     - 2,079.1
     - 5
     - ``tap_bridge.outbound_fifo.storage[7][22]``
     - ``tap.dr_shift[24]``
   * - tap_bridge
     - 949.8
     - 16
     - ``tap_bridge.tap_reset_sync.stage[1]``
     - ``tap_bridge.outbound_answers[3]``
   * - ring_router
     - 258.8
     - 20
     - ``g_node[3].node.scan.fill_slot``
     - ``g_node[3].node.router.cmd_buffer.forward_lead[5]``
   * - node_ctrl
     - 465.5
     - 11
     - ``g_node[6].node.ctrl.request_opcode[4]``
     - ``g_node[6].node.ctrl.elements[256]``
   * - fail_capture
     - 281.4
     - 15
     - ``g_node[13].node.g_slice[2].wrapper.compare.cmp.valid``
     - ``g_node[13].node.fail_capture.g_slot[2].slot.feedback.free_slots[3]``
   * - march_seq
     - 210.6
     - 20
     - ``g_node[12].node.g_slice[0].sequencer.op_index[1]``
     - ``g_node[12].node.g_slice[0].sequencer.pause_left[22]``
   * - mem_wrap
     - 354.7
     - 23
     - ``g_node[7].node.g_slice[2].wrapper.spare_select``
     - ``g_node[7].node.g_slice[2].wrapper.g_ecc_read.decoder.decode_status[9]``
   * - glue
     - 200.6
     - 41
     - ``g_node[8].node.g_slice[0].sequencer.op_index[0]``
     - ``g_node[8].node.ecc_log.next_number[14]``

.. list-table:: Worst path per unit, small build
   :header-rows: 1

   * - unit
     - slack
     - depth
     - start
     - end
   * - framer
     - 141.7
     - 13
     - ``parallel_framer.staged[0]``
     - ``parallel_framer.crc[19]``
   * - inject
     - 531.8
     - 25
     - ``inject.b_flit[36]``
     - ``inject.tap_epochs.epoch_wait``
   * - merge
     - 708.5
     - 17
     - ``egress.g_port[1].source[0]``
     - ``merge.out_flit[28]``
   * - egress
     - 198.4
     - 17
     - ``egress.g_port[0].crc[0]``
     - ``egress.g_port[0].crc[19]``
   * - root_ctrl
     - 862.4
     - 13
     - ``inject.outstanding[5]``
     - ``root_ctrl.idle_words[0]``
   * - power_sched
     - 905.5
     - 12
     - ``root_ctrl.rank_write_index[1]``
     - ``power_sched.g_beats[2].g_pair[10].lower_first``
   * - repair_ctrl
     - 203.6
     - 25
     - ``repair_ctrl.word_index[2]``
     - ``repair_ctrl.word_index[3]``
   * - tap
     - 2,079.6
     - 3
     - ``tap_bridge.outbound_fifo.storage[0][22]``
     - ``tap.dr_shift[24]``
   * - tap_bridge
     - 1,010.8
     - 9
     - ``tap_bridge.tap_reset_sync.stage[1]``
     - ``tap_bridge.outbound_fifo.storage[5][4]``
   * - ring_router
     - 367.5
     - 28
     - ``g_node[1].node.router.cmd_buffer.forward_index[1]``
     - ``g_node[1].node.router.cmd_buffer.forward_lead[5]``
   * - node_ctrl
     - 785.8
     - 23
     - ``g_node[3].node.ctrl.request_slots[0]``
     - ``g_node[3].node.ctrl.verdict_length[4]``
   * - fail_capture
     - 554.1
     - 28
     - ``g_node[2].node.g_slice[2].wrapper.compare.cmp.main_fail``
     - ``g_node[2].node.fail_capture.g_slot[2].slot.fail_rows[14]``
   * - march_seq
     - 542.0
     - 22
     - ``g_node[3].node.g_slice[0].sequencer.op_index[0]``
     - ``g_node[3].node.g_slice[0].sequencer.next_word[19]``
   * - mem_wrap
     - 343.4
     - 20
     - ``g_node[3].node.g_slice[2].wrapper.spare_select``
     - ``g_node[3].node.g_slice[2].wrapper.g_ecc_read.decoder.decode_status[9]``
   * - glue
     - 257.3
     - 27
     - ``g_node[2].node.ctrl.payload[1]``
     - ``g_node[2].node.ecc_log.ctrl.entries_returned[1]``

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
the netlist in the same way. In the large build this holds for every unit but the merge, the root
controller, the power scheduler, the node controller, the TAP and the TAP bridge. In the small build it
holds for the framer, the repair controller, the ring router, the egress, the syndrome log in the glue
row and the memory wrapper.

Depth counts the cells after the launching register. The netlist before layout also has 8,828 nets
over the library's slew limit and 241 over its capacitance limit in the large build (2,784 and 61 in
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

The figures below come from one run of ``make pnr PNR_CORES=3`` as one command, on the current RTL
with the TAP epoch mend. It shared the machine with other jobs, at a load of about 10 to 20
throughout. In one build folder it ran synthesis, the layout to ``finish`` with the GDS merge, the
report, and then the two jobs of equivalence, one after the other. The synthesized netlist is the small build's under Results above. The timing
figures come from the final report on the extracted parasitics.

.. list-table:: Small build after routing
   :header-rows: 1

   * - figure
     - value
     - target
   * - instances, fill and tap cells included
     - 1,416,512
     - 
   * - cell area, fill excluded
     - 104,316 um²
     - 
   * - utilization
     - 41.4%
     - 
   * - worst setup slack at ``WC``
     - +776.83 ps
     - no negative slack
   * - worst hold slack at ``WC``
     - +40.50 ps
     - no negative slack
   * - worst setup slack at ``BC``
     - +1,344.30 ps
     - no negative slack
   * - worst hold slack at ``BC``
     - +18.89 ps
     - no negative slack
   * - router DRC violations
     - 0
     - 0
   * - unrouted nets
     - 0 of 548,158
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

Seven of the ten worst setup endpoints of ``clk`` at ``WC`` are bits of the repair controller's word
index and failure status. The worst of them, ``repair_ctrl.word_index[3]``, is reached from the word
index itself. The other three, from 803.52 ps, are bits of the count of entries returned by a READ_ECC
in node 0. At ``BC`` the worst setup endpoint is bit 33 of the write data of a main RAM macro of slot 2
in node 1, where the array is protected by ECC, reached from the input ``func_write_data[920]`` through
the encoder. The worst endpoint of the netlist in synthesis, ``parallel_framer.crc[19]``, is not among
the ten worst endpoints of ``clk`` at ``WC`` after routing. The worst hold endpoint at ``WC`` is bit 12
of the output register of the main RAM of slot 2 in node 3 (``main_data[12]``), and on ``tck`` the
worst keeps 94.06 ps. At ``BC`` the worst hold endpoint is bit 29 of the second stage of the fail FIFO
of slot 0 in node 1, from the compare's spare-row syndrome, and on ``tck`` it is
``tap.captured_in_ready`` (+19.54 ps). The tree of ``clk`` has 123,414 sinks. After routing its rising
edge reaches the registers and macros 283.0 to 503.4 ps after the clock port at ``WC`` and 174.7 to
297.7 ps at ``BC``. The reference pin of the core port delays sits at 456.1 to 478.8 ps at ``WC`` and
265.9 to 278.3 ps at ``BC``, in the upper half of that range.

.. list-table:: Worst core port paths after routing (ps)
   :header-rows: 1

   * - check
     - ``WC``
     - ``BC``
   * - input setup
     - +833.13
     - +1,344.30
   * - input hold
     - +44.13
     - +30.77
   * - output setup
     - +1,043.52
     - +1,465.08
   * - output hold
     - +99.72
     - +37.03

After the clock tree no endpoint was short of setup, with 587.5 ps to spare by the repair's own
reckoning. The setup repair sizes cells for area as well as slack, so it still resized 9,279 cells,
replaced 2,844 buffers by 942 new ones, swapped the pins of 675 cells and rebuilt 788 cones of logic,
and left 748.9 ps. The hold repair then found 713 endpoints short of the hold margin (worst -16.4 ps)
and inserted 1,030 hold buffers. After global routing no endpoint missed setup, with 740.8 ps to spare.
The setup repair there resized 2,270 cells and swapped the pins of 539, and left 765.0 ps. 210
endpoints were short of the hold margin but none below zero (worst +5.5 ps), and the repair inserted
960 more hold buffers and resized 240 cells.

Both equivalence jobs passed with exit 0. They leave the registers free rather than pairing them one
to one, do not look for glitches on clocks and resets, and compare the 8 macros at their pins. The
synthesized netlist was proved against the RTL on 2 threads, with an X of the RTL free to take any
value and the stages of synthesis as hints, and took 12.3 GB of memory at its peak. The routed
netlist was proved against the synthesized one with 1.8 GB at its peak. Together they prove the
routed netlist equal to the RTL.

.. list-table:: Wall time of each step (s)
   :header-rows: 1

   * - step
     - time
   * - synthesis with its stages and reference
     - 197
   * - netlist read, floorplan, macros, taps and power grid
     - 53
   * - global placement
     - 593
   * - resizing and detailed placement
     - 422
   * - clock tree and its repair
     - 605
   * - global routing and its repair
     - 380
   * - detailed routing
     - 520
   * - fill and final report
     - 317
   * - GDS merge
     - 170
   * - layout in all, steps above from the netlist read on
     - 3,226
   * - equivalence, synthesized netlist against the RTL
     - 745
   * - equivalence, routed netlist against the synthesized one
     - 65

The layout steps above take 3,061.0 s together. The rest of the layout's time is spent between them,
in the make rules and the setup of the GDS merge. The whole command took 70 min 36 s (4,236 s) of wall
time, 4,233 s of it in its four timed steps, and ``time`` reported 3,442 s of user and 206 s of system
time. On the loaded machine the steps got far less than the share of three threads. Global placement,
for one, had 371 s of processor time in its 565 s of wall time.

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
