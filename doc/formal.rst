Formal proofs
=============

We prove at small sizes the properties that random simulation reaches least often: that no command
leaves a framer from a packet that failed a check, loss, duplication and order in the queues and the
fail slot, one merged answer per multicast, the ring router's credits, and the power budget under
every order of requests, releases and budget writes. Each proof runs under SymbiYosys on the unit's
RTL, unchanged, inside a small wrapper in ``formal/`` that drives every input freely, holds reset on
the first clock and states the properties as immediate assertions. The bound checkers hold most of
the same properties as concurrent assertions, so simulation checks them too. Those they lack are
listed under Limits.

CI runs ``fifo:fifo``, ``fifo:fail_fifo``, the three ``fail_slot`` tasks, ``framer:check``,
``framer:reach``, ``merge:check``, ``power_sched:grants``, ``ring_router:credits`` and
``ring_router:reach``. The long proofs need more than the CI budget of 6 minutes. They are
``framer:deep``, ``merge:deep``, ``merge:reach``, ``ring_router:full``, ``power_sched:budget``,
``power_sched:wait`` and the three ``async_fifo`` tasks.

``make formal`` runs the CI proofs in parallel (``FORMAL_JOBS``, 4 by default, the number of cores in
CI) and ``make formal-long`` runs the long proofs. Each proof prints one result line with its run
time and fails if it fails, reaches its time limit or ends undecided. The limit is 300 s for the CI
proofs, 1800 s for ``framer:deep``, ``merge:deep`` and ``merge:reach``, and 900 s for the others. A
bounded proof passes only to its stated depth. A single proof runs as ``make formal-<file>.<task>``
(for example ``make formal-fifo.fail_fifo``), with its work folder and log under ``$(BUILD)/formal``.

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
  uses the small build (16 arrays).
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
  each book must stay between zero and the buffer size.
- In the new wrappers a value that the solver picks once (a tracked number or key) is loaded from a
  free input while reset is held. A register that only holds its own value was seen to become a
  free value in every clock once the model was optimized before the proof.
- Wrappers with large RAMs map them to flops before the proof (``memory_map``), which keeps the read
  multiplexers of unused words out of the model.
- ``abc pdr`` gives a full proof (an inductive invariant for every reachable state). ``abc bmc3``
  gives a bounded proof to the stated depth.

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
       carries the reference's verdict. No command leaves from a packet that failed a check.
     - abc bmc3
     - bounded, 10 clocks
   * - ``framer:deep``
     - as above
     - The same properties to a depth at which a command packet can leave whole.
     - abc bmc3
     - bounded, 13 clocks
   * - ``framer:reach``
     - as above
     - The start of a command packet and of a scan packet, and an aborted scan tail, can each
       leave.
     - smtbmc yices, cover
     - cover, 13 clocks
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
     - abc bmc3
     - bounded, 18 clocks
   * - ``merge:reach``
     - as above
     - A two-node answer with one error, and a full table, are reached.
     - smtbmc yices, cover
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
     - abc pdr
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
     - abc pdr
     - full
   * - ``ring_router:reach``
     - as above
     - The response channel runs with every credit spent, and a command word leaves while a
       credit returns upstream.
     - smtbmc yices, cover
     - cover, 16 clocks
   * - ``power_sched:budget``
     - tmb_power_sched
     - The weight in use never exceeds the budget, nor does it with the weight of the grant in
       flight added. The weight in use equals the weights of the arrays that hold or are releasing,
       plus the release being applied.
     - abc pdr
     - full
   * - ``power_sched:grants``
     - tmb_power_sched
     - At most one grant in a clock and none in the clock after a grant. An array is never granted
       again until its request has been low for a clock.
     - abc pdr
     - full
   * - ``power_sched:wait``
     - tmb_power_sched
     - An array that waits alone, with its weight within the budget left, is granted within 24 clocks
       while it keeps its request, no other array starts to wait and the budget is not written.
     - abc bmc3
     - bounded, 40 clocks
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
     - The same properties to a fixed depth.
     - abc bmc3, multiclock
     - bounded, 60 global steps
   * - ``async_fifo:reach``
     - tmb_async_fifo (as above)
     - The tracked word and two later words can be read within the bounded depth, so the bounded
       proof is not vacuous.
     - smtbmc yices, cover
     - cover, 60 global steps

Results
-------

Run times were measured on a shared 8-core machine while many other jobs ran, so they are only a
guide. The CI list took 131 s of wall time with two proofs at a time (``FORMAL_JOBS=2``).
The async FIFO proofs were not rerun on this revision, and their line gives the earlier run.

