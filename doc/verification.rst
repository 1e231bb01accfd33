Verification
============

We verify the block against one transaction-level reference model, written in C++ from the interface
specification without reference to the RTL. Where the model and the RTL disagree, the specification
decides which one is fixed. Expected values always come from the model or from an independent
implementation in a bench, never from the design.

Reference model
---------------

The model (``dv/model``) takes the words that arrive on each port and predicts every response packet:
its route word, command word, status and payload. It contains a framer model per port (hunt, header
check, CRC, sequence and duplicate rules, address rules, idle limit, counters), a node model per node
(microcode store, breakpoints, budget copy, every node command), an array model per array, the multicast
merge and the root commands. The array model runs the march algorithm operation by operation against a
memory model of the main RAM and of the spare-row RAM, in the raw or the repaired view, and produces
the fail stream of the array in issue order together with its counters. The memory models are the same
C++ SRAM fault models that sit behind the RAM wrappers in simulation, each with its own instance and the
same injected faults, so the model predicts the fail stream that the faults must cause.

Some results depend on pipeline timing and are not predicted exactly:

- the stop point of a stop decided at compare (stop on fail, data breakpoint) or by a STOP command,
- the number of records in a fail FIFO while its array runs,
- the run cycle counters of an array that is not idle,
- the TAP port's ``stale_drops`` after a TAP reset that meets answers not yet at the egress.

For these the tests check properties instead. A READ_FAIL response must return the next records of the
model's stream in order. A stop point must lie after the operation that caused it. The concatenated fail
stream of a run with stops must equal the model's uninterrupted stream. Run cycles are checked against
the cycle budget, and an idle array must read zero run cycles, as after a reset.

The model keeps the TAP port's epoch as the specification gives it. A TAP packet takes the epoch when
it leaves its framer, which the model lets it do at once unless the port waits, or the test says that a
root command holds the fence and the packet is a ring command or stands behind one. A reset drops the
packets still in the framer, advances the epoch, and makes the port wait when an answer still on its
way carries the new value. Packets accepted during the wait leave after it, in order. Each answer of an
earlier session is counted once in ``stale_drops``: at the reset when it is queued at the egress, or
when it arrives. The model cannot see an answer reach the egress, so the test tells it, after a parallel
root command sent behind the TAP packets has been answered. Until then ``stale_drops`` may exceed the
model's count by the answers still owed. A test can also say that an answer is surely still on its way
(while the fuse macro is still programming for the command, for example). The wait that such an answer
starts is then certain, the answer of a packet held by it tells the model that the wait is over, and
that answer fails the test if it comes while the old answer is still surely on its way. An old answer
that nothing says to be on its way is taken to have arrived when its epoch comes back, so the model
does not wait for it, and ``stale_drops`` may then lag the model's count by such answers until the test
says that every answer has arrived.

The model also holds the power scheduler's lower bound (the three terms of the specification), a
packing that computes array ranks for a budget, and an event-driven schedule of the two-clock grant
rule. ``make test-model`` checks the model itself on hand-worked cases: CRC, the wave term of the bound,
March C- on a good and a faulty array, the stop cause of two breakpoints on one read in each pair of
forms, the slot words after CLEAR_STATUS, the framer's rules, the count of TAP answers dropped at a
TAP reset, and the TAP epoch: the value a packet takes as it leaves its framer, the wait after four and
eight resets, a reset during the wait, the order of the packets it held, the fence, and each earlier
answer counted once. Each of the epoch checks was seen to fail on a fault planted in a copy of the
model, in a one-off check that is not a make target.

Harness
-------

The top-level harness (``dv/harness``) is C++ around the Verilator model of ``tmb_top``, and builds the
same way under the simulator's Verilator-compatible front end. It drives both clocks with a random
ratio, each reset at any cycle, the parallel port with random gaps and random output backpressure, and
the TAP either directly or through OpenOCD over ``remote_bitbang`` on loopback. Each node's chains are
modelled behind its scan pins with a capture that permutes the cells and XORs neighbours, so a capture
of the wrong pattern changes the unload, and the reference model keeps its own copy of the chains. The
fuse macro model can flip stored bits while the design runs, and a bound hook can damage the repair
chain's return on chosen shifts. Every CRC in both directions is computed and checked with zlib. The RAM
wrappers are replaced in the test file lists by DPI models (``dv/ram``) that call the C++ SRAM models,
which inject stuck-at, transition, coupling, address-decoder, retention and read-disturb faults. Every
test has a cycle watchdog and starts from a random initial state with assertions on, and fails at the
first assertion failure or ``$error`` of the design.

Unit benches
------------

Only the hardest units have benches of their own.

.. list-table::
   :header-rows: 1

   * - bench
     - make target
     - what it checks
   * - framer
     - ``test-framer``
     - every header, CRC, sequence, duplicate, address and idle check, every resynchronization path,
       cut-through scan packets and their verdicts, at most two held clocks per packet on 400
       back-to-back good and failing packets per port (``throughput``), and the frame-lock target on
       5,000 corrupted packets per port in each build (100,000 in the large build and 20,000 in
       the small build through ``test-framer-long``)
   * - router
     - ``test-router``
     - a ring of four routers with random unicast, multicast and scan traffic, local stalls and
       scan_hold, delivery exactly once and in order, response order per node, one word per clock,
       and scan tails that leave a node only after its node took them (``scan_tail``), also while the
       scan unit stalls tails at random (``tail_stall``) and while it holds every tail for 40 to 160
       clocks with credits free on the forward link (``tail_hold``)
   * - slice
     - ``test-slice``
     - a march sequencer and memory wrapper across the parameter range, every address order, background
       and operation type, read-during-write, pauses, stop and resume, a STOP during a pause with and
       without a stop already pending, repair, functional access across a core reset with and
       without repaired rows, status sampled every clock around DONE with a fail on the final
       read (``final_read_fail_status_every_clock``), stop requests of every source (STOP, stop on
       fail, address and data breakpoints) swept across the end of runs that end in a read, a write,
       one pause or two, with state and stop fields checked together every clock, and functional
       writes and reads of spare-mapped rows on consecutive clocks (``functional_back_to_back``),
       against a bench reference. ECC shapes (slot 2 of both builds, a 1R1W latency-1 array of
       width 72) add decoded functional reads with stuck cells in data, check, spare-column and
       spare-row cells, injection into functional and test writes, ECC-view runs (with two stuck cells
       in the last code word of a row, so the 144-bit shape fails reads in code word 1), syndrome events
       against a bench encoder and decoder typed from the specification's table, and reads in every
       clock around a write of the repair register. A plain single-port latency-2 shape of width 144
       runs the end-of-run sweeps. Shapes of a build slot also feed that slot's fail slot and check
       its records and counters against the reference
   * - tap
     - ``test-tap``
     - the TAP controller, IR, IDCODE, BYPASS, PACKET and STATUS, TAP and core resets, captures of
       STATUS and PACKET with no idle cycles at every TCK offset to boot done and to the end of a core
       reset and straight after TCK restarts (``status_offsets``), and the
       asynchronous FIFO under a synchronizer model that resolves a late change at random (40 seeds),
       a clear in each phase of either side's handshake with a fast and a slow peer (``phases``), and
       the replayed counterexample of the clearing proof (``trace``)
   * - root
     - ``test-root``
     - the root controller, power scheduler and fences, and the injection arbiter against framer, root
       and ring models. Scan data passes a waiting capture with the right capture count, and the
       capture ends on the packets ahead of it alone
   * - ra
     - ``test-ra``
     - the redundancy intake and search of the small build's four slot shapes on 4,000 random
       repairable fault maps and 400 unfiltered maps (20,000 and 2,000 through ``test-ra-long``)
       against the bench's own exhaustive solver, the
       repair-rate target, 8 batches that send RUN_RA in the clock of the last read, and 32
       directed maps with the cells of one row or one column on consecutive reads, RUN_RA in the
       clock of the last read and the clock after, a clear while the intake stages hold fails,
       and 16 maps that put three fails on one row, or on one column, in consecutive clocks
   * - repair
     - ``test-repair``
     - the chain driver, repair controller, SECDED and fuse port against a chain model with one register
       stage per node. A chain bit damaged in the second pass is caught by the capture check
   * - scan
     - ``test-scan``
     - the scan unit's staging, verdicts, capture, MISR and compare unload, staging of the next pattern
       behind a capture, and the unit's bus efficiency
   * - model
     - ``test-model``
     - the reference model on hand-worked cases

Top-level tests
---------------

Top-level tests run on both builds unless a build is named. Each test names the design-review case it
covers, where it covers one.

CI runs the list ``dv/tests/cases/top_ci.txt`` and ``make test-top-long`` runs
``dv/tests/cases/top_long.txt``, and every test stands in one of them on each build it runs on. The
tests below marked small build have not yet run on the large build. Five tests run on the large build
alone (``march_c_budget``, ``full_run_bound``, ``repair_rate_top``, ``scan_efficiency`` and
``scan_efficiency_status_reads``). On the small build CI runs every other test but
``scan_longest_chain``, ``scan_count_saturation``, ``status_error_saturation``, the long TAP
reset sweeps, which run past a minute each, and the long forms of the TAP epoch wait. The sweeps and
the epoch wait have short variants in CI. On the large build CI runs the tests of what only that
build has, and the rest of its runs are in the long list:

- ``smoke``, ``smoke_every_node`` and ``smoke_root_status`` on 16 nodes and 64 arrays, and
  ``ram_instances`` on every array shape,
- ``march_c_budget`` on the 4,096-word, 144-bit, latency-2 array,
- ``march_orders`` with faults of every kind on the 64-bit two-port arrays and the 144-bit array,
- ``march_stuck_at``, ``functional_repaired``, ``bp_data_remapped_row``, ``stop_last_address`` and
  ``read_fail_lost`` on the large build's single-port 256-word array and its 64-bit arrays,
- ``scan_load_capture`` and ``scan_capture_after_load`` on 128 chains,
- ``power_budget`` with 64 arrays under the large build's budget.

The ECC tests run on the small build in CI and on the large build in the long list, except
``ecc_view_march_c``, which needs the large build's 4,096-word array and runs there in CI, and
``ecc_write_read_next_clock``, which CI runs on both builds.

