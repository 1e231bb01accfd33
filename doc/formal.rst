Formal proofs
=============

We prove at small sizes the properties that random simulation reaches least often: that no command
leaves a framer from a packet that failed a check, loss, duplication and order in the queues, the
asynchronous FIFO and the fail slot, one merged answer per multicast, the ring router's credits, the
order of its passing responses and of the command words it delivers and forwards, the time a passing
response word can be held, and the power budget and the grant wait under every order of requests,
releases and budget writes. For the ECC code we prove that every error of one stored bit is corrected
and every error of two is flagged, for every data word. For the TAP epoch we prove that a ring or root
response for the TAP is written exactly when it belongs to the session in progress, for any number of
TAP resets. Each proof runs under SymbiYosys on the unit's RTL, unchanged, inside a
small wrapper in ``formal/`` that drives every input freely, holds reset on the first clock and states
the properties as immediate assertions. The bound checkers hold the same properties as concurrent
assertions, so simulation checks them too (see Simulation below).

CI runs every proof except ``framer:deep``, ``merge:deep``, ``ring_router:path_deep``,
``ring_router:path_small``, ``ring_router:tails_deep``, ``async_fifo:order``,
``async_fifo:clear_deep``, ``async_fifo:clear_reach`` and ``async_fifo:reach``, which need more than
the CI budget and run only in ``make formal-long``. A full or deeper proof leaves CI only where a
bounded proof of the same properties stays in it, at the depth given in the Proofs table. ``make
formal`` runs the CI list in parallel (``FORMAL_JOBS`` at a time, 4 by default). On 8 cores or more
CI runs the proofs one at a time on a core beside the tests. ``make formal-long`` runs the long
list, longest first. Each proof prints one result line with its wall and processor time and fails if
it fails, reaches its time limit or ends undecided, and the target ends with the sum of both times
over its list. The limit is 300 s for every CI proof but ``async_fifo:clear`` (900 s), 1800 s for
``framer:deep``, ``merge:deep``, ``ring_router:path_deep`` and ``ring_router:path_small``, and 3600
s for the other proofs of the long list. A bounded proof passes only to its stated depth. A single
proof runs as ``make formal-<file>.<task>`` (for example ``make formal-fifo.fail_fifo``), with its
work folder and log under ``$(BUILD)/formal``.

Method
------

- Queues are checked with a tracked word. The solver picks one push number, and the wrapper records
  the word accepted at that number. The word must be inside the queue until it is removed, and it
  must be the word at the head (or at the read offset) when the pop count reaches its number. Because
  the number is arbitrary, this covers loss, duplication, corruption and order for every word.
- Counters of pushes and pops wrap. They are two bits wider than the occupancy, which is enough
  because a queue never holds more than its depth.
- The power scheduler's budget and wait proofs use a proof build of two lane partitions (8 arrays)
  with the small build's slot descriptors (weights 68, 68, 74 and 36), in ``formal/``. The grant proof
  uses the small build (16 arrays). The budget proof on the small build did not finish its induction
  step within 300 s.
- The framer proof parses the accepted input words by the packet rules of the specification, in a
  reference written in the wrapper: sync hunt, the resync after a header error, the header, sequence
  and address rules, CRC-32 computed bit by bit, the idle limit and the port reset. Every packet that
  leaves the framer must match, word for word, the next packet that the reference accepted, and a
  scan packet's verdict must be the reference's. So a packet that failed any check can never leave
  as a command, nor a scan packet with a pass verdict.
- The merge proof follows one multicast whose key the solver picks. The ring sends its parts only
  from nodes of its mask, once each, and no other packet carries the key. Its answer must leave
  once, after every part, with the responder and error bitmaps, the flag OR and the count sum of
  the parts.
- The fail slot proof runs in diagnosis mode with a sequencer that reserves before it reads, as
  the specification requires. No record may be dropped, the free slots, records held and
  reservations must add up to the FIFO depth, and an arbitrary record must be read back unchanged
  at its place in issue order.
- The ring router proof keeps a credit book at each of its four ring ports. Senders upstream send
  only against a credit and receivers downstream return a credit only for a word they hold, and
  each book must stay between zero and the buffer size. Its order proof tells passing responses from
  the node's own by the verdict tag, which the router never reads, and follows one passing word.
- The ring router's command path proof runs node 1 of the small build, which has nodes on both
  sides. The wrapper applies the routing rules to every packet: a node takes a packet addressed to
  it or with its bit in the broadcast mask, and a packet goes on when a node further down the ring
  is addressed, and scan data always goes on. The class is known at the command word, so the route
  word is counted then. Each copy numbers the words due to it in arrival order. A tracked word,
  picked by the solver, must leave every copy that takes it at its number and unchanged, on the scan
  stream if it is scan data, and no copy may deliver more words than are due to it. So each copy
  delivers its words once, in order and unchanged, and no others. That a due word leaves at all is
  a progress property, which is not proved for the command channel.
- The scan tail proof decodes the words on ``cmd_out``. The tail of a scan packet that the node
  takes may go on only after the local scan stream has handed that tail to the scan unit.
- The command channel's stall proof bounds how long the head of each copy of the command buffer
  can wait, on a fair link and a fair node: downstream returns a credit at least every 2 clocks
  while it holds a word, the node takes an offered word within 2 clocks, and ``scan_hold`` stays
  high for at most 2 clocks. The forward head, once the router offers it, leaves within 3 clocks,
  and the local head within 6. The forward head is not timed while its store-and-forward packet is
  incomplete, which depends on the sender upstream, or while its scan tail waits for the local
  copy. These are bounds per word at the head, not per word in the buffer (see Limits).
