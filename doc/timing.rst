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

The large build's figures come from one run of ``make synth-large`` with ``SYNTH_THREADS=4`` on the
current RTL, on a machine where other runs kept about three to five more cores busy. The small build's
figures come from the synthesis step of ``make pnr`` on 3 threads (see Layout). A separate run of
``make synth-small`` with ``SYNTH_THREADS=3`` wrote an identical netlist and unit table, and its
processor time and peak memory are the ones given below. Slacks are in ps, from the unit table. The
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
     - 123.7
     - 0 / 5,707
     - 106.5
     - 0 / 5,707
   * - inject
     - 645.7
     - 0 / 266
     - 638.3
     - 0 / 266
   * - merge
     - 727.6
     - 0 / 1,538
     - 533.4
     - 0 / 1,536
   * - egress
     - 192.9
     - 0 / 8,724
     - 363.1
     - 0 / 8,724
   * - root_ctrl
     - 890.2
     - 0 / 816
     - 624.9
     - 0 / 706
   * - power_sched
     - 478.7
     - 0 / 2,782
     - 917.0
     - 0 / 360
   * - repair_ctrl
     - 218.2
     - 0 / 4,294
     - 217.7
     - 0 / 2,154
   * - tap
     - 2,064.1
     - 0 / 171
     - 2,024.6
     - 0 / 171
   * - tap_bridge
     - 591.1
     - 0 / 784
     - 980.4
     - 0 / 784
   * - ring_router
     - 339.8
     - 0 / 31,083
     - 170.8
     - 0 / 7,623
   * - node_ctrl
     - 433.4
     - 0 / 55,584
     - 647.4
     - 0 / 13,732
   * - fail_capture
     - 362.1
     - 0 / 73,792
     - 666.5
     - 0 / 11,812
   * - march_seq
     - 278.3
     - 0 / 14,304
     - 677.3
     - 0 / 3,544
   * - mem_wrap
     - 92.6
     - 0 / 98,512
     - 352.4
     - 0 / 38,488
   * - glue
     - 123.7
     - 0 / 75,696
     - 256.9
     - 0 / 29,148

The worst paths of the TAP are crossings from the core clock, which are held to one core period.

.. list-table:: Builds
   :header-rows: 1

   * - figure
     - large
     - small
   * - cells, registers and macros included
     - 1,541,111
     - 517,335
   * - registers
     - 341,103
     - 123,805
   * - macros
     - 208
     - 8
   * - area (um²)
     - 667,434
     - 100,521
   * - worst slack, unit table (ps)
     - 92.6
     - 106.5
   * - total negative slack, unit table (ps)
     - 0.0
     - 0.0
   * - worst slack, layout estimate (ps)
     - 31.3
     - 47.5
   * - wall time of the make target
     - 4 min 02 s
     - not recorded
   * - processor time of synthesis (s)
     - 349
     - 107
   * - processor time of the make target (s)
     - 515
     - not recorded
   * - peak memory of synthesis (GB)
     - 5.1
     - 1.7

Both builds meet the clock of 2,353 ps in the unit table, with no failing endpoint. The worst path of
the large build is the ECC decode in the memory wrapper of node 4, from ``spare_select`` to a status
bit of the decode register, and that of the small build is the parallel framer's CRC, from the staged
word to ``parallel_framer.crc[20]``. The latest path of synthesis's layout estimate is the ECC decode
in both builds, in node 13 of the large build and node 3 of the small one. The registered port holds
are endpoints of the injection and keep at least the slack of its row.

The processor time and peak memory of synthesis are the figures the tool reports once the netlist is
written, and the make target spends the rest of its time on the unit table and its path reports. For
the large build's make target, ``time`` reported 508 s of user and 7 s of system time and a peak
resident memory of 5.26 GB. The wall and processor time of the small build's make target were not
recorded. In ``make pnr``, synthesis of the small build with its stages and the RTL reference for
equivalence checking took 178 s of processor time and 3.1 GB at its peak.

