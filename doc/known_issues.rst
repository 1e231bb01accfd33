Known issues
============

Each line is a failing test, a missed target, a feature not yet built or a weakness found by a probe or
by reading, with its reason. Work may land with these, but a release has every feature and no known
data corruption or hang.

Features not built or not complete
----------------------------------

- Scan delivery: see the status in the README. Until the scan unit is in, SCAN_CONFIG, SCAN_READ and
  SCAN_CAPTURE answer NOT_SUPPORTED, scan data is taken and dropped, and the scan pins are idle.
- Redundancy analysis: see the status in the README. Until it is in, RUN_RA, READ_RA and APPLY_RA answer
  NOT_SUPPORTED.
- The reference model predicts NOT_SUPPORTED for the chain and fuse commands, and no top-level test
  runs them yet. The repair controller is checked by its own bench only.

Timing
------

- The first synthesis of the large build at the slow corner misses 2,353 ps by up to 328 ps in the power
  scheduler, the egress, the memory wrapper, the fail capture, the framer and the sequencer
  (``make synth-large``, doc/timing.rst). The small build meets it with 0.7 ps to spare.

Tests
-----

- Top-level tests listed in ``dv/tests/cases/known_failing.txt`` fail against the RTL. Each line there
  gives the reason.

Weaknesses found by reading or by probes
----------------------------------------

- A STOP that meets the end of a run answers that it acted, although the array ends DONE.
- READ_STATUS reads its words live, one per clock, rather than from one snapshot, and READ_COUNTERS
  does the same over about 22 clocks.
- The functional read path from the RAM through the column steering to ``func_read_data`` has no
  register, which the tile's timing must allow for.
- The gray pointer that the asynchronous FIFO exports to the other side has no reset. It is zeroed in
  the clearing handshake and never used before that.
- The chain controls fan out unregistered from the root to every wrapper.
- The frame-lock figure counts words up to the sync word of the first good packet that is accepted.
  Counted up to that packet's CRC word instead, the parallel port reaches 99.645% within 520 words.
