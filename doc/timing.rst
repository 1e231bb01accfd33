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
build takes about 350 s of processor time in synthesis and 4.3 GB of memory at its peak, and the small
one about 110 s and 1.5 GB (see Results), so we synthesize the large build whole and need no runs per
unit.

An endpoint belongs to the unit in whose instance path it lies. Endpoints of ``tmb_top`` and
``tmb_node`` themselves are counted as glue. Two slack figures come out of a run:

- The unit table times the netlist with ideal clocks, loads wires by fan-out and leaves every net
  unbuffered. A net of large fan-out, which placement will buffer, is slow there, so the figure is
  pessimistic for such nets.
- The synthesis tool also estimates the layout (wire lengths, the clock tree and the buffers that layout
  adds) and synthesizes against that. It gives one slack for the whole build.

We sign off the RTL on the unit table, because the estimate leaves little margin (15.1 ps in both
builds in the run under Results) and cannot show which unit is short.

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

The figures below come from one run of ``make synth-small`` followed by one of ``make synth-large``,
both with ``SYNTH_THREADS=2``, in a clean clone of the current RTL with the ECC arrays and the macro
mapping in the RAM wrappers. Slacks are in ps, from the unit table. The redundancy analysis and the
syndrome log have no instance name of their own in the table, so their endpoints are counted as glue.

.. list-table:: Worst setup slack per unit
   :header-rows: 1

   * - unit
     - large slack
     - large failing / endpoints
     - small slack
     - small failing / endpoints
   * - framer
     - 85.1
     - 0 / 5,707
     - 234.4
     - 0 / 5,707
   * - inject
     - 492.0
     - 0 / 266
     - 447.5
     - 0 / 266
   * - merge
     - 670.9
     - 0 / 1,538
     - 666.5
     - 0 / 1,536
   * - egress
     - 229.9
     - 0 / 8,578
     - 318.8
     - 0 / 8,578
   * - root_ctrl
     - 692.2
     - 0 / 816
     - 724.5
     - 0 / 706
   * - power_sched
     - 472.3
     - 0 / 2,782
     - 928.1
     - 0 / 360
   * - repair_ctrl
     - 139.3
     - 0 / 4,294
     - 193.2
     - 0 / 2,154
   * - tap
     - 2,061.2
     - 0 / 171
     - 2,079.8
     - 0 / 171
   * - tap_bridge
     - 862.2
     - 0 / 762
     - 940.6
     - 0 / 762
   * - ring_router
     - 241.7
     - 0 / 31,083
     - 413.7
     - 0 / 7,623
   * - node_ctrl
     - 495.3
     - 0 / 55,584
     - 682.3
     - 0 / 13,732
   * - fail_capture
     - 185.3
     - 0 / 73,792
     - 632.8
     - 0 / 11,812
   * - march_seq
     - 306.8
     - 0 / 14,240
     - 604.0
     - 0 / 3,528
   * - mem_wrap
     - 220.6
     - 0 / 98,512
     - 406.5
     - 0 / 38,488
   * - glue
     - 201.2
     - 0 / 75,696
     - 284.1
     - 0 / 29,148

The worst paths of the TAP are crossings from the core clock, which are held to one core period.

.. list-table:: Builds
   :header-rows: 1

   * - figure
     - large
     - small
   * - cells, registers and macros included
     - 1,535,854
     - 517,505
   * - registers
     - 340,871
     - 123,621
   * - macros
     - 208
     - 8
   * - area (um²)
     - 666,901
     - 100,489
   * - worst slack, unit table (ps)
     - 85.1
     - 193.2
   * - total negative slack, unit table (ps)
     - 0.0
     - 0.0
   * - worst slack, layout estimate (ps)
     - 15.1
     - 15.1
   * - wall time of the make target
     - 6 min 19 s
     - 1 min 43 s
   * - processor time of synthesis (s)
     - 344
     - 113
   * - processor time of the make target (s)
     - 508
     - 158
   * - peak memory of synthesis (GB)
     - 4.3
     - 1.5

