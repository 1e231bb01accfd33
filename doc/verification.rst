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
the TAP either directly or through OpenOCD over ``remote_bitbang`` on loopback. Every CRC in both
directions is computed and checked with zlib. The RAM wrappers are replaced in the test file lists by
DPI models (``dv/ram``) that call the C++ SRAM models, which inject stuck-at, transition, coupling,
address-decoder, retention and read-disturb faults. Every test has a cycle watchdog and starts from a
random initial state with assertions on.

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

Cover points
------------

- Every opcode accepted on each port, and every status code produced.
- Every header check, every later check and every giving-up path in each framer state.
- Multicast with one, several and all nodes; the merge table full.
- Every array state and every transition between them, every stop cause.
- Every address order, background, operation kind and polarity; raw and repaired view; diagnosis and
  production mode; FIFO full in each mode.
- A spare row and a spare column in use, a breakpoint on a remapped row.
- Each reset in each framer state, and an access in the first cycle after each reset.
