Design
======

The block has two clock domains. The TAP and the TCK side of the crossing run on ``tck``. Everything
else runs on ``clk`` at 425 MHz, which in ASAP7 allows about two 32-bit adds per stage, so every unit is
pipelined to that depth from the start. Units talk through SystemVerilog interfaces with modports
(``rtl/if``), and the top has flat ports. Each unit's assertions sit in a bound checker module in
``rtl/sva``.

Packets move through the block as flits (``flit_t``): a 32-bit word with first and last marks, the
port it came from, the port's epoch and, on the last flit of scan data, the verdict. The sync word and
the CRC exist only at the ports. The framers strip them and the egress adds them back.

TAP and crossing
----------------

``tmb_tap`` is the IEEE 1149.1 controller with a 4-bit instruction register. TDO changes on the falling
edge. ``trst_n`` resets the TAP asynchronously, as the standard requires, and is the one asynchronous
reset of the design. The PACKET register is 34 bits. At Capture-DR it samples whether the inbound FIFO
has reserved a slot for this scan and whether a response word is waiting. At the rising edge of TCK that
leaves Update-DR it writes the shifted word into the reserved slot and removes the captured response
word.

``tmb_tap_bridge`` holds two gray-coded asynchronous FIFOs of 8 words (``tmb_async_fifo``) and the status
snapshot, which crosses by a request and acknowledge handshake so that Capture-DR never waits for
``clk``. A TAP reset flushes the clk sides and sends a one-clock ``tap_reset`` pulse to the core. A core
reset flushes the TCK sides through a handshake, and the TCK side reports ``in_ready`` low until both
sides are empty and boot is done.

The write side of ``tmb_async_fifo`` also gives its count of words, from its write pointer and its copy
of the read pointer, and zero while it clears. A word that the host fetches from the outbound FIFO
leaves that count three or four clocks after the TCK edge that removes it, because the read pointer crosses back
through the synchronizer and one more register. The bridge keeps the last-word flag of each word it
hands to the outbound FIFO in eight flops on the clk side. It retires one flag per clock while it has
handed over more words than the FIFO's count shows, and counts the last words it holds unretired. The
TCK side takes at most one word per DR scan, so the retiring never lags by more than the word just
fetched.

A reset or a flush of either side of ``tmb_async_fifo`` empties the whole FIFO. The side that clears
resets its own state, pointer, gray pointer and synchronizer, raises its down flag, and then raises and
drops its request twice, each time waiting for the peer's acknowledge to follow. The peer zeroes its
pointer while it sees a request and acknowledges it, and neither side moves its pointer while it sees
the other's down flag. The second request is needed because the acknowledge path (the peer's
acknowledge flop and its two synchronizer stages) can still hold three values from before the clear.
They can satisfy the wait before the first request, the first request and its release, but never the
second request. A side therefore never runs on an acknowledge that was caused before its clear began,
whatever the ratio of the clocks and however often either side resets during the handshake. The
receiver takes the gray pointer one clock after its synchronizer and holds the falling down flag for
that clock, so a pointer zeroed by a clear is never seen before the down flag. A clear with both clocks
running takes up to five round trips through the synchronizers. A side that is held in reset, or whose
clock is stopped, holds the other side's clear until it runs again.

Ingress
-------

``tmb_framer`` takes one word per clock. Its state machine hunts for the sync word, checks the header
(``tmb_framer_check``), and runs the CRC one XOR level per word. Command packets go into
``tmb_packet_store``, a 68-word store in flops that holds two longest command packets, so one can wait for
the arbiter while the next arrives. A packet is committed only when its CRC, sequence and address
checks pass, and rolled back otherwise. Scan data packets are forwarded as they arrive, with the verdict
on the last flit. A failed packet produces one error response on the framer's own stream to the egress.