Both builds meet the clock of 2,353 ps in the unit table, with no failing endpoint. The worst path of
the large build is the TAP framer's CRC (85.1 ps), from the staged word to ``tap_framer.crc[6]``, and
that of the small build is in the repair controller (193.2 ps), between two bits of its word index.
Synthesis's layout estimate meets the clock with 15.1 ps in both builds. Every endpoint of the
injection, the registered port holds among them, keeps at least 492.0 ps in the large build and
447.5 ps in the small one. The processor time and peak memory of synthesis are the figures the
tool reports once the netlist is written, and the make target spends the rest of its time on the
unit table and its path reports. The load of the machine during the two runs was not recorded.

The 200 worst endpoints of the large build reach 240.1 ps. They are 154 bits of the repair
controller's signature, all from the fuse port's read code (139.3 ps and up), 28 CRC bits of the two
framers (85.1 ps and up), 8 bits of the syndrome log's counters (233.8 ps and up), 6 bits of a redundancy
intake's summary (201.2 ps and up), 2 bits of a fail slot's free count (185.3 ps and up), one bit of
an ECC decode register (220.6 ps) and one CRC bit of the egress (229.9 ps). The 200 worst endpoints of
the small build reach 273.7 ps. They are 191 bits of the TAP framer's packet store, all from its idle
count (234.4 ps and up), 7 bits of the repair controller's word index and failure code (193.2 ps and
up), and one CRC bit of each framer (254.1 ps and 259.4 ps).

The ECC arrays (slot 2 of every node) add the longest new paths of the memory wrapper:

- The functional read decode. The worst endpoint of the memory wrapper in both builds is a status bit
  of the ECC decode register, reached from the spare-row select (``spare_select``) through the read
  steering and the decoder. It keeps 220.6 ps over 25 cells in node 12 of the large build and 406.5 ps
  over 22 cells in node 2 of the small build. The 20 worst endpoints of the wrapper are all decode
  register bits, the 20th with 397.2 ps in the large build and 536.2 ps in the small one.
- The write into an ECC array. The latest path of the large build's layout estimate runs from the
  valid bit of the wrapper's request register through the write data select, the encoder and the
  column selects to bit 27 of the write data of a main RAM macro of node 11, with 15.1 ps. The unit
  table also times the macro inputs, but none of them is among the wrapper's 20 worst endpoints there.
- The syndrome log. Its worst endpoint is the count of entries returned by a READ_ECC (233.8 ps) in
  the large build. In the small build it is a bit of an array's setting (284.1 ps), from the node
  controller's payload register, and the worst endpoint of the glue row.

The latest path of the small build's layout estimate is also the ECC decode, from the wrapper's repair
register to the decode register of node 0, with 15.1 ps.