A test that runs on more than one seed keeps seed 1 in CI, and its other seeds run in the long list.
These runs of the small build moved from CI to the long list:

- seed 2 of ``repair_flow``, ``chain_return_damaged``, ``bp_data_remapped_row``,
  ``scan_load_capture``, ``stop_multicast_end``, ``stop_in_pause``, ``core_reset_in_flight``,
  ``power_budget``, ``multicast_overlap``, ``functional_repaired``, ``smoke`` and ``smoke_parallel``,
- seed 5 of ``reset_tap_mid_packet`` and seed 3 of ``reset_core_mid_packet``,
- seed 2 of ``tap_reset_reservation_wait``, ``resync``, ``core_reset_framer_states``,
  ``param_errors``, ``framer_gaps``, ``tap_reset_framer_states`` and ``scan_capture_busy_nodes``,
  which moved earlier.

We compared each moved run's coverage data with that of the CI list and the unit benches. The rest
reached every line, branch and cover point of the small build that a moved run reached, with one
exception. Seed 7 of ``tap_idcode`` alone reaches a failed check in the framer while both
error-response slots are full, so it stays in CI. Seed 2 of ``reset_alone_first_cycle`` is in CI
as well, because seed 1 puts no parallel word in a clock of a TAP reset or the clock after, and
seeds 2 to 6 each do.

