Known issues
============

Each line is a failing test, a missed target, a feature not complete or a weakness found by a probe or
by reading, with its reason. Work may land with these, but a release has every feature and no known
data corruption or hang.

Sign-off not complete
---------------------

- ``make pnr`` has not been run, so no routed netlist exists, no hold or fast-corner timing is known
  and no netlist has been proved equal to the RTL.
- Gate-level simulation covers the small build only. Its synthesized netlist passes ``smoke`` and
  ``diag_full_rate`` in the harness and leaves reset from X with every control output known
  (``make gate-small``, see tools/README.rst). The large build's netlist has not been simulated.
  At gate level the harness cannot find the RAMs by their hierarchy, so fault-injection tests do not
  run there, and the bound checkers are absent.
- Synthesis turns some register bits into constants, among them registers without a reset that it
  assumes to start at that value. The X check runs on the netlist as synthesized, so it cannot see
  whether those registers would start unknown in silicon.

Targets
-------

- Scan load efficiency in the large build with 64-bit chains is 94.99% of the parallel port's payload
  bits against 95% (``scan_efficiency``, ``make test-top-long``). The capture wait no longer costs port
  clocks. The remaining loss is the framer's three clocks per packet (header check, egress
  reservation, CRC check), and a 64-bit pattern takes two packets. Removing one of those clocks would
  give about 95.7%; that framer change has not been made. The 512-bit set reaches 97.11%.