The framer holds its input for two clocks per packet when the egress grants at once, one for the
header check and one for the reservation request. The CRC runs on the staged word, one word behind
the input, so the input word never passes through the XOR trees and the TAP FIFO's read side stays
off them. The sum is seeded when the route word is staged, and the CRC word is folded in inverted as
it arrives, so the check clock only tests the sum for zero. That check clock also hunts, so a sync
word right behind the CRC word is taken at once. A failed check queues its error response in the
same clock when one of the two response slots is free, and a response that needs a reservation is
queued in the clock of its grant.

The packet store forms its used and committed counts one up and one down from the registers, and
the pop from the read side and the write and commit from the checks only select among them.

At header acceptance the framer asks its port's egress for the reservation of the largest response plus
four words and holds its input until it gets it. When a command packet fails, the framer returns all of
its reservation but four words, which the egress releases when it queues the error response. On a port
reset the framer drops its reservation without releasing it, because the egress zeroes that port's
reservations in the same clock.

``tmb_inject`` takes whole packets from the two framers in turn and tags them with the port's epoch as
they leave the framer. Root commands go to ``tmb_root_ctrl``, the rest to the ring. It counts
outstanding ring commands, and a root command waits until the count is zero, while no ring packet is
injected. A SCAN_CAPTURE that meets unanswered ring commands while the root is idle goes to a
one-entry park, so the scan data behind it goes on. A TAP ring command that the fence would hold stays
in its framer, decided a clock ahead from its route word, and while it waits the parallel port's root
commands are not taken. A multicast allocates a merge table entry before its first flit leaves, and is
held while the table is full or while its key is still in the table. Scan data packets return round
the ring to the arbiter, which counts their tails.

``tmb_tap_epoch``, inside the arbiter, holds the TAP port's 2-bit epoch and, for each of its four
values, the number of ring and root responses still owed to TAP packets tagged with it (6 bits,
because one session holds at most 32 reservations of four words or more). A TAP packet adds one as its
first flit is taken, and the egress retires one, a clock after it picks a TAP ring or root response,
written or dropped. Every TAP packet is a command with exactly one such response, because scan data
comes only from the parallel port and the framer answers its own errors. A TAP reset that moves the
epoch to a value still owed raises ``epoch_wait``. While it is high the arbiter starts no TAP packet,
and one it has started goes on, so no response of the new session is on its way, and the egress treats
every TAP ring or root response as stale. The wait falls in the clock after the count of the current
value reaches zero, and a reset during the wait decides it again for the next value. The wait can only
follow four or more resets within the life of one command, so it costs nothing in normal use.

Ring
----

``tmb_ring_router`` has a command and a response channel, each with credit flow control. The command
input buffer (``tmb_ring_buffer``) holds 38 words: one longest command packet (34) and the four words in
flight on the credit loop, which the router bench showed to be the exact minimum for one word per clock.
The buffer is read separately by the local and the forward copy, and a word is freed when both copies
are done. A response crosses a node in two clocks. A command packet leaves in the clock after its last
word arrived. Scan data passes cut-through, one extra clock per node for its route word, and always goes
to the end of the ring. The forward copy holds the tail of a scan packet that the node takes until the
scan unit has accepted it, whatever the scan unit's ready does. The local copy of such a packet starts
in the clock its command word arrives, a word ahead of the forward copy, so a tail that the scan unit
takes at once is forwarded without a bubble. Local responses are injected between passing packets,
packet by packet, in fair alternation.

``tmb_merge`` takes the ring's return. It looks each response up by port, epoch and sequence number in an
8-entry table. A unicast response passes straight to the egress. A part of a multicast updates its
entry, and the last part produces the merged response. The entry's count total is read when the part's
command word arrives, and the part's count word is added to that copy in two 16-bit halves in its own
clock. The update at the end of the part then only adds the carry of the lower half into the upper
half, so the table read and the adder never share a clock and the split costs the merged response no
extra clock.

``tmb_egress`` takes whole responses from four sources (merge, root controller and the two framers),
queues each into its port's 128-word buffer with the sync word in front and the CRC behind, and drops
ring and root responses whose epoch is stale, and every ring or root response for the TAP while the
TAP port waits. The framers' own error responses belong to the framer's current session and are never
stale.