.. list-table::
   :header-rows: 1

   * - Proof
     - Result
     - Run time
   * - ``fifo:fifo``
     - proved
     - 5 s
   * - ``fifo:fail_fifo``
     - proved
     - 20 s
   * - ``fail_slot:check``
     - proved
     - 98 s
   * - ``fail_slot:bounded``
     - passed to depth 12
     - 43 s
   * - ``fail_slot:reach``
     - both covers reached, at steps 7 and 9
     - 4 s
   * - ``framer:check``
     - passed to depth 10
     - 28 s
   * - ``framer:deep``
     - undecided, stopped with step 11 of 13 unfinished
     - 520 s
   * - ``framer:reach``
     - all three covers reached: scan start at step 8, aborted tail at step 9, command start at
       step 10
     - 19 s
   * - ``merge:check``
     - passed to depth 12
     - 27 s
   * - ``merge:deep``
     - undecided, stopped after step 12 of 18
     - 200 s
   * - ``merge:reach``
     - to depth 12 the full table was reached and the tracked answer was not, and a run to
       depth 18 was stopped at step 14
     - 20 s and about 240 s
   * - ``ring_router:credits``
     - passed to depth 16
     - 7 s
   * - ``ring_router:full``
     - undecided, stopped at its limit of 900 s
     - 900 s
   * - ``ring_router:reach``
     - both covers reached, at steps 6 and 7
     - 2 s
   * - ``power_sched:grants``
     - proved
     - 7 s
   * - ``power_sched:budget``
     - undecided, stopped at 900 s
     - 900 s
   * - ``power_sched:wait``
     - undecided, stopped at 900 s after step 30 of 40 with no counterexample
     - 900 s
   * - ``async_fifo:order``
     - undecided, stopped at 900 s with pdr at frame 67 (earlier run)
     - 900 s
   * - ``async_fifo:bounded``
     - passed to depth 60 global steps, about 30 edges of each clock (earlier run)
     - 312 s
   * - ``async_fifo:reach``
     - cover reached at step 42 (earlier run)
     - 678 s

The depths matter for what each bounded proof can see. A command packet needs 10 clocks from reset
before its first word can leave the framer, so ``framer:check`` at depth 10 checks scan packets and
aborted tails only, and command packets are checked by ``framer:deep``. The first merged answer
cannot leave within 14 clocks, so ``merge:check`` checks only the table bound and that no answer
leaves early. The checks on the answer's contents have not yet been run to a depth at which an answer
can leave, and ``merge:deep`` did not reach its depth in the time we had.

Each queue proof was checked against a planted fault on a copy of the RTL (a tmb_fifo write to the
read slot, a tmb_fail_fifo second record written with the first record's data). Both proofs failed
within two seconds, as they must. The new proofs have not been checked against planted faults.

Known failures
--------------

The power scheduler's signed slot index has been fixed, and we reran both proofs that it broke.
Neither decides within 900 s. The budget proof runs pdr without a counterexample, and the wait proof
found none within 30 steps. We also tried both with the rank comparisons cut to free values (a safe
abstraction, since the budget and the lone waiter do not depend on the pick order), with the same
outcome, so that change is not kept. Both stay in the long list as failures until they decide.

The framer and merge proofs did not finish at depths 12 and 14 within 600 s on the loaded machine,
which is why the CI depths are 10 and 12. Their deeper runs, ``framer:deep`` and ``merge:deep``, are
undecided, and so is the full router proof, so all three count as failures of ``make formal-long``
until they decide. A run of ``framer:deep`` with smtbmc and yices to depth 12 did not finish step 11
within 10 minutes either, so the engine is not changed.

Limits
------

- Each wrapper states its environment as assumptions. The fail FIFO assumes its caller never removes
  more records than it holds and never writes past the room left after the removal, because the fail
  slot reserves that room. The wait proof assumes that no other array starts to wait and that the
  budget is not written while the array waits.
- The framer proof runs the parallel port of the small build, with port reset, reset, the idle
  settings, the egress grant and both output readies free. The TAP port is not proved. Yosys's
  read_slang takes no ``$onehot``, so the proof copy of tmb_framer_check has it rewritten as
  ``$countones(...) == 1``, which is the same function. The wrapper keeps 32 input words and 4
  expected packets and assumes neither is exceeded, which cannot happen within the proof depths.
- The merge proof leaves packets with other keys free, so parts of other multicasts may be out of
  order or repeated. Progress (the answer leaves within a bound) is not proved.
- The fail slot proof has diagnosis mode on and stop on fail off, no breakpoints, and a clear only
  with no read in flight. Only the dropped counter is checked of the counters. An out-of-range
  select in the record word mux is replaced by free values, which can only add behaviour. The other
  half of the rule, that the sequencer issues a read in diagnosis mode only against a free slot, is
  checked in simulation by the march sequencer and fail capture checkers.
- The async FIFO proof holds both sides in reset until each has seen a clock, then never resets or
  flushes either side. Clearing from one side in mid-traffic is left to simulation. Synchronizer
  flops sample exact values, so metastability is not modelled. No inductive strengthening of its
  full proof has been tried yet.
- Rank writes are free in the budget and grant proofs, so the pick order is not checked, only that
  every pick is safe. Budget refusal is covered only through the budget proof.
- The ring router proof keeps credit books only. Flit order and loss through the router and
  progress within a bound are not proved, nor are the egress reservations. The command buffer holds
  38 words, which cannot fill within 16 clocks, so on the command channel the bounded proof shows
  only the early credit use and the full proof is needed for the rest.
- The bound checkers do not yet hold these properties: the weight in use with the grant in flight,
  no second grant before the request drops, and the bounded wait (tmb_power_sched), the data order
  of tmb_fifo and tmb_async_fifo, and the framer proof's word-for-word match with a reference parse
  (the framer checker counts accepted command packets against those that leave instead). The fail
  FIFO's order is checked in simulation by the fail capture checker's own record queue.
