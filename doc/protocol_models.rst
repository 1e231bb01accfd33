Protocol models
===============

Two small Murphi models check the parts of Tetrad-MBIST whose ordering rules
carry the design. ``model/ring.m`` covers the packet ring with its two
channels, the merge unit, the egress reservations and the root fences.
``model/pipeline.m`` covers the array pipeline from issue to the fail FIFO,
with stop, drain, resume and READ_FAIL. Both run at the smallest sizes at
which requests collide. A message that a state does not expect is an error in
both, and both check that the block can always finish its work.

We wrote them before the RTL of the router, the merge unit and the stop and
resume logic, so the rules they forced could go into the specification first.
Each counterexample found on the way became a directed test case. Two of them
have no top-level test yet, as the table of directed tests shows.

Running the models
------------------

``make model`` first installs Rumur from the distribution's package
(``rumur``) when it is missing, in the same way as CI installs its own
packages. It then translates each model with Rumur (one thread, a state with
no enabled rule is a deadlock), compiles the verifier with ``cc -O2 -mcx16``
and runs it with a limit of 300 s. The generated C, the verifiers and their
logs go to ``build/protocol``. The models run outside CI. A run passes only when the verifier
exits with 0 and prints ``No error found``. Every cover point in a model must
be reached, because Rumur reports a cover point that is never hit as an error.

Constants select the rejected rules (``SCAN_TAIL_RETURN``, ``CAPTURE_TAG``
and ``PARK_REFENCE`` in the ring model, ``RETRY_KEEPS_ACK`` in the pipeline
model).
The shipped value is the adopted rule. The same make run builds a copy of the
model with each constant flipped and passes only if that copy reports its
counterexample, so the check that catches the rejected rule is shown to work
on every run.

Results of ``make model`` on the current model files, with Rumur 2025.02.02
and single-threaded verifiers:

.. list-table::
   :header-rows: 1

   * - run
     - states
     - rules fired
     - time
     - result
   * - ring
     - 4,477,587
     - 27,413,040
     - 167 s
     - no error, all 17 cover points hit
   * - pipeline
     - 902,427
     - 4,285,015
     - 48 s
     - no error, all 8 cover points hit
   * - ring, ``SCAN_TAIL_RETURN`` false
     - 9,115
     - 34,210
     - under 1 s
     - capture strobe precedes a scan load (expected)
   * - ring, ``CAPTURE_TAG`` false
     - 87,404
     - 344,140
     - 2 s
     - scan load shifted before the capture ahead of it (expected)
   * - ring, ``PARK_REFENCE`` false
     - 103,005
     - 483,725
     - 3 s
     - root command runs before an injected ring command is answered (expected)
   * - pipeline, ``RETRY_KEEPS_ACK`` false
     - 14,223
     - 62,069
     - under 1 s
     - fail record lost, duplicated or out of order (expected)

The whole target took 248 s, translation and compilation included, on a
shared 8-core machine with other jobs running. The state and rule counts are
the same as in earlier runs, which took 245 s for the ring check while the
run shared two cores with a top-level test list, and up to 279 s on a loaded
machine. So the ring check keeps little margin under its 300 s limit when
the machine is busy.

In the latest run, on a machine without Rumur, the target installed the
package first and then gave the same state and rule counts for every run of
the table. The ring check took 250 s and the pipeline check 60 s, beside a
layout run and the long proofs (a load of about 7 on 8 cores), and the whole
target took 366 s with the install.

Ring model
----------

The ring has a root, three nodes and the merge unit at the return. Each link
has a command channel and a response channel with their own credits. The root
injects commands into node 0, nodes forward commands towards node 2, and every
node's response channel feeds the next node or, after node 2, the merge unit.
Command and response packets are single flits. A scan data packet is a head
flit, which carries the nodes' slices, and a tail flit with the verdict.

Each port runs a fixed script, and the interleavings do the rest:

.. list-table::
   :header-rows: 1

   * - port
     - sequence
     - packet
   * - TAP
     - 0
     - multicast to nodes 0 and 2
   * - TAP
     - 1
     - unicast to node 2
   * - TAP
     - 2
     - root command (fuse program)
   * - parallel
     - 0
     - scan setup, multicast to nodes 0 and 1 (a scan-class node command)
   * - parallel
     - 1
     - scan data packet, ending in pass or aborted (free choice)
   * - parallel
     - 2
     - SCAN_CAPTURE (root command)
   * - parallel
     - 3
     - scan data packet of the next pattern, ending in pass or aborted
   * - parallel
     - 4
     - SCAN_CAPTURE, parked at the injection while the root holds the first
   * - parallel
     - 5
     - scan data packet of the third pattern, ending in pass or aborted