- The response channel's progress proof times one passing word, picked by the solver, from the
  clock it enters the buffer to the clock it is on ``rsp_out``. It assumes a fair link: downstream
  returns a credit at least every 2 clocks while it holds a word, and node responses are sent
  without gaps and have at most 66 words (the route and command words and the 64-word response
  payload limit). In every clock the arbiter then either sends a word or waits for a credit, and it
  never waits more than 2 clocks in a row. The sends that can still come before the tracked word
  are counted from the arbiter's state: the words ahead of it, a whole node response after each
  passing packet that ends ahead of it, and the rest of the node response being sent, or a whole
  one where the arbiter owes the node its turn. Every send lowers this count by at least one, and
  it starts at no more than 3 + 4 × 66 = 267. So the word is on ``rsp_out`` within
  3 × 267 + 3 = 804 clocks. The count, the age and the stall are assertions of the proof.
- ``framer:deep`` computes the reference CRC in the word form, the register's step with a zero
  word XORed with the data word's step from a zero register, which is how the framer computes it.
  ``framer:crc`` proves that this equals the bit-serial definition. Both forms are built from
  shifts and XORs, so both are linear over GF(2) in the register and data bits, and it is enough
  that they agree on zero and on each of the 64 unit vectors. Solvers handle the equality of two
  different XOR networks badly, and with the word form the deep proof no longer has to.
- The asynchronous FIFO proof runs both clocks as free inputs (``multiclock on``), so every
  interleaving of edges is covered. Its depth counts global steps, and an edge takes at least two
  steps, so depth 70 is about 35 edges of each clock. Its two covers are searched only from a set
  step on (the ``skip`` option), step 64 for ``async_fifo:reach`` and step 40 for
  ``async_fifo:clear_reach``, because the solver spends most of its time showing that the earlier
  steps cannot reach them. A trace found there still starts at reset. The steps before the set step
  are not searched, so the step reported is the shortest only from the set step on.
- The ECC proof feeds tmb_ecc_encode into three copies of tmb_ecc_decode. One reads the code word
  as written, one with a stored column inverted, and one with two columns inverted. The data word
  and both column numbers are free inputs, and the units hold no state, so one step covers every
  data word and every error of weight one or two, and the proof is complete. The wrapper holds the
  72 column syndromes as the specification's code table gives them, and computes the expected check
  bits and syndromes from them by the specification's rule. A wrong entry in the design's table
  then fails the proof even where the code would still correct and detect.
- The expected syndrome of a double error is computed by the rule over the error pattern, as the
  parity of the masked columns per check bit, in the same form as the decoder. Stated as the XOR of
  the two columns' table entries, the same property was still open after 120 s in bitwuzla, most
  likely because the solver then has to cancel the data bits between XOR networks of different
  shape. Bitwuzla checks the step in about 5 s and yices in 77 s, and ABC's engines take no design
  without registers, so the proof runs bitwuzla.
- A full proof needs an invariant that induction can close. Where the solver does not find one by
  itself, the wrapper states it as extra assertions, which are proved with the properties, so they
  add no assumption. The async FIFO wrapper states that each side's copies of the other side's
  pointer are older values of it and trail it in order, that the write pointer leads the oldest read
  copy by at most the depth, that once a word has moved both sides run with no request or
  acknowledge in flight, and where the tracked word sits. The power scheduler wrapper states that
  the weight in use is the sum of the holders, that a grant leaves only in phase 0 to an array that
  neither holds nor releases, and that a slot fit seen in phase 1 still holds for the weight in use.
  For the wait it bounds the clocks left to the grant: while the watched array releases, every clock
  applies one release at or below its index, and after that it is granted in the next phase 1
  clock. The ring router wrapper states that on each link the sender's credits, the credit
  registers, the words in flight and the words held add up to the buffer size.
- The TAP epoch proof runs tmb_tap_epoch with the injection and the egress as its environment. Up
  to 4 responses are on their way at once, each with the epoch it was tagged with and a flag of the
  session in progress, which every TAP reset clears. A packet is tagged only while the port does not
  wait and an entry is free, which is the injection's rule. The egress picks any response at any
  clock, at most one per clock, judges it stale by its own rule (tag other than the epoch, or the
  port waiting) and retires it one clock later. A picked response must be written exactly when its
  flag is set. Each count of the unit must equal the responses on their way with that tag, the
  retire in flight included, so it never exceeds 5 and never wraps. The port must wait exactly while
  a response of an earlier session, or its retire in flight, carries the current epoch. With the
  invariant that a response of the session in progress carries the current epoch and never exists
  while the port waits, the properties close by induction at depth 2. The task runs depth 10, so its
  base case covers four resets and a wait from reset, and a fault there gives a trace rather than an
  undecided step.
- In the new wrappers a value that the solver picks once (a tracked number or key) is loaded from a
  free input while reset is held. A register that only holds its own value was seen to become a
  free value in every clock once the model was optimized before the proof.
- Wrappers with large RAMs map them to flops before the proof (``memory_map``), which keeps the read
  multiplexers of unused words out of the model.
- ``abc pdr`` and ``smtbmc`` in prove mode (k-induction) give a full proof, for every reachable
  state. ``abc bmc3`` gives a bounded proof to the stated depth.

Proofs
------

