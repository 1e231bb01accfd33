Known issues
============

These are the missed targets, unmet checks, waivers and runs not made of release 1.0 and the ECC
addition, and the weaknesses found by probes or by reading, each with its reason. Every feature of the
specification is built. None of the issues corrupts data or hangs the block.

ECC-protected arrays
--------------------

The ECC addition is built as the specification states, and these points are open.

- The model's event placement around a command is looser than the specification in two corners.
  An event placed before a command may be counted as late as the clock before its response, one clock
  later than an event the specification keeps and counts after a CLEAR_ECC decoded in that clock. And
  when a new event is counted, every held entry moves into the log in the model, even one counted in
  the same clock, although an entry enters the log at the earliest in the clock after its count. The
  second needs two ECC arrays in one node, which neither build has.
- The new mutant draw has no row on the node decode's ECC refusals, the wrapper's window without events
  across a repair change, the holding registers, the round robin, the acknowledge or the one-shot
  injection.
- ``tmb_node_ctrl.sv`` holds a little over 600 lines of logic with the ECC commands and has not been
  split.

Sign-off not complete
---------------------

- The last whole run of the long list (``make test-top-long``) and the checkers' run of the CI list
  in the team's simulator (``make sim-checkers-ci``) were made before the last changes to the TAP
  epoch checkers and tests. The changed tests ran again on their own in Verilator, and the new
  checker assertions have not run in the team's simulator.
- In the last long-list run, on a machine loaded about twice over, ``repair_rate_top`` and
  ``tap_reset_pin_sweep_answers`` seed 2 reached the wall-clock guard of 3,600 s. Both passed when
  run again alone beside other work, ``repair_rate_top`` in 3,461 s (2,885 s of processor time) and
  the sweep in 3,282 s (2,651 s), so both come within a few minutes of the guard even at a light
  load.
- ``.ci/run`` misses its 90 minutes on 2 cores. Pinned to 2 cores (``taskset -c 0,1``) while the
  long list ran on the other six, its test stage alone had run 112 minutes when the run was stopped,
  with the top-level tests taking 4,794 s of wall and 9,465 s of processor time. The best whole
  2-core run, before the ECC addition, took 80 minutes 6 s.
- ``.ci/run`` misses its half hour on 8 cores and its 9,000 s of processor time. Its last run took
  47 minutes 7 s and 17,533 s beside one other test job. The top-level tests take 8,946 s of it, the
  slice bench 1,850 s and the mutants 4,390 s. The CI list has not been cut to meet the aim.
- The core port delays count from the clock at a leaf of the block's own tree (the last flop of the
  core reset synchronizer), on the reasoning that the flops outside sit on the same chip clock tree.
  The routed block keeps 30.77 ps of input hold and 37.03 ps of output hold at ``BC`` (``make pnr``),
  so the chip's tree may bring the clock of the launching flops outside at most that much earlier
  than the reference leaf, and that of the capturing flops at most that much later. The chip's tree
  has not been seen, and that bound has not been checked.
- The proof of the synthesized netlist against the RTL takes 200 to 1,300 s and about 12 GB of memory
  in ``make pnr``, and it has once ended with no answer after 4,000 s on a loaded machine, when its
  guide through the synthesis stages passed its share of time, memory or disk. We did not find which,
  so the proof can end open again on a busy machine, and ``make pnr`` then fails.
- ``make coverage-long``, ``make test-framer-long``, ``make test-ra-long``, ``make model`` and the
  ``make formal-long`` proofs have not been run on the current RTL. Their figures come from an earlier
  RTL, before the changes to the march sequencer, the TAP bridge, the egress and the injection and
  before the TAP epoch unit. The framers, the redundancy search, the asynchronous FIFO, the ring
  router, the merge table and the protocol models are unchanged since those runs.
- The layout's GDS is merged by the flow, but no DRC deck beyond the router's own check has been run
  on it, and the routed netlist has not been simulated.
- The team simulator's run of the large build's CI list with every bound checker was made before the
  ECC addition and has not been repeated. ``make sim-checkers-ci`` covers the small build.
- Gate-level simulation covers the small build only. The netlist that ``make pnr`` synthesized and
  laid out passes ``smoke``, ``diag_full_rate`` and ``ecc_gate_traffic`` in the harness, and leaves
  reset from X with every control output known, ``irq_ecc`` included, and boot done
  (``make gate-small``, see Tools, Gate level). The large build's netlist has not been simulated. At
  gate level the harness cannot find the RAMs by their hierarchy, so fault-injection tests do not run
  there, and the bound checkers are absent.