The model contains:

- A framer per port. It accepts a header only with egress room reserved for
  the largest response, holds a command whole until the injection arbiter
  takes it, and streams a scan packet as head and tail.
- The injection arbiter. It takes any packet that can go from either framer,
  which covers every round-robin order. A multicast waits while the merge
  table is full, its merge entry is written before the flit leaves, root
  commands go to the root controller, and a scan packet holds the arbiter
  from its head to its tail. A scan head may be injected while the root holds
  SCAN_CAPTURE, and carries the number of captures taken from the framers
  ahead of it. The injection parks one SCAN_CAPTURE while the root holds
  another, and also while the root is idle and ring commands wait for their
  answers, in which case it never goes to the root directly. The root takes the
  parked one when it is free. While a TAP ring command waits for the fence,
  the parallel port's SCAN_CAPTURE is not taken.
- Routers. The local copy and the forwarded copy of a flit proceed
  independently, and the flit leaves the buffer when both are done. Local
  delivery of a scan head waits while the node controller holds a scan-class
  command. With ``SCAN_TAIL_RETURN`` set, node 2 sends every scan tail back
  to the root.
- Node controllers with a one-command queue, executed in order. A response
  goes onto the response channel when the controller holds a credit.
- Scan units with two staging slots. A head that finds both slots taken waits
  in the router. A slice shifts only after its tail says pass and its node has
  seen as many strobes as the head's capture count, and an aborted tail drops
  it. The scan-idle flag is set when no slot holds a slice that is due.
- The merge unit, with a one-entry table keyed by port and sequence number.
  It sends one response with the responder bitmap, the error bitmap and the
  sum of the parts' counts. Node 1 answers with its error bit set, and node n
  with count n + 1, so a wrong merge changes the result.
- Egress buffers of one response for the TAP and two for the parallel port.
  The parallel reader takes every response at once. The TAP reader is chosen
  at the start to be either free or stalled until the parallel port has
  finished all of its work.
- The root controller. A root command waits until every injected ring
  command has been answered, with ring injection blocked except for scan data
  behind SCAN_CAPTURE. SCAN_CAPTURE notes how many scan packets were injected
  before it, waits for that many tails to come back (with the rule), then for
  every scan-idle flag, and strobes every node at once.

.. list-table:: Ring model sizes
   :header-rows: 1

   * - item
     - size
   * - nodes
     - 3
   * - command input buffer per router
     - 2 flits
   * - response input buffer per router and at the merge unit
     - 1 flit
   * - node controller queue
     - 1 command
   * - scan staging slots per node
     - 2
   * - merge table
     - 1 entry
   * - egress buffer, TAP and parallel port
     - 1 and 3 responses

The model checks the following:

- The only state with no enabled rule is the end state, in which every
  expected response has been queued and read, every scan slice has shifted or
  been dropped, and every buffer and the merge table are empty. Because the
  stalled TAP reader only resumes after the parallel port has finished, a
  stopped reader that blocks the other port shows up as a deadlock.
- Every response is queued exactly once, into a reserved slot, and comes from
  the right unit (node, merge unit, root or framer).
- A merged response has exactly the mask as responders, the right error
  bitmap and the sum of its parts.
- Every node executes commands in injection order, and its responses reach
  the merge unit in that order.
- A root command runs only when every injected ring command has its response
  queued. This is checked against the responses themselves, not against the
  counter that the root controller uses.
- A slice of a failed scan packet never shifts, a slice shifts once and in
  order, a tail always finds its own slice staging, and scan data is staged
  only after the scan setup sent ahead of it has run.
- At the capture strobe, every passing scan packet injected before the
  capture has shifted at every node.
- No slice of a scan packet injected after a capture shifts at a node before
  that node has seen the capture's strobe, and a staged slice never waits for
  more than the next strobe, so a count modulo 4 in the hardware tells the
  patterns apart.
- Credits and egress slots are conserved. No ring command is injected while a
  root command runs, and no scan data while a root command other than
  SCAN_CAPTURE runs.