Each port's writer writes the sync word, then the response's words as its source hands them over,
selected by the registered source rather than by the arbiter. A word is folded into the CRC in the
clock after it is written, and the CRC word is registered once more, so it enters the buffer two clocks
after the last word of the response. The CRC word then reaches the buffer straight from a register,
because the fold ahead of the buffer's 128 entries missed the clock in the large build. A response
of n words occupies the writer for n + 3 clocks when its source does not stall, and its reservation is
returned in the clock in which its CRC word is written. A stale response is dropped the same way:
the writer registers its source when the arbiter picks it and takes its words from the next clock on,
so a source's ready depends on the registered source alone.

The TAP buffer keeps a last-word flag beside each word, and the flag travels with the word through the
output register to the bridge. The words waiting for the TAP (STATUS bits 23:16) are the sum of the
TAP buffer's count, the output register and the bridge's count of the outbound FIFO, registered once,
so a fetched word leaves the status word four or five clocks after the TCK edge that removes it.

A TAP reset flushes the TAP buffer, the output register and the clk side of the outbound FIFO. Every
response with a word among them is counted once in the TAP port's ``stale_drops``, and so is the
response being written, whether it is framed by a framer or comes from the ring or root. We count:

- the responses the writer has started and whose last word has not yet gone to the bridge,
- the last words that the bridge still holds unretired.

Their sum at the flush is added to ``stale_drops`` two clocks later. A response cut off while it is
being written has its remaining words consumed with no second count. The exception is a TAP framer
error response whose route word the writer has not yet taken. The framer drops that response whole at
the flush, so the writer goes idle instead of waiting for a tail that never comes. A response still on
the ring carries the old epoch and is counted when the arbiter picks it stale. A response whose last
word the host has fetched is not counted. The core learns of a fetch only through the read pointer,
though, so a ``trst_n`` that falls within about two clocks of the TCK edge that removed a response's
last word can still count that response. A TAP reset through Test-Logic-Reset comes two TCK cycles or
more after any Update-DR and is exact. The parallel port is never flushed, so its ``stale_drops``
counts stale picks alone.

Node
----

``tmb_node`` groups one lane partition. It contains a router, ``tmb_node_ctrl``, ``tmb_fail_capture``,
the syndrome log ``tmb_ecc_log``, a ``tmb_ra_intake`` per array and one ``tmb_ra_search``, four array
slices of ``tmb_march_seq`` and ``tmb_mem_wrap``, and the scan unit ``tmb_scan_node``. The sideband to
the root is registered once inside the node and once at the root in each direction, so every node sees a
grant or a strobe on the same clock.

``tmb_node_ctrl`` executes commands strictly in order. ``tmb_node_decode`` holds every command check, in
the order state, parameters, budget. ``tmb_node_readout`` forms the words that status and scan reports
return, from one-clock snapshots, and ``tmb_node_response`` builds each response into a small output
queue that sends it gap-free, because the router would otherwise stall passing traffic. The microcode
store is 16 element words in flops, shared by the four sequencers. A SCAN_READ answers from a copy of
the scan report taken in its decode clock, as READ_STATUS answers from its snapshot, because an unload
goes on updating the report while the response words are issued.

SET_ECC, CLEAR_ECC and READ_ECC act on the syndrome log in their decode clock, the clock in which
READ_STATUS takes its snapshot. The controller therefore drives the log's set, clear and read pulses
straight from the decode result, with the slot mask and payload words 0 and 1, and not from the
verdict registers. These pulses arrive late in their clock, so the log forms every next value from its
own registers and the payload and lets a pulse select only at the end.

READ_STATUS and READ_ECC share one response snapshot in ``tmb_node_readout``, because the controller
answers one command at a time. READ_STATUS loads it in its decode clock. For READ_ECC the log keeps
snapshot registers of its own, which load in every clock from the log's registers and the payload of
that clock, with the acknowledge applied and the new head kept. Only their valid bit follows the read
pulse. The readout copies them into the response snapshot in the execute clock, one
clock after the decode, and the controller takes the response length (6 + 2n words for n entries) from
the snapshot's entry count in that same clock, because the decode cannot know n.