- The SRAM macros have Liberty views at one typical corner only, so paths through them are not timed
  at the slow corner. The large build is timed at the slow corner by synthesis alone. Its hold and
  its fast corner have not been checked, because only the small build is laid out.
- Synthesis turns some register bits into constants, among them registers without a reset that it
  assumes to start at that value. The X check runs on the netlist as synthesized, so it cannot see
  whether those registers would start unknown in silicon.

Targets
-------

- With a READ_STATUS from the TAP as often as the TAP carries one, scan load with 64-bit chains
  reaches 94.85% of the parallel port's payload bits against 95%, with 10 reads in the window
  (``scan_efficiency_status_reads``, ``make test-top-long``). The 512-bit set reaches 97.45%, and
  without the reads the sets reach 97.50% and 95.66% (``scan_efficiency``). A TAP ring command that
  the fence holds waits in its framer while the scan data goes on, but the parallel port's next
  SCAN_CAPTURE then waits at the injection until the root has answered the capture it holds and the
  TAP command has gone. The loads stall for that time, about 22 port clocks a read over the rate
  without reads. Letting the TAP command go ahead of a capture parked after it, with one load passed
  behind that capture, removes the stall only if every node has room to stage that load. Under that
  rule the injection bench's ring model, which stages nothing, stops making progress, so the design
  does not use it.
- The scan target is measured with MISR unload only. Compare-mode unload, in which the vectors of a
  packet alternate stimulus and expected data, is not measured against 95%.
- The frame-lock figure counts words up to the sync word of the first good packet that is accepted,
  and the bench fails below 99.9% by that count. Counted up to that packet's CRC word instead, the
  parallel port misses the target of 99.9% within 520 words, and the TAP port meets it
  (``make test-framer-long``).

Proofs
------

- ``framer:deep`` is bounded at 12 clocks, because depth 13 was undecided after 17 minutes.
- The merge table's answer is proved to depth 18 only, with no induction (``merge:deep``).
- The ring router's command path (delivered or forwarded once, in order and unchanged) is bounded: 12
  clocks in CI, 15 in the long list, and 16 in a proof build with an 8-word buffer that fills and wraps
  within the depth. The scan tail order is bounded to 17 clocks in CI and 20 in the long list.
  Command-channel progress is bounded only at the head of each copy (3 clocks forward, 6 local, on a
  fair link and node). Response-channel progress is a full proof, 804 clocks under the stated
  fairness. The merge table has no progress proof.
- The asynchronous FIFO's proof under resets and flushes of either side is bounded to 52 global steps
  in CI (``async_fifo:clear``) and 60 in the long list (``async_fifo:clear_deep``). Both cover one
  clear with traffic before and after it, whose shortest trace is 41 steps
  (``async_fifo:clear_reach``, searched from step 40 on). The check that every acknowledge that ends a
  clear answers a request seen after the clear began (``async_fifo:clear_handshake``) did not finish
  to 40 steps in 300 s and is in neither list. A side held in reset, or whose clock is stopped, holds
  the other side's clear, and that a clear always ends is checked only in simulation. That the second
  request round of a clear is needed rests on counting the flops that can hold an old acknowledge.
- The full proof of the asynchronous FIFO's order (``async_fifo:order``) runs only in the long list,
  because it can reach its CI time limit on a loaded machine. CI keeps the same properties bounded to
  70 global steps (``async_fifo:bounded``).
- ``fail_slot:check`` and ``power_sched:reach`` run on abc's dc2 ahead of pdr and on boolector, which
  are faster on them. A CI proof can still reach its 300 s limit on a machine loaded several times
  over (``make formal``).
- The TAP epoch proof (``tap_epoch:check``) covers tmb_tap_epoch alone, with the injection's and
  the egress's rules as assumptions and at most 4 responses on their way. That the 6-bit counts hold
  the up to 32 responses of a session is argued, not proved, and simulation asserts the bound.
  Simulation asserts its session property by count only. A response of the session in progress
  dropped while responses of ended sessions are on their way is seen at the drop of the last of them,
  and not at all when another TAP reset comes first.