.. list-table::
   :header-rows: 1

   * - test
     - what it does
   * - ``smoke``
     - one packet of each kind on the parallel port, every response checked against the model
   * - ``openocd_idcode``, ``openocd_packet``
     - OpenOCD scans IDCODE and BYPASS, and exchanges packets through PACKET
   * - ``packet_errors``
     - every kind of bad packet on both ports. Each has no effect except its counter and one error
       response
   * - ``resync``
     - garbage, truncation and sync words inside payloads, then good packets
   * - ``seq_after_reset``
     - sequence 255 after each reset is a sequence error (R6)
   * - ``march_orders``
     - every address order, background and operation type, read-during-write and a pause, on arrays
       with injected faults of every kind. Fail records equal the model's, per array, in order
   * - ``march_c_budget``
     - large build, March C- on the 4,096-word array in both views within 10N+32 cycles (B1)
   * - ``diag_full_rate``
     - four arrays of a node in diagnosis mode with no fails run at one operation per clock (O6, B2)
   * - ``multicast_overlap``
     - overlapping multicasts with different masks while one node is busy (O1)
   * - ``config_refused``
     - CONFIG_ALG refused while an array is stopped, and while a started array waits for power (O7, R4)
   * - ``start_over_budget``
     - START of an array heavier than the budget copy is refused (O9)
   * - ``read_fail_lost``
     - READ_FAIL responses dropped by the harness, the fail stream still complete (L3)
   * - ``read_fail_resend``
     - READ_FAILs lost on the link (sync word or CRC damaged) and sent again with the same sequence
       number and acknowledge, which must run, and READ_FAILs whose answer the host drops, sent again
       and answered DUPLICATE, after which a read with acknowledge zero must start with the lost
       answer's records. Both ports, and the stream against the uninterrupted run (L3, pipeline model
       cases "READ_FAIL command lost" and "READ_FAIL response lost")
   * - ``stop_resume_stream``
     - stops by command, stop on fail and breakpoints, resumed. The fail stream equals the
       uninterrupted run (invariant, L9)
   * - ``tap_full_fifo``
     - words sent through the TAP while the inbound FIFO is full, every packet intact (O5)
   * - ``core_reset_in_flight``
     - a core reset with words in flight both ways, then a TAP access in the first cycle after (L1)
   * - ``tap_reset_in_flight``
     - a TAP reset with a response in flight, then sequence 0 again (L4)
   * - ``tap_stopped_reader``
     - TCK stopped with responses pending while the parallel port keeps working (L5)
   * - ``budget_refused``
     - a budget write below a started array's weight is refused (L6)
   * - ``power_budget``
     - random starts under random budgets, with the scheduler assertion holding (B5)
   * - ``full_run_bound``
     - large build, every array run at three budgets with ranks from the model's packing, within 110%
       of the model's lower bound (B3, B4)
   * - ``stop_at_end_sweep``
     - a STOP swept clock by clock across the last operations of a run, before the first operation and
       after DONE, with a trailing pause, a pause-only run, two slots of different length and a fail on
       the last read. With the failing last read, every STOP from the last that acts to two clocks past
       the first READ_STATUS that shows DONE is paired with a READ_STATUS at each of six clocks around
       that point. DONE may show only the fail cause at stop point zero, STOPPED only the command cause
       after a STOP that acted, and no other state may show a cause. Last, one multicast STOP meets
       three nodes one clock before, in and two clocks after the clock their last operations issue,
       and its merged answer is checked against the model and against the rule for merged responses
   * - ``status_snapshot``
     - READ_STATUS while failing reads, rows and columns move together, and READ_COUNTERS from both
       ports during a stream of packets that each move one counter. Every response must be one state
       of the model
   * - ``scan_load_capture``
     - unicast, multicast and broadcast loads of chains of 1, 13 and 64 vectors, three patterns back to
       back with a capture after each, then MISR and compare unloads. Chain contents, shifts before
       each capture pulse and SCAN_READ are checked against the model, and every node's pulse must come
       on the same clock (O4)
   * - ``scan_longest_chain``
     - long list, chains of 65,535 vectors loaded, captured and unloaded
   * - ``scan_capture_after_load``
     - loads to the last node, each followed at once by SCAN_CAPTURE (R2, ring model case)
   * - ``scan_cut_then_good``
     - scan packets cut after the header, after the first vector, in mid-payload and before the CRC,
       and one with a bad CRC, each followed by a good packet, alone and behind a good one (L2, ring
       model case)
   * - ``scan_resets``
     - a core reset and a TAP reset while the chains shift, with a scan command in the first cycle
       after each
   * - ``scan_overlap``
     - loads sent behind SCAN_CAPTURE are staged and shift only after the strobe, a load that finds
       both halves full waits, and two captures wait together around a packet with a bad CRC or cut
       off by the idle limit, in MISR and compare mode, which is never shifted (O3, R5, ring model
       case)
   * - ``scan_efficiency``
     - large build, long list, 512-bit and 64-bit pattern sets on the parallel port with a capture per
       pattern, each measured against 95% (B6)
   * - ``scan_efficiency_status_reads``
     - the same with a READ_STATUS from the TAP as often as the TAP carries one, each set measured
       against 95%
   * - ``scan_capture_with_tap_reads``
     - loads and captures streamed on the parallel port in MISR and compare mode, with READ_STATUS,
       ECHO or READ_COUNTERS from the TAP updated while a capture waits. Every answer and unload is
       checked against the model, captures answer in order, and the port clocks lost per round are
       printed, not asserted
   * - ``repair_flow``
     - random repairable and unrepairable fault maps on every slot type in both modes, judged by the
       exhaustive solver. Repaired arrays rerun clean in the repaired view, before and after chain
       load, fuse program and verify, a core reset and boot
   * - ``spare_row_faulty``
     - faulty spare rows, a dead row with a dead bit line among them (R1). The analysis must agree with
       the solver exactly
   * - ``fuse_flipped_bit``
     - a single error, a double error and both copies damaged at boot, and a repair chain bit damaged
       in the second load pass at boot (R3)
   * - ``fuse_behind_repair_write``
     - FUSE_PROGRAM right behind WRITE_REPAIR on one port (O2)
   * - ``bp1_data_stop``
     - a data breakpoint on breakpoint 1 stops with cause breakpoint 1
   * - ``repair_rate_top``
     - large build, long list, 320 random repairable maps through analysis, repair and rerun, the rate
       against the solver printed against 99%. Fuses are left out, as they hold at most 15 arrays
   * - ``scan_read_before_data``
     - a one-shift compare packet right behind SCAN_READ on the last node, whose answer is held up by
       echo responses from the nodes upstream. The read must not show that shift
   * - ``scan_read_while_shifting``
     - SCAN_READs behind compare-mode unload packets in which every step fails in a chain of its own,
       with the parallel output ready 100%, 50% and 20% of clocks. Each answer must be one report that
       the model held between the read's entry and the end of the scan data sent before it
   * - ``scan_capture_busy_nodes``
     - scan setups, loads and captures while every node controller has ECHOs, READ_STATUS, READ_FAIL,
       multicast NOPs and redundancy analyses queued, with load, capture and the next load streamed
       back to back and TAP commands during the capture's wait. Each node's SCAN_READ must come at
       least one analysis after the scan data behind it entered, and the capture pulses of every
       node are compared strobe by strobe (O3, O4, ring model case "capture after posted scan
       data")
   * - ``scan_capture_posted_busy``
     - behind ECHOs and redundancy analyses of every slot on every node, back to back on the parallel
       port: a scan setup (nodes 0 and 1 in the first round), a scan packet cut off by a 16-clock idle
       limit, a packet for every node, SCAN_CAPTURE, the next load and ring commands. A TAP ring
       command completes while the capture waits and more follow until it answers. The setup must
       answer at least 82 clocks after the packet for every node entered the port, and the parallel
       commands behind the capture after it. Chains, capture pulses, unload reports and every answer
       against the model (O3, O4, ring model cases "capture after posted scan data" and "parked
       capture behind an unanswered setup")
   * - ``scan_count_saturation``
     - compare unloads that take the fail count and the first failing index to their 65,535 limit
   * - ``stop_multicast_end``
     - a multicast STOP meeting several nodes at the ends of their runs, some before and some after
       their last operation issued, each node's answer, the merged response, stop points and states
   * - ``stop_in_pause``
     - STOPs decoded in the middle of a pause and in front of it: STOPPING while the pause runs, the
       stop point, and whether the pause runs again after RESUME
   * - ``reset_alone_first_cycle``
     - trst_n, a TMS reset and rst_n each alone with traffic on both ports, parallel words back to
       back through each TAP reset pulse, a parallel packet from the first clock after the release
       and a TAP scan right after it
   * - ``core_reset_framer_states``, ``tap_reset_framer_states``
     - a core reset in each state of both framers, and a TAP reset by pin or TMS in each state of the
       TAP framer, with both ports answering from sequence 0 after it
   * - ``param_errors``
     - every parameter and state refusal of the node and root commands that the framer lets through,
       on both ports
   * - ``tap_every_opcode``
     - every node and root opcode accepted through the TAP, a TAP STOP on a stalled diagnosis run,
       and scan data on the TAP refused by CRC, sequence, duplicate, address and idle limit
   * - ``framer_gaps``
     - command packets given up after the sync word and before the CRC word on both ports, a sync
       word in the command word, and parallel scan data refused on its header
   * - ``bp_data_remapped_row``
     - a data breakpoint on a logical row that a spare row replaces hits on the spare row's data
   * - ``functional_repaired``
     - functional writes and reads through a spare row and a spare column, a read and a write in one
       clock, and requests ignored while a test runs
   * - ``chain_return_damaged``
     - a capture and a load repeated after one damaged pass, and a load that fails both passes with
       CHAIN_ERROR and leaves every register
   * - ``merge_table_full``
     - two RUN_RA multicasts hold every node while twelve multicasts follow, so the merge table fills
       and later multicasts wait at the injection. Every answer is checked against the model, and no
       multicast is answered before enough earlier ones have left the table (O1)
   * - ``core_reset_check_states``
     - a packet with a bad CRC and the core reset swept clock by clock over its check on both ports,
       timed on the TAP from both Update-DR edges, so the reset meets each framer in its check clock
       and holding its error response. Small build in CI, large build in the long list
   * - ``tap_reset_reservation_wait``
     - a TAP reset by trst_n or TMS while the TAP framer waits for a reservation that the queued
       answers leave no room for. The partial packet and the queued answers are dropped, and the
       parallel port goes on
   * - ``random_traffic``
     - random requests of every node and root opcode but the scan commands and FUSE_PROGRAM, on
       both ports at once, with multicasts, fail
       reads with acknowledge and lost answers, and bad packets (CRC, length, sequence, duplicate,
       address, truncation, garbage), random parallel backpressure and random TCK pauses. Each port
       sends node state commands only to its own half of the nodes, so every answer is the model's.
       Seed 1 on the small build in CI, other seeds and the large build in the long list
   * - ``random_resets``
     - the same traffic with trst_n, a TMS reset or rst_n alone at random points, a parallel packet
       in the first clock after each and the TAP's first scan right after it. Partial TAP packets
       are counted as dropped, stale TAP answers never come out, both ports start again from
       sequence 0, and tests run on through a TAP reset to the model's fail stream
   * - ``core_reset_tap_framer_waits``
     - a core reset while the TAP framer waits for egress room, and while a checked TAP packet
       waits at the injection fence behind a CHAIN_LOAD, then a TAP packet exchange after boot.
       Small build in CI, large build in the long list
   * - ``final_read_fail_status``
     - a failing final read with stop on fail on every slot, with one READ_STATUS per run decoded one
       clock later each time across the end. No snapshot may show DONE without the fail cause
   * - ``stop_multicast_slots``
     - a multicast STOP of two slots per node meeting the nodes at the ends of their runs. The
       merged answer (responder and error bitmaps, OR of the flag words, sum of the counts) and every
       array's state against the model
   * - ``bp_vector_slot_ignored``
     - a vector-form SET_BP whose slot field names slot 3, sent over row-form breakpoints at the same
       index. Only the lane's node stops, on the bank's slot at the element's row, and the other nodes
       stop where their row-form breakpoints were
   * - ``bp_raw_data_columns``
     - data breakpoints with a spare column and a spare row cell stuck at 1. In the raw view the
       compare sees the main row's data columns only, and in both views a mask bit above the width
       compares with zero
   * - ``bp_pair_data_address``
     - small build, breakpoint 0 with a data compare that every read matches and breakpoint 1 in the
       address form, both on one row of a one-read element, at a row from the seed and at the last row.
       The stop cause must be breakpoint 0, and the stop point that of the address hit, at STOPPED
       and at DONE
   * - ``bp_pair_address_data``
     - small build, the same with the address form on breakpoint 0 and the data compare on breakpoint 1
   * - ``bp_pair_address_address``
     - small build, the same with both breakpoints in the address form
   * - ``tap_long_packet_scan``
     - every word of three TAP packets in a PACKET scan of 35 to 74 bits with other data shifted in
       first, and scans of 3 to 33 bits between them. Responses and the TAP port's counters against
       the model
   * - ``error_response_overtakes``
     - CHAIN_CAPTURE followed by packets with a CRC, header and sequence error and a NOP on the
       parallel port. The three error responses leave first, in their packets' order, ahead of
       CHAIN_CAPTURE and of the NOP that its fence held
   * - ``irq_lag``
     - ``irq_done`` and ``irq_fail`` rise and fall exactly two clocks after ``test_active`` shows the
       array entering DONE or taking a START, over a failing run, a second START and a clean run
   * - ``ready_without_valid``
     - ``port_in_valid`` flipped after every clock's inputs are driven, through reset, boot and
       traffic with egress backpressure. ``port_in_ready`` must not change
   * - ``chain_error_after_update``
     - a CHAIN_LOAD whose capture pass and every later pass come back damaged, after a root copy
       that differs from every repair register. It answers CHAIN_ERROR and every register holds the
       words sent
   * - ``fuse_boot_fence``
     - a repair write right behind FUSE_BOOT on the parallel port, and the last word of a TAP repair
       write sent while FUSE_BOOT runs. Both writes take effect after boot's chain load
   * - ``budget_meets_grant``
     - small build, a SET_BUDGET swept clock by clock across the release of one array and the grants of
       two waiting arrays that it frees. A budget that holds either array alone but not both is accepted
       exactly when the two then run one after the other, and one below the first array's weight is
       accepted only after that array is DONE
   * - ``ranks_while_waiting``
     - small build, SET_RANKS while one array holds the power and the others wait. The waiting arrays
       run in the new rank order, and the granted one finishes its run
   * - ``read_fail_both_ports``
     - small build, READ_FAILs of one array from both ports at once, with the parallel packet sent from
       12 clocks before to 40 clocks after the TAP's last word is written. Both answers must be those of
       one order of the two reads in the model
   * - ``root_commands_both_ports``
     - small build, CHAIN_CAPTURE against CHAIN_LOAD, two SET_BUDGETs, and SET_BUDGET against READ_POWER
       from the two ports at once. The answers and the repair registers and budget read afterwards must
       be those of one order in the model
   * - ``status_bits_set``
     - small build, the STATUS register with arrays running, failed, done and stopped, compared with the
       array states that READ_STATUS gives before and after the capture, and the TAP error sum after one
       error of each kind that it counts on the TAP port and a CRC error on the parallel port
   * - ``clear_run_cycles_done``
     - small build, March C- on a 64-word array to DONE, then CLEAR_STATUS from each port in turn. The
       slot words, run cycles included, must equal those after a reset in READ_STATUS from both ports
   * - ``clear_run_cycles_stopped``
     - small build, the same check after CLEAR_STATUS of an array stopped on a fail and of one stopped
       by STOP in mid-run
   * - ``status_error_saturation``
     - small build, long list, a run of sync words on the TAP that fails a header at every word. The
       error sum in STATUS stops at 255 and keeps that value through a TAP reset
   * - ``tap_clear_after_tck_stop``
     - small build, a core reset with a TAP answer waiting in the crossing and TCK stopped until well
       after boot. The parallel port answers meanwhile, no word of the old answer comes through PACKET
       when TCK runs again, and the TAP answers from sequence 0
   * - ``tap_words_waiting``
     - small build, TAP answers of 5 to 36 words, and two and five answers sent together, left
       waiting with TCK stopped, then STATUS after 40 TCK in Run-Test/Idle. Bits 23:16 must equal the
       words of the model's answers less the words fetched, also after 5, 17 and 24 words of a
       READ_STATUS answer are fetched, and zero once every answer is fetched. The egress buffer
       (128 words) and the outbound FIFO (8 words) cannot hold 255 words, so the saturation is not
       reached
   * - ``tap_reset_stale_drops``
     - small build, TAP resets by TMS and by trst_n with one or two answers queued whole, with 10 or 20
       words of a READ_STATUS answer fetched, and with the answer fetched whole. The TAP port's
       ``stale_drops`` must rise by exactly one for each answer of which a word was dropped. After
       each reset a NOP with sequence 0 is answered and no word of an old answer comes out (L4)
   * - ``tap_reset_error_pick``, ``tap_reset_error_pick_short``
     - small build, a NOP with a bad CRC from the TAP, the host stopping after the scan of its CRC word,
       and ``trst_n`` falling 2 to 23.6 ns after the TCK edge that leaves that Update-DR in steps of
       1.8 ns, at four phases of ``clk`` (two phases up to 12.8 ns in the short test). After each
       reset a NOP with sequence 0 and a bad CRC must get one CRC_ERROR response and a good NOP its
       answer. The TAP counters must equal the model's, with the CRC word either judged or lost with
       its packet, and ``stale_drops`` may rise by one only when the CRC word was judged
   * - ``tap_reset_pin_sweep_errors``, ``tap_reset_pin_sweep_timeout``, ``tap_reset_pin_sweep_answers``
     - small build, ``trst_n`` swept in 1.7 ns steps over 30 clocks (50 for answers) from the edge
       that writes the last word of a TAP packet, then over windows widened to about 3,200 clocks, each
       probe at a new phase of ``clk``. The packets fail on CRC, header, sequence, duplicate, address
       or the idle limit, or ask READ_COUNTERS, ROOT_STATUS, NOP and READ_STATUS. After each reset a
       failing packet with sequence 0 gets exactly one error response and a good one its answer, the
       counters show the packet judged or its last word lost, and ``stale_drops`` rises by exactly
       one for an answer long queued
   * - ``tap_reset_pin_sweep_fetch``, ``tap_reset_pin_fetch_whole``, ``tap_reset_pin_update_held``
     - small build, a TAP answer fetched in part or whole and ``trst_n`` swept after the last fetch.
       A partial fetch counts once, and a whole fetch counts nothing once ``trst_n`` falls 10 ns or
       more after the edge that removed the last word. With TCK held in Update-DR until the reset the
       last word is neither written nor removed, so the packet is lost and the answer counts once
   * - ``tap_reset_pin_sweep_short``
     - both builds, a few points of the sweeps above (CI runs the small build)
   * - ``tap_reset_tms_sweep_errors``, ``tap_reset_tms_sweep_timeout``, ``tap_reset_tms_sweep_answers``,
       ``tap_reset_tms_sweep_short``
     - small build, TMS resets at 50 MHz TCK from the Pause-DR of the scan that writes a packet's last
       word or fetches a chosen word of its answer, moved in random steps of 0.6 to 1.8 ns and then
       in windows out to about 1.3 us, for the same packets as the ``trst_n`` sweeps. The same checks
       after each reset, with an answer fetched whole counting nothing
   * - ``tap_reset_tms_sweep_two_ports_errors``, ``tap_reset_tms_sweep_two_ports_answers``
     - small build, the TMS sweeps while the parallel port sends good requests and packets with bad
       CRC, sequence, duplicate and address errors. The parallel port's answers and counters equal
       the model's and its ``stale_drops`` stays zero
   * - ``tap_reset_epoch_wrap``
     - small build, a TAP answer held in the block (a FUSE_BOOT from the TAP, or a TAP ROOT_STATUS
       waiting behind a parallel FUSE_BOOT, its CRC word written once ``fuse_select`` has risen)
       through three, four and five TAP resets. The model waits after four. No word of the old answer
       may come out, a NOP with sequence 0 is answered and ``stale_drops`` rises by one (L4)
   * - ``tap_epoch_wait_host``
     - small build, four TAP resets while a TAP FUSE_PROGRAM waits behind a parallel one, so the TAP
       port waits. TAP packets sent meanwhile fill the framer up to the first reservation that does not
       fit, PACKET refuses exactly the word after the inbound FIFO's eight, and every packet is
       answered after the wait, in order from sequence 0. The model holds them too, and fails the test
       when one is answered while the old FUSE_PROGRAM still runs. The first answer is expected within
       400 clocks and three PACKET scans of the last fall of ``fuse_select`` (a bound of the testbench,
       not of the specification). Also a TAP NOP queued at node 0
       behind 16 RUN_RA commands through four resets, with the parallel port's ring commands answered
       during the wait, and a new packet's last word written 3 TCK before and at the end of the wait.
       ``stale_drops`` rises by one for each old answer (L4)
   * - ``tap_epoch_wait_fill``
     - small build, long list, the framer filled during the wait, with the TAP FUSE_PROGRAM alone at
       the root and behind a parallel one
   * - ``tap_epoch_wait_ring``
     - small build, long list, a TAP NOP and a TAP READ_STATUS queued at node 0 behind RUN_RA commands
       through four and eight resets, and a TAP NOP sent while a parallel FUSE_PROGRAM runs. The fence
       keeps that NOP in its framer, so the resets drop it with no answer and no stale drop
   * - ``tap_epoch_wait_resets``
     - small build, long list, 5, 6, 7 and 9 TAP resets while a TAP FUSE_PROGRAM runs, with a
       ROOT_STATUS or NOP sent between resets. A ROOT_STATUS sent while the port waits stays in the
       framer and its reset drops it uncounted. One sent with no wait leaves the framer and counts as
       stale at the next reset, and with nine resets it makes the port wait again
   * - ``tap_epoch_wait_core_reset``
     - small build, long list, a core reset during the wait with a whole and a partial TAP packet in
       the framer. After boot the parallel port takes a word in the first clock with ``boot_done``
       high, PACKET takes one in the first scan that the capture rules allow, and both ports answer
       from sequence 0
   * - ``tap_epoch_wait_sweep``
     - small build, long list, the first or the last word of the first new packet written by a scan
       held in Pause-DR, one TCK apart from 16 TCK before to 2 TCK after the last fall of
       ``fuse_select`` in the old FUSE_PROGRAM. The answer must come within the bound above, counted
       from the later of that fall and the packet's last word
   * - ``tap_epoch_wait_packet_under_way``
     - small build, long list, a TAP packet leaving its framer at the reset that makes the TAP port
       wait, in two ways. RUN_RA commands from the parallel port keep node 0 busy with its command
       buffer full, and a TAP ECHO of 12 to 20 payload words stalls on the ring's credits while four
       resets bring back its own epoch, with a TAP ECHO of the session before still queued at node 0.
       The backlog and the RUN_RA answers show that the ECHO was leaving across the resets. Or a TAP
       FUSE_PROGRAM is held at the root by the slow fuse macro, and after three resets a TAP SET_BUDGET
       waits at the injection for the root when the fourth brings back the FUSE_PROGRAM's epoch.
       READ_POWER must then show the new budget. The model must wait after the fourth reset. Both
       answers are dropped and counted, no word comes out, a NOP with sequence 0 (sent during or after
       the wait) is answered, every parallel command is answered and ``stale_drops`` rises by exactly
       two, as in the model. The ECHO case takes node 0's buffer size from the design notes
   * - ``tap_reset_take_sweep``
     - small build, long list, a TAP NOP (unicast or to all nodes) with sequence 0 held in its framer
       by the fence of a parallel FUSE_READ, and ``trst_n`` swept in 1 clock steps at four phases from
       12 clocks before to 30 after the fall of ``fuse_select``, and 240 clocks after it. The NOP
       either runs, with ``stale_drops`` up by one, or is dropped in the framer with nothing counted,
       and stays counted in ``accepted`` with no ``reset_drops``. It must be dropped at 10 clocks or
       more before the fall and run at 200 or more after it, and each kind and phase changes outcome
       at most once. ROOT_STATUS then shows no merge table entry in use, and after three more resets
       the same NOP with sequence 0 is answered
   * - ``tap_epoch_review_short``
     - small build, the first ECHO case and one SET_BUDGET case above, and the sweep from 10 to 13
       clocks after the fall of ``fuse_select`` at two phases, across the clock in which the NOP is
       taken
   * - ``tap_epoch_wait_nop_past_parallel``
     - small build, the ECHO cases above with the new session's NOP written during the wait, while
       the parallel port's RUN_RA commands are still injected past it, and PACKET is scanned until
       they are answered. The NOP must not be answered before the ECHO's answer can have reached the
       egress, 14 RUN_RA answers after the ECHO is in its framer. Two cases reset 200 clocks after the
       old ECHO is whole, which may find it still in its framer, so ``stale_drops`` may rise by one or
       two there (seed 1 in CI, seed 2 in the long list)
   * - ``tap_epoch_wait``, ``tap_epoch_wait_short``
     - small build, long list (the short test in CI, and on the large build in the long list), a
       FUSE_PROGRAM from the TAP with the fuse macro busy for 1,200 ``fuse_clk`` periods per word, and
       one to nine TAP resets while the root runs it, at TCK of 27 to 50 MHz. Each reset is a
       ``trst_n`` pulse of 2 to 7 ns or five TCK with TMS high, followed by an IR scan that selects
       PACKET. A parallel ROOT_STATUS behind the FUSE_PROGRAM is answered, and then 6,000 clocks of
       PACKET scans must return no word. The model must wait after four and eight resets. A NOP with
       sequence 0 is answered, the TAP port's ``stale_drops`` rises by exactly one, and every other
       counter and every fuse word equal the model's. The short test runs eight resets of both kinds
       and four of each kind (L4)
   * - ``tap_sessions_random``
     - small build, random TAP sessions with parallel traffic at the same time, each port sending node
       commands to its own half of the nodes, PACKET fetches paused at random, and TAP resets by
       ``trst_n`` (2 to 80 ns) or TMS in bursts of 4, 8, 5 and 9, some in the first clocks after the
       previous one, with whole and partial packets sent in the first TCK cycles after a reset. A
       FUSE_PROGRAM from the TAP, the fuse macro busy at least 1,200 ``fuse_clk`` periods per word,
       holds the root through the bursts of 4 and 9, and a FUSE_BOOT from the parallel port, with a TAP
       root command waiting behind it or parallel ring commands, through the burst of 8, so the epoch
       wraps with an answer on its way. Every answer, the counters with ``stale_drops`` exact, and the
       fuse words equal the model's. A packet held by a wait must not be answered before the old
       answer has reached the egress, and the model must have waited and had a held packet answered.
       Both ports answer a NOP at the end (L4)
   * - ``tap_sessions_random_long``
     - small build, long list, the same over 16 rounds of random kinds with bursts of 1 to 9 resets,
       the held command drawn, then the first round of the short test, and one core reset in the middle
       of the traffic. A packet held by a wait must also have been dropped by a later reset
   * - ``idle_change_under_way``
     - small build, SET_IDLE from the TAP while a parallel packet waits for its fourth word. A raised
       limit gives the packet up at the same gap from its last word as a limit set beforehand, and a
       limit that the gap has already passed gives it up at once
   * - ``func_read_before_active``
     - small build, a functional read of one row in every clock across the START of each slot of a node.
       ``func_read_data`` is zero in every clock in which ``test_active`` is high, so also for the reads
       presented within the read latency before it rose
   * - ``repair_change_under_writes``
     - small build, functional writes in every clock across WRITE_REPAIR and CHAIN_LOAD. Each write's
       spare column shows the register that it used. Each array changes once, WRITE_REPAIR before its
       answer, and the chain update reaches node n exactly n clocks after node 0
   * - ``ecc_gate_traffic``
     - functional reads and writes of slot 2 at one access per clock on four nodes, with next-write and
       every-write injection at one and two positions, then an ECC-view run with every test write
       injected. Every read, READ_ECC, the drained log, READ_STATUS, STATUS bits 7:6 and ``irq_ecc``
       are compared with the model. It places no fault and writes every row it reads, so it also runs
       on the gate-level netlist, and it passes on the RTL with ``--no-ram-map``
   * - ``ecc_func_traffic``
     - reads and writes at the port's full rate on slot 2 of every node, over rows with single and
       double faults in data and check columns, in the spare rows and in the spare columns. The log is
       read and drained between bursts, and every read, event and READ_ECC is checked against the model
   * - ``ecc_write_read_next_clock``
     - a functional write and a read of the same row in the next clock, on rows that a spare row serves,
       rows under both spare columns and rows with one fault. Every read returns the data written one
       clock before (E1)
   * - ``ecc_inject``
     - next-write and every-write injection at one and two positions into functional writes, ECC-view
       test writes and both, and at a position that a spare column serves. Each written row is read
       back, and each ECC-view run's fails and counts are checked against the model. A SET_ECC decoded
       while a raw-view and a repaired-view run go on changes the setting, and neither run's writes take
       it
   * - ``ecc_inject_same_position``
     - both injection positions valid and equal, at a random column and at the last check column, on
       next-write and every-write functional writes and on every ECC-view test write. Each write stores
       that column inverted once, so every read of an injected row is corrected and the ECC-view run
       passes. Stored words, reads and READ_ECC are compared with the model
   * - ``ecc_set_during_write``
     - a functional write swept clock by clock across the decode of a SET_ECC that replaces a next-write
       injection. A write up to the decode clock uses the old setting and the new one stands after it
       (E5)
   * - ``ecc_log_overflow``
     - reads in every clock on every node with no READ_ECC. The log takes 8 entries and the holding
       register one, every later event is counted as not logged, and logging goes on after a drain
   * - ``ecc_read_during_events``
     - four reads of a row with one stuck cell starting 0 to 63 clocks after a READ_ECC is sent, so
       some READ_ECCs are decoded while the events enter the log. Every answer against the model
   * - ``ecc_read_resend``
     - identical events of a row with one stuck cell, read through the TAP with answers dropped and TAP
       resets between reads and under a read in flight, the host acknowledging the last number it
       holds. The host's log equals the model's (E2)
   * - ``ecc_repair_change``
     - WRITE_REPAIR, APPLY_RA after a raw run and CHAIN_LOAD each add a spare row that the tile never
       wrote under reads of its row in every clock. Reads across the change give no event, and the
       counts and the first-uncorrectable register equal the model's (E4)
   * - ``ecc_clear_threshold``
     - a burst of events moved clock by clock across a CLEAR_ECC, then thresholds set above, at and
       below a count already reached. The alarm bits of READ_STATUS and STATUS and the edges of
       ``irq_ecc`` against the model
   * - ``ecc_core_reset``
     - functional reads and writes in every clock through a core reset and boot, once with an ECC-view
       run cut by the reset. A write in reset takes no injection, and only the read presented in the
       first clock with ``boot_done`` high is counted after boot
   * - ``ecc_tap_reset``
     - TAP resets under functional traffic leave the ECC state alone. A READ_ECC cut before its CRC
       removes nothing, one that has left the framer runs, and ``irq_ecc`` stays high throughout
   * - ``ecc_refusals``
     - every refusal of SET_ECC, CLEAR_ECC and READ_ECC (a slot without ECC, slot masks, multicast,
       lengths, reserved bits, mode 3, a position at or above W with every combination of valid bits)
       and of START in the ECC view, and RUN_RA after an ECC-view run. After each, a READ_ECC of every
       node must be unchanged. Acknowledges of numbers no longer or not yet in the log remove nothing
   * - ``ecc_status_bits``
     - nodes over their threshold, with uncorrectable reads and with an ECC-view run. Every node's
       READ_STATUS bits, ``irq_ecc`` and the TAP's STATUS bits against the model, and CLEAR_ECC of each
       node bringing its bits down
   * - ``ecc_view_run``
     - an ECC-view March C- with a corrected row, an uncorrectable row and a next-write test injection,
       with READ_ECC polls during the run. The fail stream, counts and log against the model
   * - ``ecc_view_march_c``
     - large build, ECC-view March C- on the 4,096-word array with no fault, single faults and a double
       fault, each run within 10N+32 clocks, with its fail stream and counts against the model
   * - ``ecc_view_stop_resume``
     - an ECC-view run with single, double and triple faults, a faulty spare row and a spare column,
       stopped on every fail and by STOP. The fail stream with its ECC fields equals the model's
       uninterrupted run

The ECC addition is also checked outside the top level:

.. list-table::
   :header-rows: 1

   * - bench or proof
     - make target
     - what it checks
   * - slice bench, ECC shapes
     - ``test-slice``
     - slot 2 of both builds (1,024 x 72 and 4,096 x 144, single-port, latency 2) and an ECC 1R1W
       latency-1 array of width 72, against the bench's encoder and decoder, as the unit bench table
       gives. A plain single-port latency-2 array of width 144 covers the shape that no build has
       without ECC (E6)
   * - ``ecc:code``
     - ``make formal``
     - the encoder and decoder of one code word. Every single-bit error is corrected with its column's
       syndrome, every double-bit error is uncorrectable, and no error of weight one or two gives a
       zero syndrome (E3)
   * - concurrent form of ``ecc:code``
     - ``make sim-ecc-props``
     - the same properties in the simulator over every ordered pair of stored columns and four data
       words per pair, outside CI

Target runs
-----------

The targets are measured by the tests below. The long targets ran on the design before the last
naming changes of the node readout, response, decode, fail slot and repair controller, which were
proved equal to it module by module and give the same synthesis results.

.. list-table::
   :header-rows: 1

   * - target
     - figure
     - make target (test)
   * - March C- on the 4,096-word array, large build
     - 40,989 cycles from the START's last word entering the port to ``irq_done`` in the raw view
       (diagnosis) and in the repaired view (production), which is 10N+29 against the limit of 10N+32
     - ``make test`` (``march_c_budget``)
   * - full large-build run against the model's lower bound
     - 100.1% at budget 2048, 100.2% at 1000 and 100.6% at 4096
     - ``make test-top-long`` (``full_run_bound``)
   * - repair rate through analysis, repair and rerun, large build
     - 320 of 320 solver-repairable maps (100.00%)
     - ``make test-top-long`` (``repair_rate_top``)
   * - scan load with MISR unload, large build
     - 97.50% with 512-bit chains and 95.66% with 64-bit chains. With a READ_STATUS from the TAP as
       often as it carries one, 94.85% with 64-bit chains, below 95% and on the known-failure list
     - ``make test-top-long`` (``scan_efficiency``, ``scan_efficiency_status_reads``)
   * - frame lock after corrupted packets, large build, 100,000 per port
     - in the README's measured results, counted to the sync word and to the CRC word of the first
       good packet
     - ``make test-framer-long``
   * - frame lock, small build, 20,000 per port
     - parallel port 100.000% (worst 505 words), TAP port 100.000% (worst 260). Counted to the CRC
       word, 99.630% (worst 722) and 100.000% (worst 263)
     - ``make test-framer-long``
   * - repair rate on 20,000 repairable fault maps
     - in the README's measured results. All 1,314 solver-repairable maps of 2,000 open maps are
       repaired
     - ``make test-ra-long``

The last whole ``make test-top-long`` on plain builds ran on the RTL with the TAP epoch unit, before
the last changes to the TAP epoch checkers and tests, with ``TOP_JOBS=6`` on a machine shared with
other runs. Of its 195 runs 192 passed, ``scan_efficiency_status_reads`` failed as listed, and two
runs reached the wall-clock guard of 3,600 s with no failure seen: ``repair_rate_top`` (large build)
after 2,074 s of processor time and ``tap_reset_pin_sweep_answers`` seed 2 after 2,211 s. Both ran
again alone beside other work, and the README gives the results. The changed TAP epoch tests ran
again on their own on every seed of both lists, on the small build, and passed. The run
took 3 hours 40 minutes. The last run of the long list inside ``make coverage-long``, on the coverage builds,
was made on an earlier RTL, before the changes to the march sequencer, the TAP bridge, the egress
and the injection, and passed 147 runs with the same known failure.

Formal proofs
-------------

``make formal`` runs the CI list of 31 SymbiYosys proofs (framer and its CRC form, fail slot, FIFOs, the
asynchronous FIFO's order to a bounded depth and its clearing by a reset or flush of either side, merge
table, ring router credits, response order, command path, scan tail order, command head stalls and
response progress, the power scheduler's grants, budget and wait bound, the ECC code, and the TAP
epoch's counts and wait) and is part of CI. The TAP epoch proof shows, for every reachable state, that
a ring or root response for the TAP is written exactly when its packet was tagged in the session in
progress, across any number of TAP resets, with up to 4 responses on their way.
``make formal-long`` runs the deeper proofs. Under a fair link (a credit back at least every 2 clocks while
downstream holds a word, node responses of at most 66 words) a passing response word leaves a ring
router within N = 804 clocks of entering its buffer, proved for every reachable state. On the command
channel only the head of each copy of the buffer is bounded (3 clocks forward, 6 clocks to the node,
with the node also taking a word within 2 clocks and holding scan_hold for at most 2), and no bound is
proved for a word behind it. The properties, depths, results and limits are in Formal proofs. Each
property also exists as concurrent SVA in the bound checkers, which every simulation runs, except the
CRC form equality, which is about two functions and not about the design, and part of the TAP epoch
properties. Simulation asserts that an epoch count never exceeds the reservations of one session,
that the port waits only while its epoch is owed and begins to wait only at a TAP reset, that no TAP
response is written without a TAP packet of its session, and that no TAP response is dropped while
no response of an ended session is on its way. The last two are kept by count, so a response of the
session in progress dropped while ended ones are on their way is seen only when the last of those is
dropped, and not at all when another TAP reset comes first.

Checkers of the TAP epoch
-------------------------

Two bound checkers watch the TAP port's epoch wait. ``tmb_tap_epoch_checker``, bound to
``tmb_tap_epoch``, checks the count of responses owed to each epoch value and the wait. No response
may be retired that its epoch does not owe, no count may overflow, no TAP packet may be tagged while
the port waits, the port may wait only while its epoch is owed, the wait may begin only at a TAP
reset, a TAP reset must start the wait exactly when the new epoch is owed, and the wait may end only
on a retire. A count may not reach 32 when a packet is tagged, because each response owed holds one
of the 128 / 4 smallest reservations of the TAP port's egress buffer until after its retire.
``tmb_tap_session_checker``, bound to ``tmb_top``, counts the TAP packets injected and the TAP ring
and root responses written since the last TAP reset, and fails when a response is written with no
packet of the session to answer. It also counts the TAP ring and root responses on their way, takes
them as the ended sessions' responses at each TAP reset, and fails when a response is dropped with
none of those left. It does not read the epoch tags or the unit's counts.

Each assertion of the two checkers was seen to fire on a fault planted in a copy of the RTL outside
the product, one fault at a time, in a one-off check that is not a make target. The faults were: the
injection never tags a TAP packet (``tap_tag`` tied low), the count of responses owed is 1 bit wide
(``OWED_BITS`` of ``tmb_tap_epoch``), the arbiter ignores the wait, the wait ends one clock late
(cleared on ``owed`` in place of ``owed_next``) or in the clock after it starts, a TAP reset never
starts the wait, the egress ignores the wait in its stale pick, the egress drops every TAP root
response or every merged or unicast TAP ring response as stale, the wait follows the current epoch's
count in mid-session, and retires never reduce the counts. The unmutated design passes the same
tests. The egress's wait fault and the arbiter's are mutants M62 and M63, so every ``make mutants``
repeats them.

In ``tap_reset_epoch_wrap`` the fault that never tags fires at the first retire, in the first case.
A reset that never starts the wait, and a wait that ends in the clock after it starts, fire in the
first case of five resets, which passes through the wrap. A wait that ends a clock late, and M62,
fire in the first case of four resets.

Two of the faults need more than that test. The 1-bit count is caught only where two TAP answers are
owed to one epoch at once. In the check it fired in ``tap_epoch_wait_host``, and not in
``tap_reset_epoch_wrap``, ``tap_full_fifo`` or seven other CI tests. M63 is caught only when a TAP
packet is ready for the injection while the port waits. A TAP ring packet is held in its framer while
the root is busy, and a short TAP packet takes about 2,500 clocks to arrive, so the wait has normally
ended, or the fence still holds the packet, when the packet is whole. M63 was killed by
``tap_epoch_wait_nop_past_parallel``, which writes a TAP NOP during a wait behind an answer owed at a
node, and by ``tap_epoch_wait_resets`` and ``tap_epoch_wait_core_reset`` of the long list, and it
survived ``tap_reset_epoch_wrap`` and 25 other CI runs that reset the TAP.

The session checker's drop check and the epoch checker's check that the wait begins only at a TAP
reset fired in ``tap_sessions_random`` and in ``tap_reset_epoch_wrap`` or ``tap_every_opcode``.
``smoke`` sends no TAP ring or root command and passes with each of those faults. With retires never
counted, a count reaches 32 only in a test that sends 33 TAP packets in one session
(``tap_every_opcode``), and a wait after four resets never ends.

Mutants
-------

The mutant table (``dv/mutants/mutants.tsv``) holds one-line faults on lines drawn with shuf by
``scripts/mutants_draw.sh``, half in control logic, each with the old and new text and the test that
must catch it. Rows were drawn in three sets, the second across the redundancy analysis, repair chain,
fuse port, scan unit, ring router, wrapper and fail capture, and each set was committed before its
first run. The third set (M53 to M60) covers only the lines that the ECC addition added or changed. It
was drawn with ``MUTANT_SINCE`` set to the last commit before that addition and ``MUTANT_EXCLUDE``
leaving out the read snapshot of the syndrome log, whose lines may still change. M61 was not drawn. It
sends the egress writer to its drop state for a TAP framer error response that the framer has already
withdrawn. M62 and M63 were not drawn either. They undo the two holds of the TAP epoch wait: M62 lets
the egress pick a ring or root response for the TAP as current while the port waits, and M63 lets the
arbiter take a TAP packet while it waits.

The drawer leaves out generate loop headers and elaboration checks (a condition followed within two
lines by ``$error`` or ``$fatal``). Their mutants index past an array or raise the check, so they never
build, and the waiver table is already full with two rows of that kind (M51 and M52).

A row's test is one case on one seed, written ``BENCH:BUILD:CASE:SEED``. It is either a case of a
unit bench (the RA bench takes its number of fault maps as the case) or one top-level test in the
small build's harness (``top``). Each row runs the cheapest killing test that we found. Candidate
cases of the row's bench, or top-level tests for units that have no bench of their own, were run on
the mutant copy, cheapest first as far as their processor time on the unmutated design was known,
and the first that failed a check was kept. Not every case was tried, so a cheaper one may exist.
The array rows run top-level tests rather than the slice bench, because one build of the slice bench
takes more than ten times the processor time of a mutant build of the small harness. M29 is the
exception: no top-level test that we tried kills it, and the slice bench does. A newly drawn row names
only its bench and fails until a case is chosen for it.

``scripts/mutants_run.sh`` runs the table:

- It first runs every named test once on the unmutated design, with the test stage's own coverage
  build of the bench (``build/coverage``). Make builds a binary there only when it is missing or out
  of date, so ``make mutants`` also runs alone. The log shows each outcome, and a row whose test does
  not pass there fails.
- Each row gets its own copy with the line changed. Slang and the synthesis read must elaborate the
  copy in both builds, whichever build its test uses, because a row must never count as killed in
  one build while the other refuses it. A copy that either refuses does not build. This check costs
  a few seconds of processor time per row.
- The copy builds only the one binary its test runs, with coverage and the same flags as the test
  stage. Its build folder is placed inside the copy, at the same depth below the sources as the test
  stage's build folder. The builds go through ccache with the repository as its base folder and the
  working folder left out of the hash (the runner sets this up when ``OBJCACHE`` is not set), so a
  copy compiles again only the files that its line changes and takes every other object from the
  test stage's build.
- The reference and mutant runs write their coverage data beside their logs in ``build/mutants``, to
  keep it out of the data that the coverage report reads.
- A kill is a FAIL or ERROR line of the bench or harness, or a failed assertion of a bound checker.
  The cycle watchdogs report through these lines. A build error is no kill, nor is the wall-clock
  limit of a test (``MUTANT_CASE_LIMIT``, 900 s), a known failure, or a test that ends without a
  failed check.
- A row whose test is ``eqy`` runs its proofs in ``dv/mutants/eqy`` (a SymbiYosys miter of the
  original against the mutant copy from reset, every output and register compared, closed by
  induction) and counts as proved equivalent only when every proof passes.

The runner takes ``MUTANT_JOBS`` rows at a time, one per core by default, and prints for each row
its outcome and processor time, and the number killed, proved equivalent, waived and failed. We aim
at 1,800 s for the stage.

.. list-table::
   :header-rows: 1

   * - row
     - unit
     - test
     - outcome
   * - M01
     - ingress
     - ``framer:small:scan_header_fail:1``
     - killed, scan header-time checks: statuses seen differ from the expected ones
   * - M02
     - root
     - ``root:inject:inject:1``
     - killed, checker: tmb_inject: multicast with an empty node mask
   * - M03
     - root
     - ``top:small:tap_idcode:1``
     - killed, checker: tmb_ring_router: response credits above the downstream buffer
   * - M04
     - ingress
     - ``framer:small:hunt:1``
     - killed, [parallel cycle 200004] watchdog: drain did not finish
   * - M05
     - root
     - ``root:small:root:1``
     - killed, checker: tmb_power_sched: weight in use 68 and grant in flight 68 above budget 135
   * - M06
     - root
     - ``top:small:smoke_parallel:1``
     - killed, checker: tmb_merge: response packets interleaved at the egress
   * - M07
     - root
     - ``top:small:smoke:2``
     - killed, checker: tmb_egress: port 0 buffer and reservations exceed its size
   * - M08
     - ingress
     - ``framer:small:hunt:1``
     - killed, checker: tmb_framer: packet start flag out of place
   * - M09
     - tap
     - ``eqy``
     - proved equivalent
   * - M11
     - array
     - ``top:small:tap_idcode:1``
     - killed, checker: tmb_mem_wrap: test operation while not active
   * - M12
     - fail
     - ``top:small:bp1_data_stop:1``
     - killed, READ_STATUS of node 3 slot 3 stopped with cause 0 at element 1 op 0 row 23, a cause the
       model does not allow
   * - M15
     - common
     - ``tap:fifo:fifo:1``
     - killed, checker: tmb_async_fifo: read gray pointer out of step while running
   * - M16
     - node
     - ``top:small:smoke:2``
     - killed, checker: node controller: scan-class command without scan hold
   * - M17
     - node
     - ``top:small:smoke:2``
     - killed, parallel response to CLEAR_STATUS seq=28 len=0 status=OK route=0c000200 differs from the
       model
   * - M18
     - root
     - ``top:small:smoke:2``
     - killed, no parallel response to NOP seq 4 within 60000 cycles
   * - M19
     - common
     - ``tap:fifo:fifo:1``
     - killed, checker: tmb_async_fifo: read side flags disagree with its state
   * - M20
     - node
     - ``eqy``
     - proved equivalent
   * - M22
     - ingress
     - ``framer:small:crc_errors:1``
     - killed, checker: tmb_framer: cut-through packet open outside its payload
   * - M23
     - root
     - ``top:small:smoke_parallel:1``
     - killed, no response to NOP seq=0 node=0 slots=0x0 length=0
   * - M24
     - node
     - ``top:small:smoke:2``
     - killed, READ_STATUS of node 3 slot 3 has failed set where the model has no fail
   * - M25
     - node
     - ``eqy``
     - proved equivalent
   * - M27
     - node
     - ``top:small:smoke_parallel:1``
     - killed, NOP flag and count words 0x0 0x1AE00837, expected zero (no slots)
   * - M28
     - ingress
     - ``framer:small:hunt:1``
     - killed, checker: tmb_framer: packet word 0 differs from the reference parse
   * - M29
     - array
     - ``slice:large:all:1``
     - killed, slice ``functional_across_reset``: functional read of row 36 in the reset returns wrong
       data
   * - M30
     - root
     - ``top:small:smoke:2``
     - killed, checker: tmb_merge: response packets interleaved at the egress
   * - M31
     - array
     - ``top:small:functional_repaired:2``
     - killed, checker: tmb_mem_wrap: functional request reached the RAM while the test is active
   * - M32
     - fail
     - ``top:small:march_orders:1``
     - killed, checker: fail capture: dropped counter differs from the lost records
   * - M34
     - fabric
     - ``router:small:latency:1``
     - killed, checker: tmb_ring_router: output active right after reset
   * - M35
     - array
     - ``eqy``
     - proved equivalent
   * - M36
     - repair
     - ``repair:small:repair:1``
     - killed, boot restores the repairs
   * - M37
     - fabric
     - ``router:small:scan_hold:1``
     - killed, checker: tmb_ring_router: scan tail 1 sent on before the scan unit accepted it
   * - M38
     - repair
     - ``repair:small:repair:1``
     - killed, blank fuses boot within 20,000 clocks
   * - M39
     - fabric
     - ``router:small:scan_hold:1``
     - killed, checker: tmb_ring_router: scan tail 1 sent on before the scan unit accepted it
   * - M41
     - fabric
     - ``router:small:latency:1``
     - killed, checker: tmb_ring_router: passing response word held 805 clocks
   * - M42
     - array
     - ``top:small:smoke:2``
     - killed, READ_STATUS of node 3 slot 3 has failed set where the model has no fail
   * - M43
     - ra
     - ``ra:small:20:1``
     - killed, slot 0 width 32 depth 64 cells 5 result 2: more spares than the fewest
   * - M44
     - fabric
     - ``router:small:latency:1``
     - killed, checker: tmb_ring_buffer: more packets held than entries
   * - M45
     - repair
     - ``repair:small:repair:1``
     - killed, a signature of more than 32 words is FUSE_ERROR and programs nothing
   * - M46
     - array
     - ``top:small:smoke:2``
     - killed, READ_STATUS of node 3 slot 3 has failed set where the model has no fail
   * - M47
     - fabric
     - ``router:small:tp_response:1``
     - killed, checker: tmb_ring_router: first flag out of place on stream 1
   * - M48
     - array
     - ``top:small:functional_repaired:2``
     - killed, functional read of row 105: 000000001111011100010110, written 000000001111011100010100
   * - M49
     - scan
     - ``scan:small:verdicts:1``
     - killed, cycle 6: unexpected capture pulse
   * - M50
     - repair
     - ``repair:small:repair:1``
     - killed, CHAIN_CAPTURE returns the CRC of the active registers
   * - M51
     - root
     - ``root:small:root:1``
     - waived
   * - M52
     - fabric
     - ``router:small:latency:1``
     - waived
   * - M53
     - array
     - ``top:small:ecc_write_read_next_clock:1``
     - killed, checker: tmb_mem_wrap: compare result without a read
   * - M54
     - node
     - ``top:small:ecc_log_overflow:1``
     - killed, no placement of the ECC events, writes and commands explains the response to READ_ECC
   * - M55
     - node
     - ``top:small:ecc_write_read_next_clock:1``
     - killed, checker: ecc log: slot 2 corrected count differs
   * - M56
     - array
     - ``top:small:ecc_view_run:1``
     - killed, READ_FAIL of array 2 record 0 has row 0 and check syndrome 0x4e, the model row 331 and
       syndrome 0x9f
   * - M57
     - array
     - ``top:small:ecc_write_read_next_clock:1``
     - killed, checker: tmb_mem_wrap: syndrome event without a nonzero syndrome
   * - M58
     - node
     - ``top:small:ecc_write_read_next_clock:1``
     - killed, checker: ecc log: pointers and count out of step
   * - M59
     - array
     - ``top:small:ecc_write_read_next_clock:1``
     - killed, checker: tmb_mem_wrap: ECC view, event, injection or flag on an array without ECC
   * - M60
     - node
     - ``top:small:ecc_log_overflow:1``
     - killed, no placement of the ECC events, writes and commands explains the response to READ_ECC
   * - M61
     - root
     - ``top:small:tap_reset_error_pick_short:1``
     - killed, checker: tmb_egress: port 1 writer waits on source 3, which has no response in progress
   * - M62
     - root
     - ``top:small:tap_reset_epoch_wrap:1``
     - killed, checker: tmb_top: TAP response written with no TAP packet injected since the TAP reset
       for it
   * - M63
     - root
     - ``top:small:tap_epoch_wait_nop_past_parallel:1``
     - killed, checker: tmb_tap_epoch: TAP packet tagged while the port waits

- Four rows are proved equivalent (M09, M20, M25, M35), each a reset value that is overwritten before
  anything reads it.
- Two rows are waived, the most the table allows, with their reasons in ``dv/mutants/waivers.tsv``.
  M51 runs the power scheduler's pick loop one array past the end, and M52 negates the router's check
  on its response buffer size. They repeat M26 and M40, which left the table because they do not
  build. Both fail elaboration in every build, so no test or proof can take them, and the runner
  counts such a row only when the waiver table names it.
- Rows whose line is gone (M10, M21, M33) and rows that no build reads (M13 and M14, where slang
  does not parse the doubled negation of ``if (!!trst_n)``) are out of the table.

The third set's killing tests were chosen the same way, from the small build's ECC tests, cheapest
first. M59 sets the sequencer's ECC-view flag in reset. The flag is loaded at every start before a
test operation uses it, but the wrapper's checker on arrays without ECC refuses the flag from the
first clock after reset, so M59 is killed and not equivalent.

M63's row names ``tap_epoch_wait_nop_past_parallel:1``, a CI test that has a TAP packet ready for
the injection while the port waits (see Checkers of the TAP epoch). M63 removes one expression from
the design, and Verilator's numbering of its internal temporaries then shifts in the generated
headers of most modules, so its copy takes few objects from ccache and compiles most of the harness
again.

Continuous integration
----------------------

``.ci/run`` runs six stages: ``make lint``, ``make elab``, ``make test COVERAGE=1``,
``make coverage-report``, ``make formal`` and ``make mutants``. Each stage prints its result, its
wall time and the processor time of everything it ran. On a machine of 8 cores or more, lint, elab
and the proofs run one after another on one core beside the tests, the coverage report follows the
tests, and the mutants start once the tests and the proofs have ended. With fewer cores the stages
run in turn, and so do the test targets.

No bench model is built twice in a run. Each is built with coverage, and that one build serves the
tests, the report and the mutants' runs on the unmutated design.

Every Verilator model asks the runtime whether its assertion controls are on at each evaluation of an
assertion or cover point, two or three times each, and the installed runtime answers each query with
a call that builds a mask in a loop. That took about half of a top-level test's processor time. Each
bench therefore links ``dv/sim/assert_control.cpp``, which the linker places in front of the
runtime's query (its ``--wrap`` option) and which keeps each answer until a call that can change the
controls. The mutant runs show that the checkers still fire, since 29 of the 50 rows killed in CI
are killed by a checker's assertion.

The longer runs stay outside CI:

- ``make test-top-long`` runs ``dv/tests/cases/top_long.txt``, the second and later seeds of
  top-level tests and the large build's runs that CI leaves out,
- ``make test-framer-long`` and ``make test-ra-long`` run the frame-lock and repair-rate targets at
  their full counts,
- ``make formal-long`` runs the deeper proofs, and ``make coverage-long`` reports the large build.

The last run of ``.ci/run``, on a clean clone with an empty home folder, passed every stage in 47
minutes 7 s and 17,533 s of processor time, against half an hour and 9,000 s. It shared the machine
with one large-build test of the long list and nothing else, so these are the run's own figures, and
the known issues list the miss. The 2-core column comes from the run pinned to 2 cores
(``taskset -c 0,1``) before the ECC addition, which took 80 minutes 6 s. A later 2-core run, with the
TAP epoch unit and its tests and the long list on the other six cores, was stopped in its test stage
after 112 minutes, its top-level tests having taken 4,794 s of wall and 9,465 s of processor time.

.. list-table:: CI stages, wall and processor seconds
   :header-rows: 1

   * - stage
     - result
     - 8 cores, wall
     - 8 cores, processor
     - 2 cores before the ECC addition, wall
     - 2 cores before the ECC addition, processor
   * - lint
     - pass
     - 173
     - 109
     - 66
     - 86
   * - elab
     - pass
     - 10
     - 4
     - 4
     - 4
   * - test
     - pass, 5,676 checks
     - 1,826
     - 12,279
     - 3,655
     - 6,688
   * - coverage-report
     - pass, small build 98.54% of lines, 98.06% of branches, 300 of 303 cover points and 3 known misses
     - 26
     - 26
     - 16
     - 17
   * - formal
     - pass, 31 proofs
     - 1,163
     - 724
     - 244
     - 478
   * - mutants
     - pass, 56 rows: 50 killed, 4 proved equivalent, 2 waived
     - 1,001
     - 4,390
     - 821
     - 1,555

On 8 cores lint, elab and the proofs run one after another beside the tests, so their wall times
overlap the test stage's. In the test stage of the last 8-core run the top-level tests took 8,946 s
of processor time and the slice bench 1,850 s. The longest top-level test, ``ecc_view_march_c`` on the
large build, ran 754 s of wall time of its 3,600 s limit. Mutants M61 and M63 rebuild most of the
small harness in their copies, and M63 alone took 589 s. Before the ECC addition the top-level tests took
4,870 s on 2 cores, and an earlier 2-core run, before the assertion-control answers were kept and the
mutants reused the test stage's builds, took 104 minutes 20 s and 11,723 s of processor time.

Sign-off simulation
-------------------

These runs are outside CI and recorded in Tools. The small-build harness, built by the team's
simulator with every bound checker, passed all 122 runs of the small build's CI list on the RTL with
the TAP epoch unit (``make sim-checkers-ci``), with no assertion message in the log. That run came
before the session checker's drop check, the epoch checker's reset and bound checks and the last
changes to the TAP epoch tests, which have run only in Verilator. The large build's former CI list
passed in the same way once, before the ECC addition.

The small build's synthesized netlist, the one that was laid out, passes ``smoke``, ``diag_full_rate``
and ``ecc_gate_traffic`` in the harness with the PDK's cell models and behavioural macro models (``make
gate-small``). ``ecc_gate_traffic`` drives functional ECC traffic with injected single and double errors
and checks every read, count and log entry against the model. Started from X in four-state simulation
with both resets held and released, the netlist leaves reset with every control output known,
``irq_ecc`` included, and finishes boot 2,334 clocks after reset. At gate level the checkers and the DPI
RAM models are absent, so fault-injection tests do not run there, and the model bridge keeps the arrays'
contents in the model's own memories. The large build's netlist has not been simulated.

Coverage
--------

Every test target takes ``COVERAGE=1``, which builds its benches with Verilator's line and
cover-property coverage (``--coverage-line --coverage-user``) into ``build/coverage``, so the plain
and the instrumented binaries never mix. The test lists and the pass and fail rules are those of
``make test``, and every process writes its own data file (each top-level test writes one next to
its log). ``make coverage-report`` merges the data per build with ``verilator_coverage``, writes the
annotated sources and a per-file table of missed lines and branches under
``build/coverage/report/<build>``, and fails if a build is under 90% of lines or of branches or
a listed cover point is missed. ``make coverage`` runs both. CI runs ``make test COVERAGE=1`` in place
of the plain test run, followed by ``make coverage-report``.

The report in CI covers the small build only, because the large build runs only part of its
top-level tests in CI. ``make coverage-long`` runs the CI list and the long list on the coverage
builds and reports the large build over both, against the same thresholds and cover points. The long
list writes its logs and data to ``logs-long`` beside the CI list's ``logs``. We checked the split on
the per-test data of the run below. Over the large build's CI list and the unit benches the large
build reaches 96.87% of lines and 96.19% of branches, but 29 cover points that the moved runs hit in
that run are missed, besides four that only tests of the long list aim at. The small build's figures
and misses do not change when the moved seeds are left out.

A bench that runs one build counts toward that build. The slice bench runs the array shapes of both
builds, and the TAP and its crossing read no build constant, so the data of the slice bench and of
the one TAP model counts toward both.
Only files under ``rtl/`` count, without ``rtl/sva/``. A point is a source location (file, line,
column and kind) with its count summed over every instance and parameter set of the module, so code
counts as run when any instance ran it. We count the points as follows:

- A line point is every point of type ``line``, that is every statement block and every if, else
  and case arm.
- A branch point is each outcome of every if, including the missing else (type ``branch``), each
  arm of a ``?:`` that Verilator instruments, and every case item, which Verilator records only as a
  line point.

Code that a build does not elaborate has no points in that build, and neither have continuous
assignments. So ``tmb_spare_cam``, which is built of assignments alone, does not appear, and neither
do the RAM wrappers under ``rtl/ram``, which every simulation replaces with the models in
``dv/ram``. A function whose case arms each end in ``return`` has no counts on those arms in
Verilator 5.052, so ``order_row`` in ``tmb_march_seq`` assigns one result and returns once.

Exclusions are in ``dv/coverage/exclusions.vlt``, each with its reason, and every coverage build reads
that file. They cover only code that the design cannot reach, such as the default arm of a state
machine whose unused encodings are never assigned. Gaps are closed with tests, never with an
exclusion, and a cover point that no test hits yet is listed as a known miss. The entries go by line
number, so each names the text of its first line, and the report fails when that line no longer holds
it. Cover points are the labelled cover properties (``cp_*``) of the bound ``rtl/sva/tmb_*_cover.sv``
modules and of the two TAP epoch checkers, listed as ``module.label`` with their item in
``dv/coverage/cover_points.txt``. A point that is not in the data fails the report. A point that only
one build elaborates carries that build's name as a third tab-separated field, and only that build's
report checks it, so the report of any other build prints it as not checked. It still fails that
build's report when it is absent from that build's data. A name other than ``large`` or ``small`` in
that field, or a line without a plan item, fails the report. A point known to be missed is listed in
``dv/coverage/known_misses.txt`` as ``module.label``, the build (or ``any``) and the reason, and is
then printed as a known miss.

The small build's figures below come from ``make coverage-report`` on the data of ``make test
COVERAGE=1`` in the last run of ``.ci/run`` (5,676 checks passed). The large build's come from
``make coverage-long`` on an earlier RTL, before the changes to the march sequencer, the TAP bridge,
the egress and the injection, and have not been measured since. Its test stage and long list ran
before the stimuli added for the ECC cover points, so ``ecc_inject``, ``ecc_refusals``,
``ecc_tap_reset``, ``ecc_read_during_events`` and ``ecc_gate_traffic`` were then run again on the large
coverage build, their data replacing that of their first runs, and the report was made over all of it.

.. list-table::
   :header-rows: 1

   * - build
     - lines
     - branches
     - cover points hit
     - known misses
   * - small
     - 98.54% (879 of 892)
     - 98.06% (1,617 of 1,649)
     - 300 of 303
     - 3
   * - large
     - 98.17% (860 of 876)
     - 97.78% (1,589 of 1,625)
     - 291 of 295
     - 4

The point that the large build alone elaborates (``cp_both_words`` of the syndrome log) is not
checked in the small build's report.

Cover points
------------

We cover these points:

- Every opcode accepted on each port, and every status code produced.
- Every header check, every later check and every giving-up path in each framer state.
- Multicast with one, several and all nodes, and the merge table full.
- Every array state and every transition between them, every stop cause.
- Every address order, background, operation kind and polarity, the raw and the repaired view,
  diagnosis and production mode, and a full fail FIFO in each mode.
- A spare row and a spare column in use, a breakpoint on a remapped row.
- Each reset in each framer state, and an access in the first cycle after each reset.
- A TAP reset while the egress writes a response body: a TAP framer response before its route word is
  taken and after it, and a ring or root response.
- Every ECC command accepted, also during a run, and every refusal of an ECC command or an ECC-view
  START with its cause.
- Corrected and uncorrectable code words in each code word from functional and test reads, a spare
  row, injection into functional and test writes, and a functional read across a repair change.
- ECC-view runs with a failing read, a corrected read that passes and an ECC fail record, and RUN_RA
  refused after them.
- Each kind of syndrome event, a dropped event, a full log, acknowledges that remove entries or none,
  and a CLEAR_ECC, SET_ECC or READ_ECC that meets an event, a log entry or a write in its clock.
- The ECC bits of READ_STATUS and STATUS, and ``irq_ecc`` rising and falling.
- A TAP reset that brings back an epoch value still owed: the TAP port's wait begins and ends, a reset
  during it, a stale response dropped and a TAP packet held during it.

They are concurrent SVA ``cover property`` statements in cover modules bound to the RTL beside the
checkers (``rtl/sva/tmb_*_cover.sv``), except the TAP epoch's points, which sit in its two checkers.
They sit in the same ``rtl/sva`` file lists, so every simulation with the checkers carries them and no
synthesis list reads them. Where an item says "every", the points come from generate loops indexed by
the specification's own code (opcode, status code, array state, stop cause, address order, background,
operation kind), so a point name such as
``tmb_framer_cover.g_port[1].g_opcode[17].g_known.cp_accepted`` reads as START accepted on the TAP
port. ``dv/coverage/cover_points.txt`` lists all 304 points with their item, and ``make
coverage-report`` checks each of them in the builds that elaborate it.

.. list-table:: Cover modules
   :header-rows: 1

   * - module
     - bound to
     - points
     - items
   * - ``tmb_framer_cover``
     - ``tmb_framer``
     - 149
     - accepted opcodes per port, header checks and where hunting restarts, later checks of command
       and scan packets, idle give-ups per state and class, cut-through tails, core and TAP port
       resets in each framer state, the first word after each reset
   * - ``tmb_egress_cover``
     - ``tmb_egress``
     - 17
     - every status code in a response, from any source, and a TAP reset while a response body is
       written, from the TAP framer before and after its route word and from the ring or root
   * - ``tmb_merge_cover``
     - ``tmb_merge``
     - 5
     - multicasts of one, several and all nodes, the full table, a multicast held by it
   * - ``tmb_march_seq_cover``
     - ``tmb_march_seq``
     - 45
     - array states, the 11 transitions, stop causes when stopped and past the end, orders,
       backgrounds, operation kind and polarity, raw and repaired view, the raw-view spare pair,
       diagnosis and production mode, issue held for fail FIFO slots
   * - ``tmb_fail_capture_cover``
     - ``tmb_fail_slot``
     - 5
     - a full fail FIFO in each mode, records dropped in production mode, two records in one clock, an
       ECC-view fail record
   * - ``tmb_mem_wrap_cover``
     - ``tmb_mem_wrap``
     - 31
     - each spare row and spare column in use by repaired-view test and functional reads and writes,
       and on an ECC array each code word's result per source, spare-row events, injection into each
       kind of write, a functional read across a repair change, ECC-view fails and corrected passes
   * - ``tmb_node_cover``
     - ``tmb_node``
     - 25
     - an address breakpoint and a data breakpoint on a row that a spare row replaces, the ECC commands
       accepted and refused by cause, ECC-view STARTs and RUN_RA after them, the ECC bits of
       READ_STATUS
   * - ``tmb_tap_bridge_cover``
     - ``tmb_tap_bridge``
     - 2
     - the first PACKET word written after a TAP reset and after a core reset
   * - ``tmb_top_cover``
     - ``tmb_top``
     - 7
     - a parallel-port word in the first clock after boot, in the TAP reset clock and the clock after,
       ``irq_ecc`` rising, falling and high without an uncorrectable count, the uncorrectable status
   * - ``tmb_ecc_log_cover``
     - ``tmb_ecc_log``
     - 12
     - each kind of event, both code words in one event (large build only), a dropped event, a full
       log, acknowledges that remove entries or none, CLEAR_ECC meeting an event, SET_ECC meeting the
       write that takes a next-write setting, READ_ECC meeting a move into the log
   * - ``tmb_tap_epoch_checker``
     - ``tmb_tap_epoch``
     - 4
     - the TAP port's wait beginning and ending, a TAP reset during the wait, a TAP reset while its
       epoch has responses owed
   * - ``tmb_tap_session_checker``
     - ``tmb_top``
     - 2
     - a TAP response dropped during the wait, a TAP packet waiting in its framer during the wait

Points that cannot occur are not generated: scan data accepted on the TAP port, read-during-write on
a single-port array, a cut-through tail on the TAP port, a STOP command as the cause of a DONE array,
and a port reset of the parallel framer, which has none. Reset points skip the power-up reset, whose
framer state is of random origin.

Verilator merges every point of one source line unless its data is written per instance, so a
generate family would read as one point. ``COVERAGE=1`` therefore builds with
``--coverage-per-instance``, and the harness and the framer bench ask for per-instance data when they
write it. A point counts as hit when any instance hits it, summed over both builds' data where a
bench serves both. The wrapper's code word 1 points are elaborated in both builds, but the small build's
ECC array holds one code word, so in its report they are reached by the slice bench's 144-bit shape
alone.

Measured
~~~~~~~~

The report of the run above counts 300 of the 303 points hit in the small build. Every point missed in
a build is listed with its reason in ``dv/coverage/known_misses.txt``. NOT_SUPPORTED is never
produced, because every opcode that the framer accepts has an arm at the node and at the root. The
framer holds its response state only when both response slots are full after a failed check, or for
one clock after a header error, and no CI test puts a core reset there.

