Known issues
============

Each line is a failing test, a missed target, a feature not complete or a weakness found by a probe or
by reading, with its reason. Work may land with these, but a release has every feature and no known
data corruption or hang.

Features not complete
---------------------

- Coverage is not measured. There is no ``make coverage`` target that merges the benches and the
  top-level suite, the cover points of the test plan are not written as cover properties, and the 90%
  line and branch figure is not checked. The benches have ``cov-*`` targets of their own.
- The synthesized netlist has not been simulated, neither with a top-level test nor from X through
  reset, and no routed netlist exists (``make pnr`` has not been run).

Targets
-------

- Scan load efficiency in the large build with 64-bit chains is 90.90% of the parallel port's payload
  bits against 95% (``scan_efficiency``, ``make test-top-long``). About 18 port clocks are lost at each
  capture. The 512-bit set reaches 97.11%.
- Synthesis of the large build at the slow corner still misses 2,353 ps. See Timing.

Timing
------

``make synth-large`` after the wrapper's request register, the pipelined redundancy search and the
registered repair chain missed 2,353 ps by 368.7 ps in its last run. The memory wrapper (+15.9 ps),
sequencer, fail capture and repair controller meet the clock. The misses are in the power scheduler
(-252.9 ps), the framer (-14.8 ps) and the redundancy intake of the 144-bit array (counted as glue,
about -228 to -369 ps), which decodes a 146-bit syndrome into failing columns in one clock. Two attempts
were made at the wrapper, one at the search and the chain. doc/timing.rst has the figures of the runs
named there.

Proofs and mutants
------------------

- ``make formal-long`` fails: framer:deep, merge:deep, merge:reach, ring_router:full,
  power_sched:budget and power_sched:wait are undecided at their time limits. The answer contents of
  the merge table have not been proved at any depth reached, and the ring router's flit order, loss
  and progress are not proved. doc/formal.rst gives each result.
- The asynchronous FIFO proofs were not rerun after its gray pointers were given a reset. Run on an
  overloaded machine, the bounded and reach tasks timed out at 900 s. The full order proof is undecided
  as before, and no inductive strengthening has been tried.
- Five mutants survive their tests: M16 (the scan hold's reset value in the node controller), M20 (the
  reset value of the response unit's record flag), M25 (the reset value of the node controller's
  verdict response flag), M35 (the reset value of the sequencer's grant flag) and M26 (a generate loop
  of the power scheduler one entry too long, whose extra assignments fall outside their arrays). Each
  needs a test that sees the value in the first clocks after reset or an equivalence proof, and none
  has one yet. They are left out of ``dv/mutants/ci_rows.txt``, so CI does not run every row.
- M21's line in the injection arbiter is gone after the scan staging change, so the row has left the
  table.
- M09 and M29 are waived as equivalent by reasoning, given in ``dv/mutants/waivers.tsv``. Neither was
  proved with an equivalence checker.

Tests
-----

- Top-level tests that fail against the RTL are listed in ``dv/tests/cases/known_failing.txt`` with a
  reason each. Only ``scan_efficiency`` is there, for the target above.
- The halt from the final read's compare can reach the array one clock after DONE, so a READ_STATUS
  in that clock can show DONE with stop cause 0.
- The full inbound TAP FIFO case (design-review case O5) is driven by the harness's own TAP driver,
  not by OpenOCD. OpenOCD is used for IDCODE, BYPASS and packet exchange.
- The redundancy search misses 24 of 20,000 repairable fault maps (99.88% of the exhaustive solver,
  against a target of 99%). Every miss needs a failing spare line.
- ``stop_at_end_sweep`` tests a STOP refusal on one node only. A multicast STOP across several nodes
  at the end of their runs is not tested.
- No bench checks on its own that a router holds the tail of a scan packet until its node has taken
  it. The top-level scan tests rely on it.
- The node controllers are not kept busy through a whole capture sequence in the top-level scan tests,
  which the ring model's "capture after posted scan data" case asks for.

Weaknesses found by reading or by probes
----------------------------------------

- A ring command taken while SCAN_CAPTURE waits holds the scan data behind it, so loading the next
  pattern overlaps the capture only while neither port sends a command.
- The functional read path from the RAM through the column steering to ``func_read_data`` has no
  register, which the tile's timing must allow for. The specification fixes the functional read
  latency.
- STOP's decode now depends on each sequencer's issue and last-operation signals in one clock. That
  path has not been timed on its own.
- STATUS bit 2 is made on the TCK side and bits 0 and 1 come from the snapshot, so a host that captures
  STATUS without the idle TCK cycles the specification asks for can see PACKET ready with boot done
  still 0.
- The ring protocol model takes 175 to 279 s depending on machine load, close to its 300 s limit.
- The frame-lock figure counts words up to the sync word of the first good packet that is accepted.
  Counted up to that packet's CRC word instead, the parallel port reaches 99.645% within 520 words.