.. list-table::
   :header-rows: 1

   * - Proof
     - Unit
     - What it shows
     - Engine
     - Kind
   * - ``framer:check``
     - tmb_framer, tmb_framer_check, tmb_packet_store (small build, parallel port)
     - Every packet that leaves is the next one the reference parser accepted, word for word, and
       carries the reference's verdict. No command leaves from a packet that failed a check. The
       input is ready in the clock after a CRC word, so a packet holds the input for at most two
       clocks of its own.
     - abc bmc3
     - bounded, 10 clocks
   * - ``framer:deep``
     - as above, with the reference CRC in the word form
     - The same properties two clocks deeper, where the first words of a command packet leave.
     - smtbmc bitwuzla
     - bounded, 12 clocks
   * - ``framer:crc``
     - the CRC-32 functions of the framer proof
     - The word form of the CRC step equals the bit-serial definition for every register and data
       word.
     - abc bmc3
     - full (by linearity)
   * - ``framer:reach``
     - as above
     - The start of a command packet and of a scan packet, and an aborted scan tail, can each
       leave.
     - smtbmc yices, cover
     - cover, 13 clocks
   * - ``ecc:code``
     - tmb_ecc_encode feeding three tmb_ecc_decode (one code word)
     - For every data word, the check bits follow the specification's table. Without error the
       result is none, the syndrome zero and the data unchanged. An error in any one of the 72
       stored columns is corrected, with the written data and that column's syndrome. An error in
       any two columns is uncorrectable, with the syndrome of the two columns and the data as read.
       No error of weight one or two gives a zero syndrome.
     - smtbmc bitwuzla, k-induction
     - full (no state, one step)
   * - ``tap_epoch:check``
     - tmb_tap_epoch, 4 responses on their way
     - A picked response is written exactly when it belongs to the session in progress. The counts
       equal the responses on their way and never wrap. The port waits exactly while a response of
       an earlier session, or its retire in flight, carries the current epoch.
     - smtbmc bitwuzla, k-induction
     - full
   * - ``tap_epoch:reach``
     - as above
     - An earlier session's response that carries the current epoch is dropped during the wait. A
       reset during the wait finds the new epoch owed too and the wait then ends on a retire, after
       which a response of the new session is written. The last retire of the next epoch value meets
       a reset.
     - smtbmc yices, cover
     - cover, 16 clocks
   * - ``merge:check``
     - tmb_merge (small build)
     - The tracked multicast is answered once, never before its last part, with every part merged.
       Allocations whose answer has not started never exceed the 8 entries, and the table never
       holds more entries than those.
     - abc bmc3
     - bounded, 12 clocks
   * - ``merge:deep``
     - as above
     - The same properties to a depth at which the tracked answer can leave.
     - smtbmc bitwuzla
     - bounded, 18 clocks
   * - ``merge:reach``
     - as above
     - A two-node answer with one error, and a full table, are reached.
     - smtbmc bitwuzla, cover
     - cover, 18 clocks
   * - ``fail_slot:bounded``
     - tmb_fail_slot (slot 3 of the small build, 8 records)
     - No record is dropped in diagnosis mode, free slots, records and reservations add up to the
       depth, and every record is read back unchanged in issue order.
     - smtbmc yices
     - bounded, 12 clocks
   * - ``fail_slot:check``
     - as above
     - The same properties for every reachable state.
     - abc dc2, then pdr
     - full
   * - ``fail_slot:reach``
     - as above
     - A full FIFO with no free slot, and the removal of the tenth record, are reached.
     - smtbmc yices, cover
     - cover, 12 clocks
   * - ``ring_router:credits``
     - tmb_ring_router with tmb_ring_buffer (node 0 of the small build, 38 command and 4 response
       words)
     - On both channels the router never returns a credit for a word it did not receive and never
       sends a word without a credit, so no buffer on either side can overflow.
     - abc bmc3
     - bounded, 16 clocks
   * - ``ring_router:full``
     - as above
     - The same properties for every reachable state.
     - smtbmc yices, k-induction
     - full
   * - ``ring_router:order``
     - as above
     - Every passing response word leaves once, in its order among the passing words and unchanged,
       and the router never holds more than the buffer and the output register.
     - smtbmc yices, k-induction
     - full
   * - ``ring_router:reach``
     - as above
     - The response channel runs with every credit spent, and a command word leaves while a
       credit returns upstream.
     - smtbmc yices, cover
     - cover, 16 clocks
   * - ``ring_router:path``
     - tmb_ring_router with tmb_ring_buffer (node 1 of the small build), response channel idle
     - Each copy of the command buffer delivers the words of the packets it takes by the routing
       rules, once, in arrival order and unchanged, local scan words on the scan stream, and no other
       words.
     - smtbmc bitwuzla
     - bounded, 12 clocks
   * - ``ring_router:path_deep``
     - as above
     - The same properties deeper.
     - smtbmc bitwuzla
     - bounded, 15 clocks
   * - ``ring_router:path_small``
     - as above, in a proof build whose command payload limit is 2 words, so the command buffer
       holds 8 words and 5 packets
     - The same properties, through a full buffer and the wrap of both pointers and the packet
       table.
     - smtbmc bitwuzla
     - bounded, 16 clocks
   * - ``ring_router:path_small_reach``
     - as above
     - The sender upstream spends every credit, and words after the buffer's wrap leave both copies.
     - smtbmc yices, cover
     - cover, 16 clocks
   * - ``ring_router:path_reach``
     - as above
     - A tracked word leaves both copies of a broadcast, a local scan word is delivered after a
       packet that no copy takes, a forwarded word leaves with two words held downstream, and a
       taken scan packet's tail goes on.
     - smtbmc yices, cover
     - cover, 12 clocks
   * - ``ring_router:tails``
     - as above
     - The tail of a scan packet that the node takes goes on only after the scan unit has taken it.
     - abc bmc3
     - bounded, 17 clocks (20 in ``ring_router:tails_deep``)
   * - ``ring_router:stalls``
     - tmb_ring_router with tmb_ring_buffer (node 1 of the small build), response channel idle
     - On a fair link and node, the forward head leaves within 3 clocks once offered, and the local
       head within 6.
     - smtbmc yices, k-induction
     - full
   * - ``ring_router:stalls_reach``
     - as above
     - The command path covers under the fairness assumptions, and a local head that waits
       4 clocks.
     - smtbmc yices, cover
     - cover, 12 clocks
   * - ``ring_router:progress``
     - tmb_ring_router (node 0 of the small build), command channel idle
     - Under a fair link, a passing response word is on ``rsp_out`` within 804 clocks of entering
       the buffer.
     - smtbmc yices, k-induction
     - full
   * - ``ring_router:progress_reach``
     - as above
     - A passing word waits 12 clocks with a packet end ahead of it, and waits at the head behind a
       node response, so the bound is not vacuous.
     - smtbmc yices, cover
     - cover, 24 clocks
   * - ``power_sched:budget``
     - tmb_power_sched (proof build, 8 arrays)
     - The weight in use never exceeds the budget, nor does it with the weight of the grant in
       flight added. The weight in use equals the weights of the arrays that hold or are releasing,
       plus the release being applied.
     - smtbmc yices, k-induction
     - full
   * - ``power_sched:grants``
     - tmb_power_sched (small build, 16 arrays)
     - At most one grant in a clock and none in the clock after a grant. An array is never granted
       again until its request has been low for a clock.
     - abc pdr
     - full
   * - ``power_sched:wait``
     - tmb_power_sched (proof build, 8 arrays)
     - An array that waits alone, with its weight within the budget left, is granted within
       11 clocks (the number of arrays plus 3) while it keeps its request, no other array starts to
       wait and the budget is not written.
     - smtbmc yices, k-induction
     - full
   * - ``power_sched:reach``
     - as above
     - A watched array is granted after waiting 5 clocks or more behind releases, so the wait proof
       is not vacuous.
     - smtbmc boolector, cover
     - cover, 16 clocks
   * - ``fifo:fifo``
     - tmb_fifo (4 words of 4 bits)
     - Count never above the depth and equal to pushes less pops, full and empty agree with the
       count, and every word leaves once, in order and unchanged. Flush is free.
     - abc pdr
     - full
   * - ``fifo:fail_fifo``
     - tmb_fail_fifo (8 records of 4 bits)
     - As for tmb_fifo, with two writes and a removal of several records per clock, and the record
       read at any offset.
     - abc pdr
     - full
   * - ``async_fifo:order``
     - tmb_async_fifo (4 words of 2 bits, two-stage synchronizers)
     - Every word leaves once, in order and unchanged, and the read side never sees more words than
       were written, under any interleaving of the two clocks.
     - abc pdr, multiclock
     - full
   * - ``async_fifo:bounded``
     - tmb_async_fifo (as above)
     - The same properties to a fixed depth. This is the CI proof of the order properties, and the
       full proof runs in the long list.
     - abc bmc3 after dc2, multiclock
     - bounded, 70 global steps
   * - ``async_fifo:reach``
     - tmb_async_fifo (as above)
     - The tracked word and two later words can be read within the bounded depth, so the bounded
       proof is not vacuous.
     - smtbmc boolector, cover from step 64
     - cover, 70 global steps
   * - ``async_fifo:clear``
     - tmb_async_fifo (4 words of 3 bits, two-stage synchronizers), resets and flushes of either
       side at any clock
     - Every word read was written, none is read twice or out of order, and the tracked word is
       never skipped unless a clear came after its push or the read side was clearing when it was
       pushed. A side starts to run only when the peer's pointer is zero.
     - abc bmc3, multiclock
     - bounded, 52 global steps
   * - ``async_fifo:clear_deep``
     - as above
     - The same properties deeper.
     - abc bmc3, multiclock
     - bounded, 60 global steps
   * - ``async_fifo:clear_reach``
     - as above
     - The tracked word is read, a clear follows, and a word written after the clear is read, so
       the clear proofs see traffic on both sides of a clear.
     - smtbmc boolector, cover from step 40
     - cover, 60 global steps
   * - ``async_fifo:clear_handshake``
     - as above
     - Every acknowledge that ends the second request of a clear, or lets a side run, answers a
       request seen after the latest clear began.
     - abc bmc3, multiclock
     - bounded, 40 global steps, in neither list

