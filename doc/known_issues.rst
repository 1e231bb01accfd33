Known issues
============

Each line is a failing test, a missed target, a feature not complete or a weakness found by a probe or
by reading, with its reason. Work may land with these, but a release has every feature and no known
data corruption or hang.

Sign-off not complete
---------------------

- ``make pnr`` lays out the small build whole. Its one run so far, on the RTL before the latest
  changes to the framer, the TAP bridge, the sequencer, the memory wrapper and the merge table, routed
  every net with no router DRC violation and met hold at both corners (+15.38 ps at ``WC``, +13.03 ps at ``BC``) and setup at
  ``BC`` (+1,001.07 ps), but missed setup at ``WC`` by 91.36 ps. The failing paths run from the
  functional write data inputs (``func_write_data``) into the flop RAM of slot 0. Layout put hold buffers
  on these inputs (about 20 on the worst path), because the ports' 40 ps minimum input delay is measured from the
  ideal clock while the clock reaches the flops behind them 418 to 681 ps later. Setup had 0.10 ps
  left before detailed routing. The fix belongs in the port budget or in a register at the wrapper's
  functional inputs, and neither has been made.
- The routed netlist is proved equal to the synthesized one, but the proof of the synthesized netlist
  against the RTL ran out of its 4,000 s budget without an answer, so no routed netlist is proved
  equal to the RTL. The whole small build is too large for one proof, and a proof per unit has not
  been set up.
- ``make pnr`` has not yet run from start to finish. Its run was stopped while the GDS was merged,
  after the final report, and the report and both equivalence steps were then run through their own
  make rules on that run's results. No GDS exists.
- Gate-level simulation covers the small build only. The netlist of the current RTL from
  ``make synth-small`` passes ``smoke`` and ``diag_full_rate`` in the harness and leaves reset from X
  with every control output known and boot done (``make gate-small``, see tools/README.rst). The
  large build's netlist has not been simulated. At gate level the harness cannot find the RAMs by
  their hierarchy, so fault-injection tests do not run there, and the bound checkers are absent.
- Synthesis turns some register bits into constants, among them registers without a reset that it
  assumes to start at that value. The X check runs on the netlist as synthesized, so it cannot see
  whether those registers would start unknown in silicon.

Targets
-------

- With a READ_STATUS from the TAP as often as the TAP carries one, scan load with 64-bit chains
  reaches 93.16% of the parallel port's payload bits against 95%
  (``scan_efficiency_status_reads``, ``make test-top-long``). A ring command that the injection takes
  while a SCAN_CAPTURE waits holds the scan data behind it until the capture is answered, and each
  read costs about 59 port clocks. The 512-bit set reaches 97.45%. Without the reads both sets
  meet the target (``scan_efficiency``). The injection has not been changed to let scan data pass a
  parked ring command.
- ``make synth-large`` misses 2,353 ps at the slow corner by 37.7 ps at 5 endpoints in the redundancy
  intake, on the one-clock update of the summary from the intake's registered row, which fans out to
  every row match of the table. ``make synth-small`` misses by 64.1 ps at 4 endpoints in the ring
  router, from the command buffer's forward index to its count of forwarded packets. Neither unit
  changed since runs in which they met (44.8 ps and 147.0 ps), and synthesis's layout estimate meets
  the clock in both builds (9 ps and 49 ps). The intake's syndrome decode already runs in two stages
  ahead of the update, and the update is one read-modify-write so that back-to-back fails on one row
  or column need no forwarding. Replicating the row register or splitting the row match across the
  second decode stage has not been tried. The ring router (22.9 ps) and the repair controller (44.7
  ps) are also within the run-to-run spread in the large build.
- The last ``.ci/run`` on a clean clone ran on 8 cores that synthesis of both builds, a gate-level run
  and long top-level tests shared with it. Its test stage took 3,730 s of wall time and 22,384 s of
  processor time, its proofs 2,162 s beside them, and the mutants, every row killed or proved, 1,982 s
  and 8,212 s after them, against the aim of half an hour for the whole run. In that run ``repair_flow`` on the large coverage build used 1,146 s of processor time and
  reached the harness's wall-clock guard of 1,800 s, which is now 3,600 s, ``random_traffic`` failed
  (listed below), and the coverage report missed four cover points that are now listed as known
  misses. The run has not been repeated on a quiet machine.