``tmb_fail_capture`` has one ``tmb_fail_slot`` per array. Each holds an 8-record FIFO with two write
ports (``tmb_fail_fifo``), so a raw-view read of row 0 or 1 can write its main and its spare-row record in
one clock. In diagnosis mode the sequencer reserves slots at issue. The slot's free count is registered
and already net of every reservation, and a passing compare returns its slot. In production mode nothing
is reserved and records beyond the room are counted and dropped. The slot also keeps the counters, the
sticky column map and the data breakpoint compare, and raises the halt for stop on fail.

In the ECC view the compare takes the corrected data bits and masks the syndrome to the D data
columns, and an uncorrectable code word fails the read even when its data bits match. The slot of an
ECC array stores each code word's result and syndrome beside the main record, zero outside the ECC
view. The raw-view spare-row record never carries them, because the ECC view has none. The code word
syndromes are ORed into the last record word, which holds syndrome bits 128 and up in the other views
and is zero there in the ECC view, since the data syndrome ends below bit 128.

The FIFO's count and pointers move in the clock of the push, but the records are written one clock
later from a write stage. The stage holds both records and a registered enable and select for each of
the eight words, so the compare's fail flag ends at a few flops instead of driving the write enables of
the whole store. A read of a word that is still in the stage is taken from the stage, so a record can be
read in the clock after its push.

Array slice
-----------

``tmb_march_seq`` issues one operation per clock. The address generator and the next element are
computed one clock ahead, so there is no bubble within or between elements. A stop stops issue at once,
waits for the wrapper's pipeline to drain and keeps the first operation never issued as the stop point.
Resume continues there. DONE and STOPPED wait one clock longer than the drain, because the fail
capture registers the halt of the last compare once, and the stop cause must be complete in the first
clock that shows them. ``test_active`` comes from a flop that the sequencer loads with the next value of
its started states, because the wrapper gates functional requests with it in front of every RAM enable.
A stop taken during a pause is held as pending until the pause ends, since the pause must run whole.
The sequencer stays in RUNNING to count the pause down but reports STOPPING from the clock the stop is
taken.

An address breakpoint's cause is taken in the clock in which the hitting operation issues. A fail halt
that drains after it takes over, because it comes from an operation at or before the hit. A breakpoint 0
halt takes over a breakpoint 1 address cause only when it comes from the compare of the hitting read
itself, which the sequencer marks at issue when that read also carries a breakpoint 0 data compare.
No operation issues after the hitting read, so its halt is the one that arrives in the clock in which
the drain completes, and a breakpoint 0 halt of an earlier read arrives before that clock and leaves
the cause alone. The run-cycle counter, the stop cause and the stop point are cleared by START and by
CLEAR_STATUS.

``tmb_mem_wrap`` contains the main RAM (depth x (width + 2)) and the spare-row RAM (2 x (width + 2))
behind the RAM wrappers ``tmb_ram_1p`` and ``tmb_ram_1r1w``. The sequencer's issue decision arrives
late in its cycle, so the wrapper registers every test operation first. The next clock drives the
RAMs from that request register: the spare-row CAM (``tmb_spare_cam``) matches the row,
``tmb_background`` makes the write pattern and ``tmb_repair_map`` steers it onto the two spare
columns. A raw-view operation on row 0 or 1 enables the spare-row RAM with the same row bit, so spare
row j still sees the operations of main row j in the same clock. Read-during-write on a 1R1W array
keeps its read and write in one clock, because both leave the request register together.

The wrapper keeps its own copy of the background, and the compare its own copy of the background and
the view, each loaded from the sequencer every clock. The settings change only between runs, so the
copies have settled well before the first operation, and the sequencer's registers drive a few flops
instead of every data bit. On the RAM side the view travels as a flag in the request register.