Cover points: a multicast held while the merge table is full, a framer
waiting for egress room, the parallel port finishing while the TAP reader is
stalled, a root command waiting on its fence, capture waiting for a scan tail,
a scan packet injected while the capture waits for a tail, a slice of the
next pattern staged behind a slice that waits to shift, a scan head held with
both slots taken while a capture waits, a scan head held behind a scan command, a forwarded copy leaving before the
local one, an aborted slice dropped while the slice ahead of it waits to
shift, another response reaching the merge unit between the parts of a
multicast, a scan load staged two captures ahead of its node, a capture
parked while the root holds another, a capture parked while ring commands wait
for their answers, scan data injected while a TAP command waits for a
capture, and a parallel SCAN_CAPTURE waiting while a TAP command waits.

The ring model leaves out the following:

- Port resets and epochs. The merge key has no epoch, and stale responses are
  never dropped at the egress.
- Multi-flit commands and responses. The buffer size rule (one longest
  command plus the credit loop) is not checked, and neither is a cut-through
  response passing a node that injects its own.
- All latencies. Credits return at once, hops take no time, the root sees the
  scan-idle flags at once, and the strobe reaches every node at once. The
  margin that keeps a capture count at most one ahead of a node's, from the
  strobe's arrival to the next capture's first packet, is therefore not
  checked, and the capture count is exact rather than modulo 4.
- A fourth pattern. The injection parks one SCAN_CAPTURE while the root holds
  another, so a staged slice waits for at most the next two strobes, and a
  load three patterns ahead is not reached.
- The framer's CRC, length and sequence checks and their error responses,
  except the response to an aborted scan packet.
- Read-type commands, scan unload and the power sideband.
- Aborted scan packets other than the second. Only the second scan packet
  may end in an aborted tail, which keeps the ring check within its time
  limit. With every packet free to abort, the check passed with 6,541,830
  states in 353 s, on two cores shared with a Verilator build.
- Fairness. The arbiter and routers choose freely, so starvation is not
  checked, only deadlock. The rule that holds the parallel port's
  SCAN_CAPTURE while a TAP command waits is in the model, but the bound it
  gives on the TAP command's wait is not checked.
- Two live merge entries. With one entry and the TAP's one-response egress
  buffer, the two multicasts are never outstanding together, so parts of
  different multicasts never interleave. Parts of a multicast do interleave
  with the responses of other commands (a cover point).

Pipeline model
--------------

The pipeline model runs two single-port arrays in the raw view and diagnosis
mode, one clock per rule firing. Array 0 has read latency 1 and array 1 read
latency 2. The compare takes two stages after the read data (XOR, then mask
and reduce), so a read leaves the pipeline L + 2 clocks after it issues. Each
array has three main rows and two spare rows of two bits. Spare row j takes
every operation of main row j in the same clock, so a read of row 0 or 1
gives a main and a spare syndrome.

Both arrays run one program:

.. list-table::
   :header-rows: 1

   * - element
     - address order
     - operations
   * - 0
     - up
     - w0
   * - 1
     - up
     - r0, w1, r1
   * - 2
     - down
     - r1, w0
   * - 3
     - retention pause of 3 clocks
     -
   * - 4
     - up
     - r0

.. list-table:: Fault pattern
   :header-rows: 1

   * - array
     - cell
     - fault
   * - 0
     - main row 0, bit 0
     - stuck-at-0
   * - 0
     - main row 1, bit 0
     - stuck-at-1
   * - 0
     - spare row 0, bit 1
     - stuck-at-0
   * - 1
     - main row 2, bit 0
     - stuck-at-0
   * - 1
     - main row 2, bit 1
     - stuck-at-1
   * - 1
     - spare row 1, bit 0
     - stuck-at-1

The reference is the uninterrupted run of this program on these faults,
computed apart from the model and typed in as a table. Records are in issue
order, main before spare within one read.

.. list-table:: Reference fail stream
   :header-rows: 1

   * - record
     - array 0 (element, operation, row, syndrome)
     - array 1 (element, operation, row, syndrome)
   * - 1
     - 1, r1, main 0, 01
     - 1, r0, spare 1, 01
   * - 2
     - 1, r1, spare 0, 10
     - 1, r0, main 2, 10
   * - 3
     - 1, r0, main 1, 01
     - 1, r1, main 2, 01
   * - 4
     - 2, r1, main 0, 01
     - 2, r1, main 2, 01
   * - 5
     - 2, r1, spare 0, 10
     - 4, r0, spare 1, 01
   * - 6
     - 4, r0, main 1, 01
     - 4, r0, main 2, 10
   * - counts
     - 6 failing compares, 6 failing rows, 2 failing columns
     - 6 failing compares, 5 failing rows, 2 failing columns