.. list-table:: Worst path per unit, large build
   :header-rows: 1

   * - unit
     - slack
     - depth
     - start
     - end
   * - framer
     - 85.1
     - 15
     - ``tap_framer.staged[0]``
     - ``tap_framer.crc[6]``
   * - inject
     - 492.0
     - 19
     - ``inject.a_flit[12]``
     - ``inject.lock_valid``
   * - merge
     - 670.9
     - 15
     - ``inject.b_flit[34]``
     - ``merge.entry[7][112]``
   * - egress
     - 229.9
     - 16
     - ``egress.g_port[1].crc[0]``
     - ``egress.g_port[1].crc[19]``
   * - root_ctrl
     - 692.2
     - 14
     - ``inject.outstanding[5]``
     - ``root_ctrl.idle_words[42]``
   * - power_sched
     - 472.3
     - 13
     - ``root_ctrl.rank_write``
     - ``power_sched.g_beats[7].g_pair[11].lower_first``
   * - repair_ctrl
     - 139.3
     - 14
     - ``repair_ctrl.fuse_port.read_code[21]``
     - ``repair_ctrl.signature[968]``
   * - tap
     - 2,061.2
     - 4
     - ``tap_bridge.outbound_fifo.storage[5][22]``
     - ``tap.dr_shift[24]``
   * - tap_bridge
     - 862.2
     - 13
     - ``core_reset.chain[1]``
     - ``tap_bridge.outbound_fifo.storage[6][0]``
   * - ring_router
     - 241.7
     - 27
     - ``g_node[15].node.router.cmd_buffer.forward_index[3]``
     - ``g_node[15].node.router.cmd_buffer.forward_packets[4]``
   * - node_ctrl
     - 495.3
     - 27
     - ``g_node[0].node.ctrl.request_opcode[0]``
     - ``g_node[0].node.ctrl.verdict_length[6]``
   * - fail_capture
     - 185.3
     - 14
     - ``g_node[5].node.g_slice[0].wrapper.compare.cmp.main_fail``
     - ``g_node[5].node.fail_capture.g_slot[0].slot.feedback.free_slots[3]``
   * - march_seq
     - 306.8
     - 22
     - ``g_node[7].node.g_slice[0].sequencer.op_index[0]``
     - ``g_node[7].node.g_slice[0].sequencer.next_word[5]``
   * - mem_wrap
     - 220.6
     - 25
     - ``g_node[12].node.g_slice[2].wrapper.spare_select``
     - ``g_node[12].node.g_slice[2].wrapper.g_ecc_read.decoder.decode_status[9]``
   * - glue
     - 201.2
     - 23
     - ``g_node[5].node.g_ra[2].intake.stage_main[3]``
     - ``g_node[5].node.g_ra[2].intake.summary[140]``

.. list-table:: Worst path per unit, small build
   :header-rows: 1

   * - unit
     - slack
     - depth
     - start
     - end
   * - framer
     - 234.4
     - 22
     - ``tap_framer.idle_count[1]``
     - ``tap_framer.packet_store.storage[58][0]``
   * - inject
     - 447.5
     - 19
     - ``inject.b_flit[36]``
     - ``inject.a_flit[0]``
   * - merge
     - 666.5
     - 17
     - ``inject.b_flit[36]``
     - ``merge.entry_complete[5]``
   * - egress
     - 318.8
     - 15
     - ``egress.g_port[0].crc[0]``
     - ``egress.g_port[0].crc[21]``
   * - root_ctrl
     - 724.5
     - 13
     - ``inject.outstanding[5]``
     - ``root_ctrl.rank_write_data[8]``
   * - power_sched
     - 928.1
     - 12
     - ``root_ctrl.rank_write_index[1]``
     - ``power_sched.g_beats[2].g_pair[10].lower_first``
   * - repair_ctrl
     - 193.2
     - 22
     - ``repair_ctrl.word_index[2]``
     - ``repair_ctrl.word_index[1]``
   * - tap
     - 2,079.8
     - 3
     - ``tap_bridge.outbound_fifo.storage[0][22]``
     - ``tap.dr_shift[24]``
   * - tap_bridge
     - 940.6
     - 12
     - ``core_reset.chain[1]``
     - ``tap_bridge.outbound_fifo.storage[1][4]``
   * - ring_router
     - 413.7
     - 24
     - ``g_node[1].node.router.cmd_buffer.forward_index[4]``
     - ``g_node[1].node.router.cmd_buffer.forward_lead[5]``
   * - node_ctrl
     - 682.3
     - 23
     - ``g_node[1].node.ctrl.response.word_index[1]``
     - ``g_node[1].node.ctrl.response.stage_word[22]``
   * - fail_capture
     - 632.8
     - 17
     - ``g_node[2].node.ctrl.verdict_slot[0]``
     - ``g_node[2].node.fail_capture.g_slot[1].slot.feedback.free_slots[3]``
   * - march_seq
     - 604.0
     - 23
     - ``g_node[2].node.g_slice[3].sequencer.op_index[0]``
     - ``g_node[2].node.g_slice[3].sequencer.next_word[5]``
   * - mem_wrap
     - 406.5
     - 22
     - ``g_node[2].node.g_slice[2].wrapper.spare_select``
     - ``g_node[2].node.g_slice[2].wrapper.g_ecc_read.decoder.decode_status[9]``
   * - glue
     - 284.1
     - 24
     - ``g_node[0].node.ctrl.payload[4]``
     - ``g_node[0].node.ecc_log.g_slot[2].g_ecc.setting[2]``

