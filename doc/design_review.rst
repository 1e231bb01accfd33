Design review
=============

The plan was reviewed before design work by reviewers who had no part in it and who worked concrete
cases through it. A second review of the plan followed. Every failing case below was real for the
plan as first written, or for the specification and design notes in the TAP epoch wait review, and the
text was fixed, except where the fix column says that none was needed. The last column names the test
or run that exercises each case.

A test named alone is a top-level test of the CI list (``make test``). Benches, proofs, the protocol
models and the long list (``make test-top-long``) are named as such. Every bench and every top-level
test of the CI list named below passed in the last CI run that the test plan records, and none of
them is on the list of known failures, except where a row says so. The long-list tests named below
passed in the last whole run of the long list, which came before the last changes to the TAP epoch
tests, and the changed tests passed again on their own. The protocol models (``make model``) run
outside CI, and each row that names one of them says what is known of it.

First review
------------

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 30 22

   * - case
     - failing case
     - severity
     - fix
     - test or run
   * - O1
     - Multicast responses merged in order inside the ring let multicasts with different masks mix
       their parts or deadlock the response channel.
     - serious
     - Nodes send plain status responses. A merge table at the ring's return, keyed by port, epoch and
       sequence, combines them. Injection holds a multicast while the table is full.
     - ``multicast_overlap`` and ``merge_table_full``. The ring protocol model checks two masks, and
       its recorded run on the current model files found no error.
   * - O2
     - A fuse program overtakes an earlier repair-register write from the same port.
     - serious
     - Root commands are fences for the whole block.
     - ``fuse_behind_repair_write`` sends two writes and FUSE_PROGRAM back to back on one port, then
       resets, boots and checks the registers. ``repair_flow`` reruns repaired arrays after fuse
       program, reset and boot. The repair controller bench (``test-repair``) checks that
       FUSE_PROGRAM programs the registers active when it runs.
   * - O3
     - Scan payload reaches the scan unit while the capture command waits in the node's queue.
     - serious
     - No local scan delivery while the node controller holds an unfinished scan-class command.
     - ``scan_overlap``, ``scan_capture_after_load``, ``scan_capture_busy_nodes`` and
       ``scan_capture_posted_busy``, and the router
       bench's ``scan_hold`` case
   * - O4
     - Capture pulses reach the first and last node about 90 clocks apart.
     - serious
     - Capture is a root fence with one strobe on the fixed-latency sideband.
     - ``scan_load_capture`` and every other top-level scan test check that all nodes pulse on the
       same clock. The scan bench has a single node and does not check this.
   * - O5
     - The TAP's accepted flag arrives one scan late, so a word is lost.
     - serious
     - Capture-DR reserves a slot and captures a ready bit.
     - ``tap_full_fifo``, driven by the harness's own TAP driver. OpenOCD does not drive this case.
   * - O6
     - A shared fail FIFO cannot give four arrays a slot every clock.
     - minor
     - One 8-record FIFO per array. A lack of slots is a stall.
     - ``diag_full_rate``
   * - O7
     - CONFIG_ALG while an array is stopped changes its remaining elements.
     - minor
     - CONFIG_ALG is refused while any array of the node is started and not done.
     - ``config_refused``
   * - O8
     - A slow TAP reader stalls the parallel port.
     - minor
     - Egress reservations. Scan data only from the parallel port.
     - as L5
   * - O9
     - START of an over-budget array waits forever.
     - minor
     - Each node holds a budget copy and refuses such a START.
     - ``start_over_budget``
   * - L1
     - A core reset alone leaves old words in the TCK sides of the TAP FIFOs.
     - serious
     - The core reset flushes the TCK sides through a handshake. PACKET reports not ready until both
       sides are empty and boot is done.
     - ``core_reset_in_flight``
   * - L2
     - A TAP reset or idle gap in a cut-through scan packet leaves the ring path open.
     - serious
     - An aborted tail ends every given-up scan packet, and nodes drop slices without a pass. The idle
       limit is on after reset for scan packets, and scan data comes only from the parallel port.
     - ``scan_cut_then_good``, the framer bench (aborted tails) and the scan bench (verdicts other
       than pass are dropped)
   * - L3
     - A lost READ_FAIL response loses its records.
     - serious
     - READ_FAIL peeks and acknowledges the previous read.
     - ``read_fail_lost`` and ``read_fail_resend``, and the pipeline protocol model, whose recorded
       run on the current model files found no error. The harness loses packets only at the ports,
       so a READ_FAIL lost inside the ring after its framer accepted it is not tested.
   * - L4
     - After a TAP reset a late response of the old session carries the new session's sequence number.
     - serious
     - Per-port epochs, stale responses dropped at the egress. A TAP reset that brings back an epoch
       still carried by a response on its way holds the TAP port until that response is dropped.
     - ``tap_reset_in_flight``, and ``tap_reset_epoch_wrap`` for answers in flight through three to
       five TAP resets.
   * - L5
     - A stopped TAP reader blocks the response channel.
     - serious
     - Egress reservations at header time.
     - ``tap_stopped_reader``, and the ring protocol model, whose recorded run on the current model
       files found no error
   * - L6
     - Lowering the budget below a waiting array's weight strands it.
     - minor
     - Such a budget write is refused.
     - ``budget_refused``, and the root bench's write of the budget in force while an array waits.
       ``random_traffic`` keeps the budget in force while arrays wait and run.
   * - L7
     - A two-stage scheduler grants one array twice or overspends.
     - minor
     - As B5.
     - as B5
   * - L8
     - A full fail FIFO is listed as a stop and as no throttle.
     - minor
     - It is a stall in diagnosis mode only.
     - as O6
   * - L9
     - A stop lengthens the time between accesses, so a retention fault can fail only in the interrupted
       run.
     - minor
     - A stop in a pause acts at its end. The invariant holds for stops shorter than the retention time.
     - ``stop_resume_stream`` and ``stop_in_pause``
   * - B1
     - The raw view sweeps 4,098 rows and misses 10N+32.
     - serious
     - Spare rows are tested in the cycles of main rows 0 and 1. Grants use the sideband.
     - ``march_c_budget`` (large build)
   * - B2
     - Four arrays in diagnosis mode need more slots than a shared FIFO has.
     - serious
     - As O6.
     - as O6
   * - B3
     - Waves of identical arrays make the two-term bound unreachable.
     - serious
     - A third term for the waves each type needs.
     - the reference model's self-check (``test-model``) of the wave term
   * - B4
     - Greedy longest-first misses 110% where a better packing exists.
     - serious
     - Programmable ranks from the model's packing.
     - ``full_run_bound`` (long list, large build) runs every array at three budgets with ranks
       from the model's packing and checks 110% of the bound. It passed in the last
       ``make test-top-long`` at 100.1%, 100.2% and 100.6% of the bound.
   * - B5
     - Fit check, pick and subtract do not fit one clock, and a naive pipeline overspends.
     - serious
     - A grant every two clocks against the budget net of the grant in flight.
     - the power scheduler checker, ``power_budget``, and the proof ``power_sched:budget`` on an
       8-array proof build, proved in the run recorded in the formal notes (the 16-array induction
       does not finish). The scheduler meets the clock in both builds in the timing notes
       (``make synth-large``, ``make synth-small``).
   * - B6
     - Compare-mode unload uses about half the bus.
     - minor
     - The 95% target is taken with MISR unload. Compare-mode unload is not measured against it.
     - ``scan_efficiency`` (long list, MISR unload) reaches 97.50% with 512-bit chains and 95.66%
       with 64-bit chains. ``scan_efficiency_status_reads`` fails and is listed, because with
       READ_STATUS from the TAP the 64-bit set reaches 94.85%.