Each clock runs in this order:

#. The host command of the clock, if any, acts on the registered state: STOP,
   RESUME, READ_FAIL or the resend of a READ_FAIL that got no answer. A
   READ_FAIL is delivered, lost before the node, or answered with a lost
   response. There is at most one loss per run.
#. The read at the last stage is compared. Each failing syndrome becomes a
   record in a slot reserved at issue, the unused slots are released, the
   counters are updated, and stop-on-fail and the data breakpoint raise stop
   requests.
#. The pipeline shifts, and the sequencer issues one operation or counts one
   pause clock. A read needs two free slots on rows 0 and 1 and one on row 2,
   counted at the start of the clock, or it stalls. The address breakpoint is
   checked on the operation that issues.
#. Stop requests and RESUME are registered and act from the next clock. A
   stop requested after a pause has started is held until the pause ends.

The fail FIFO holds two records per array and READ_FAIL returns up to two.
The address breakpoint is on array 0, row 2, for every operation. The data
breakpoint is on array 1, row 2, read data 10 under mask 11. Stop-on-fail is
on for both arrays or off for both, chosen at the start. READ_FAIL removes the
acknowledged records, then returns records from the head without removing
them. The framer's sequence check is reduced to one flag saying whether the
lost packet ran, so a resend either runs or is answered as a duplicate.

The model checks the following:

- Every record the host takes is the next record of the reference, across any
  stops, resumes, lost commands and lost responses. At the end the host has
  all six records of each array, the FIFOs are empty and the three counters
  equal the reference counts.
- No read issues without its slots. A record written without a reserved
  slot or into a full FIFO is an error, and an invariant requires the
  reserved count to equal the slots held by the reads in flight.
- No stop point falls inside a pause.
- The run can always finish. Rumur proves, as a liveness property, that from
  every state the model can reach a clock that issues, compares, reads or
  removes something, or the end of the run. Each of those events advances a
  bounded count that never falls, so this is the same as the run always being
  able to complete, and it converges much faster.

Cover points: a read waiting for FIFO slots, a stop held to the end of a
pause, a stop point past the last operation (the stop-on-fail and breakpoint
hit on the last read of the last element), a main and a spare record from
one read, a stopped array still draining, a resend of a READ_FAIL that ran, a
resend of one that never arrived, and the compare of one element while the
next one issues.

The pipeline model leaves out the following:

- Retention physics. A stop adds no age to a cell, so the model checks that
  the stop-during-pause rule is kept but cannot show why it is needed. The
  caveat that stops must be shorter than the retention time is assumed.
- 1R1W arrays and read-during-write, the repaired view, production mode with
  its counted drops, and breakpoints given as vector register and element.
- STOP and RESUME masks naming several arrays in one command.
- Two ports reading one array, and port resets.
- Throughput. With two slots the model stalls far more than the design's
  eight, and it does not check that a fault-free run keeps full rate.
- Counter saturation, which the sizes never reach.

Findings
--------

Capture after posted scan data
  With ``SCAN_TAIL_RETURN`` false, the capture fence only waits for
  commands that have responses, and scan data is posted. The model finds a
  capture strobe in 19 steps while a passing scan packet is still in node 0's
  input buffer. The parallel port sends the scan setup to nodes 0 and 1, then
  scan packet 1 with a pass tail, then SCAN_CAPTURE. No scan unit has seen
  packet 1, so every scan-idle flag is set, the fence clears as soon as the
  setup's merged response is queued, and the strobe fires. An earlier version
  of the model found the same race in 26 steps with an aborted packet ahead of
  the passing one. In the hardware the race shows first at the far node,
  because the capture packet reaches the root in a few clocks while scan data
  needs two clocks a hop. With the tail return rule the model finds no error.

