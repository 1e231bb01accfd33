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
- the run cycle counters.

For these the tests check properties instead. A READ_FAIL response must return the next records of the
model's stream in order. A stop point must lie after the operation that caused it. The concatenated fail
stream of a run with stops must equal the model's uninterrupted stream. Run cycles are checked against
the cycle budget.

The model also holds the power scheduler's lower bound (the three terms of the specification), a
packing that computes array ranks for a budget, and an event-driven schedule of the two-clock grant
rule. ``make test-model`` checks the model itself on hand-worked cases: CRC, the wave term of the bound,
March C- on a good and a faulty array, and the framer's rules.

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
test has a cycle watchdog and starts from a random initial state with assertions on.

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
       cut-through scan packets and their verdicts, and the frame-lock target on 100,000 corrupted
       packets
   * - router
     - ``test-router``
     - a ring of four routers with random unicast, multicast and scan traffic, local stalls and
       scan_hold, delivery exactly once and in order, response order per node, and one word per clock
   * - slice
     - ``test-slice``
     - a march sequencer and memory wrapper across the parameter range, every address order, background
       and operation type, read-during-write, pauses, stop and resume, repair, against a bench
       reference
   * - tap
     - ``test-tap``
     - the TAP controller, IR, IDCODE, BYPASS, PACKET and STATUS, TAP and core resets, and the
       asynchronous FIFO under a synchronizer model that resolves a late change at random (40 seeds)
   * - root
     - ``test-root``
     - the root controller, power scheduler and fences, and the injection arbiter against framer, root
       and ring models. Scan data passes a waiting capture with the right capture count, and the
       capture ends on the packets ahead of it alone
   * - ra
     - ``test-ra``
     - the redundancy intake and search of the small build's four slot shapes on 20,000 random
       repairable fault maps and 2,000 unfiltered maps against the bench's own exhaustive solver, and
       the repair-rate target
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

.. list-table::
   :header-rows: 1

   * - test
     - what it does
   * - ``smoke``
     - one packet of each kind on the parallel port, every response checked against the model
   * - ``tap_openocd``
     - OpenOCD scans IDCODE and BYPASS and exchanges packets through PACKET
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
   * - ``stop_resume_stream``
     - stops by command, stop on fail and breakpoints, resumed; the fail stream equals the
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
     - random starts under random budgets; the scheduler assertion holds (B5)
   * - ``full_run_bound``
     - large build, every array run at three budgets with ranks from the model's packing, within 110%
       of the model's lower bound (B3, B4)
   * - ``stop_at_end_sweep``
     - a STOP swept clock by clock across the last operations of a run, before the first operation and
       after DONE, with a trailing pause, a pause-only run, two slots of different length and a fail on
       the last read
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
     - loads sent behind SCAN_CAPTURE are staged and shift only after the strobe, and a load that finds
       both halves full waits (O3, R5, ring model case)
   * - ``scan_efficiency``
     - large build, long list, 512-bit and 64-bit pattern sets on the parallel port with a capture per
       pattern, measured against 95% (B6)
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

Formal proofs
-------------

``make formal`` runs the short list of SymbiYosys proofs in parallel (framer, fail slot, FIFOs, merge
table, ring router credits and the power scheduler's grants) and is part of CI. ``make formal-long``
runs the deeper and full proofs. The properties, depths, results and limits are in
``doc/formal.rst``. Each property also exists as concurrent SVA in the bound checkers, which every
simulation runs.

Mutants
-------

The mutant table (``dv/mutants/mutants.tsv``) holds one-line faults on lines drawn with shuf by
``scripts/mutants_draw.sh``, half in control logic, each with the old and new text and the test that
must catch it. Rows were drawn in two sets, the second across the redundancy analysis, repair chain,
fuse port, scan unit, ring router, wrapper and fail capture, and each set was committed before its
first run. ``scripts/mutants_run.sh`` applies each row to a copy of the sources and runs its test. A
build error is no kill, and neither is a wall-clock limit or a known failure. The top-level suite stops
at its first failing test. Waivers are in ``dv/mutants/waivers.tsv`` with their reasons, and CI runs the
rows listed in ``dv/mutants/ci_rows.txt``.

Cover points
------------

The points below are the plan. They are not yet written as cover properties or covergroups, and no
coverage figure is measured.


- Every opcode accepted on each port, and every status code produced.
- Every header check, every later check and every giving-up path in each framer state.
- Multicast with one, several and all nodes; the merge table full.
- Every array state and every transition between them, every stop cause.
- Every address order, background, operation kind and polarity; raw and repaired view; diagnosis and
  production mode; FIFO full in each mode.
- A spare row and a spare column in use, a breakpoint on a remapped row.
- Each reset in each framer state, and an access in the first cycle after each reset.