- The power scheduler's budget and wait proofs run on an 8-array proof build. The 16-array induction
  did not finish in 300 s, with either induction or abc pdr. Rank writes are free in the budget and
  grant proofs, so the pick order is checked only in simulation, and the wait bound holds for a lone
  waiter only.
- The framer proof runs the parallel port only. The TAP port's framer is checked in simulation by the
  framer checker's reference parse.
- The fail slot, framer, merge, grant and wait proofs have not been run against a planted fault.

Waivers
-------

- Two rows are waived, M51 and M52, the most the table allows. M51 runs the power scheduler's pick
  loop one array past the end, and slang refuses it in every build. M52 negates the router's check on
  its response buffer size, and slang and synthesis refuse it. They repeat M26 and M40, which left the
  table because they do not build, and are waived because neither a test nor a proof can take a
  design that does not elaborate.
- Lint has one waiver file-wide, for constants of the shared packages that a unit does not read, and
  in-line waivers of unused signals around field views of whole words and ports sized for the widest
  array. The in-line waiver on the ring router's ``forward_route`` and ``forward_command`` states no
  reason. Those two are field views of the forwarded word, of which the router reads only some
  fields.
- Coverage excludes five pieces of code that the design cannot reach: the default arms of the
  redundancy search, the march sequencer and the node controller's command state machine, whose
  every encoding is named or never assigned, the repair controller's arm for an opcode it never
  receives, and the node decoder's constant functions, which run only at elaboration. Each entry
  gives its reason in ``dv/coverage/exclusions.vlt``.
- The timing exceptions are the paths between ``clk`` and ``tck``, held to one core period, and the
  paths of ``rst_n`` and ``trst_n``, which are false. Their reasons are in the timing notes.
- M13 and M14 (``if (!!trst_n)``) left the table because slang does not parse them. The draw removes a
  leading negation instead of doubling it. The lines of M21, M33 and M10 are gone after the scan
  staging change, the scan engine change and the FIFO handshake change.

Tests
-----

- Top-level tests that fail against the RTL are listed in ``dv/tests/cases/known_failing.txt`` with a
  reason each. ``scan_efficiency_status_reads`` is there for the target above. The runner prints an
  unexpected pass as ``XPASS`` in the test log, but ``make test`` does not fail on it, so a mended
  known failure is seen only in that log.
- ``make sim-checkers-ci`` runs every small-build line of the CI list and has no list of known
  failures, so a known failure on the CI list would fail it. The CI list holds none now.
- The model bridge widens its allowance for the TAP port's ``stale_drops`` after every TAP reset that
  the test does not declare as counted, and only a core reset narrows it again. Later READ_COUNTERS
  checks of a test with many such resets are therefore looser. The TAP reset sweeps check the rise
  at each reset themselves.
- The CI form of the sweep across the pick of a TAP framer error response
  (``tap_reset_error_pick_short``) has two phases and steps up to 12.8 ns. The full sweep, four
  phases up to 23.6 ns, runs in the long list.
- A TMS reset cannot come sooner than 60 ns after an Update-DR, and by then every answer but a
  timeout's error response has been picked by the egress. Only the ``trst_n`` sweeps reach the
  clocks of the pick. A TAP reset while the egress writes the body of a ring or root response
  (``cp_flush_ring_response``) is hit by the CI list only rarely (``make coverage``).
- The model learns which arrays hold power from the READ_STATUS answers that show an array running
  or stopped after an operation, because the specification leaves the clock of a grant to the
  scheduler. A SET_BUDGET that lowers the budget while arrays run can fall between what the model
  knows must hold power and what may, and then either answer is accepted and noted in the test's
  log. Keeping or raising the budget is always predicted exactly. Releases at DONE and
  CLEAR_STATUS are taken as applied before a later SET_BUDGET. In the runs of ``random_traffic``
  seeds 1 to 3 on the small build no answer fell in the open range. ``budget_meets_grant`` checks
  answers in the open range against the runs that follow them.
- ``scan_count_saturation``, ``repair_rate_top`` and ``repair_flow`` run on the large build in the
  long list only, with a wall-clock limit of 3,600 s, because they come close to 1,800 s on a loaded
  machine.
- The large build's coverage is not measured in CI. Its CI list leaves 29 cover points unhit that the
  long list reaches, so its figures come from ``make coverage-long`` over the CI and long lists, which
  took 100 minutes of wall time and about 28,900 s of processor time on a machine shared with other
  sign-off runs. CI reports the small build alone.