Staging by a level from the root
  A node cannot tell from its own view when a packet was injected. With
  ``CAPTURE_TAG`` false, a node stages every scan head that reaches it while
  the root holds SCAN_CAPTURE for the next pattern, as a hold level on the
  sideband would. The model finds a 28-step trace. Scan packet 1 passes node 0
  and is staged there before the capture, the root takes SCAN_CAPTURE, and
  packet 1 then reaches nodes 1 and 2, which stage it as the next pattern's
  and keep their idle flags set. Its tail comes back, the fence clears, and
  the strobe fires before nodes 1 and 2 have shifted packet 1. The adopted
  rule has the injection tag each scan packet with the number of captures
  taken before it, so the boundary travels with the data. Since a capture
  also parks behind unanswered ring commands, the model finds a shorter
  trace first (26 steps). The parallel port sends the scan setup, scan packet
  1 and SCAN_CAPTURE, which is parked while the setup is on the ring, so the
  root holds no capture and no level is raised. Scan packet 2 then reaches
  node 0, which shifts it right after packet 1, before the capture's strobe.

READ_FAIL after a lost command
  "A host that lost a response reads again with zero" is safe only when the
  read ran. A packet lost whole (its sync word destroyed, so no framer ever
  sees it) gets no response at all, and the host cannot tell that from a lost
  response. With ``RETRY_KEEPS_ACK`` false the model finds a 15-clock trace.
  READ_FAIL of array 0 with acknowledge 0 returns the two records of element
  1, r1, row 0 (main 01, spare 10). The next READ_FAIL, acknowledging 2, is
  lost before the node. The host reads again with 0 and gets the same two
  records a second time. Resending the same packet with the same sequence
  number and acknowledge count fixes it, because the sequence check then
  either runs it (it was lost) or answers it as a duplicate (it ran).

READ_FAIL across a port reset (not model-checked)
  A port reset restarts the port's sequence numbers, so the duplicate answer
  is not available for a READ_FAIL that was in flight at the reset. If the
  host had received read k and sent read k + 1 with acknowledge n just
  before the reset, it cannot know whether read k + 1 ran. Resending n can
  drop n records that were never delivered, and sending 0 can deliver n
  records twice. A READ_FAIL that carried the running total of records
  received from the array (modulo 256), with the node removing the
  difference from its own running total, would be safe against lost
  commands, lost responses and port resets alike. The specification keeps
  the count of the previous read instead. After a port reset the host reads
  with acknowledge zero and drops the records it already holds, which it can
  tell apart because no two records of one run have the same element,
  operation, row and spare flag.

Slot budget in the raw view (not model-checked)
  A raw-view read of row 0 or 1 takes two slots, so eight slots keep a
  fault-free run at full rate only while no window of the reservation loop
  holds more than eight slots of reads. A read-only element such as the last
  one of March C- needs 2 + 2 + (W - 2) slots over a loop of W clocks, which
  fits only for W of 6 or less. A loop limit of 8 clocks is therefore not
  enough in the raw view. The specification bounds the loop at 4 + L
  clocks, so 6 at most. An element that reads row 0 or 1 several times per
  address (r0, r0, r0 needs 10 slots over 5 clocks) stalls unless the loop
  is 4 clocks or shorter.

Parked capture with its earlier fence
  Before a capture could be parked with the root idle, a parked capture had
  always met a clear fence, since no ring command is injected while the root
  holds a capture. A capture now also parks behind ring commands that wait
  for their answers, so that the scan data behind it is not held. With
  ``PARK_REFENCE`` false, the park hands its capture straight to the root's
  tail wait, and the model finds a 29-step trace. The parallel port sends the
  scan setup to nodes 0 and 1, a scan packet with a pass tail and
  SCAN_CAPTURE. The capture is parked while the setup is on the ring, goes to
  the root, sees the packet's tail come back and every slice shift, and
  strobes before the setup's merged response is queued. The adopted rule has
  the capture wait for the fence again when it leaves the park.
  ``scan_capture_posted_busy`` runs this case with the setup held behind
  redundancy analyses.

Rules for the specification
---------------------------

Writing the models forced the following decisions. Each is phrased as a rule
the specification must state.

Ring, ingress and egress:

#. The injection arbiter serves any framer whose packet can go. A multicast
   waiting for a merge entry never blocks the other port.
#. A scan data packet holds the injection arbiter from its head flit to its
   tail flit. A root command is taken only between packets.
#. The merge entry (port, epoch, sequence number, expected node mask) is
   written before the first flit of its multicast leaves the root.
#. The merge unit never waits. Every response it takes either updates an
   entry or is queued in its port's egress buffer in a reserved slot. A part
   from a node outside the expected mask, a second part from one node and a
   part without an entry cannot occur and are checked by assertions.