Functional requests skip the request register, so their read data keeps the array's own latency. They
reach the RAMs through the same CAM and steering whenever the request register is empty, and they are
ignored for as long as ``test_active`` is high. The read path from the RAMs through the column steering
to ``func_read_data`` has no register, because the specification fixes the functional read latency.
Functional accesses go on through a core reset. On arrays of read latency 2 the flag that marks a
completed read therefore has no reset and simply follows the read enable of the clock before, so a
read issued in the last clocks of reset still returns its data.

The compare (``tmb_compare``) has two stages, XOR and then mask and reduce, aligned to the read latency
behind the request register. A read's result leaves 3 + L clocks after issue, and the wrapper is busy
while any operation is in the request register, the read pipeline or the XOR stage. The 44-bit repair
register is also a segment of the serial repair chain, driven by the node's own chain registers.

An ECC array (parameter ``ECC``) stores W / 72 code words per row and keeps the RAMs, the CAM and the
steering of any other array. Its functional writes and ECC-view test writes pass through
``tmb_ecc_write``: one encoder per code word, one XOR per stored column for the injection, and the
spare-column selects. The selects of the data columns take their bit straight from the write data,
beside the encoder, and the check columns join them at the last OR, so the encoder is never in
series with the wide select. Raw-view and repaired-view test writes still take the plain steering,
and a last two-way select, driven from the request register, picks between the two. Injection
positions are stored columns before the steering, so a flip follows its column into a spare column.

On the read side ``tmb_ecc_read`` decodes the steered word, one decoder per code word, into a decode
register that loads only when a functional read or an ECC-view test read returns its data. That
register drives ``func_read_data`` and both flags, gated to zero while ``test_active`` is high, so a
functional read takes L + 1 clocks. A test read and a functional read never return in one clock,
because functional requests stop before the first test operation issues. An ECC-view read is
compared one clock later than the other views, from the decode register, with its tags held one
stage more. The event register loads one clock after the decode register, so a functional read's
event leaves L + 2 clocks after the read was presented. It is dropped when the repair register was
written in any clock from the presentation to the clock its data left the decode register. The
wrapper keeps those L + 2 clocks of repair writes and chain updates in a short shift register, and a
core reset sets it, because the reset clears the repair register too. Each functional read also
carries the node's event enable of its presentation clock through the read stages to the decode
register, and a read presented while the enable was low gives no event, whenever its data returns.
The read stages and the carried enable have no reset, like the rest of the functional read path.

The longest new paths are the functional write of an ECC array and the decode. A functional write
goes from the port through a two-way select, the encoder (an XOR of 26 data bits per check bit), the
one-hot select of 16 check bits, the OR with the data columns' select, the injection XOR and the
final select into the RAM, about 15 gate levels. The data columns pass only the first select, the
injection XOR and the final select. The decode runs from the RAM output or the latency-2 output
register through the spare-row select and the steering, then an XOR of 27 stored bits per syndrome
bit, a compare of the 8-bit syndrome with each column's and one XOR per data bit, about 12 gate
levels ahead of the decode register.

We end the decode at a register and drive the functional outputs from it, because the decode behind
the RAM's output delay leaves no room for the port's output delay in the same clock. The output delay
then starts at a flop, and a functional read of an ECC array costs one clock over the array's latency.
The ECC view compares from the same register for the same reason, rather than putting the compare's
XOR stage behind the decoder, so its result leaves one clock later than in the other views.

Syndrome log
------------

``tmb_ecc_log`` keeps the ECC state of one node. Its per-array logic is generated only for the slots
that are ECC arrays, which is slot 2 in both builds, and the other slots are tied to zero. Each
wrapper sends its events over ``tmb_ecc_if`` from the event register, and the log counts an event in
the clock in which it arrives, provided the event enable is high in that clock. The first four rows
below are ``tmb_ecc_if``, one per array, and the others ``tmb_ecc_ctrl_if``.