Twelve paths missed the clock in earlier runs and were fixed in the RTL.

- The redundancy intake of the 144-bit array decoded its 146-bit syndrome in one clock (-201.2 ps) and
  now takes two, ahead of the one-clock update of the summary.
- The redundancy intake then compared the registered row of its second stage (``stage_row``, which
  fans out to every row match) with the failing-cell table and the must-repair rows in the clock of
  the summary update (-25.2 ps at 20 endpoints in the large build). The compare now runs in the second
  decode stage, a clock ahead of the update. The record ahead can only fill free entries in that
  clock, so a free entry is taken to match when the two records have the same row. The glue row,
  where the intake's endpoints are counted, now has 201.2 ps in the large build, at the intake's
  summary, and 284.1 ps in the small one.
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
  staged word a clock behind the input, and the CRC word is folded in as it arrives. The framer now
  has 85.1 ps in the large build and 234.4 ps in the small one.
- The egress wrote a port's CRC word into its response buffer straight from the CRC register
  (-9.9 ps at 37 endpoints in the large build). The CRC word is now registered ahead of the buffer,
  so the buffer's write data always comes from a register. The egress now has 229.9 ps in the large
  build and 318.8 ps in the small one.
- A first version of that egress fix made the small build miss by 26.2 ps at one endpoint in the
  merge, on a path from the parallel framer's error phase through the egress arbiter's pick and take
  to the merge's output register. A stale response is now taken in the clock after its pick, and the
  sources' ready comes from the registered source. The merge now has 666.5 ps in the small build.
- The syndrome log's READ_ECC snapshot registers took their load enable from the node controller's
  read pulse, late in the decode clock (-10.1 ps in the small build and -95.2 ps in the large one).
  The snapshot now loads in every clock and holds no entries, and the log presents the entries from
  its storage in the clock after the read. The log's worst endpoint now has 233.8 ps in the large
  build and 284.1 ps in the small one.

A run is repeatable, but the slack of one unit moves by up to about 300 ps when the RTL of another unit
changes, because the worst paths run through nets of high fan-out, which the unit table leaves
unbuffered, or through adders and XOR trees that one run maps into slow chains. A slack within about
300 ps of zero is therefore not settled by one RTL state, and a change of the constraints redraws
the netlist in the same way. In the large build this holds for the framer (85.1 ps), the repair
controller (139.3 ps), the fail capture (185.3 ps), the redundancy analysis in the glue row
(201.2 ps), the memory wrapper's ECC decode (220.6 ps), the egress (229.9 ps) and the ring router
(241.7 ps). In the small build it holds for the repair controller (193.2 ps), the framer (234.4 ps)
and the syndrome log in the glue row (284.1 ps).

Depth counts the cells after the launching register. The netlist before layout also has 8,646 nets
over the library's slew limit and 238 over its capacitance limit in the large build (2,859 and 62 in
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

Results
~~~~~~~

The figures below come from one run of ``make pnr`` as one command on 3 cores (the default
``PNR_CORES``), in a clean clone of the current RTL with the ECC arrays. It shared an 8-core machine
with a run of the long list of formal proofs on three other cores, at a load of at most about 7. In
one build folder it ran synthesis, the layout to ``finish`` with the GDS merge, the report, and then
the two jobs of equivalence, one after the other. The synthesized netlist has 517,505 cells, 123,621
of them registers, and 8 macros. The timing figures come from the final report on the extracted
parasitics.