#. From the clock the root controller takes a root command until its
   response is queued, no ring command is injected, and no scan data packet
   either unless the root command is SCAN_CAPTURE. The command runs once
   every ring command injected before it has its response (the merged
   response for a multicast) queued in the egress. The count of outstanding
   ring commands rises at injection, once per multicast, and falls when that
   response is queued.
#. A router delivers a command locally when its node is in the mask and
   forwards it while any later node is in the mask, so no packet travels past
   its last addressed node. Scan data goes to every node.
#. A multicast flit leaves a router buffer when both its local and its
   forwarded copy are done, in either order.
#. A router holds local delivery of a scan head while its node controller
   holds a scan-class command, queued or executing. A scan tail is never held
   and always finds its own slice staging.
#. A node that takes a scan data packet forwards its tail flit only after
   delivering the tail locally. In the model this holds because a flit
   leaves a router buffer only when both of its copies are done, and in the
   hardware, whose copies run apart by up to a buffer, the router holds the
   tail.
#. The last node forwards the tail flit of every scan data packet, whatever
   its verdict, back to the root on the command channel without the payload.
   The root accepts a returned tail on every clock, without credits, and
   counts it.
#. SCAN_CAPTURE, after its fence, notes the number of scan data packets
   injected before it, waits until that many scan tails have returned, then
   until every node's scan-idle flag is set, and only then sends the strobe.
   Tails return in injection order, so the first ones to return are those of
   the packets ahead of it.
#. Every scan data packet carries the number of SCAN_CAPTURE commands the
   root has taken before its injection. A node stages the slice of a packet
   whose count is ahead of the strobes it has seen, and shifts it only after
   the next strobe and its capture pulses. The count is never more than one
   ahead of any node's, so it can be kept modulo 4.
#. A node clears its scan-idle flag on the clock its slice of a due scan
   head enters staging, and sets it only when no due slice is staged or
   shifting. Slices of the next pattern never clear it. The sideband delay
   from a node to the root must be shorter than a tail's trip from that node
   back to the root.
#. A scan head that finds both staging slots taken waits in the router, and
   the ring stalls behind it on credits. No staged slice is overwritten.
#. Every packet, root commands and posted scan data included, reserves egress
   room for its largest response before its header is accepted. A framer
   without room stalls only its own port.
#. A scan data packet's reservation is released when its pass tail is
   injected. An aborted or failed tail uses it for the error response, which
   the framer sends straight to the egress.
#. A node controller executes its queue in arrival order and puts each
   response on the response channel when it holds a credit. Responses of one
   node are never reordered on the ring.
#. A port never has 256 commands outstanding, so a merge key is never reused
   while its entry is live. This holds while a port's egress buffer holds
   fewer than 256 largest responses.

Array pipeline, stop and READ_FAIL:

#. Stops and resumes act per array. Stop-on-fail and a breakpoint stop only
   their own array, and STOP and RESUME name arrays through the array mask.