.. list-table:: Syndrome log ports
   :header-rows: 1
   :widths: 34 22 44

   * - signals
     - from, to
     - timing
   * - ``event_valid``, ``event_data``
     - wrapper, log
     - register, one clock after the decode register
   * - ``inject_taken``
     - wrapper, log
     - the clock of the write that takes the setting
   * - ``inject``
     - log, wrapper
     - setting register, zero while the core reset is asserted
   * - ``events_enable``
     - top, log and wrapper
     - ``boot_done`` and not reset, of the current clock
   * - ``set``, ``clear``, ``slots``, ``settings``, ``inject``
     - controller, log
     - decode clock, from the decode result and the payload
   * - ``read``, ``read_slot``, ``read_request``
     - controller, log
     - decode clock, from the decode result and the payload
   * - ``snapshot_valid`` and the READ_ECC snapshot
     - log, controller
     - registers, valid in the clock after the read
   * - ``alarm``, ``uncorrectable_seen``
     - log, controller and the node's output registers
     - registers, one clock behind the counts

.. list-table:: Syndrome log registers
   :header-rows: 1
   :widths: 30 12 20 14 24

   * - register
     - kept per
     - bits
     - core reset
     - CLEAR_ECC
   * - functional logging enable
     - node
     - 1
     - 1
     - kept
   * - corrected-count threshold
     - node
     - 16
     - 0
     - kept
   * - corrected and uncorrectable code words, events not logged
     - ECC array
     - 3 x 16, saturating
     - 0
     - zeroed
   * - first-uncorrectable event
     - ECC array
     - valid bit and event
     - 0
     - zeroed
   * - holding register
     - ECC array
     - full flag and event
     - empty
     - emptied
   * - injection setting
     - ECC array
     - as SET_ECC word 1
     - 0
     - zeroed
   * - log entries
     - node
     - 8 x (event number, slot, event)
     - not reset
     - not written
   * - head, tail and entry count
     - node
     - 3, 3, 4
     - 0
     - head to tail, count 0
   * - head number and next number
     - node
     - 16, 16
     - 0
     - head number to next number
   * - round robin mask
     - node
     - one bit per slot
     - all set
     - kept
   * - alarm and uncorrectable flag
     - node
     - 1, 1
     - 0
     - follow the counts
   * - READ_ECC snapshot
     - node
     - valid bit, head words and the new head
     - 0
     - loads in every clock

An event holds the logical row, the source, the spare-row flag and, per code word, its result and
syndrome. It adds its corrected and its uncorrectable code words to the two counts, whether it is
logged or not. The first event with an uncorrectable code word loads the first-uncorrectable register,
which then holds until CLEAR_ECC. A test event, and a functional event while functional logging is
enabled, is offered to its array's holding register. The register takes it when it is empty, when its
event moves into the log in that clock, or when it is being cleared. Otherwise the event is dropped and
counted as not logged. A functional event that finds logging disabled is not offered, and it is not
counted as not logged.

The log is an 8-entry FIFO in flops. In every clock in which some holding register is full and the
log has room, one holding register moves into it. The pick is round robin. The slots after the one
that moved last go first, lowest index first. An array has one holding register, so its events keep
their order. The entry is
stamped with the node's next number, which advances with every move and wraps at 65,536. The numbers
in the log are therefore always consecutive, from the head number to the next number less one, and an
acknowledge finds its entry by subtraction. A valid acknowledge whose distance from the head number is
below the entry count removes the entries up to it and sets the head number one past it. A repeated,
stale or future number falls outside that range and removes nothing.

CLEAR_ECC empties the log by moving the head to the tail and the head number to the next number, so the
event number runs on. It zeroes the counts, the first-uncorrectable register and the injection setting
of each masked array and empties its holding register. An event of a masked array that arrives in the
clock of the clear is kept. The holding register takes it in place of what it held, and the counts and
the first-uncorrectable register start again from it. A holding register that moves in the clock of the
clear enters the emptied log. A masked holding register that is granted in that clock does not move and
takes no number, but its entry is still written past the tail, which keeps the clear off the write
enables of the log.