The 200 worst endpoints of the large build reach 213.0 ps. They are 162 bits of the TAP framer's
packet store, all from the bridge's synchronizer of the TAP reset (173.7 ps and up), 20 bits of a
redundancy intake's summary (198.9 ps and up) and 2 bits of a redundancy search walker (196.4 ps and
up). The rest are 7 CRC bits of the parallel framer, 4 bits of an ECC decode register, 3 bits of a
syndrome log's event number and 2 CRC bits of the egress, each group led by the worst endpoint of its
row in the table. The 200 worst endpoints of the small build reach 340.0 ps. They are 132 bits of the
repair controller's signature, all from the fuse port's read code (258.9 ps and up), and 21 CRC bits
of the TAP framer (126.2 ps and up). The rest are 23 CRC bits of the parallel framer, 12 bits of the
ring routers' command buffers, all from their forward index, 6 bits of the repair controller's word
index and 6 counts of the syndrome log, from the node controller's payload register, each group led by
the worst endpoint of its row in the table.

The ECC arrays (slot 2 of every node) add the longest new paths of the memory wrapper:

- The functional read decode. The worst endpoint of the memory wrapper in both builds is a status bit
  of the ECC decode register, reached from the spare-row select (``spare_select``) through the read
  steering and the decoder. The 20 worst endpoints of the wrapper are all decode register bits, the
  20th with 321.9 ps in the large build and 520.7 ps in the small one.
- The write into an ECC array, from the functional write data through the write data select, the
  encoder and the column selects to the write data of a main RAM macro. The unit table times the
  macro inputs, but none of them is among the wrapper's 20 worst endpoints there. After routing these
  are the worst setup paths of the small build (see Layout).
- The syndrome log. Its worst endpoint in the large build is a bit of the running event number of
  node 8, reached from a march sequencer's operation index over 44 cells. In the small build it is the
  count of entries returned by a READ_ECC, from the node controller's payload register.

.. list-table:: Worst path per unit, large build
   :header-rows: 1

   * - unit
     - slack
     - depth
     - start
     - end
   * - framer
     - 123.7
     - 14
     - ``parallel_framer.staged[1]``
     - ``parallel_framer.crc[20]``
   * - inject
     - 645.7
     - 24
     - ``inject.b_flit[35]``
     - ``inject.class_capture``
   * - merge
     - 727.6
     - 13
     - ``inject.b_flit[35]``
     - ``merge.entry[3][112]``
   * - egress
     - 192.9
     - 18
     - ``egress.g_port[1].crc[0]``
     - ``egress.g_port[1].crc[7]``
   * - root_ctrl
     - 890.2
     - 13
     - ``inject.outstanding[5]``
     - ``root_ctrl.idle_words[42]``
   * - power_sched
     - 478.7
     - 12
     - ``root_ctrl.rank_write_index[1]``
     - ``power_sched.g_beats[7].g_pair[15].lower_first``
   * - repair_ctrl
     - 218.2
     - 29
     - ``repair_ctrl.word_index[0]``
     - ``repair_ctrl.state[2]``
   * - tap
     - 2,064.1
     - 4
     - ``tap_bridge.outbound_fifo.storage[3][24]``
     - ``tap.dr_shift[26]``
   * - tap_bridge
     - 591.1
     - 17
     - ``tap_bridge.tap_reset_sync.stage[1]``
     - ``tap_bridge.outbound_answers[3]``
   * - ring_router
     - 339.8
     - 25
     - ``g_node[5].node.router.cmd_buffer.forward_index[1]``
     - ``g_node[5].node.router.cmd_buffer.forward_lead[5]``
   * - node_ctrl
     - 433.4
     - 11
     - ``g_node[3].node.ctrl.request_opcode[4]``
     - ``g_node[3].node.ctrl.elements[256]``
   * - fail_capture
     - 362.1
     - 14
     - ``g_node[4].node.g_slice[2].wrapper.compare.cmp.valid``
     - ``g_node[4].node.fail_capture.g_slot[2].slot.feedback.free_slots[3]``
   * - march_seq
     - 278.3
     - 18
     - ``g_node[12].node.g_slice[1].sequencer.op_index[0]``
     - ``g_node[12].node.g_slice[1].sequencer.pause_left[3]``
   * - mem_wrap
     - 92.6
     - 25
     - ``g_node[4].node.g_slice[2].wrapper.spare_select``
     - ``g_node[4].node.g_slice[2].wrapper.g_ecc_read.decoder.decode_status[9]``
   * - glue
     - 123.7
     - 44
     - ``g_node[8].node.g_slice[1].sequencer.op_index[0]``
     - ``g_node[8].node.ecc_log.next_number[14]``