- No CI test loads 512-bit chains on the large build. Its CI scan tests use chains of 1, 13 and 64
  vectors, and the 512-bit pattern set runs only in ``scan_efficiency`` in the long list.
- Cover points that no test hits are listed in ``dv/coverage/known_misses.txt`` with their reasons.
- The ring protocol model's counterexample for a parked SCAN_CAPTURE that keeps its earlier fence
  runs in ``scan_capture_posted_busy``, which sees a strobe ahead of the setup only through the
  pulse count and unload window of nodes 0 and 1. It does not compare the clock of the setup's
  merged response with the strobe. No test yet holds a TAP ring command while a capture waits and
  checks that the parallel port's next SCAN_CAPTURE waits for it.
- The full inbound TAP FIFO case (design-review case O5) is driven by the harness's own TAP driver,
  not by OpenOCD. OpenOCD is used for IDCODE, BYPASS and packet exchange.
- The redundancy search misses some of the repairable fault maps that the exhaustive solver
  repairs, within the target of 99% (``make test-ra-long``). Every miss needs a failing spare line.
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
- These rules of the specification have no test: the clocks on which ``test_active`` rises and falls
  (the slice bench checks its level while a test runs, when stopped, at DONE and in reset, and
  ``functional_repaired`` that it rises after START and falls after DONE), functional writes during
  boot, the fuse pins in a core reset, and what the fuse words hold after a FUSE_PROGRAM cut off by
  one (the repair bench checks only that boot then waits for the macro). SCAN_CONFIG against
  staged scan data is exercised only by ``scan_resets``, which sends an unload setting right behind
  a load in MISR mode. A mode change while a packet shifts is not exercised.
- These rules of the specification have no test either: the clock edges on which ``scan_out``,
  ``fuse_data_in`` and ``fuse_busy`` are sampled (the harness's chain and fuse models answer at one
  fixed timing). Whether ``reset_alone_first_cycle`` checks the parallel port in every clock of a TAP
  reset pulse has not been confirmed.
- The clock of a repair register change is not seen at the pins, so no test shows that a functional
  write in that very clock uses the old register. ``repair_change_under_writes`` checks only that the
  writes of one array switch to the new register once, after the WRITE_REPAIR went in and before its
  answer, and that a chain load switches node n exactly n clocks after node 0. Functional reads
  across a change are undefined and are not tested.
- ``tap_clear_after_tck_stop`` cannot see PACKET while TCK is stopped, so it checks that the parallel
  port works meanwhile, that no word of an answer from before the core reset comes through PACKET
  once TCK runs again and that the TAP then answers from sequence 0, and not at which TCK edge the
  clearing ends. In its runs the first PACKET scan after TCK started again captured in_ready as 0
  and the second as 1.
- ``idle_change_under_way`` gives the parallel port's packets new settings from the TAP. A TAP
  packet under way when the parallel port sends SET_IDLE, and the scan data enable, are not
  exercised.
- ``ranks_while_waiting`` writes the ranks long before the next pick, so a pick made while the
  SET_RANKS payload arrives is not exercised.
- ``root_commands_both_ports`` races CHAIN_CAPTURE against CHAIN_LOAD, two SET_BUDGETs, and
  SET_BUDGET against READ_POWER. Two SET_IDLE or SET_RANKS from both ports are not raced, because
  their settings cannot be read back. The race offsets are fixed, so which port goes first depends on
  the seed's TCK ratio. With seed 1 both race tests saw each order, and with seed 2 (long list) no race
  was answered TAP first.
- ``status_bits_set`` sees bit 3 with arrays RUNNING. STOPPING lasts a few clocks and is not caught
  by a capture. ``status_error_saturation`` fetches about 1,200 answer words through the TAP, takes
  minutes of processor time and runs in the long list only.
- The tests above, ``budget_meets_grant`` and ``read_fail_both_ports`` have run on the small build
  only. Nine of them are on the small build's CI list.
- ``error_response_overtakes`` checks the order of error responses against a slower command on the
  parallel port only. On the TAP port one word can take up to about 1,000 core clocks at the
  harness's random TCK ratios, so an error packet cannot be made reliably faster than the command.
  ``irq_lag`` checks the rise of ``irq_fail`` after a failing read only within a bound, because the
  failed flag is not seen at the pins.
