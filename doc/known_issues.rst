Known issues
============

Each line is a failing test, a missed target, a feature not complete or a weakness found by a probe or
by reading, with its reason. Work may land with these, but a release has every feature and no known
data corruption or hang.

Features not complete
---------------------

- Scan packets that arrive after SCAN_CAPTURE was accepted should be staged while the capture waits.
  The root fence holds every ring packet behind a root command, so the staging hold in the scan unit is
  tied off and loading the next pattern does not overlap the capture's wait.
- There is no top-level test of scan loads, capture and unload, so the scan efficiency figure comes from
  the scan unit's bench only (``make test-scan``), not from the large build at top level. The same gap
  leaves out a top-level test that cuts a scan packet at several points and then sends a good one
  (design-review case L2), and the two directed tests that the ring protocol model's counterexamples
  call for (a capture right after a load to the last node, and a cut-off scan packet behind a good one).
  The framer and scan benches cover the units' side of these cases.
- The top-level tests run the chain, fuse and redundancy commands only on fault-free arrays and blank
  fuses. The repair controller and the redundancy analysis are checked in depth by their own benches
  (``make test-repair``, ``make test-ra``). No top-level test programs fuses behind a repair write, runs a
  repaired array again after repair, or boots with a flipped fuse bit.

Timing
------

Synthesis of the large build at the slow corner (``make synth-large``) has been fixed once after its
first run. The framer, sequencer, power scheduler, egress and fail capture now meet 2,353 ps. The best
figures still missing it are in the memory wrapper (-40 ps in one run, -377 ps in another with a
different tree) and in the redundancy search (-358 ps), whose tables compare all entries in one clock.
The small build met the clock in the first run with 0.7 ps to spare and has not been run again.
doc/timing.rst has the figures and the paths.

Proofs and mutants
------------------

- The full proof of order across the asynchronous FIFO's two clocks is undecided after 900 s. The
  bounded proof passes to depth 60 (``make formal``).
- The power scheduler's budget proof failed on a signed slot index. The index is fixed, and the proof
  has not been run again since.
- Two mutants (M09 and M29 in ``dv/mutants/mutants.tsv``) survive their tests and are waived as
  equivalent by reasoning, given in ``dv/mutants/waivers.tsv``. Neither was proved with an equivalence
  checker.
- M12 and M16 survive the top-level suite. For M12, a data breakpoint 1 hit that reports no stop cause
  is not caught; for M16, a reset value of the scan hold in the node controller.
  Each needs a new top-level test or an equivalence proof.
- CI runs only the mutant rows listed in ``dv/mutants/ci_rows.txt``, which were seen killed or waived on
  the current RTL. The other rows (M01, M04, M06, M11, M16 to M18, M20 to M28, M30) were either not run
  yet or run only on RTL that has changed since, and M12 survives.

Tests
-----

- The full inbound TAP FIFO case (design-review case O5) is driven by the harness's own TAP driver,
  not by OpenOCD. OpenOCD is used for IDCODE, BYPASS and packet exchange.
- Top-level tests that fail against the RTL are listed in ``dv/tests/cases/known_failing.txt`` with a
  reason each. The list is empty at present.
- The redundancy search misses 24 of 20,000 repairable fault maps (99.88% of the exhaustive solver,
  against a target of 99%). Every miss needs a failing spare line.

Weaknesses found by reading or by probes
----------------------------------------

- A STOP that meets the end of a run answers that it acted, although the array ends DONE.
- READ_STATUS reads its words live, one per clock, rather than from one snapshot, and READ_COUNTERS
  does the same over about 22 clocks.
- The functional read path from the RAM through the column steering to ``func_read_data`` has no
  register, which the tile's timing must allow for.
- The gray pointer that the asynchronous FIFO exports to the other side has no reset. It is zeroed in
  the clearing handshake and never used before that.
- The chain controls fan out unregistered from the root to every wrapper, and the chain's return runs
  straight into the root's CRC.
- Synthesis warns of reads that can pass the end of an array in the ring buffer, the fail slot and the
  redundancy search. Simulation gives X there and the netlist any value, so those indices need a
  bound.
- The frame-lock figure counts words up to the sync word of the first good packet that is accepted.
  Counted up to that packet's CRC word instead, the parallel port reaches 99.645% within 520 words.