.. list-table:: Worst path per unit, small build
   :header-rows: 1

   * - unit
     - slack
     - depth
     - start
     - end
   * - framer
     - 106.5
     - 14
     - ``parallel_framer.staged[4]``
     - ``parallel_framer.crc[20]``
   * - inject
     - 638.3
     - 22
     - ``inject.b_flit[36]``
     - ``inject.class_root``
   * - merge
     - 533.4
     - 24
     - ``egress.g_port[1].source[0]``
     - ``merge.out_flit[9]``
   * - egress
     - 363.1
     - 13
     - ``egress.g_port[0].crc[4]``
     - ``egress.g_port[0].crc[18]``
   * - root_ctrl
     - 624.9
     - 15
     - ``inject.outstanding[5]``
     - ``root_ctrl.rank_write_data[7]``
   * - power_sched
     - 917.0
     - 12
     - ``root_ctrl.rank_write_index[0]``
     - ``power_sched.g_beats[2].g_pair[7].lower_first``
   * - repair_ctrl
     - 217.7
     - 22
     - ``repair_ctrl.word_index[1]``
     - ``repair_ctrl.word_index[2]``
   * - tap
     - 2,024.6
     - 4
     - ``tap_bridge.outbound_fifo.storage[3][22]``
     - ``tap.dr_shift[24]``
   * - tap_bridge
     - 980.4
     - 8
     - ``tap_bridge.tap_reset_sync.stage[1]``
     - ``tap_bridge.outbound_fifo.storage[0][4]``
   * - ring_router
     - 170.8
     - 27
     - ``g_node[1].node.router.cmd_buffer.forward_index[4]``
     - ``g_node[1].node.router.cmd_buffer.forward_packets[4]``
   * - node_ctrl
     - 647.4
     - 24
     - ``g_node[3].node.ctrl.request_slots[0]``
     - ``g_node[3].node.ctrl.run_background[65]``
   * - fail_capture
     - 666.5
     - 27
     - ``g_node[2].node.g_slice[2].wrapper.compare.cmp.main_fail``
     - ``g_node[2].node.fail_capture.g_slot[2].slot.fail_rows[14]``
   * - march_seq
     - 677.3
     - 21
     - ``g_node[0].node.g_slice[1].sequencer.op_index[0]``
     - ``g_node[0].node.g_slice[1].sequencer.next_word[29]``
   * - mem_wrap
     - 352.4
     - 19
     - ``g_node[0].node.g_slice[2].wrapper.spare_select``
     - ``g_node[0].node.g_slice[2].wrapper.g_ecc_read.decoder.decode_status[9]``
   * - glue
     - 256.9
     - 28
     - ``g_node[2].node.ctrl.payload[0]``
     - ``g_node[2].node.ecc_log.ctrl.entries_returned[2]``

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

A run is repeatable, but the slack of one unit moves by up to about 300 ps when the RTL of another unit
changes, because the worst paths run through nets of high fan-out, which the unit table leaves
unbuffered, or through adders and XOR trees that one run maps into slow chains. A slack within about
300 ps of zero is therefore not settled by one RTL state, and a change of the constraints redraws
the netlist in the same way. In the large build this holds for the memory wrapper's ECC decode, the
framer, the syndrome log and the redundancy analysis in the glue row, the egress, the repair
controller and the march sequencer. In the small build it holds for the framer, the ring router, the
repair controller and the syndrome log in the glue row.

Depth counts the cells after the launching register. The netlist before layout also has 8,630 nets
over the library's slew limit and 192 over its capacitance limit in the large build (2,803 and 72 in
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

The figures below come from one run of ``make pnr`` as one command on 3 cores (the default
``PNR_CORES``), on the current RTL. It shared the machine with other runs, and the load was not
recorded. In one build folder it ran synthesis, the layout to ``finish`` with the GDS merge, the
report, and then the two jobs of equivalence, one after the other. The synthesized netlist is the
small build's under Results above. The timing figures come from the final report on the extracted
parasitics.