Results
-------

In the last two runs of ``.ci/run``, with both engine changes, every one of the 28 proofs of the CI
list passed: on 8 cores in 703 s of wall time and 495 s of processor time for the stage
(``fail_slot:check`` 104 s and ``power_sched:reach`` 67 s of wall time, beside the tests), and pinned to
2 cores in 244 s and 478 s (61 s and 87 s). The figures below for the CI list are from
one run before those changes (``make formal FORMAL_JOBS=1``), on a shared 8-core machine with a load
average between 40 and 49 from other jobs. Under that load a proof's wall time was about three
times its processor time, so proofs that finish well within their wall-clock limit on a machine with
a core to spare can reach it. Processor time is the better guide to the cost in CI.

The CI list of 28 proofs took 2,275 s of wall time and 658 s of processor time in all (the shell's
times of the whole make). Before ``async_fifo:order`` left it and ``async_fifo:clear`` became
shallower, the list took 1,017 s of processor time in CI. Two proofs failed at their 300 s limit:
``fail_slot:check`` after 88 s of processor time, and ``power_sched:reach`` while it checked step
14, the step at which its cover was reached before. A solver stopped at the limit is killed, and
its time can be missing from the count, so the 658 s leaves out most of ``power_sched:reach`` and
the rest of both failed proofs. With fewer jobs beside them, these two proofs took 45 s and 81 s of
wall time in earlier runs. After that run ``power_sched:reach`` moved from yices to boolector, and
the table gives its own run (``make formal-power_sched.reach``), not the one in the list.