#. Stop requests are registered. Issue stops on the clock after the request,
   and the stop point is the first operation not issued. The specification
   gives, per read latency, how many operations issue after a failing read
   before issue stops (L + 2 with the model's timing).
#. An address breakpoint lets the operation that hit it issue, so a resume
   does not hit it again at once. Stop-on-fail and data breakpoints are
   decided at the compare.
#. An operation stalled for FIFO slots has not issued. It reserves nothing
   and cannot hit a breakpoint.
#. A stop requested by any cause after a retention pause has started takes
   effect when the pause ends, before the next element's first operation. A
   stop requested before the pause's first clock stops in front of it, and
   the pause then runs whole after the resume.
#. When the stop point is past the last operation, the array ends as done,
   still reports the stop cause, and refuses RESUME.
#. RESUME is accepted only for a stopped array with no read in flight, and it
   takes effect on the next clock. Otherwise it gets an error status and has
   no effect.
#. A raw-view read of row 0 or 1 reserves two FIFO slots and any other read
   one, at issue, against the room at the start of the clock. A slot freed by
   a compare or a READ_FAIL in the same clock is not seen by that clock's
   issue.
#. The compare turns one reserved slot into a record for each failing
   syndrome, the main record before the spare record, and releases the rest.
#. The reservation loop, from issue to the first clock on which issue sees
   the released slot, is at most 6 clocks, so a read-only element runs at
   full rate in the raw view with 8 slots. The cycle budget allows for the
   stalls of elements that read row 0 or 1 more than once per address.
#. The table that counts a failing row once per element belongs to the
   element of the compare. It is cleared when the first compare of a new
   element arrives, not when the element starts to issue.
#. Failing reads count failing compares, so a raw-view read whose main and
   spare row both fail counts two. Failing rows count each main or spare row
   once per element. Failing columns count the bits of the sticky OR of all
   syndromes. Stops and resumes never clear them.
#. READ_FAIL acts on the FIFO as registered at the start of its clock. It
   removes the acknowledged records, then returns records from the head
   without removing them. An acknowledge count larger than the records
   returned by the previous executed READ_FAIL of that array, or than the
   records present, gets an error status and removes nothing. The node keeps
   that count per array.
#. A host that gets no answer to a READ_FAIL resends the same packet, with
   the same sequence number and acknowledge count. A duplicate answer means
   the earlier read ran and its records are still at the head, so the next
   READ_FAIL (with a new sequence number) acknowledges zero.
#. After a port reset the host reads with acknowledge zero and drops the
   records it already holds. No two records of one run have the same element,
   operation, row and spare flag.
#. Whether a record written on the clock of a READ_FAIL is returned by it is
   free, and the reference model must not predict it.

Directed tests
--------------

Each counterexample found while writing and checking the models, from the
rejected rules and from the altered copies listed under `Checks shown to
fail`_, is a directed test case below. The loads around a capture come from
the ``CAPTURE_TAG`` counterexample and from the cover point of a head held
with both slots taken while a capture waits. The last column names the
top-level test that carries each case, or says that none does.

.. list-table::
   :header-rows: 1
   :widths: 15 31 32 22

   * - case
     - stimulus
     - expected
     - test
   * - capture after posted scan data
     - On the parallel port, back to back: scan setup to nodes 0 and 1, a
       scan data packet cut off by the idle limit after its first vector, a
       complete scan data packet for every node, SCAN_CAPTURE. Keep node 1's
       controller busy so the setup is still queued when the first packet
       arrives.
     - The cut-off packet shifts nowhere and gets its error response. Every
       node, the last one included, shifts every vector of the second packet
       before its capture pulse, and all capture pulses fall on one clock.
     - ``scan_cut_then_good`` sends this sequence with no node held busy.
       ``scan_capture_posted_busy`` sends it behind redundancy analyses on
       every node, and ``scan_capture_busy_nodes`` captures while the node
       controllers are busy.
   * - capture right after one load
     - A single complete scan data packet followed at once by SCAN_CAPTURE,
       in the large build.
     - Node 15 shifts the whole packet before its capture pulse.
     - ``scan_capture_after_load``
   * - loads on both sides of a capture
     - In the large build, back to back on the parallel port: a complete scan
       data packet for every node, SCAN_CAPTURE, and a second complete packet
       for every node.
     - Every node, node 15 included, shifts the whole first packet before its
       capture pulses and the whole second packet after them.
     - ``scan_overlap``
   * - next pattern behind a waiting capture
     - A load of several full-length packets, SCAN_CAPTURE, and at once three
       packets of the next pattern, with no gaps on the parallel port.
     - The parallel port keeps taking the next pattern's words until both
       halves of a node are taken, then stalls until the current pattern's
       last packet has shifted out. Every vector of the next pattern shifts
       after the capture pulses, in order, none lost or repeated, and the
       following unload matches the reference model.
     - ``scan_overlap``
   * - parked capture behind an unanswered setup
     - On the parallel port, back to back: scan setup to nodes 0 and 1, a
       scan data packet with a pass tail, SCAN_CAPTURE, with the setup still
       on the ring when the capture reaches the injection.
     - The capture's strobe comes only after the setup's merged response is
       queued.
     - ``scan_capture_posted_busy``, whose setup must answer at least 82
       clocks after the packet ahead of the capture entered the port. A
       strobe ahead of the setup shows as the old pulse count or unload
       window at nodes 0 and 1. The clock of the setup's merged response
       against the strobe is not checked.
   * - READ_FAIL command lost
     - Array 0 with two records in its FIFO. READ_FAIL (acknowledge 0), then
       READ_FAIL (acknowledge 2) with its sync word corrupted by the harness,
       then the host resends that packet with the same sequence number.
     - The resend runs, removes the two records and returns the next ones.
       The assembled stream equals the uninterrupted run.
     - ``read_fail_resend``, also with a damaged CRC
   * - READ_FAIL response lost
     - As above, but the harness drops the response of the second READ_FAIL
       and the host resends the same packet.
     - The resend is answered as a duplicate with no records. The next
       READ_FAIL (acknowledge 0) returns the records of the lost response.
       The stream equals the uninterrupted run.
     - ``read_fail_resend``
   * - aborted packet behind a passing one
     - Two scan data packets back to back, the first complete, the second
       cut off after its first vector while the first still waits to shift.
     - Every node shifts the first packet whole and drops its slice of the
       second unshifted. One error response for the second packet.
     - ``scan_cut_then_good``
   * - stopped TAP reader
     - Stop TCK with TAP responses pending, then run multicasts, scan loads
       and a capture on the parallel port.
     - Every parallel-port command is answered. The TAP responses come out
       once TCK restarts.
     - ``tap_stopped_reader``, with multicasts and a test run but no scan
       loads
   * - multicasts with a full merge table
     - Multicasts with different masks from both ports, more than the table
       holds, while one node is kept busy.
     - Each multicast gets exactly one merged response with the right
       responder bitmap, error bitmap and count sum.
     - ``merge_table_full``
   * - scan data behind a scan command
     - A scan setup and a scan data packet back to back while the node
       controller is busy.
     - The scan unit stages no data until the setup has run.
     - ``scan_capture_busy_nodes``, where scan data follows SCAN_READ at busy
       nodes
   * - root fence
     - A repair-register write on one port and a fuse program on the other,
       back to back.
     - The fuse program runs only after the write's response is queued.
     - ``fuse_behind_repair_write``, on one port. The injection bench drives
       the fence from both ports.
   * - row counted once across an element boundary
     - A row with one cell stuck-at-1 and one stuck-at-0, at the last address
       of an element with r0, w1, r1, followed by a non-pause element. Run
       once without stops and once with a STOP at the element boundary.
     - The failing row count counts that row once for the element in both
       runs, and the two runs give identical counters.
     - none. Every top-level run compares its counters with the model at
       DONE, but no test places a STOP at this boundary.
   * - failure and breakpoint on the last read
     - Stop-on-fail on, a data breakpoint on the last address, a fault that
       fails the last read of the last element.
     - The array ends done with the breakpoint reported, the last record is
       in the FIFO, and RESUME gets an error status.
     - ``stop_last_address``
   * - stop during a retention pause
     - STOP in the middle of a pause element, then RESUME.
     - The array stops when the pause ends, and the fail stream equals the
       uninterrupted run.
     - ``stop_in_pause``

Checks shown to fail
--------------------

To show that the checks can fail, we ran altered copies of the models, each
with one rule broken. These copies are not part of ``make model``. Each
line gives the change and the first error the checker reported.

.. list-table::
   :header-rows: 1
   :widths: 45 55

   * - change to the model
     - first error
   * - no egress reservation, the merge unit waits for egress room instead
     - deadlock with the TAP reader stalled (the TAP part of a multicast sits
       at the merge unit, the fuse program's fence holds the parallel port)
   * - multicast injected with the merge table full, overwriting the entry
     - multicast part without a merge entry
   * - scan head delivered while a scan command is held
     - scan data staged before an earlier scan command ran
   * - root command does not wait for outstanding ring commands
     - root command runs before an injected ring command is answered
   * - multicast flit leaves the buffer once its local copy is done
     - scan data staged before an earlier scan command ran (the forwarded
       setup was lost)
   * - one FIFO slot for reads of rows 0 and 1
     - invariant "FIFO slots never overbooked"
   * - reads issue without a slot check
     - reservation count out of range
   * - a stop flushes the reads in flight instead of draining them
     - fail record lost, duplicated or out of order
   * - row table cleared when a new element starts to issue
     - failing row count differs from the uninterrupted run
   * - READ_FAIL removes the records it returns
     - fail record lost, duplicated or out of order
   * - reservation kept after a passing compare
     - invariant "every in-flight read holds its slots", and with that
       invariant removed, the liveness property
   * - resume restarts the element from its first address
     - fail record lost, duplicated or out of order
   * - a stop inside a pause takes effect at once
     - invariant "no stop point inside a pause"
   * - a slice shifts without waiting for its capture count
     - scan load shifted before the capture ahead of it