.. list-table:: Small build after routing
   :header-rows: 1

   * - figure
     - value
     - target
   * - instances, fill and tap cells included
     - 1,414,862
     - 
   * - cell area, fill excluded
     - 104,333 um²
     - 
   * - utilization
     - 41.4%
     - 
   * - worst setup slack at ``WC``
     - +608.35 ps
     - no negative slack
   * - worst hold slack at ``WC``
     - +31.72 ps
     - no negative slack
   * - worst setup slack at ``BC``
     - +1,207.87 ps
     - no negative slack
   * - worst hold slack at ``BC``
     - +18.83 ps
     - no negative slack
   * - router DRC violations
     - 0
     - 0
   * - unrouted nets
     - 0 of 546,722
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

The five worst setup endpoints at ``WC`` are bits of the write data of the main RAM macros of slot 2
in nodes 0 to 2, where the array is protected by ECC. The worst of them, bit 33 of a macro of node 0,
is reached from the input ``func_write_data[345]`` through the encoder, and at ``BC`` the worst setup
endpoint is bit 34 of a macro of node 1, from ``func_write_data[869]``. The worst endpoint of the
netlist in synthesis, ``parallel_framer.crc[20]``, is not among the ten worst endpoints of ``clk`` at
``WC`` after routing, the last of which keeps 715.94 ps. The worst hold endpoint at ``WC`` is
``scan.step_out[6]`` of node 3, from the input ``scan_out[30]``, and on ``tck`` the worst keeps
94.00 ps. At ``BC`` the worst hold endpoint is a register of the fail FIFO's second stage in node 1,
and on ``tck`` it is ``tap_bridge.snapshot[13]`` (+19.41 ps). The tree of ``clk`` has 123,388 sinks.
After routing its rising edge reaches the registers and macros 337.5 to 594.3 ps after the clock port
at ``WC`` and 197.5 to 351.4 ps at ``BC``. The reference pin of the core port delays sits at 541.9 to
565.6 ps at ``WC`` and 318.2 to 332.2 ps at ``BC``, in the upper half of that range.

.. list-table:: Worst core port paths after routing (ps)
   :header-rows: 1

   * - check
     - ``WC``
     - ``BC``
   * - input setup
     - +608.35
     - +1,207.87
   * - input hold
     - +31.72
     - +34.28
   * - output setup
     - +1,032.21
     - +1,473.52
   * - output hold
     - +100.28
     - +30.93

After the clock tree, the setup repair counted 5 endpoints short of setup, all at the write data of
the slot 2 main RAM macros, the worst at -378.5 ps. That count takes wires a little worse than the
timing that follows it. The repair resized 6,582 cells, replaced 1,891 buffers by 1,035 new ones and
rebuilt 637 cones of logic, and left 491.9 ps. The hold repair then found 1,057 endpoints short of
the hold margin (worst -44.4 ps) and inserted 1,748 hold buffers. After global routing no endpoint
missed setup, with 495.6 ps to spare before the repair and 549.4 ps after it. 270 endpoints were short
of the hold margin but none below zero (worst +8.8 ps), and the repair inserted 1,579 more hold
buffers and resized 448 cells.

Both equivalence jobs passed with exit 0. They leave the registers free rather than pairing them one
to one, do not look for glitches on clocks and resets, and compare the 8 macros at their pins. The
synthesized netlist was proved against the RTL on 2 threads, with an X of the RTL free to take any
value and the stages of synthesis as hints, and took 12.2 GB of memory at its peak. The routed
netlist was proved against the synthesized one with 1.7 GB at its peak. Together they prove the
routed netlist equal to the RTL.

.. list-table:: Wall time of each step (s)
   :header-rows: 1

   * - step
     - time
   * - synthesis with its stages and reference
     - 145
   * - netlist read, floorplan, macros, taps and power grid
     - 50
   * - global placement
     - 89
   * - resizing and detailed placement
     - 60
   * - clock tree and its repair
     - 134
   * - global routing and its repair
     - 61
   * - detailed routing
     - 83
   * - fill and final report
     - 55
   * - GDS merge
     - 137
   * - layout in all, steps above from the netlist read on
     - 746
   * - equivalence, synthesized netlist against the RTL
     - 458
   * - equivalence, routed netlist against the synthesized one
     - 28

The layout steps above take 669.5 s together. The rest of the layout's time is spent between them, in
the make rules and the setup of the GDS merge. The time of the whole command was not recorded, and
its four timed steps take 1,377 s together.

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