The long list's figures come from one run of ``make formal-long FORMAL_JOBS=3`` on the RTL with the
ECC arrays, before the latest changes to the march sequencer, the egress and the TAP bridge, which
leave the ring router, the merge table and the framer alone. The four proofs of the asynchronous
FIFO ran again after the changes to the TAP bridge and passed. It shared an 8-core machine with a layout run on three other cores, at a load of
at most about 7, so every proof had a core of its own and its wall time is its processor time within
a second. All 9 proofs passed, in 1,791 s of wall time and 1,795 s of processor time summed over the
proofs, and about 12 minutes passed from the start of the first proof to the end of the last.
``ring_router:path_small`` passed depth 16 in 638 s of its 1,800 s limit, and
``ring_router:tails_deep`` passed depth 20 in 550 s of its 3,600 s. An earlier run of the list, on a
machine loaded about five times over, stopped both at their limits, so the long list is best run
with a core free for each of its jobs. ``async_fifo:clear_handshake`` is in neither list and was not
run.

With ``ecc:code`` the CI list holds 29 proofs. One run of ``make formal FORMAL_JOBS=2`` on the shared
8-core machine, with a load average between 4 and 10 from other jobs, passed all 29 in 186 s of wall
time for the target. Summed over the proofs, it took 362 s of wall time and 328 s of processor time.
``ecc:code`` took 13 s of wall time and 17 s of processor time, more than its wall time because the
base case and the induction step run side by side. The table below gives that run's figures for
``ecc:code`` only.

The two TAP epoch proofs joined the list later, which then holds 31 proofs. They ran alone, one
after the other (``make formal-tap_epoch.check`` and ``make formal-tap_epoch.reach`` on cores 2 to 7
of the shared machine, at a load average of about 12 from other jobs), and the table gives that run.
The whole list of 31 passed in the last run of ``.ci/run``.

.. list-table::
   :header-rows: 1

   * - Proof
     - List
     - Result
     - Wall
     - Processor
   * - ``ecc:code``
     - CI
     - proved (run of the 29-proof list)
     - 13 s
     - 17 s
   * - ``tap_epoch:check``
     - CI
     - proved, induction at depth 10
     - 11 s
     - 13 s
   * - ``tap_epoch:reach``
     - CI
     - all four covers reached, at steps 5, 6, 8 and 9
     - 1 s
     - 1 s
   * - ``fifo:fifo``
     - CI
     - proved
     - 14 s
     - 4 s
   * - ``fifo:fail_fifo``
     - CI
     - proved
     - 62 s
     - 18 s
   * - ``async_fifo:bounded``
     - CI
     - passed to 70 global steps
     - 85 s
     - 30 s
   * - ``async_fifo:clear``
     - CI
     - passed to 52 global steps
     - 242 s
     - 71 s
   * - ``fail_slot:check``
     - CI
     - FAIL, reached its 300 s limit undecided
     - 303 s
     - 88 s
   * - ``fail_slot:bounded``
     - CI
     - passed to depth 12
     - 79 s
     - 28 s
   * - ``fail_slot:reach``
     - CI
     - both covers reached, at steps 7 and 9
     - 6 s
     - 2 s
   * - ``framer:check``
     - CI
     - passed to depth 10
     - 65 s
     - 22 s
   * - ``framer:reach``
     - CI
     - all three covers reached: scan start at step 8, aborted tail at step 9, command start at step
       10
     - 50 s
     - 18 s
   * - ``framer:crc``
     - CI
     - proved
     - 6 s
     - 2 s
   * - ``merge:check``
     - CI
     - passed to depth 12
     - 128 s
     - 42 s
   * - ``merge:reach``
     - CI
     - both covers reached, the full table at step 10 and the tracked answer at step 17
     - 257 s
     - 85 s
   * - ``power_sched:budget``
     - CI
     - proved
     - 83 s
     - 29 s
   * - ``power_sched:grants``
     - CI
     - proved
     - 26 s
     - 9 s
   * - ``power_sched:wait``
     - CI
     - proved, bound 11 clocks
     - 116 s
     - 37 s
   * - ``power_sched:reach``
     - CI
     - cover reached at step 14 (own run after the engine change, see above)
     - 207 s
     - 103 s
   * - ``ring_router:credits``
     - CI
     - passed to depth 16
     - 15 s
     - 6 s
   * - ``ring_router:order``
     - CI
     - proved
     - 9 s
     - 4 s
   * - ``ring_router:full``
     - CI
     - proved
     - 8 s
     - 3 s
   * - ``ring_router:reach``
     - CI
     - both covers reached, at steps 6 and 7
     - 9 s
     - 4 s
   * - ``ring_router:path``
     - CI
     - passed to depth 12
     - 96 s
     - 39 s
   * - ``ring_router:path_reach``
     - CI
     - all five covers reached, at steps 7, 7, 7, 8 and 8
     - 13 s
     - 6 s
   * - ``ring_router:path_small_reach``
     - CI
     - all eight covers reached, every credit spent at step 10 and words after the wrap at step 13
     - 20 s
     - 8 s
   * - ``ring_router:tails``
     - CI
     - passed to depth 17
     - 254 s
     - 88 s
   * - ``ring_router:stalls``
     - CI
     - proved
     - 8 s
     - 4 s
   * - ``ring_router:stalls_reach``
     - CI
     - all five covers reached, the local head's 4-clock wait at step 10
     - 11 s
     - 7 s
   * - ``ring_router:progress``
     - CI
     - proved, bound 804 clocks
     - 4 s
     - 2 s
   * - ``ring_router:progress_reach``
     - CI
     - both covers reached, at steps 5 and 16
     - 3 s
     - 2 s
   * - ``ring_router:tails_deep``
     - long
     - passed to depth 20
     - 550 s
     - 551 s
   * - ``async_fifo:order``
     - long
     - proved
     - 82 s
     - 82 s
   * - ``async_fifo:clear_deep``
     - long
     - passed to 60 global steps
     - 78 s
     - 78 s
   * - ``async_fifo:clear_reach``
     - long
     - cover reached at step 41, step 40 unreachable
     - 17 s
     - 17 s
   * - ``merge:deep``
     - long
     - passed to depth 18
     - 157 s
     - 158 s
   * - ``ring_router:path_small``
     - long
     - passed to depth 16
     - 638 s
     - 638 s
   * - ``async_fifo:reach``
     - long
     - cover reached at step 66, steps 64 and 65 unreachable
     - 56 s
     - 57 s
   * - ``ring_router:path_deep``
     - long
     - passed to depth 15
     - 151 s
     - 151 s
   * - ``framer:deep``
     - long
     - passed to depth 12
     - 62 s
     - 63 s