- Since that run the large build's CI list holds 14 tests, eight second seeds of the small build
  moved to the long list, the large build's coverage moved to ``make coverage-long``, the frame-lock
  check in CI runs on 5,000 packets per port, and the router, root, repair and scan benches compile
  without optimization. From that run's per-test times, and from the top-level models and the
  changed benches built and run again on 2 shared cores, the test stage now comes to about 10,700 s
  of processor time (top-level models 2,370 s, the large build's list 1,741 s, the small build's
  list 3,090 s, unit benches about 3,500 s). With the proofs (1,313 s) and the mutants (8,212 s in
  that run, less what the cheaper bench builds save, which has not been measured) the whole run is
  still near 20,000 s against an aim of 10,000 s. On 2 cores, where the stages run in turn, that is
  about 170 minutes, over the 120 minutes that CI allows. The mutant rows, each of which rebuilds a
  bench or the small top-level model and runs a whole unit target, are the largest part left. No
  whole ``.ci/run`` of the current lists has run.
- The whole long list (``make test-top-long``) has not run on the current RTL. ``scan_efficiency``
  and ``scan_efficiency_status_reads`` ran on the final framer, and the new tests of the list ran on
  the small build, the large build in part. ``random_traffic`` on the large build has not finished a
  run. The other entries last ran before the latest changes to the framer, the TAP bridge, the
  sequencer and the memory wrapper.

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
  reason each. ``scan_efficiency_status_reads`` is there for the target above, and ``random_traffic``
  on the small build. Seed 1 of the latter gets OK for two SET_BUDGET writes of budget 175 (cycles
  372,180 and 409,153) where the model expects BUDGET_ERROR, so the model still holds an array started
  and not done whose weight is over that budget. The test passed on the RTL before the latest changes
  to the framer, the TAP bridge, the sequencer, the memory wrapper and the merge table, and whether the
  model bridge's view of that array or the RTL's refusal is wrong has not been found. It could be a
  budget write accepted while an array runs.
- ``scan_count_saturation``, ``repair_rate_top`` and ``repair_flow`` on the large build came within
  reach of a wall-clock limit of 1,800 s on a machine loaded about twice over. All three now run on
  the large build in the long list only, and the limit is 3,600 s.
- The large build's coverage is not measured in CI. Its CI list leaves 29 cover points unhit that its
  former list reached, so its figures come from ``make coverage-long`` over the CI and long lists,
  which has not run yet. CI reports the small build alone.
- No CI test loads 512-bit chains on the large build. Its CI scan tests use chains of 1, 13 and 64
  vectors, and the 512-bit pattern set runs only in ``scan_efficiency`` in the long list.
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
  the random traffic. The model bridge judges an answer against the model's state when the answer
  arrives, which these ordering rules make safe, and in production mode the records that a fail read
  during a run returns depend on when it is read, so the model does not predict them.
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
- The read-completion flag of a latency-2 memory wrapper and the registers that run its spare-row RAM
  a clock behind have no reset, so that functional reads and writes go on through a core reset. They
  are defined one clock after the first clock edge.
- STOP's decode depends on each sequencer's issue and last-operation signals in one clock, about 20 to
  24 cells from the sequencer's registers to the node controller's stop pulse and verdict registers.
  In the small build every node controller endpoint has at least 636 ps of slack. The large build has
  not been timed since.
- The TAP's capture limits (a snapshot at most 12 rising TCK edges old, STATUS zero for at most 32
  edges after a reset ends) were derived by hand, allowing one edge for each synchronizer to settle.
  The TAP bench sees at most 8 and 19 edges, so a change that adds up to 4 edges would not fail it.
  A capture can miss a core reset that began up to 12 TCK edges before it, and the word shifted in
  that scan is then lost, as the specification states.
- The sequencer relies on the node controller to refuse a STOP once the last operation has issued. A
  STOP reaching the sequencer at that point would be reported at DONE as a stop by command.
- The ring protocol model took 212 s (4,853,896 states) against its 300 s limit, and earlier runs
  took up to 279 s on a loaded machine.
- The frame-lock figure counts words up to the sync word of the first good packet that is accepted.
  Counted up to that packet's CRC word instead, the parallel port reaches 99.654% within 520 words.
- The specification does not yet say in which array states ``test_active`` is high or on which clocks
  it changes, what a functional access sees in the clock in which WRITE_REPAIR, APPLY_RA, a chain
  update or FUSE_BOOT changes a repair register, what the fuse pins do when a core reset cuts a
  FUSE_PROGRAM short, whether SET_RANKS applies to arrays already waiting and SET_IDLE to a packet
  already under way, and what SCAN_CONFIG does to scan data of an earlier configuration still staged
  at a node. Which of the TAP framer's counters STATUS bits 15:8 sum is not stated either.