The injection setting of an ECC array is written by SET_ECC and goes straight to the wrapper. The
wrapper reports every write that takes the setting, and a next-write setting turns its mode off at
the end of that clock. SET_ECC wins over the disarm, so a setting written in the clock of a write that
takes the old one-shot still stands afterwards. While the core reset is asserted the wrapper sees the
setting as zero, because the register itself clears only at the end of the first reset clock.

The alarm is a register formed from the count and threshold registers, one clock behind them. It is
high while some ECC array has a nonzero uncorrectable count, or the threshold is nonzero and some
corrected count is at or above it. A second register holds the uncorrectable part alone. READ_STATUS
takes both directly into its snapshot (word 0 bits 9 and 10), and the node registers both once more
towards the top. We keep the threshold compare on registers because the decode's pulses already reach
the counts late in their clock.

A READ_ECC is answered from the registers of its decode clock, so an entry that moves in that clock is
left out of the response and stays in the log for the next read. The snapshot takes the chosen
array's counts, first-uncorrectable register and injection setting, the node's settings and next
number, the entry count left after the acknowledge, the number of entries returned (the smaller of
that count and the requested maximum) and the new head. The entries are not copied. In the clock
after the read the log presents them straight from its storage through the snapshot's head, with
zero past those returned, and the readout takes them then. No returned entry can be written in those
two clocks, because a write lands beyond the entries left, and the log's checker compares the
presented entries with what the log held at the read. The read pulse missed the clock as the load
enable of every snapshot register, and the entry copy was the longest path of the node after that,
which is why the snapshot loads in every clock and holds no entries.

The top forms one event enable, high while ``boot_done`` is high and the core is out of reset, and
sends it to every node's log, which passes it on to its ECC wrappers. A read presented in reset or
during boot carries the low enable with it, and a read in flight across the start of a reset is
caught by the wrapper's repair-change window and by the reset of the event register. Neither reaches
the counts or the log. FUSE_BOOT leaves ``boot_done`` high, so events go on while it runs,
and the repair-change window drops those of reads in flight across its chain update.

``irq_ecc`` is a register of the OR of the nodes' registered alarms, so it follows the log's alarm by
two clocks, and it falls the same way after a CLEAR_ECC has zeroed the counts. The top registers the
OR of the nodes' uncorrectable flags beside it. Both enter the status word as bits 6 and 7 and cross
to the TAP's STATUS register with the other bits.

Root
----

``tmb_root_ctrl`` executes root commands one at a time and reads the framers' counters and the power
scheduler's state. ``tmb_power_sched`` grants at most one array every two clocks. The first stage checks
for every waiting array whether its weight fits the budget left after the grant in flight, and the
second picks the lowest rank among those that fit. For the pick, every pair of arrays is compared a
clock ahead from the ranks of the next clock, and 2,016 flops in the large build hold which array of
each pair goes first (lower rank, then lower index). An array is picked when it fits and waits and goes
first against every other array that does, so the pick is one wide AND per array. We use the pairwise
form because a 64-way tree of rank comparisons behind the fit check misses the clock in the large
build. Releases are applied one per clock, when an array's request drops.

Redundancy analysis
-------------------

``tmb_ra_intake`` watches each array's compare results, one per clock. Two decode stages find up to two
failing data columns of a syndrome and its spare-column bits, because the 146-bit syndrome of the
widest array does not decode in one clock. The first stage splits the data columns into groups of 16
and registers, for each group, its lowest and highest failing column and its count of failing columns
up to three. The second takes the lowest and the highest failing group and adds the counts, saturating
at three. Both stages only pass records along, so every record keeps its order. The update of the
must-repair lines, the 8-entry table of the remaining failing cells and the lists of failing spare lines
is one read-modify-write of registers per clock. A table overflow, or a third must-repair row or column,
makes the array unrepairable.