The depths matter for what each bounded proof can see. A command packet needs 10 clocks from reset
before its first word can leave the framer, so ``framer:check`` at depth 10 checks scan packets and
aborted tails only. ``framer:deep`` at depth 12 sees the route and command words of a command packet
leave. A command packet leaves only after its CRC word has been checked, so the rule that no command
leaves from a packet that failed a check is covered there, and the word-for-word match only for the
first two words. The first merged answer cannot leave within 14 clocks, so ``merge:check`` checks
only the table bound and that no answer leaves early, and the answer's contents are checked by
``merge:deep``. At depth 12 the command path proof sees a few short packets through each copy, and
``ring_router:path_reach`` shows the cases it reaches.

Each queue proof was checked earlier against a planted fault on a copy of the RTL (a tmb_fifo write
to the read slot, a tmb_fail_fifo second record written with the first record's data), and both
failed within two seconds. The proofs closed on this revision were run against these planted faults,
and each failed as it must:

- tmb_async_fifo, a wrong full pattern and a write to the neighbouring slot (``async_fifo:order``
  found counterexamples at steps 44 and 40).
- tmb_power_sched, slot fits computed without the grant in flight (``power_sched:budget`` could no
  longer close its induction).
- tmb_ring_router, response credits ignored (``ring_router:full`` found a counterexample at step 7),
  and the response buffer not popped on a last word (``ring_router:order`` found one at step 4).
- tmb_ring_buffer, a unicast to the node itself also forwarded (``ring_router:path`` found a
  counterexample at step 5), and the local copy told to skip scan packets (step 7).
- tmb_ring_router, the arbiter never marking a node response as served, so node responses can
  follow each other without end (``ring_router:progress`` could no longer close its induction, and
  a bounded run with 2-word node responses and a 1-clock credit wait found a counterexample at
  step 7).
- The CRC proof's bit-serial polynomial with its lowest bit set (``framer:crc`` found a
  counterexample at step 1).
- tmb_ecc_pkg with one bit of column 10 flipped (``8'h23`` to ``8'h27``), tmb_ecc_decode returning
  the data bits uncorrected, and tmb_ecc_decode calling every nonzero syndrome corrected.
  ``ecc:code`` found a counterexample at step 0 for each within 2 s, on the check bits, the data of
  a single error and the result of a double error. The simulator's run of the same properties
  (``make sim-ecc-props``) failed on each of the three copies as well.