- The pipeline model's case of a row counted once across an element boundary, with a STOP at that
  boundary, has no test. Every top-level run compares the counters with the model at DONE, but no
  test places a STOP there.
- The harness loses packets only at the ports. ``read_fail_resend`` sends a READ_FAIL again after
  a damaged sync word or CRC, which must run, and after a lost answer, which must be answered
  DUPLICATE. A command lost inside the ring after its framer accepted it cannot be made, and the
  specification gives the ring no such loss. The harness's one damage hook inverts the repair
  chain's return bit.
- The root's PARAM_ERROR for a payload on CHAIN_LOAD, CHAIN_CAPTURE, FUSE_PROGRAM, FUSE_VERIFY and
  FUSE_BOOT cannot be reached from the ports, because their payload limit is zero and the header check
  answers HEADER_ERROR first. The root bench does not send such a packet either.

Weaknesses found by reading or by probes
----------------------------------------

- A host on the TAP alone cannot tell the TAP port's wait after an epoch wrap from a hang. Its
  packets are held and PACKET returns no word until the owed commands have been answered, and only
  the parallel port can read ``stale_drops`` meanwhile. The specification states how long the wait
  lasts and that a further TAP reset ends it unless the next value is owed too. A STATUS bit for the
  wait would be a new feature and was not added.
- The tests of the wait fill the TAP framer only up to its first reservation that does not fit,
  never its 68-word packet store. Whether the port waits after five to nine resets is told from
  ``stale_drops`` alone, because the fence of a running root command holds new TAP packets in either
  case. The CI test that sends packets during the wait needs the old command to outlast about 20
  PACKET scans, and fails, with a message, if a slower TCK leaves too few.
- The harness cannot see the injection. ``tap_epoch_wait_packet_under_way`` derives from timing that
  its TAP ECHO was leaving its framer at the reset, and an answer owed at a node lasts only about
  3,000 clocks, so in that test the reset that starts the wait brings back the stalled ECHO's own
  epoch. The CI form of the reset sweep across the take covers 10 to 13 clocks after the fall of
  ``fuse_select``. The long form covers -12 to +30 clocks and +240.
- The specification does not say how many TAP root commands can leave their framer and wait at the
  injection while a root command runs. The reference model lets every root command ahead of the first
  ring command leave, and ``tap_sessions_random`` sends at most one.
- When an old TAP answer reaches the egress is a matter of timing that the model bridge learns only
  from the test (a parallel root command answered behind it, or an answer of a packet held by the
  wait). An old answer that nothing shows to be still on its way is taken to have arrived when its
  epoch comes back, and the range that READ_COUNTERS accepts for the TAP port's ``stale_drops``
  covers that assumption.
- ``tap_sessions_random`` sends no SET_BP, STOP, RESUME, ECC, scan, SET_IDLE, SET_RANKS, READ_POWER,
  CHAIN_LOAD, CHAIN_CAPTURE or FUSE_VERIFY, places no faults, and its CI seed never drops a packet
  sent during a wait at a later reset. Its other seeds and its long form do.
- A TAP packet that fails its check in the last clocks before a TAP reset counts in its error counter,
  but the reset drops its error response in the framer, and neither ``stale_drops`` nor
  ``reset_drops`` counts it. In a sweep on the small build this happened for a ``trst_n`` falling 3.5
  to 8.3 ns after the TCK edge that wrote the CRC word, over four clock phases. Earlier falls count
  the packet in ``reset_drops``, and later ones count its response in ``stale_drops``. The
  specification promises one error response for each failed packet and counts only the responses a TAP
  reset finds in the egress buffer or the outbound FIFO, so it does not say what becomes of an error
  response that the framer still holds.

- A ring command of the parallel port, or a root command of either port other than a SCAN_CAPTURE
  that goes to the park, still holds the scan data behind it while a SCAN_CAPTURE is held or parked.
  Only a TAP ring command is left in its framer, because only on the TAP port does the route word
  alone tell a ring command from scan data.
- The egress checker's assertion that each CRC word written equals the CRC of the words written
  before it uses the design's own CRC function, so it checks when the word is written and not the
  polynomial, which the harness checks against zlib on every packet. It has not been shown to fail on
  a planted fault.
- Synthesis's estimate of the layout leaves 10.0 ps of the clock in the large build and 24.8 ps in
  the small build (``make synth-large``, ``make synth-small``), on the ECC decode in both. The small
  build's layout meets the clock with 776.83 ps at ``WC``, but the large build is not laid out.