The second stage also compares the record's row with every table entry and with both must-repair rows,
a clock ahead of the update. With these compares in the update clock, the row fanned out to every entry
and the large build missed the clock by 25.2 ps (``make synth-large``). The record ahead updates the
summary in the same clock as the early compare, and it writes its row only into entries and must-repair
rows that were free. The update therefore takes a line that was free and is now valid as a match when
the two records share a row, and drops a match whose entry has been cleared. Columns are still compared
in the update clock, so back-to-back fails on one column see each other directly. The row matches equal
those of a compare in the update clock in every clock, and the intake's checker asserts this.

A fail record reaches the summary three clocks after its compare result. The intake reports as busy
while a record is in either decode stage, and the search loads an array only when its intake is not
busy, so RUN_RA can never read a table that misses the last fails of a run. In the node the path from
the last compare result through DONE and the node controller to the search load is four clocks, so
the search does not wait there and still takes 41 clocks per array.

``tmb_ra_search`` runs one array at a time after RUN_RA. Six walkers, one per order of the spare types,
go over the 8 table entries in 8 clocks, each starting from the must-repair lines. The rows and columns
of each order are then tried on the two physical spares of each kind, which gives 24 candidates. They
enter a five-stage pipeline one per clock, in order of walker and then of mapping:

- spare row 0, then spare row 1, each taking spare columns for the data columns on which it fails,
- spare column 0, then spare column 1, each taking spare rows for the main rows on which it fails,
- the final check of every used spare row against the spare columns, and the spare count.

The first candidate with the fewest spares is kept in a running best, so the result is the same as
that of a comparison of all 24 at once. A stage handles one spare, and no stage compares more than
two table lines. An array takes 41 clocks: 1 to load, 8 to walk, 24 to issue, 7 to drain the pipeline
and 1 to write the result.

Repair chain and fuses
----------------------

``tmb_repair_ctrl`` at the root runs boot, the chain commands and the fuse commands. ``tmb_chain_driver``
keeps the root's copy of the whole chain and does the checked load (two passes with a CRC, update, and a
capture pass checked against the CRC sent, with one retry). ``tmb_fuse_port`` is the serial engine, with
``fuse_clk`` at a quarter of ``clk``. ``tmb_secded_encode`` and ``tmb_secded_decode`` hold the (39,32)
code. Boot runs after every core reset and holds the test ports until it is done.

The chain controls and data travel through ``tmb_chain_if`` from node to node. Each node registers
shift, update, capture and the incoming bit on entry, so a control net runs from one register to the
four wrappers of its node and the next node's entry register, and never further. The driver registers
the returning bit as well. It delays a copy of every shift it issues by N + 1 clocks, marked by
whether the returning bit enters the CRC or the root copy, and it leaves a pass only when no marked
shift is still on its way. A pass whose returning bits are checked or collected therefore takes N + 1
clocks more than the 44 x A + 1 of the send pass. A load or a capture has two such passes, which adds
34 clocks in the large build.

Scan
----

``tmb_scan_node`` stages the node's slice of each scan packet in one half of a double buffer and shifts
it at a quarter of ``clk`` only after the packet's last flit says pass. The scan clock comes from a
register beside ``scan_in`` and ``scan_enable``, so all three leave the block with the same timing. The
next packet is staged in the other half meanwhile. Injection tags each scan packet with the number of
captures taken before it, in the flit's epoch field, which scan data otherwise leaves at zero. A packet
whose count is ahead of the strobes the node has seen is staged for the next pattern, left out of the
idle flag and shifted only after the next strobe. The root's capture strobe arrives on every node in
the same clock, and the unit gives its capture pulses with scan enable low. Unload either feeds a 32-bit
MISR or compares with the expected vectors under the chain mask.

The shift engine goes straight from the end of a shift, or from the capture pulses, into the next
ready half, and the first capture pulse starts in the strobe's clock. In the large build a packet head
may start to fill the half that is shifting, behind the engine. The idle flag rises in the last clock
of the final shift. Injection parks one SCAN_CAPTURE while the root holds another, so a staged slice
waits for at most the next two strobes.