.. list-table:: Small build after routing
   :header-rows: 1

   * - figure
     - value
     - target
   * - instances, fill and tap cells included
     - 1,416,360
     - 
   * - cell area, fill excluded
     - 104,242 um²
     - 
   * - utilization
     - 41.4%
     - 
   * - worst setup slack at ``WC``
     - +751.25 ps
     - no negative slack
   * - worst hold slack at ``WC``
     - +34.43 ps
     - no negative slack
   * - worst setup slack at ``BC``
     - +1,321.00 ps
     - no negative slack
   * - worst hold slack at ``BC``
     - +17.56 ps
     - no negative slack
   * - router DRC violations
     - 0
     - 0
   * - unrouted nets
     - 0 of 547,240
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

The worst setup endpoint at ``WC`` is ``parallel_framer.crc[18]``. The worst endpoint of the netlist
in synthesis, ``repair_ctrl.word_index[1]`` (193.2 ps in the unit table), keeps 821.13 ps after
routing. At ``BC`` the worst setup endpoint is bit 34 of the write data of a macro of the main RAM of
node 1, slot 2, from the input ``func_write_data[921]``. The worst hold endpoint at ``WC`` is
``scan.step_out[3]`` of node 2, from the input ``scan_out[19]``. At ``BC`` it is
``tap_bridge.snapshot[1]`` on ``tck``, and on ``clk`` it is a register of the fail FIFO's second
stage in node 3 (+17.57 ps). The tree of ``clk`` has 123,204 sinks. After routing its rising edge
reaches the registers and macros 315.5 to 507.2 ps after the clock port at ``WC`` and 195.4 to
310.7 ps at ``BC``. The reference pin of the core port delays sits at 453.6 to 490.6 ps at ``WC`` and
274.1 to 296.8 ps at ``BC``, in the upper half of that range.

.. list-table:: Worst core port paths after routing (ps)
   :header-rows: 1

   * - check
     - ``WC``
     - ``BC``
   * - input setup
     - +810.14
     - +1,321.00
   * - input hold
     - +34.43
     - +25.34
   * - output setup
     - +1,084.98
     - +1,487.90
   * - output hold
     - +90.73
     - +28.73

After the clock tree, 726 endpoints were short of the hold margin (worst -16.8 ps), and the repair
inserted 1,057 hold buffers there. After global routing 212 endpoints were short of the margin but
none below zero (worst +10.6 ps), and the repair inserted 1,093 more. No endpoint missed setup at
either repair, with 749.1 ps to spare after the clock tree and 753.3 ps after global routing.

Both equivalence jobs passed with exit 0. They leave the registers free rather than pairing them one
to one, do not look for glitches on clocks and resets, and compare the 8 macros at their pins. The
synthesized netlist was proved against the RTL in 219 s on 2 threads, with an X of the RTL free to
take any value and the stages of synthesis as hints, and took 12.2 GB of memory at its peak. The
routed netlist was proved against the synthesized one in 13 s and 1.8 GB. Together they prove the
routed netlist equal to the RTL.

.. list-table:: Wall time of each step (s)
   :header-rows: 1

   * - step
     - time
   * - synthesis with its stages and reference
     - 107
   * - netlist read, floorplan, macros, taps and power grid
     - 27
   * - global placement
     - 77
   * - resizing and detailed placement
     - 54
   * - clock tree and its repair
     - 105
   * - global routing and its repair
     - 63
   * - detailed routing
     - 76
   * - fill and final report
     - 48
   * - GDS merge
     - 57
   * - layout in all, steps above from the netlist read on
     - 561
   * - equivalence, synthesized netlist against the RTL
     - 219
   * - equivalence, routed netlist against the synthesized one
     - 13

The layout steps above take 508 s together. The rest of the layout's time is spent between them, in
the make rules and the setup of the GDS merge. The time of the whole command was not recorded, and
its four timed steps take 900 s together.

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