- ``make synth-large`` misses 2,353 ps at the slow corner in the unit table, by 43.2 ps in the memory
  wrapper (316 endpoints, functional write inputs to the spare-row flops) and by 29.1 ps in the TAP
  framer (7 endpoints, the inbound FIFO's read pointer to the CRC). Synthesis's layout estimate meets
  the clock by 64 ps. The wrapper had 138.0 ps in the run before with no change of its own, which is
  within the run-to-run spread of about 300 ps that doc/timing.rst describes. ``make synth-small``
  meets the clock by 6.6 ps (layout estimate 7 ps). Neither miss was worked on.

- ``.ci/run`` took 39.8 minutes on 8 cores on a clean clone before the changes below, against the aim
  of half an hour. Since then the top-level models are built from ungrouped files with long functions
  split (the large coverage model built in 5 minutes instead of 24 on the same loaded machine), with
  every core even under a calling make's job server, lint, elab and the proofs run beside the tests,
  and the frame-lock and repair-rate figures run outside CI. The last ``.ci/run`` on a clean clone
  took 44 minutes on 8 cores that synthesis and long proofs shared with it, and used 13,927 s of
  processor time. It has not been timed on a quiet machine. On 2 cores, where the stages run in turn,
  that processor time alone comes to about 116 minutes, close to the 120-minute limit.
- The whole long list (``make test-top-long``) has not run on the current RTL. Its repair-rate,
  scan-efficiency, full-run and count-saturation entries ran on the large build, and the rest ran
  before the latest changes to the scan unit, the asynchronous FIFO and the merge table.
  ``repair_rate_top`` and ``scan_count_saturation`` each took longer than the harness's former 900 s
  wall-clock limit on a loaded machine.

Proofs
------

- ``framer:deep`` is bounded at 12 clocks; depth 13 was undecided after 17 minutes.
- The merge table's answer is proved to depth 18 only, with no induction (``merge:deep``). One run
  by hand reached depth 20 in 35 minutes and stopped at its limit in step 20.
- The ring router's command path (delivered or forwarded once, in order and unchanged) is bounded: 12
  clocks in CI, 15 in the long list, and 16 in a proof build with an 8-word buffer that fills and wraps
  within the depth. The scan tail order is bounded to 17 clocks in CI and 20 in the long list.
  Command-channel progress is bounded only at the head of each copy (3 clocks forward, 6 local, on a
  fair link and node). Response-channel progress is a full proof, 804 clocks under the stated
  fairness. The merge table has no progress proof.
- The asynchronous FIFO's proof under resets and flushes of either side is bounded to 60 global steps
  (``async_fifo:clear``), which covers one clear with traffic before and after it (the shortest such
  trace is 41 steps). An unbounded proof had no result after about 3 minutes, and the check that every
  acknowledge that ends a clear answers a request seen after the clear began
  (``async_fifo:clear_handshake``) did not finish to 40 steps in 300 s. A side held in reset, or whose
  clock is stopped, holds the other side's clear, and that a clear always ends is checked only in
  simulation. That the second request round of a clear is needed rests on counting the flops that can
  hold an old acknowledge; a variant with one round was not refuted to depth 60.
- ``make formal-long`` fails on ``async_fifo:reach``. Since the handshake gained its second round the
  cover needs 66 steps, and the run reached step 64 in its 3,600 s limit. On the current RTL
  ``framer:deep``, ``ring_router:path_deep``, ``ring_router:path_small`` and
  ``ring_router:tails_deep`` passed, and a run of the merge table's deep proof by hand passed beyond
  depth 18.
- The power scheduler's budget and wait proofs run on an 8-array proof build. The 16-array induction
  did not finish in 300 s, with either induction or abc pdr.

Mutants
-------

- M13 and M14 (``if (!!trst_n)``), M26 (a generate loop one entry too long) and M40 (a negated
  elaboration check) left the table because slang, and for M40 also synthesis, refuse them. The draw
  now removes a leading negation instead of doubling it. The lines of M21, M33 and M10 are gone after
  the scan staging change, the scan engine change and the FIFO handshake change. No row is waived.

Tests
-----

- Top-level tests that fail against the RTL are listed in ``dv/tests/cases/known_failing.txt`` with a
  reason each. Only ``scan_efficiency`` is there, for the target above.
- ``scan_count_saturation`` and ``repair_rate_top`` on the large build, in the long list, and
  ``repair_flow`` on the large coverage build, in CI, come within reach of the harness's 1,800 s
  wall-clock limit on a machine loaded about twice over.
- Cover points that no test hits are listed in ``dv/coverage/known_misses.txt`` with their reasons.
- The full inbound TAP FIFO case (design-review case O5) is driven by the harness's own TAP driver,
  not by OpenOCD. OpenOCD is used for IDCODE, BYPASS and packet exchange.
- The redundancy search misses 24 of 20,000 repairable fault maps (99.88% of the exhaustive solver,
  against a target of 99%). Every miss needs a failing spare line.
- ``random_traffic`` and ``random_resets`` send node commands only to the sender's own half of the
  nodes, and block-wide root commands (chain, fuses, a budget change) only while both ports are
  quiet, because the model executes each request when it is sent and the order between the ports is
  free. Two ports racing on one array are therefore not exercised by random traffic. Within one port,
  no command that starts, clears, resumes or analyses a run follows a READ_STATUS, READ_FAIL or
  READ_RA of the same node before its answer, a production run's fail FIFO is read only after the
  run, and a TAP reset comes only after every whole TAP packet has left the framer, since the model
  cannot tell which of them the reset dropped. The scan commands and FUSE_PROGRAM are left out of
  the random traffic.
- The root's PARAM_ERROR for a payload on CHAIN_LOAD, CHAIN_CAPTURE, FUSE_PROGRAM, FUSE_VERIFY and
  FUSE_BOOT cannot be reached from the ports, because their payload limit is zero and the header check
  answers HEADER_ERROR first. The root bench does not send such a packet either.

Weaknesses found by reading or by probes
----------------------------------------

- A ring command taken while a SCAN_CAPTURE is held or parked holds the scan data behind it, so loads
  overlap the capture wait only while neither port sends a ring command.
- The functional read path from the RAM through the column steering to ``func_read_data`` has no
  register, which the tile's timing must allow for. The specification fixes the functional read
  latency.
- The read-completion flag of a latency-2 memory wrapper has no reset, so that functional reads go on
  through a core reset. It is defined one clock after the first clock edge.
- STOP's decode depends on each sequencer's issue and last-operation signals in one clock, about 20 to
  24 cells from the sequencer's registers to the node controller's stop pulse and verdict registers.
  In the small build every node controller endpoint has at least 636 ps of slack. The large build has
  not been timed since.
- STATUS bit 2 is made on the TCK side and bits 0 and 1 come from the snapshot, so a host that captures
  STATUS without the idle TCK cycles the specification asks for can see PACKET ready with boot done
  still 0.
- The ring protocol model took 212 s (4,853,896 states) against its 300 s limit, and earlier runs
  took up to 279 s on a loaded machine.
- The frame-lock figure counts words up to the sync word of the first good packet that is accepted.
  Counted up to that packet's CRC word instead, the parallel port reaches 99.645% within 520 words.