Second review
-------------

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 30 22

   * - case
     - failing case
     - severity
     - fix
     - test or run
   * - R1
     - A dead main row fails in both spare columns, so the old rule disabled both and declared a
       repairable array unrepairable.
     - serious
     - A spare column failing on a main row stays usable if that row is replaced by a spare row, and
       likewise for spare rows failing in a column.
     - the redundancy analysis bench (``test-ra``), the reference model's self-check of this case
       (``test-model``) and ``spare_row_faulty``
   * - R2
     - SCAN_CAPTURE passes its fence before a posted scan packet reaches a far node.
     - serious
     - Scan packets travel the whole ring. Capture waits until every injected scan tail has returned
       before it tests the idle flags.
     - ``scan_capture_after_load``, the root bench (capture waits for quiet and idle), and the router
       bench's ``scan_tail`` and ``tail_stall`` cases (a tail waits until its node has taken it and
       returns to the root). The ring protocol model's copy without the tail return reproduces the
       counterexample in every ``make model`` run.
   * - R3
     - The chain CRC checks the first pass but the second pass is applied.
     - serious
     - After update a capture pass reads the active registers back and checks their CRC.
     - the repair controller bench (a chain bit damaged in the second pass is caught by the capture
       check), ``fuse_flipped_bit`` (the chain's return damaged at boot) and ``chain_return_damaged``
   * - R4
     - CONFIG_ALG is accepted while a started array waits for power, so it runs another algorithm.
     - serious
     - Waiting counts as started for the CONFIG_ALG refusal.
     - ``config_refused``
   * - R5
     - The capture fence drains the scan pipeline on every pattern and misses 95%.
     - serious
     - Scan packets after SCAN_CAPTURE pass the waiting capture, carry a capture count and are staged
       until the strobe. The capture waits only for the scan packets ahead of it.
     - ``scan_overlap``, the scan bench's ``staging`` case and the injection bench. ``scan_efficiency``
       (long list) as in B6. The ring protocol model's copy without ``CAPTURE_TAG`` reproduces its
       counterexample in every ``make model`` run.
   * - R6
     - After a reset, sequence 255 is answered as a duplicate of a packet that never ran.
     - serious
     - A duplicate needs a packet accepted since the port's last reset.
     - the framer bench and ``seq_after_reset``

ECC addition review
-------------------

The plan for ECC-protected arrays and syndrome logging was reviewed in the same way before its RTL was
written, by reviewers who had only the requirements and that plan.

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 30 22

   * - case
     - failing case
     - severity
     - fix
     - test or run
   * - E1
     - A functional write of 128 data bits to slot 2 passes the encoder, the injection flip and a 144-to-1
       spare-column select into the RAM in one clock, behind the port's input delay. Registering the
       write alone would put it on the single-port RAM a clock late, where it meets the next clock's
       read.
     - serious
     - The spare-column selects of data columns run beside the encoder, and check columns join at a
       last two-way select. If the path still misses, the whole functional request of an ECC array is
       registered, never the write alone.
     - ``make synth-large`` and ``make synth-small`` time the functional write inputs at their input
       delay. ``ecc_write_read_next_clock`` writes and reads one row in consecutive clocks
   * - E2
     - A TAP reset hits a READ_ECC that acknowledges 8 entries. The resend after the reset starts at
       sequence 0, so the host cannot tell whether it ran, and identical events of a row with one stuck
       bit have no key. The host loses or counts twice.
     - serious
     - Each log entry carries a running event number of its node, and the acknowledge removes entries up
       to a given number, so a repeated or stale acknowledge removes nothing new.
     - ``ecc_read_resend``
   * - E3
     - The planned proof that no error gives a zero syndrome is false, because every code word of weight
       four or more is such an error.
     - minor
     - The property covers errors of weight one and two.
     - the code's proof in ``make formal``
   * - E4
     - FUSE_BOOT, CHAIN_LOAD or APPLY_RA adds a spare row under functional reads. Reads in flight across
       the change are decoded and counted, raise ``irq_ecc`` and fill the first-uncorrectable register
       with a false error that hides the first real one.
     - minor
     - A read in flight across a write of its array's repair register gives no event. Rows and columns
       that a change adds report real errors until rewritten, as the specification states.
     - ``ecc_repair_change``
   * - E5
     - SET_ECC arms a new next-write injection in the clock in which a write takes the old one. The
       disarm and the new setting write the same state, and the host cannot see which won.
     - minor
     - SET_ECC's new value stands, and READ_ECC returns the injection setting.
     - ``ecc_set_during_write``
   * - E6
     - With slot 2 ECC in both builds, no build has a plain single-port latency-2 array, and ECC exists
       only on single-port latency-2 slots.
     - minor
     - Both builds keep slot 2 as ECC, because layout runs on the small build and must contain the code,
       and the large build's big array is the product's. The slice testbench runs the two missing shapes.
     - the slice bench's ECC 1R1W latency-1 array of width 72 and plain single-port latency-2 array of
       width 144

TAP epoch wait review
---------------------

The wait that holds the TAP port after a reset that brings back an epoch still owed was reviewed in the
same way after its RTL was written, by a reviewer who had only the requirements, the specification and
the design notes.

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 30 22

   * - case
     - failing case
     - severity
     - fix
     - test or run
   * - W1
     - A TAP ECHO has left its framer in part, stalled on the ring's command credits, when the reset
       that starts the wait comes. If the wait held its remaining words, the ring's command channel
       would stop and the wait would never end.
     - serious
     - The wait holds a packet only before its first flit is taken. A packet under way finishes, as the
       specification and the design notes say.
     - ``tap_epoch_review_short``, and ``tap_epoch_wait_packet_under_way`` in the long list
   * - W2
     - A TAP reset in the clock a packet's first flit is taken could leave the framer and the arbiter
       disagreeing on whether the packet started, or leave a multicast's merge table entry behind, so
       that a multicast with the same key after three more resets waits for good.
     - serious
     - None needed. The packet store withdraws a first flit not taken in the reset clock, a first flit
       taken in that clock belongs to the arbiter and carries the old epoch, and the merge table entry
       is allocated after the take.
     - ``tap_epoch_review_short``, and ``tap_reset_take_sweep`` in the long list
   * - W3
     - The wait works only with exact clock relations: the epoch and the wait change in the same clock,
       the drop is decided at the pick, the retire carries the response's own epoch, the wait falls on
       a zero count and not on the event of reaching it, no response is picked in the flush clock, and
       a TAP command held by the wait alone does not hold the parallel port.
     - serious
     - None needed. Each holds in the design, which the design notes state. The parallel port is held
       only while the fence holds a TAP ring command.
     - the TAP epoch proof (``tap_epoch:check`` in ``make formal``), the epoch checker's assertions,
       and ``tap_epoch_wait_host``
   * - W4
     - A host on the TAP alone cannot tell the wait from a hang, and the specification gives no bound.
     - minor
     - The specification states how long the wait lasts and that a further TAP reset ends it unless the
       next value is owed too. A status bit for the wait would be a new feature and was not added
       (listed).
     - ``tap_epoch_wait_host``, and ``tap_epoch_wait_sweep`` and ``tap_epoch_wait_resets`` in the long
       list
   * - W5
     - The specification said the wait lasts until the oldest owed command is answered, which is wrong
       with two owed commands, named four or eight resets where any multiple of four applies, and did
       not say that the framer's own error responses are not held.
     - minor
     - The text was corrected, and the root command table says "no payload" where a response has none.
     - the TAP epoch proof, with up to four responses on their way