- tmb_tap_epoch, four faults, each on its own copy. The wait not raised at a reset, the wait
  cleared while one response is still owed (``<= 1`` for ``== '0``), the wait after a reset decided
  for the old epoch instead of the new one, and the retire taken from the count of the current epoch
  instead of the retired one's. ``tap_epoch:check`` found a counterexample for each within 3 s, at
  steps 6, 7, 3 and 5, failing the wait property in the first three (with the session property in
  the second) and the counts in the fourth. With every assertion but the session property removed
  (``chformal -remove``), a bounded run failed that property for each, at steps 6, 7, 6 and 7. In the
  first of these traces a response tagged in the clock of a reset is picked after three more resets,
  carries the current epoch again and is written in the new session.

In simulation, the framer bench with a payload bit flipped on its way into the packet store stopped
on the framer checker's word-for-word assertion, and the router bench with the forwarding fault
above stopped on the router checker's forwarded-word assertion. These faults were applied to copies
of the RTL.

The fail slot, framer, merge, grant and wait proofs have not been run against planted faults. For
the wait proof, ``power_sched:reach`` shows that a long wait is reachable under its assumptions.

Deep and undecided proofs
-------------------------

The framer and merge proofs did not finish at depths 12 and 14 within 600 s on the loaded machine,
which is why their CI depths are 10 and 12. With the bit-serial reference CRC, ``framer:deep`` never
finished step 11: abc bmc3 was stopped after 520 s, and smtbmc with yices and with bitwuzla after
10 minutes each. With the word-form CRC, bitwuzla passes step 11 in under 3 minutes, and step 12 was
still open when the run was stopped after 17 minutes. So ``framer:deep`` is now a bounded proof to
depth 12 that passes, and depth 13, where more of a command packet would leave, is undecided.

``merge:reach`` reaches the tracked answer at step 17 with bitwuzla in 29 s, where yices had stopped
at step 14 after about 240 s, so it now runs in CI. ``merge:deep`` runs smtbmc with bitwuzla, which
passed depth 18 in 375 s where abc bmc3 had stopped after step 12. Its first run with bitwuzla
failed at step 15, because the wrapper's egress word counter wrapped on a passing packet of more
than 8 words and took its tenth word for a command word. The RTL was right, and the counter now
saturates. A run to depth 22 failed at step 18 after 14 minutes. Its counterexample needs two
more parts of another multicast after that multicast has been answered, which the specification
rules out and the wrapper allows, because it leaves other keys free. The second stray part commits
in the clock after the answer frees its entry, the same clock allocates that entry to the tracked
multicast, and the commit's write wins, so the tracked answer carries the stray part and leaves
with the wrong status. The table now drops a part whose entry was freed or completed since its
lookup, or that comes from a node outside the mask or from a node that already answered. With that
change the same run to depth 22 passed every step up to 19 in 35 minutes and reached its 50-minute
limit in step 20, so ``merge:deep`` stays at depth 18 in the long list. No strengthening of the merge proof has been tried, so the table bound and
the tracked answer are proved to a bounded depth only. A full proof would need invariants that tie
the wrapper's count of parts to the table entry, the input buffer and the two pipeline stages.

``ring_router:path`` with abc bmc3 reached only step 13 in 300 s, and bitwuzla is about twice as
fast on it, which sets its CI depth of 12. The async FIFO, power scheduler and ring router proofs
that were undecided before close by the invariants described under Method.

The async FIFO proofs grew when the clear handshake gained its second request round. The cover of
``async_fifo:reach`` moved from step 46 to step 66, and smtbmc with yices reached only step 64 within
3,600 s. With boolector, searching from step 64, steps 64 and 65 are shown unreachable and the cover
is reached at step 66 (see Results). The same search with btormc took as long, and yices had not
finished step 64 after 7 minutes. ``async_fifo:order`` reached its 900 s limit in a run of the CI
list on the loaded machine, so it runs in the long list with a 3,600 s limit, and
``async_fifo:bounded`` keeps the same properties in CI to 70 steps. Running ABC's dc2 before bmc3
proves ``async_fifo:bounded`` to the same depth in 35 s of processor time where bmc3 alone took
52 s, so CI uses it. For the order proof, dc2 or scorr before pdr had not finished after about
2 minutes of processor time each, and k-induction with smtbmc failed its induction step at depth 6,
so the wrapper's invariants are not inductive by themselves and pdr keeps the full proof. In
``async_fifo:clear`` each step beyond 50 takes a third longer or more than the one before, and a run
with dc2 before bmc3 had passed only step 56 after about 3 minutes of processor time. So the clear
proof runs to 52 steps in CI and to 60 in the long list as ``async_fifo:clear_deep``.

``power_sched:reach`` runs smtbmc with boolector. In the CI list on the loaded machine yices was
still checking step 14 when the 300 s limit stopped it, and boolector, under the same load, reached
the cover at step 14 in 181 s of wall time and 88 s of processor time. ``fail_slot:check`` with
dc2 before pdr was proved in 93 s of processor time, and alone on the same machine in 247 s of wall
time and 69 s of processor time (``make formal-fail_slot.check``), so CI now runs dc2 before pdr.

``tap_epoch:check`` at depth 10 took 10 s with smtbmc and bitwuzla, against 23 s with boolector, 31 s
with yices and 159 s with abc pdr, in one run each on 2 cores of the loaded machine, so it runs
bitwuzla.

Limits
------

- Each wrapper states its environment as assumptions. The fail FIFO assumes its caller never removes
  more records than it holds and never writes past the room left after the removal, because the fail
  slot reserves that room. The wait proof assumes that no other array starts to wait and that the
  budget is not written while the array waits, so the bound holds for a lone waiter only. With
  several waiters the rank decides, and a low rank can wait as long as better-ranked arrays keep
  asking.
- The framer proof runs the parallel port of the small build, with port reset, reset, the idle
  settings, the egress grant and both output readies free. The TAP port is not proved, though the
  framer checker's reference parse runs on both ports in simulation. Yosys's
  read_slang takes no ``$onehot``, so the proof copy of tmb_framer_check has it rewritten as
  ``$countones(...) == 1``, which is the same function. The wrapper keeps 32 input words and 4
  expected packets and assumes neither is exceeded, which cannot happen within the proof depths.
- The merge proof leaves packets with other keys free, so parts of other multicasts may be out of
  order or repeated. Before the table dropped stray parts, this let a repeated part of an answered
  multicast reach the next multicast in the same entry at depth 19 (see Deep and undecided proofs).
  Progress (the answer leaves within a bound) is not proved, and the answer's contents are proved to
  depth 18 in the long list, and every step up to 19 once by hand.
- The fail slot proof has diagnosis mode on and stop on fail off, no breakpoints, and a clear only
  with no read in flight. Only the dropped counter is checked of the counters. An out-of-range
  select in the record word mux is replaced by free values, which can only add behaviour. The other
  half of the rule, that the sequencer issues a read in diagnosis mode only against a free slot, is
  checked in simulation by the march sequencer and fail capture checkers.
- The async FIFO order proof holds both sides in reset until each has seen a clock, then never
  resets or flushes either side. Resets and flushes of either side in mid-traffic are proved to
  52 global steps in CI and 60 in the long list only (``async_fifo:clear``), and beyond that are
  left to simulation, where the crossing stress test runs them with a synchronizer model that
  resolves a late change at random. In the proofs, synchronizer flops sample exact values, so
  metastability is not modelled.
- Rank writes are free in the budget and grant proofs, so the pick order is not checked, only that
  every pick is safe. Budget refusal is covered only through the budget proof.
- The ring router proofs cover the credit books on both channels, the order and loss of passing
  response words, and a passing word's hold time, for every reachable state. The command path
  (local delivery, forwarding and broadcast) is proved to 12 clocks in CI and 15 in the long list
  only. The command buffer holds 38 words, which cannot fill or wrap within those depths. The
  proof build with an 8-word buffer (``ring_router:path_small``) fills and wraps it within 16 clocks,
  and its tmb_pkg copy has only the command payload limit changed, which the router reads only to
  size its buffer. Command packets longer than 4 words cannot complete there, which matters for
  progress and not for these properties. The
  command path proof has not been closed by induction, which would need invariants that tie every
  buffer word and packet entry to the wrapper's count of due words. For the same reason, progress
  on the command channel is proved only at the head of each copy (``ring_router:stalls``), and no
  bound is proved for a word deeper in the buffer. The 38 command credits cannot run out within the
  cover depths, so the forward head's wait for a credit is shown by the induction alone. A bounded run of the stall proof on a copy with an 8-word buffer
  (the command payload limit set to 2) saw the forward head wait at step 18, and the bounds hold
  there to depth 20.
- The TAP epoch proof takes the injection's and the egress's rules as assumptions: a packet is
  tagged only while the port does not wait (the epoch checker asserts it in simulation), every
  tagged packet has exactly one ring or root response, the egress picks at most one TAP response per
  clock and retires it one clock later, and it judges staleness as the proof's wrapper does. Neither
  the injection nor the egress is in the proof. It keeps at most 4 responses on their way. In the
  design, responses that carry one epoch value all belong to one session, by the wait property, and a
  session has at most 32 on their way, because each holds at least 4 words of the TAP port's 128-word
  egress reservation. So the 6-bit counts cannot wrap there either, but that bound is argued, not
  proved.
- The command path proof leaves the response channel idle and the progress proof the command
  channel, because the two channels share nothing but the clock and reset.
- The progress bound holds only under the fair link it assumes. A downstream node that holds its
  credits longer, or a node response longer than 66 words, lengthens the wait. The bound is finite
  because the arbiter lets a passing packet through between two node responses.
- ``ring_router:tails`` found that the router sent a taken scan packet's tail on in the clock after
  loading it into its local scan register, before the scan unit had accepted it. The router now
  counts a tail as taken at the scan unit's handshake, and the proof passes to 17 clocks in CI. At
  20 clocks each step takes more than twice as long as the one before, so it runs in the long list.

Simulation
----------

Every property of a proof is also a concurrent assertion in the unit's bound checker, except the CRC
form equality, which is about two functions and not about the design, the ECC code properties, and
part of the TAP epoch properties. The ECC properties need the written word beside the decoded one, so
their concurrent form stays in the proof's wrapper, compiled when ``FORMAL`` is not defined.
``formal/tmb_ecc_props_tb.sv`` drives the wrapper with every ordered pair of stored columns (an equal
pair gives a single error only) and four data words for each pair (all zeros, all ones and two random
words), 20,736 words in all. ``make sim-ecc-props`` runs it in the simulator outside CI and fails on a
failed assertion or a missing closing line. The router's scan tail order is asserted in the router
checker.

The TAP epoch properties need the proof's record of each response's session, which simulation does
not keep. The epoch checker asserts the counts against wrapping and against one session's 32
reservations, and the wait in the direction that it needs a response owed to the current epoch and
begins only at a TAP reset. The session checker, bound at the top, asserts both halves of the session
property by count: a TAP response is never written with no TAP packet of its session to answer, and
never dropped with no response of an ended session on its way. A response of the session in progress
dropped while ended ones are on their way is seen at the drop of the last of them, and not at all
when another TAP reset comes first.

The fail FIFO's order is checked by the fail capture checker's own record queue. The checkers keep
their own models where a property needs one:

- tmb_framer_checker parses the accepted words again by the packet rules, in the same way as the
  proof's reference, with the words kept by accept number in a ring of 4096 and up to 36 expected
  packets (a store full of packets without payload, and two more). Every packet that leaves must match
  the oldest expected packet word for word, and its tail must carry the reference's verdict. The
  checker fails if its own ring or queue would overflow.
- tmb_fifo_checker keeps a queue of the accepted words and compares the head and the count.
- tmb_async_fifo_checker gives each pushed word a serial and keeps the start of each write-side
  pointer count. The read side must show the words in serial order from the count it last zeroed
  to.
- tmb_power_sched_checker adds the grant in flight to the weight in use, marks an array served
  until its request drops, and watches a lone waiter as the wait proof does.
- tmb_ring_router_checker keeps a queue of the passing response words, with the clock each one
  arrived, and a queue per copy of the command words due to it by the routing rules. A passing word
  that waited only through fair clocks (credits at least every 2 clocks while downstream holds
  words, node responses of at most 66 words) must leave within 804 clocks. The head of each
  command copy is timed in the same way, on stalls that start more than 8 clocks after the last
  unfair clock.
- tmb_merge_checker follows each part as it leaves the input buffer, merges it into a model entry
  found by its own copy of the keys, and compares the answer's header, bitmaps, flags and count.