- The specification gives ``port_in_ready`` as low from the second rising edge of ``clk`` after
  ``rst_n`` falls. The reset synchronizer sets its output asynchronously, so ready falls as soon as
  ``rst_n`` falls, which is within that bound.
- The functional read path from the RAM through the column steering to ``func_read_data`` has no
  register, which the tile's timing must allow for. The specification fixes the functional read
  latency.
- The read-completion flag of a latency-2 memory wrapper, the registers that run its spare-row RAM
  a clock behind and the functional-read stages and decode register of an ECC array have no reset, so
  that functional reads and writes go on through a core reset. All but the decode register are
  defined within L + 1 clocks of the first clock edge. The decode register is defined when the array's
  first read returns, so until then the array's ``func_read_data``, ``func_read_corrected`` and
  ``func_read_uncorrectable`` are unknown in a simulation from X. The specification defines them only
  after a read.
- STOP's decode depends on each sequencer's issue and last-operation signals in one clock, about 20 to
  24 cells from the sequencer's registers to the node controller's stop pulse and verdict registers.
  On the current RTL every node controller endpoint has at least 465.5 ps of slack in the large build
  and 785.8 ps in the small build (``make synth-large``, ``make synth-small``).
- The TAP's capture limits (a snapshot at most 12 rising TCK edges old, STATUS zero for at most 32
  edges after a reset ends) were derived by hand, allowing one edge for each synchronizer to settle.
  The TAP bench sees at most 8 and 19 edges, so a change that adds up to 4 edges would not fail it.
  A capture can miss a core reset that began up to 12 TCK edges before it, and the word shifted in
  that scan is then lost, as the specification states.
- The specification counts run cycles from grant to done. It does not say whether the clocks spent
  STOPPED count, which the sequencer does, or what a WAITING array reads.
- The fuse words' decode differs between the RTL and the model for three or more bad bits in one word
  (the RTL takes copy B for an odd parity with a syndrome above 38, the model counts a correction).
  The specification does not define that case and no test makes it.
- The harness's power comparison allows a pending release only for arrays in DONE, not for arrays that
  a CLEAR_STATUS has just returned to IDLE. Whether the root-command fence rules that case out has
  not been checked.
- The sequencer relies on the node controller to refuse a STOP once the last operation has issued. A
  STOP reaching the sequencer at that point would be reported at DONE as a stop by command.
- The ring protocol model keeps little margin under its 300 s limit (``make model``). To stay within
  it, only its second scan packet may end in an aborted tail.
- A functional read steers its spare columns by the repair register in force when its data is on
  ``func_read_data``, while its spare row was chosen by the register in force when it was presented.
  A read across a change of the register (WRITE_REPAIR, APPLY_RA, a chain update or boot) can
  therefore return data mixed from two repairs, and ``func_read_data`` changes with the register
  between reads. The specification leaves such a read undefined.
- Ranks from SET_RANKS are written word by word as the payload reaches the root, so a grant made
  while the payload arrives can follow a mix of old and new ranks. Only the order of grants is
  affected, never the budget.
- Some bare numbers, one-line groups and long files remain. The modports of seven interfaces
  (``tmb_chain_if``, ``tmb_fail_fb_if``, ``tmb_ring_if``, ``tmb_sideband_if``, ``tmb_stream_if``,
  ``tmb_word_if`` and ``tmb_wrap_ctrl_if``) stand on one line each. The formatter joins the ports of a
  modport that fits on one line and has no option to keep them apart. Only an end-of-line comment on a
  port or a region with formatting turned off would keep them apart, and the team uses neither.
- Widths and word positions without a name remain in the redundancy intake's spare and cell counts,
  the merge unit's word selects, the reservation word counts of ``tmb_reserve_if`` and the top
  level's merge, repair address and TAP counter signals. A few also remain in modules whose listed
  words were named: the flag and repair word selects of ``tmb_node_readout``, the CONFIG_ALG
  reserved bits and acted count of ``tmb_node_decode``, the fail slot's record counts per compare
  and the repair controller's signature header fields. The slice, router and TAP testbenches and the
  framer, analysis, harness and model bridge drivers are longer than 600 lines each and are not
  split. About half of the RTL comments are sentences rather than bare labels.
