Formal proofs
=============

We prove at small sizes the properties that random simulation reaches least often: the power budget
under every order of requests, releases and budget writes, and loss, duplication and order in the
queues. Each proof runs under SymbiYosys on the unit's RTL, unchanged, inside a small wrapper in
``formal/`` that drives every input freely, holds reset on the first clock and states the properties
as immediate assertions. The bound checkers hold most of the same properties as concurrent assertions,
so simulation checks them too. Those they lack are listed under Limits.

``make formal`` runs every proof in turn, each with a limit of 900 s, and fails if any proof fails,
reaches its limit or ends undecided. A bounded proof passes only to its stated depth. A single proof
runs as ``make formal-<file>.<task>`` (for example ``make formal-fifo.fail_fifo``), with its work
folder under ``$(BUILD)/formal``.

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

Run times were measured on a shared two-core machine while other jobs ran, so they are only a guide.

.. list-table::
   :header-rows: 1

   * - Proof
     - Result
     - Run time
   * - ``power_sched:budget``
     - failed, counterexample at step 6
     - 3 s
   * - ``power_sched:grants``
     - proved
     - 4 s
   * - ``power_sched:wait``
     - failed, counterexample at step 27 (bound 24 clocks, depth 40)
     - 27 s
   * - ``fifo:fifo``
     - proved
     - 3 s
   * - ``fifo:fail_fifo``
     - proved
     - 8 s to 13 s
   * - ``async_fifo:order``
     - undecided, stopped at 900 s with pdr at frame 67
     - 900 s
   * - ``async_fifo:bounded``
     - passed to depth 60 (global steps, about 30 edges of each clock)
     - 312 s
   * - ``async_fifo:reach``
     - cover reached at step 42: the tracked word and the two after it are read
     - 678 s

Each queue proof was checked against a planted fault on a copy of the RTL (a tmb_fifo write to the
read slot, a tmb_fail_fifo second record written with the first record's data). Both proofs failed
within two seconds, as they must.

Known failures
--------------

Both power scheduler failures have one cause. The scheduler looks up ``slot_fits`` and
``slot_requested`` with the index ``SLOT_BITS'(a)``, where ``a`` is an ``int`` loop variable. A size
cast keeps the signedness of its operand, so for arrays in slots 2 and 3 the index is negative (-2 and
-1) and out of range. The proof tool follows the language rules and reads an unknown value there.
Verilator treats the index as unsigned, so simulation does not show it.

- Budget. After reset a budget of 72 is written while an array in slot 2 (weight 74) requests. The
  write is accepted because the slot 2 request is not seen, and the array is then granted although
  its slot does not fit, so the weight in use reaches 74 against a budget of 72.
- Wait. After reset only array 2 (slot 2, weight 74) requests, against the reset budget of 512. It is
  never granted, because its ``slot_fits`` bit is out of range.

We reran both proofs on a copy of an earlier revision of the scheduler, which had the same index,
with the index cast through ``unsigned'(a)``. Neither run finished in the time we had, but the wait
proof found no counterexample in 37 steps and the budget proof none in 15 pdr frames, against 27 and
6 steps on the unchanged RTL.

Limits
------

- Each wrapper states its environment as assumptions. The fail FIFO assumes its caller never removes
  more records than it holds and never writes past the room left after the removal, because the fail
  slot reserves that room. The wait proof assumes that no other array starts to wait and that the
  budget is not written while the array waits.
- The async FIFO proof holds both sides in reset until each has seen a clock, then never resets or
  flushes either side. Clearing from one side in mid-traffic is left to simulation. Synchronizer
  flops sample exact values, so metastability is not modelled.
- Rank writes are free in the budget and grant proofs, so the pick order is not checked, only that
  every pick is safe. Budget refusal is covered only through the budget proof.
- The ring router's credit counters and the egress reservations are not proved yet.
- The bound checkers do not yet hold these properties: the weight in use with the grant in flight,
  no second grant before the request drops, and the bounded wait (tmb_power_sched), and the data
  order of tmb_fifo and tmb_async_fifo. The fail FIFO's order is checked in simulation by the fail
  capture checker's own record queue.
- The async FIFO's full proof did not finish within its limit, so only the bounded result stands.
