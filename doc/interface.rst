Tetrad-MBIST interface specification
====================================

Tetrad-MBIST tests, diagnoses and repairs the SRAMs of a lane-sliced vector tile. A tester talks to it
only in packets, through an IEEE 1149.1 TAP or a 32-bit parallel test port. Every command is answered
by exactly one response packet on the port that carried it, except scan data packets that pass their
checks, which are posted. This note defines everything that is seen at the ports, in packets and in the
TAP. The encodings are also given in the RTL package ``tmb_pkg`` and the C header
``include/tmb_regs.h``, which must agree with this note.

Builds
------

A build fixes the number of nodes and the four array slots of a node. Every node serves the same four
arrays, as the lanes of a tile are identical. Array ``a`` is slot ``a mod 4`` of node ``a div 4``.

.. list-table:: Builds
   :header-rows: 1

   * - build
     - nodes (lanes K)
     - arrays
     - scan chains
     - shift vector words
     - reset budget
   * - large
     - 16
     - 64
     - 128
     - 4
     - 2048
   * - small
     - 4
     - 16
     - 32
     - 1
     - 512

.. list-table:: Array slots
   :header-rows: 1

   * - build
     - slot
     - ports
     - depth
     - width
     - read latency
     - register-file bank
     - ecc
   * - large
     - 0
     - 1R1W
     - 64
     - 64
     - 1
     - 0
     - no
   * - large
     - 1
     - 1R1W
     - 64
     - 64
     - 1
     - 1
     - no
   * - large
     - 2
     - single
     - 4096
     - 144
     - 2
     - no
     - yes
   * - large
     - 3
     - single
     - 256
     - 16
     - 1
     - no
     - no
   * - small
     - 0
     - 1R1W
     - 64
     - 32
     - 1
     - 0
     - no
   * - small
     - 1
     - 1R1W
     - 64
     - 32
     - 1
     - 1
     - no
   * - small
     - 2
     - single
     - 1024
     - 72
     - 2
     - no
     - yes
   * - small
     - 3
     - 1R1W
     - 128
     - 16
     - 2
     - no
     - no

Depths are powers of two. Every array has two spare rows and two spare columns. The register file has
32 vector registers of 64 elements (large) or 16 elements (small), split over K lanes and two banks.

Clocks and resets
-----------------

There are two clocks. ``clk`` runs the whole block except the TAP, at 425 MHz. ``tck`` runs the TAP, at up
to 50 MHz, asynchronous to ``clk``.

.. list-table:: Resets
   :header-rows: 1

   * - reset
     - what it resets
     - what the rest of the block sees
   * - ``trst_n`` low, or the TAP entering Test-Logic-Reset
     - TAP controller, IR (to IDCODE), the TCK sides of the crossing
     - The TAP port's framer drops a partial packet (counted in ``reset_drops``), returns to hunt and
       expects sequence 0 with no previous packet. Accepted TAP packets that have not started to
       leave the framer are dropped too, and stay counted in ``accepted``. The clk sides of both TAP
       FIFOs are flushed. The TAP port's epoch advances, so responses queued or in flight for the TAP
       are dropped (and the TAP port may wait, see Egress reservations and epochs). Running tests, the
       parallel port and every other state are untouched.
   * - ``rst_n`` low
     - everything on ``clk``, then boot
     - The TCK sides of both TAP FIFOs are flushed through a handshake. PACKET reports not ready until
       both sides are empty and boot is done. IDCODE, BYPASS and STATUS keep working.

``rst_n`` is synchronized inside the block (asynchronous assertion, synchronous release). No port
accepts a word while the logic behind it is in reset or booting: ``port_in_ready`` is low from the second
rising edge of ``clk`` after ``rst_n`` falls until boot is done, and PACKET's ``in_ready`` is captured
as 0. No stale response word is returned through PACKET after a core reset. With blank fuses boot ends
within 20,000 clocks after the release of ``rst_n``. While the core is in reset or booting, STATUS
reads zero in bits 2:0, apart from the snapshot's delay that the TAP's capture rules give. Boot runs
after every core reset and ends with ``boot_done`` high. Control state is reset, and array contents
are not.

``port_out_valid`` is also low from that clock edge while ``rst_n`` stays low, so a response that was
leaving the parallel port is cut off and the host drops the partial packet. ``scan_clk`` gives no rising
edge after that clock edge while ``rst_n`` stays low. A shift or capture in progress is cut off, and the
chains, which are outside the block, keep what they hold. ``scan_enable`` and ``scan_in`` are low from
the same edge. ``boot_done``, ``boot_error``, ``irq_done``, ``irq_fail`` and every ``test_active`` bit are
low while the core is in reset, and ``boot_done`` and ``boot_error`` stay low until boot ends.
``fuse_clk``, ``fuse_select`` and ``fuse_data_out`` are low from that clock edge while ``rst_n`` stays
low, so ``fuse_clk`` gives no rising edge and a fuse transaction in progress ends there (see Repair chain
and fuses). ``tdo`` and ``tdo_enable`` do not depend on ``rst_n``, and the functional ports are described
under Top-level ports.

The TAP reset (``trst_n`` or Test-Logic-Reset) does not act on the parallel port, the array, scan,
fuse or status pins. It acts only on the TAP, the TAP port's framer and the TAP's responses, as the
table above gives.

The block has no other reset input. FUSE_BOOT reruns boot but is not a reset, and leaves the ports,
framers, counters, nodes and arrays as they are.

The first accesses after each reset are these:

- After ``rst_n`` is released, the parallel port takes a word in the first clock in which
  ``boot_done`` is high, and PACKET captures in_ready as 1 only as the capture rules below allow.
- After a TAP reset IDCODE is selected, and the next PACKET word that is written meets the TAP port's
  framer in hunt, with sequence 0 expected. A PACKET scan made before the crossing has been cleared
  captures in_ready as 0 and writes nothing, so the host sends that word again. The parallel port
  takes words in the clocks of a TAP reset as in any other.

The clearing of the TAP FIFOs after a core reset completes only while TCK runs. Until it does, PACKET
stays not ready, and the parallel port works as usual.

After a core reset and boot the block is in this state:

- every array is IDLE with an empty fail FIFO, zero counters, no stop cause or stop point and a
  redundancy result of not run,
- every node has no algorithm configured, no breakpoint set and the reset budget as its budget copy,
- every scan node has nothing staged, a zero report, MISR unload and a compare mask of zero, and the
  chain length and pulse count given under Unload,
- the budget and the ranks have their reset values, no array holds power, and the idle settings of
  both ports are their reset values (see Giving up a packet and SET_IDLE),
- both framers hunt and expect sequence 0 with no previous packet, every counter is zero, the
  merge table, the egress buffers and both TAP FIFOs are empty, both epochs are zero and the TAP port
  does not wait,
- the repair registers hold what boot loaded from the fuses, or zero after a boot error.

Top-level ports
---------------

``A`` is the number of arrays and ``N`` the number of nodes of the build. Array ``a`` uses element
``a`` of every per-array port, and node ``n`` element ``n`` of every per-node port. The reset column
gives what a port does while the core is in reset, from the clock edge that Clocks and resets gives.

.. list-table:: Ports of ``tmb_top``
   :header-rows: 1

   * - port
     - dir
     - width
     - clock
     - in core reset
     - meaning
   * - ``clk``
     - in
     - 1
     -
     -
     - core clock
   * - ``rst_n``
     - in
     - 1
     - asynchronous
     -
     - core reset, active low, synchronized inside the block
   * - ``tck``
     - in
     - 1
     -
     -
     - TAP clock
   * - ``trst_n``
     - in
     - 1
     - asynchronous
     -
     - TAP reset, active low, acts at once. ``tms`` must be held high while ``trst_n`` rises and at
       the next rising edge of ``tck``
   * - ``tms``, ``tdi``
     - in
     - 1
     - ``tck`` rising
     - used
     - IEEE 1149.1 TAP inputs
   * - ``tdo``, ``tdo_enable``
     - out
     - 1
     - ``tck`` falling
     - unaffected
     - TAP output registers, both low while ``trst_n`` is low. ``tdo_enable`` is high in Shift-IR and
       Shift-DR
   * - ``port_in_valid``, ``port_in_data``
     - in
     - 1, 32
     - ``clk``
     - ignored
     - parallel test port input. A word moves in a clock in which valid and ready are high
   * - ``port_in_ready``
     - out
     - 1
     - ``clk``
     - 0 until boot is done
     - does not depend on ``port_in_valid`` in the same clock
   * - ``port_out_valid``, ``port_out_data``
     - out
     - 1, 32
     - ``clk``
     - valid 0
     - parallel test port output registers. Valid and data are held until a clock in which ready is
       high
   * - ``port_out_ready``
     - in
     - 1
     - ``clk``
     - ignored
     - the host takes the output word
   * - ``func_read``, ``func_read_addr``
     - in
     - A, A x 12
     - ``clk``
     - used
     - functional read of array a, taken by the RAM in the clock in which it is presented
   * - ``func_read_data``
     - out
     - A x 144
     - ``clk``
     - read data
     - functional read data, in the L-th clock after the read is presented, where L is the array's
       read latency. It comes from the RAM's output through the column steering with no register. An
       ECC array returns its D corrected data bits from a register in the (L + 1)-th clock (see
       ECC-protected arrays)
   * - ``func_read_corrected``, ``func_read_uncorrectable``
     - out
     - A, A
     - ``clk``
     - read data
     - with the data of an ECC array, some code word was corrected, and some code word is
       uncorrectable. Both 0 for arrays without ECC
   * - ``func_write``, ``func_write_addr``, ``func_write_data``
     - in
     - A, A x 12, A x 144
     - ``clk``
     - used
     - functional write of array a, taken by the RAM in the clock in which it is presented
   * - ``test_active``
     - out
     - A
     - ``clk``
     - 0
     - register, high while array a is taken by a test and ignores functional requests
   * - ``scan_clk``, ``scan_enable``
     - out
     - N
     - ``clk``
     - 0
     - registers, scan clock and scan enable of node n
   * - ``scan_in``
     - out
     - N x 8
     - ``clk``
     - 0
     - registers, data to the inputs of the node's 8 chains
   * - ``scan_out``
     - in
     - N x 8
     - ``clk``
     - ignored
     - data from the outputs of the node's 8 chains, sampled at the rising edge of ``clk`` after which
       ``scan_clk`` rises
   * - ``fuse_clk``, ``fuse_select``, ``fuse_data_out``
     - out
     - 1
     - ``clk``
     - 0
     - registers, fuse macro serial interface
   * - ``fuse_data_in``, ``fuse_busy``
     - in
     - 1
     - ``clk``
     - ignored
     - fuse macro serial data and busy, sampled with no synchronizer at the rising edge of ``clk`` at
       which ``fuse_clk`` falls
   * - ``boot_done``, ``boot_error``
     - out
     - 1
     - ``clk``
     - 0
     - registers, boot has finished, and whether it failed
   * - ``irq_done``, ``irq_fail``
     - out
     - 1
     - ``clk``
     - 0
     - registers, levels two clocks behind the arrays: some array is DONE, and some array has had a
       failing read since its last START or CLEAR_STATUS
   * - ``irq_ecc``
     - out
     - 1
     - ``clk``
     - 0
     - register, high two clocks after some node's ECC alarm is high (see ECC-protected arrays)

Functional accesses use the array's repaired view (below), so a repaired array behaves as a good one.
Each array contains a main RAM of depth x (W+2) bits and a spare-row RAM of 2 x (W+2) bits, where W is
the array's width. RAM bit b is physical column b, so the spare columns are bits W and W+1. Main RAM row
r is physical row r, and spare-row RAM row j is spare row j. In the RTL hierarchy the path of a RAM
instance contains the generate scope ``g_node[n]`` of its node and ``g_slice[s]`` of its slot, and its
last name is ``main_ram`` or ``spare_ram``.
While ``test_active`` is high, functional reads return zero and functional writes are ignored. Address
bits above the array's address width and data bits above its width are ignored on inputs and zero on
outputs.

``test_active`` of an array is high exactly while the array is WAITING, RUNNING, STOPPING or STOPPED.
It rises in the clock in which an accepted START moves the array to WAITING, and falls in the clock in
which the array enters DONE, or returns from STOPPED to IDLE on CLEAR_STATUS. Every test operation has
left the wrapper by then. ``func_read_data`` is zero in every clock in which ``test_active`` is high, so
a read presented within the read latency before it rises returns zero. After ``test_active`` falls,
``func_read_data`` is not defined until the first functional read has returned its data.

A functional read's data stays on ``func_read_data`` until the next functional read of the array, as
long as ``test_active`` and the array's repair register do not change. The repair register can change
while functional traffic goes on. WRITE_REPAIR and APPLY_RA change one array's register in one clock
before the node answers, and a chain update (CHAIN_LOAD, FUSE_BOOT and boot) changes the registers of
node n in one clock, n + 1 clocks after the root drives it. A functional write uses the register in
force in the clock in which it is presented, so a write in the clock of a change still goes where the
old value points. A functional read is defined only when the register does not change from the clock
in which the read is presented until its data has been taken. Data written under one register value and
read under another comes from the cells that the new value selects, so a row or column that the change
adds or removes does not return the data written. Writes made during a core reset and boot are no
exception, since they use a zero register until boot loads the chain.

Functional reads and writes go on while the core is in reset and keep their read latency. The reset
clears the repair registers in its first clock, so a functional write in that clock still goes where the
previous repair points, and a functional read issued in that clock or later returns the unrepaired row.

Packets
-------

Every packet is a sequence of 32-bit words.

.. list-table:: Packet words
   :header-rows: 1

   * - word
     - contents
   * - 0
     - sync word ``0x7E4DB15A``
   * - 1
     - route word
   * - 2
     - command word
   * - 3 .. 2+L
     - payload, L words
   * - 3+L
     - CRC-32 (IEEE 802.3) over words 1 to 2+L, each word taken least significant byte first, so
       zlib's ``crc32`` over those bytes gives it

.. list-table:: Route word
   :header-rows: 1

   * - bits
     - field
     - meaning
   * - 31
     - broadcast
     - 1 selects the nodes in the node mask
   * - 30:26
     - dest
     - unicast node 0 .. N-1, or 31 for the root; zero when broadcast is 1
   * - 25:10
     - node mask
     - bit n selects node n when broadcast is 1; zero otherwise
   * - 9:6
     - slot mask
     - bit s selects array slot s of each addressed node
   * - 5:0
     - reserved
     - zero

.. list-table:: Command word
   :header-rows: 1

   * - bits
     - field
     - meaning
   * - 31:24
     - opcode
     - bit 31 is the response bit, zero in requests
   * - 23:15
     - length
     - payload length L in words, 0 to 256
   * - 14:7
     - seq
     - sequence number
   * - 6:4
     - reserved
     - zero
   * - 3:0
     - status
     - zero in requests, the status code in responses

Payloads are at most 32 words for commands, 256 for scan data and 64 for responses, so the longest
packet is 260 words.

A response has the same format. Its command word carries the request's opcode with the response bit
set, the request's sequence number, the payload length and a status code. Its route word names the
answering node in ``dest`` (broadcast 0, node mask 0, slot mask echoed), or the root (dest 31, the
other fields zero), or for a merged multicast response has broadcast 1, dest 0, the responder bitmap in
the node mask and the slot mask echoed.

.. list-table:: Status codes
   :header-rows: 1

   * - code
     - name
     - meaning
   * - 0
     - OK
     - executed
   * - 1
     - DUPLICATE
     - the sequence number of the previous accepted packet; already executed, not executed again
   * - 2
     - CRC_ERROR
     - CRC mismatch
   * - 3
     - HEADER_ERROR
     - reserved bit, status field or response bit set, unknown opcode, length over the opcode's limit,
       or a scan data length that is zero or not a multiple of the shift vector
   * - 4
     - SEQ_ERROR
     - unexpected sequence number
   * - 5
     - ADDR_ERROR
     - destination, mask or port not allowed for the opcode
   * - 6
     - TIMEOUT
     - the gap between two words of the packet exceeded the idle limit
   * - 7
     - STATE_ERROR
     - the command is not valid in the state of its target
   * - 8
     - PARAM_ERROR
     - a payload field is out of range
   * - 9
     - BUDGET_ERROR
     - the power budget does not allow it
   * - 10
     - NOT_SUPPORTED
     - the function is not present in this release. No opcode returns it today, because an unknown
       opcode is a header error
   * - 11
     - NODE_ERROR
     - merged response in which at least one node reported an error
   * - 12
     - FUSE_ERROR
     - fuse programming, verification or boot failed
   * - 13
     - CHAIN_ERROR
     - the repair chain check failed

Ingress
-------

Each port has its own framer, so a TAP reset or garbage on one port never touches the other. A framer
takes at most one word per clock.

Hunt and header
~~~~~~~~~~~~~~~

While hunting, the framer compares every word with the sync word. Words thrown away while hunting are
counted in ``hunt_discards`` and have no other effect. After a sync word the next two words are the
route and command words. The header check fails if a reserved bit, the status field or the response
bit is set, the
opcode is unknown, the length exceeds the opcode's limit, or a scan data packet has a length of zero or
one that is not a multiple of the build's shift vector size. A header failure counts in
``header_errors``, sends one HEADER_ERROR response and restarts hunting at the word after the false
sync, so a sync word in the route or command word is found. Those two words count as discarded words
when they are not sync words.

Checks after the CRC word
~~~~~~~~~~~~~~~~~~~~~~~~~

The framer computes the CRC 32 bits per clock. Command packets are stored whole in the framer and leave
it only after every check has passed. The checks are made in this order, and the first failure decides
the response:

1. CRC: the CRC word must match (``crc_errors``, CRC_ERROR).
2. Sequence: the sequence number must equal the port's expected value. The expected value is 0 after
   every reset of the port and advances by one (modulo 256) on each accepted packet only. A packet
   whose number equals the expected value minus one is a duplicate when the port has accepted a packet
   since its last reset (``duplicates``, DUPLICATE). Any other number is a sequence error
   (``seq_errors``, SEQ_ERROR). After a reset, number 255 is therefore a sequence error.
3. Address (``addr_errors``, ADDR_ERROR): a unicast dest must be a node of the build or 31. Root opcodes
   need dest 31 and broadcast 0, and node opcodes must not use dest 31. With broadcast 1, dest must be
   0, the node mask must be non-zero and name only existing nodes, and the opcode must allow multicast.
   With broadcast 0 the node mask must be zero. The slot mask must follow the opcode's rule (zero, at
   least one, or exactly one slot), and root opcodes need a zero slot mask. Scan data is an address
   error on the TAP port.

A packet that fails a check has no effect except the increment of its counter and one error response
from the framer (route word of the root, command word with the received opcode and sequence number,
length 0, the status). Fields of the command word that had not arrived when the packet was given up are
zero. The response bit is set in every response, so such a response carries opcode 0x80. Each failed
packet increments exactly one counter, that of the status it is answered with. A
packet that passes is counted in ``accepted`` and executed.

Scan data packets
~~~~~~~~~~~~~~~~~

Scan data packets (opcode SCAN_DATA) come only from the parallel port and are cut-through. Their
sequence and address are checked on the header. If both pass, the payload is forwarded as it arrives
and the packet's last flit carries the verdict: pass, CRC fail or aborted. Nodes shift a packet only
after its verdict says pass. The expected sequence number advances at the tail, and only on pass. A
scan packet that fails a header-time check has its payload dropped in the framer and is answered at its
end (CRC_ERROR if its CRC also failed, otherwise the header-time error). A scan packet that passes has
no response. One that fails its CRC after its start has left is answered with CRC_ERROR.

Giving up a packet
~~~~~~~~~~~~~~~~~~

The idle limit gives up a packet when the gap between two of its words, from its sync word on, exceeds
``limit`` clocks. Only clocks in which the framer could take a word count, so a framer held by its own
egress reservation or store never times a packet out. It is enabled separately for scan data packets (on after reset) and for command packets
(off after reset). Until its command word has arrived a packet counts as a command packet. A
given-up packet counts in ``timeouts`` and is answered with TIMEOUT. A reset of the port also gives up a
partial packet, counted in ``reset_drops`` with no response. A given-up scan packet whose start has left
the framer ends with an aborted tail, so no path is left open.

Input timing
~~~~~~~~~~~~

A framer takes a word in every clock except the following:

- the clock after a command word, in which the header is checked
- the clocks of a reservation request up to and including its grant (see Egress reservations and
  epochs). A passing header, a header error and a timeout before the header check each make one
  request.
- clocks in which the framer's store of command packets (68 words, two longest command packets) has
  at most one free word while the command word or the payload of a command packet is due
- clocks in which an error response waits because the framer already holds two that the egress has
  not taken

The clock after a CRC word hunts, so a sync word that follows the CRC word at once starts the next
packet. A packet of n words therefore takes n + 2 clocks when the egress grants at once and the
framer's outputs are not stalled, whether it passes or fails its checks.

Egress reservations and epochs
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Each port has an egress buffer of 128 words. When a framer accepts a header it reserves room for the
largest response of the packet's opcode in either build plus four words (sync, route, command and
CRC), and it takes no further word until the reservation is granted. A header error reserves four
words. The reservation is released when the response is queued, or at the tail of a scan packet that
passed. So the egress never refuses a response, and the ring never waits on a slow or stopped reader.
A reader that stops reading stalls only its own port's input.

Each port has a 2-bit epoch, advanced by each reset of that port alone (the TAP reset). Packets are
tagged with their port's epoch as they leave their framer, so a TAP packet that waits at the injection
across a TAP reset still runs, and its response is dropped and counted in ``stale_drops``. Responses
whose epoch is no longer current are dropped at the egress and counted in the port's ``stale_drops``.

Every fourth TAP reset brings the epoch back to a value it had before. When a TAP reset makes the
epoch a value that a response still on its way carries (the response to a TAP packet that started to
leave its framer a multiple of four TAP resets earlier), the TAP port waits until every such response
has reached the egress. While it waits, no further TAP packet starts to leave its framer, a packet
already leaving finishes, and every ring or root response for the TAP is dropped and counted in
``stale_drops``. The framer goes on taking words as long as it has room, so the host sees PACKET
capture in_ready as 0 once the framer is full. Its packets that pass their checks are answered after
the wait, and its own error responses are not held. The wait lasts until the last owed response has
reached the egress, for example until a FUSE_PROGRAM that holds the root ends, and the parallel port's
traffic ahead of that command adds to it. The parallel port is not held. A TAP reset during the wait
applies the same rule to the next epoch value, so it ends the wait unless that value is owed too.

The TAP reset also drops every response queued for the TAP, in the egress buffer or in the outbound
FIFO, and counts each response of which a word is dropped once in the TAP port's ``stale_drops``, a
response partly fetched through PACKET included. A response whose last word was removed less than
10 ns before ``trst_n`` falls may still be counted.

Injection, fences and multicast
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Accepted packets of the two ports are injected whole, alternating between the ports when both wait.
The order between the ports is otherwise free. Root commands (dest 31) go to the root controller and
every other packet to the ring.

A root command is a fence for the whole block. It waits until every ring command already injected from
either port has been answered, and no ring packet is injected from either port while it waits or runs.
So a fuse program follows earlier repair-register writes, and a budget change follows earlier starts.
SCAN_CAPTURE is the one exception. Scan data packets may be injected while the root holds it, and
ring commands may not. The injection also parks one more SCAN_CAPTURE, which passes to the root once
the root is free and every ring command injected before it has been answered (see Scan).

A ring command from the TAP port that the fence holds is left in its framer, so the parallel port's
scan data is injected past it. While it waits, the injection takes no root command from the parallel
port, SCAN_CAPTURE included, so the TAP command waits only for the root commands held, parked or
already taken when it arrived. A ring command from the parallel port waits inside the injection and
holds the packets of both ports behind it.

Scan data packets are posted. They travel the whole ring and return to the root, which counts their
tails. A node takes its slice of a scan data packet when it is the packet's unicast destination or is in
its broadcast mask. Such a node forwards the packet's tail only after its scan unit has taken it, so a
tail back at the root means that every node has the packet staged or dropped. Scan data packets come
only from the parallel port, whose epoch is always zero, and have no response on the ring, so their
epoch tag carries the capture count described under Scan.

The ring carries each word on a command and a response channel with credit flow control. A response
crosses a node in two clocks and a command packet leaves a node in the clock after its last word has
arrived there.

A multicast command is delivered to every node of its mask. Each node answers it with a node response,
and the root merges them into one response when every node of the mask has answered. The merge table
has 8 entries, and injection holds a multicast while the table is full. The merged response has
length 3.

.. list-table:: Merged response payload
   :header-rows: 1

   * - word
     - contents
   * - 0
     - bits 31:16 error bitmap (nodes whose status was not OK), bits 15:0 responder bitmap
   * - 1
     - OR of the nodes' flag words
   * - 2
     - sum of the nodes' count words

The merged status is OK when the error bitmap is zero and NODE_ERROR otherwise. Responses from one node
come back in its command order. Responses from different nodes may arrive in any order and are matched
by sequence number, so merged responses on one port also leave in any order. A part that reaches
the table for an entry completed or freed since its lookup, from a node outside the mask, or from a
node that already answered is dropped, so it never changes a merged response.

Commands
--------

.. list-table:: Opcodes
   :header-rows: 1

   * - opcode
     - name
     - target
     - multicast
     - slot mask
     - payload words
     - response payload words
   * - 0x01
     - NOP
     - node
     - yes
     - zero
     - 0
     - 2
   * - 0x02
     - ECHO
     - node
     - no
     - zero
     - 0 to 32
     - same as the request
   * - 0x10
     - CONFIG_ALG
     - node
     - yes
     - zero
     - 2 to 17
     - 2
   * - 0x11
     - START
     - node
     - yes
     - at least one
     - 2
     - 2
   * - 0x12
     - STOP
     - node
     - yes
     - at least one
     - 0
     - 2
   * - 0x13
     - RESUME
     - node
     - yes
     - at least one
     - 0
     - 2
   * - 0x14
     - SET_BP
     - node
     - yes
     - zero
     - 3 to 13
     - 2
   * - 0x15
     - CLEAR_BP
     - node
     - yes
     - zero
     - 1
     - 2
   * - 0x16
     - READ_STATUS
     - node
     - no
     - zero
     - 0
     - 21
   * - 0x17
     - READ_FAIL
     - node
     - no
     - exactly one
     - 1
     - 1 + 7 per record
   * - 0x18
     - CLEAR_STATUS
     - node
     - yes
     - at least one
     - 0
     - 2
   * - 0x20
     - RUN_RA
     - node
     - yes
     - at least one
     - 0
     - 2
   * - 0x21
     - READ_RA
     - node
     - no
     - exactly one
     - 0
     - 3
   * - 0x22
     - APPLY_RA
     - node
     - yes
     - at least one
     - 0
     - 2
   * - 0x23
     - READ_REPAIR
     - node
     - no
     - exactly one
     - 0
     - 2
   * - 0x24
     - WRITE_REPAIR
     - node
     - no
     - exactly one
     - 2
     - 2
   * - 0x28
     - SET_ECC
     - node
     - yes
     - at least one
     - 2
     - 2
   * - 0x29
     - CLEAR_ECC
     - node
     - yes
     - at least one
     - 0
     - 2
   * - 0x2A
     - READ_ECC
     - node
     - no
     - exactly one
     - 1
     - 6 + 2 per entry
   * - 0x30
     - SCAN_CONFIG
     - node
     - yes
     - zero
     - 2
     - 2
   * - 0x31
     - SCAN_DATA
     - node
     - yes
     - zero
     - shift vectors, up to 256
     - none when it passes
   * - 0x32
     - SCAN_READ
     - node
     - no
     - zero
     - 0
     - 4
   * - 0x40
     - ROOT_STATUS
     - root
     - no
     - zero
     - 0
     - 4
   * - 0x41
     - READ_COUNTERS
     - root
     - no
     - zero
     - 0
     - 20
   * - 0x42
     - SET_IDLE
     - root
     - no
     - zero
     - 2
     - 0
   * - 0x43
     - SET_BUDGET
     - root
     - no
     - zero
     - 1
     - 1
   * - 0x44
     - SET_RANKS
     - root
     - no
     - zero
     - A / 4
     - 0
   * - 0x45
     - READ_POWER
     - root
     - no
     - zero
     - 0
     - 2 + 2 x ceil(A / 32)
   * - 0x48
     - SCAN_CAPTURE
     - root
     - no
     - zero
     - 0
     - 0
   * - 0x50
     - CHAIN_LOAD
     - root
     - no
     - zero
     - 0
     - 1
   * - 0x51
     - CHAIN_CAPTURE
     - root
     - no
     - zero
     - 0
     - 1
   * - 0x52
     - FUSE_PROGRAM
     - root
     - no
     - zero
     - 0
     - 1
   * - 0x53
     - FUSE_VERIFY
     - root
     - no
     - zero
     - 0
     - 1
   * - 0x54
     - FUSE_BOOT
     - root
     - no
     - zero
     - 0
     - 1
   * - 0x55
     - FUSE_READ
     - root
     - no
     - zero
     - 1
     - 2

The payload limit that the header check applies is the largest count in the table (for example 17 for
CONFIG_ALG, 13 for SET_BP, and 16 for SET_RANKS in both builds). At its target, a payload whose length
differs from the one the command needs (START 2, SET_BP 13 with data compare and 3 without, CLEAR_BP 1,
READ_FAIL 1, WRITE_REPAIR 2, SET_ECC 2, CLEAR_ECC 0, READ_ECC 1, CONFIG_ALG n + 1, SCAN_CONFIG 2, SET_IDLE 2, SET_BUDGET 1), a reserved bit
that is set, an operation kind of 3, a background code above 4 or a capture pulse count of zero is
PARAM_ERROR. A node checks the state first, then the parameters, then the budget, and answers with the
first failure.

The response lengths in the table are those of a unicast command. A multicast command (broadcast 1)
gets the merged response described under Injection, fences and multicast, even when its mask names one
node.

Node commands
~~~~~~~~~~~~~

A node executes its commands strictly in arrival order and answers each with one response. A command
that is not valid for the state of its target gets an error status and has no effect on that node. A
command naming several slots is executed on all of them or on none. Every multicast-capable opcode
answers at each node, unicast or multicast alike, with two payload words: the flag word (bits 3:0 the slots that
acted, bits 7:4 the slots refused) and the count word (the number of slots that acted). Commands that
do not act on slots (NOP, CONFIG_ALG, SET_BP, CLEAR_BP, SCAN_CONFIG) answer with both words zero. A
refused command sets the refused bits for every slot of its mask and acts on none. WRITE_REPAIR answers
with the repair words in force after the command, whether it was refused or not. Other refused commands
of the node and the root answer with no payload, except SET_BUDGET, which always returns the budget in
force.

Array states
^^^^^^^^^^^^

.. list-table:: Array states
   :header-rows: 1

   * - code
     - state
     - meaning
   * - 0
     - IDLE
     - after reset or CLEAR_STATUS
   * - 1
     - WAITING
     - started, waiting for a power grant
   * - 2
     - RUNNING
     - issuing operations
   * - 3
     - STOPPING
     - a stop was requested, issued operations are draining
   * - 4
     - STOPPED
     - drained, resumable
   * - 5
     - DONE
     - the algorithm has finished

An array holds its power weight from its grant until DONE or CLEAR_STATUS. It keeps it while stopped.

CONFIG_ALG
^^^^^^^^^^

CONFIG_ALG loads the node's microcode store, which its four sequencers share. Word 0 is the header and
words 1 to n are the elements.

.. list-table:: Algorithm header
   :header-rows: 1

   * - bits
     - field
   * - 4:0
     - element count n, 1 to 16; the payload length must be n + 1
   * - 11:5
     - zero
   * - 15:12
     - stride exponent k for the stride order, at most the address width minus one
   * - 31:16
     - zero

.. list-table:: March element word
   :header-rows: 1

   * - bits
     - field
   * - 31
     - 0 for a march element
   * - 30:29
     - address order: 0 up, 1 down, 2 complement, 3 stride
   * - 28:26
     - index of the last operation (0 to 7)
   * - 25:2
     - operation i in bits 3i+4:3i+2, as {kind[1:0], polarity}
   * - 1:0
     - zero

A pause element has bit 31 set, bits 30:24 zero and the pause length in clocks in bits 23:0. A length
of zero takes one clock. Operation
kinds are 0 read, 1 write and 2 read-during-write. Read with polarity p expects background data XOR p.
Write with polarity p writes background XOR p. Read-during-write with polarity p writes background XOR p
on the write port and in the same cycle reads the same address on the read port, expecting the old value
background XOR (not p). It is allowed only on 1R1W arrays.

For every address of an element, all its operations are issued before the next address. The orders
visit each of the N addresses once.

- Up: 0, 1, ..., N-1. Down: N-1, ..., 0.
- Complement: step i gives i/2 for even i and N-1-(i-1)/2 for odd i (0, N-1, 1, N-2, ...).
- Stride: step counter c rotated left by k within the address width, so consecutive steps differ by 2^k
  (0, 2^k, 2 x 2^k, ..., then 1, 1 + 2^k, ...).

CONFIG_ALG is refused with STATE_ERROR while any array of the node is waiting, running, stopping or
stopped, because a started array reads the shared store. A count of 0 or above 16, a length other than
n + 1, a stride exponent of the address width or more for any slot of the node, or a non-zero reserved
field is PARAM_ERROR.

START
^^^^^

.. list-table:: START payload
   :header-rows: 1

   * - word
     - bits
     - field
   * - 0
     - 0
     - diagnosis mode (1) or production mode (0)
   * - 0
     - 1
     - raw view (1) or repaired view (0)
   * - 0
     - 2
     - stop on fail
   * - 0
     - 5:3
     - background: 0 solid, 1 checkerboard, 2 row stripe, 3 column stripe, 4 programmed word
   * - 0
     - 6
     - ECC view (ECC arrays only, with bit 1 clear)
   * - 0
     - 31:7
     - zero
   * - 1
     - 31:0
     - programmed background word

Background bit b of row r is 0 (solid), (r XOR b) AND 1 (checkerboard), r AND 1 (row stripe),
b AND 1 (column stripe), or word bit (b mod 32). In the raw view b counts physical columns 0 to W+1
(the spare columns are W and W+1), in the repaired view logical columns 0 to W-1, and in the ECC view
data bits 0 to D-1.

START is refused with STATE_ERROR unless every masked array is IDLE or DONE. It is refused with
PARAM_ERROR if no algorithm was configured, if the algorithm has a read-during-write operation and a
masked array is single-port, or if a reserved field is set. It is refused with BUDGET_ERROR if a masked
array's weight exceeds the node's copy of the budget. An accepted START clears the array's fail FIFO,
counters and stop point, and the array waits for its grant.

Views. In the raw view rows are physical and include both spare columns. The two spare rows sit in their
own RAM and receive exactly the operations of main rows 0 and 1, in the same cycles. So every element
takes N operation cycles in both views. In the repaired view rows are logical and pass through the
spare-row CAM and the column steering, exactly as functional accesses do.

Modes. Each array's fail FIFO holds 8 records. In diagnosis mode a read issues only when its array's
fail FIFO has a slot reserved for it (two on raw-view rows 0 and 1), so no fail is ever dropped. A lack
of slots stalls issue and is not a stop. In production mode nothing throttles issue, and records beyond
the FIFO's room are counted in ``dropped`` and discarded.

STOP, RESUME and CLEAR_STATUS
^^^^^^^^^^^^^^^^^^^^^^^^^^^^^

A stop request (stop on fail, a breakpoint hit or STOP) stops issue at once. Every operation already
issued completes and its fails are recorded in order. The stop point is the first operation never
issued, and RESUME continues exactly there. Operations are never replayed, so the fail stream across any
number of stops and resumes equals the stream of an uninterrupted run. A stop requested during a pause
takes effect at the end of the pause. A stop that arrives before a pause starts stops in front of the
pause, which then runs whole after RESUME. A stop on a waiting array stops it before its first
operation, keeping its place in the power queue.

How many operations issue after the one that causes a stop at compare (a failing read with stop on
fail, or a data breakpoint) is set by the pipeline and is not fixed here. A fail or breakpoint stop
whose stop point lies past the last operation leaves the array DONE, still reporting the stop cause with
a stop point of zero, and RESUME is then refused. This includes a stop requested during a pause that
follows the last operation. The array stays RUNNING through that pause and enters DONE at its end.

STOP acts on an array only while the last operation of its run is still to be issued. The last
operation is the final operation of the last element that has operations, and a pause after it does
not count. The node controller decides in the clock in which it decodes the STOP, which is the clock
after the command's last word reaches it, and the sequencer stops issue in the next clock.

.. list-table:: STOP at the end of a run
   :header-rows: 1

   * - last operation when the STOP is decoded
     - response
     - array
   * - not yet issued
     - OK, acted bit set
     - STOPPED with stop cause 4 (STOP command) and a stop point at or before the last operation.
       RESUME then finishes the run. A fail or breakpoint stop that reaches the sequencer in the same
       clock as the STOP or earlier is the cause instead
   * - issued in the decode clock or earlier (the STOP meets a trailing pause, the drain of the
       pipeline or a DONE array)
     - STATE_ERROR, refused bit set
     - no effect. The array ends DONE as it would without the STOP, and its stop cause and point are
       those of the other stops of the run

A run whose algorithm holds only pause elements has no operation, so STOP is refused for it in every
state. Because a command naming several slots acts on all of them or on none, a multicast STOP is
refused as a whole when one of its arrays has issued its last operation.

STOP is refused with STATE_ERROR unless every masked array is waiting or running and has its last
operation still to be issued. RESUME is refused unless every masked array is stopped. CLEAR_STATUS
returns stopped and done arrays to IDLE, empties their fail FIFOs, zeroes their counters and releases
their power. It acts on idle arrays too, and is refused for waiting, running or stopping arrays.

Note that a stop lengthens the time between accesses. For retention faults the stream equality holds
only when every stop is shorter than the retention time.

SET_BP and CLEAR_BP
^^^^^^^^^^^^^^^^^^^

Each node has two breakpoints. A breakpoint compares the logical row under a mask at issue, and
optionally the read data under a mask at compare. An address hit without data compare stops issue after
the hitting operation. With data compare, the hit is decided at compare and stops issue then.

.. list-table:: SET_BP payload
   :header-rows: 1

   * - word
     - contents
   * - 0
     - control: bit 0 breakpoint index, bit 4 vector form, bit 5 data compare, bits 7:6 slot (row
       form), other bits zero
   * - 1
     - row form: bits 11:0 row. Vector form: bits 4:0 vector register, bits 21:16 element
   * - 2
     - row form: bits 11:0 row mask, 1 compares the bit. Vector form: zero
   * - 3 .. 7
     - data value, logical bits 0 to 143, least significant word first (present with data compare).
       Bits 31:16 of word 7 are ignored
   * - 8 .. 12
     - data mask, 1 compares the bit (present with data compare). Bits 31:16 of word 12 are ignored

In the vector form, element e of vector register v lives in lane e mod K, bank v mod 2 and row
(v div 2) x E_L + (e div K), with one element per row, where E_L is the number of elements of one
register held per lane (4 in both builds). A node arms the breakpoint only when the lane is its own,
on the slot that holds that bank, with all row bits compared. Other nodes answer OK with zero flags
and keep the breakpoint they had at that index. The slot field is ignored in the vector form. The
vector form is normally sent as a multicast. A row at or beyond the slot's depth, or an element at or
beyond the number of elements of a register, is PARAM_ERROR.
The data compare takes the logical read data in the repaired view and the main row's data columns 0
to W-1 in the raw view. Read data is zero above the width, so a mask bit set there compares with zero.
Setting a breakpoint while its array runs takes effect at once. A breakpoint on a logical row that a
spare row replaces still fires, because breakpoints use the logical row.

CLEAR_BP payload bits 1:0 select the breakpoints to clear.

READ_STATUS
^^^^^^^^^^^

The response has a node word and five words per slot, slot 0 first.

.. list-table:: READ_STATUS response
   :header-rows: 1

   * - word
     - bits
     - field
   * - 0
     - 7:0
     - node number
   * - 0
     - 8
     - algorithm configured
   * - 0
     - 9
     - the node's ECC alarm
   * - 0
     - 10
     - some ECC array of the node has a nonzero uncorrectable count
   * - 0
     - 31:16
     - budget copy
   * - 1 + 5s
     - 2:0
     - array state
   * - 1 + 5s
     - 3
     - failed (a failing read since START)
   * - 1 + 5s
     - 4, 5, 6
     - diagnosis, raw view, stop on fail of the current run
   * - 1 + 5s
     - 7
     - ECC view of the current run
   * - 1 + 5s
     - 10:8
     - stop cause: 0 none, 1 fail, 2 breakpoint 0, 3 breakpoint 1, 4 STOP command
   * - 1 + 5s
     - 15:12
     - fail FIFO occupancy
   * - 1 + 5s
     - 19:16
     - stop point element
   * - 1 + 5s
     - 22:20
     - stop point operation
   * - 2 + 5s
     - 11:0
     - stop point row
   * - 2 + 5s
     - 31:16
     - dropped records
   * - 3 + 5s
     - 15:0, 31:16
     - failing reads, failing rows
   * - 4 + 5s
     - 15:0
     - failing columns
   * - 5 + 5s
     - 31:0
     - run cycles from grant to done, saturating

The stop cause and stop point are those of the latest stop of the run, and zero before its first stop.
START and CLEAR_STATUS clear them, and CLEAR_STATUS also clears the run flags. An array enters DONE
or STOPPED only after a fail or breakpoint stop from its last compare has reached it, so its stop
cause and point never change while it stays DONE or STOPPED. A new stop is reported in the clock in
which the array enters STOPPED or DONE, together with the state. While the array is STOPPING, or
waits for the end of a pause with a stop requested, the fields still show the previous stop of the run.
So the state and stop fields of one snapshot always belong together, whatever the order in which the
end of the run and the stop requests arrive.
Every word of the response is taken in the clock in which the node controller decodes the READ_STATUS,
so the response shows the node as it was in that one clock. Commands decoded earlier at the node have
taken effect in it and later ones have not. The dropped records and failing columns are taken one and
two clocks later, when they cover exactly the reads compared by the decode clock.
Counters saturate at their maximum and are cleared by START and CLEAR_STATUS. A read counts once in
failing reads when its main or its spare-row syndrome is non-zero. Failing rows count each (element,
row) pair with a failing read once, where a raw-view spare row counts as a row of its own. Failing columns
count the bits set in a sticky per-array map, the OR of every main and spare-row syndrome of the run.

READ_FAIL
^^^^^^^^^

READ_FAIL returns records from the head of one array's fail FIFO without removing them. Payload word 0
bits 3:0 hold the number of records the host received in its previous read of this array, which are
removed first, and bits 7:4 the most records to return (0 means 8). A host that lost a response reads
again with zero. An acknowledge count above the occupancy is PARAM_ERROR with no effect, and a maximum
above 8 is taken as 8. A host with no answer to a READ_FAIL sends the same packet again, with the same
sequence number and acknowledge count. A DUPLICATE answer then means the first one ran, and the next
READ_FAIL acknowledges zero. After a port reset the host reads with acknowledge zero and drops records it
already holds, which it can tell because no two records of a run have the same element, operation, row
and spare flag. Whether a READ_FAIL returns a record written in its own clock is free.

The response's word 0 holds the number of records returned n (bits 3:0), the records left in the FIFO
after the acknowledge (bits 7:4) and the dropped count (bits 23:8). Then come n records of seven words.

.. list-table:: Fail record
   :header-rows: 1

   * - word
     - bits
     - field
   * - 0
     - 31:30
     - slot
   * - 0
     - 29:26
     - march element
   * - 0
     - 25:23
     - operation index
   * - 0
     - 22
     - spare: a spare row served the read, or the record is a raw-view spare row
   * - 0
     - 21
     - register-file bank: word 1 is valid. It is clear for a raw-view spare-row record, whose word 1
       is zero
   * - 0
     - 15:12
     - ECC view: results of code words 0 (13:12) and 1 (15:14), zero otherwise
   * - 0
     - 11:0
     - logical row, or the spare row index for a raw-view spare row record
   * - 1
     - 15:8, 7:0
     - vector register, element
   * - 2 .. 6
     - 31:0
     - syndrome (read XOR expected), physical bits in the raw view and logical bits in the repaired
       view, least significant word first, zero above the width. The ECC view's layout is given under
       ECC-protected arrays

Records of one array are in issue order. In the raw view a read of main row 0 or 1 can produce two
records in one cycle, the main row's first. The interleaving of different arrays' records is free,
because each array has its own FIFO.

Repair registers
^^^^^^^^^^^^^^^^

Each array has a 44-bit repair register: two spare rows (valid and 12-bit row) and two spare columns
(valid and 8-bit column).

.. list-table:: Repair words (READ_REPAIR response, WRITE_REPAIR payload, READ_RA words 1 and 2)
   :header-rows: 1

   * - word
     - bits
     - field
   * - 0
     - 28, 27:16
     - spare row 1 valid, row
   * - 0
     - 12, 11:0
     - spare row 0 valid, row
   * - 1
     - 17, 16:9
     - spare column 1 valid, column
   * - 1
     - 8, 7:0
     - spare column 0 valid, column
   * - 0, 1
     - other bits
     - zero

A valid spare row replaces the logical row it names, with spare row 0 winning if both name one row.
Reads of that row then come from the winning spare row, and writes go to that spare row only and to the
main row. A valid spare column k replaces data bit ``column`` in every row by physical column W+k, with
spare column 0 winning on reads if both name one bit. On a repaired-view or functional write, physical
column W+k receives the logical bit it replaces, or zero when spare column k is not valid, and the data
columns receive their own logical bits. Both spare columns receive a bit that both name. WRITE_REPAIR
is refused with STATE_ERROR unless the array is IDLE or DONE, and with PARAM_ERROR for a row at or
beyond the depth, a column at or beyond the width, or a reserved bit set. Rows and columns are checked
whether or not their valid bit is set.

Redundancy analysis
^^^^^^^^^^^^^^^^^^^

RUN_RA analyses the fails of each masked array, which must be DONE after a raw-view run (STATE_ERROR
otherwise). READ_RA returns word 0 (bits 1:0 result: 0 not run, 1 no fails, 2 repaired, 3
unrepairable; bits 5:4 spare rows used, bits 9:8 spare columns used) and the solution in the two repair
words. The spare counts and the repair words are zero unless the result is repaired. APPLY_RA writes a
repaired result into the repair register (STATE_ERROR when the array is not IDLE or DONE or the result
is not repaired). START and CLEAR_STATUS return the result to not run. An
array whose fails all lie in spare cells is reported repaired with no spares used. The search takes
41 clocks per array, and the node takes no further command while it runs, so a READ_RA after
RUN_RA always sees its result. READ_RA is never refused. The search aims at the fewest spares, but it
may miss a repair that needs a failing spare line, in at most 1% of repairable arrays.

The analysis follows these rules.

- A fail on main row r in main column c needs row r or column c replaced.
- A fail of spare row j at column c makes spare row j usable only if column c is replaced (by a spare
  column, when c is a data column) and the spare row is not needed for it otherwise. A fail of spare row
  j in spare column k makes both unusable together.
- A fail in spare column k on main row r makes spare column k usable only if row r is replaced by a
  spare row. So a dead main row does not disable the spare columns.
- The exhaustive search tries all six orders of the spare types, gives the next spare of the current
  type to each uncovered fail, and keeps the solution with the fewest spares. An array is unrepairable
  when no assignment of the two spare rows and two spare columns covers every fail under these rules.
- Must-repair lines are found during the test: a row with more failing columns than usable spare
  columns left, and a column with more failing rows than spare rows left. The remaining failing cells
  go into an 8-entry table, and an overflow declares the array unrepairable.

Scan
^^^^

Each node drives 8 chains, shifted at a quarter of ``clk``. ``scan_clk``, ``scan_enable`` and ``scan_in``
are register outputs on ``clk``. Each shift and each capture pulse takes four clocks: ``scan_in`` and
``scan_enable`` change after the first edge, ``scan_clk`` rises after the second and falls after the
third, so the chains shift on the rising edge of ``scan_clk`` one clock after their data.

A shift vector has one bit per chain of the build and node n takes bits 8n to 8n+7. A scan data packet is a sequence of shift vectors (1 word each in
the small build, 4 in the large build), least significant word first. Each node stages its slice of a
packet in a double buffer and shifts it only after the tail's verdict says pass. A packet with any other
verdict is dropped unshifted. The next packet is staged while the previous one shifts.

SCAN_CONFIG payload word 0 holds the chain length in vectors (bits 15:0), the capture pulse count
(bits 19:16, 1 to 15) and the unload mode (bit 20: 0 MISR, 1 compare). Word 1 bits 7:0 are the node's
compare mask, 1 comparing that chain. In compare mode every shift vector is followed by an expected
vector of the same size. SCAN_READ returns the node's unload report, given under Unload.

SCAN_CONFIG does not wait for scan data injected before it, and it discards nothing that is staged.
The node takes the new settings in the clock after it executes the command. A packet that is staged
and has not started to shift is shifted under the new settings. A packet whose shift is under way at
that clock takes its remaining steps under the new mode and mask, so which of its vectors reach the
chains and its unload are not defined. A host that changes the settings sends SCAN_CONFIG when no earlier
scan data is staged, for example after a SCAN_CAPTURE has been answered with no scan data sent since.

Capture
"""""""

SCAN_CAPTURE is a root command. Like every root command it runs only after every ring command
injected before it has been answered, and no ring command is injected until it has been answered.
Scan data packets are not held by it. A SCAN_CAPTURE that reaches the injection while the root holds
another, or while a ring command injected before it is still unanswered, is taken into a one-entry
park, so the scan data behind it goes on. It passes to the root once the root is free and those ring
commands have been answered. A SCAN_CAPTURE that finds the park taken waits at the injection, and
holds every packet behind it. Once the root has taken the capture, it waits until the
tail of every scan packet injected before the capture has returned round the ring, then until every
node's scan-idle flag has been seen set for 4 consecutive clocks after its two-register sideband delay,
and then sends one strobe. Every node gives its capture pulses with scan enable low on the same clock,
and the capture's response follows the strobe.

A scan packet injected after the injection took SCAN_CAPTURE (handed to the root or parked) belongs to
a later pattern. It travels the ring as usual, and each node stages its slice in a free half of its
double buffer but shifts it only after the strobes it waits for, and after their capture pulses. Such a
packet never clears a node's scan-idle flag, so the capture does not wait for it, and loading the next
pattern overlaps the capture's wait. The injection tags every scan packet with the number of
SCAN_CAPTURE commands it has taken before it, modulo 4, and each node counts the strobes it has seen. A
packet whose count is ahead of the node's waits for the strobes between. The count is never more than
two ahead, because the injection holds at most the root's capture and one parked capture, and the
root's strobe reaches every node before it answers.

Packets fill the two halves in turn, and a node takes a head when the half next in turn is empty. In
the large build it also takes it when that half is shifting, because a node's slice arrives at one
entry per four words, no faster than the shift reads it, so the new packet fills the half behind the
shift. A head that finds the half still waiting to shift stalls on the ring's credits. Nothing staged
is ever overwritten before it has shifted, or dropped. When the loads of later patterns arrive before
the capture's strobe:

- a packet at a node is staged in the half that the current pattern's last packet does not use, or in
  the large build behind that packet's shift, and waits for its strobe,
- a packet that finds both halves taken waits with its head in the node's router until a half is free
  (in the large build, until the current pattern's last packet starts to shift). The ring, the
  injection and the parallel port's input stall behind it meanwhile,
- ring commands from either port wait at the injection until the held and the parked capture have been
  answered. A TAP ring command waits in its framer, so the parallel port's loads go on past it, but
  the parallel port's next SCAN_CAPTURE then waits at the injection until the TAP command has been
  injected, and holds the loads behind it. A ring command of the parallel port waits inside the
  injection and holds every packet behind it.

A waiting TAP command never goes ahead of a parked SCAN_CAPTURE. The next pattern's loads, injected
behind the parked capture, can fill both halves at a node and stall the command channel until the
capture's strobe, so a command injected behind them would not be answered, and the capture would wait
for that answer. A capture leaving the park waits for the answers of the ring commands injected
before it, because it may have been parked while they were on the ring. The ring protocol model finds
a strobe ahead of such an answer when the park hands its capture straight to the root.

When the captures are sent on the parallel port with the loads, the third pattern's load may reach the
nodes before the first strobe, because the second SCAN_CAPTURE waits in the park. The fourth pattern's
load follows the third SCAN_CAPTURE, which waits at the injection until the first has been answered. A
SCAN_CAPTURE sent on the TAP port is not ordered against the parallel port's loads, so the pattern that
such a load joins depends on the order in which the injection takes the two packets.

Unload
""""""

The capture pulses leave an unload window of ``chain length`` shifts. Only shifts in the window feed the
MISR or the compare, so shifts before the first capture after SCAN_CONFIG unload nothing. In MISR mode
every unload shift feeds the outputs of chains 0 to 7 into the MISR in turn, whatever the compare mask.
The MISR is x^32 + x^22 + x^2 + x + 1. Per bit it shifts left by one and, when bit 31 XOR the chain
output is 1, XORs in ``0x0040_0007``. In compare mode the vectors of one packet alternate stimulus and
expected, and a packet with an odd number of vectors shifts its last stimulus without a compare. An
expected vector is compared with the chain outputs of its stimulus's shift under the compare mask, and
ignored outside the window. SCAN_CONFIG clears the MISR, the fail count, the first failing index and the
sticky fail bits, and ends any unload window. After reset a node gives one capture pulse per strobe and
has a chain length of 0 until its first SCAN_CONFIG.

.. list-table:: SCAN_READ response payload
   :header-rows: 1

   * - word
     - contents
   * - 0
     - MISR
   * - 1
     - bits 15:0 compare fail count, the number of unload shifts with a masked difference, saturating
       at 65,535
   * - 2
     - bit 31 a compare failed, bits 15:0 the index of the first failing unload shift, counted from 0
       at SCAN_CONFIG across every capture, saturating at 65,535
   * - 3
     - bits 7:0 sticky per-chain fail bits

SCAN_READ returns the report as it stands when the node executes it. Scan data behind it on the ring
is not delivered to the scan unit until it has been answered, but scan data injected before it may still
be staged or shifting. A SCAN_READ sent after a SCAN_CAPTURE has been answered, with no scan data
injected between them, sees every shift of the packets injected before that capture.

Root commands
~~~~~~~~~~~~~

.. list-table:: Root command payloads and responses
   :header-rows: 1

   * - command
     - payload
     - response
   * - ROOT_STATUS
     - none
     - word 0 bit 0 boot done, bit 1 boot error. Word 1 bits 7:0 nodes, 15:8 arrays, 23:16 chains.
       Word 2 budget in force. Word 3 bits 3:0 merge table entries in use
   * - READ_COUNTERS
     - none
     - 9 counters of the parallel port then 9 of the TAP port, in the order accepted, hunt_discards,
       crc_errors, header_errors, seq_errors, duplicates, addr_errors, timeouts, reset_drops, then
       stale_drops of the parallel port and of the TAP port, one 16-bit counter per word in bits 15:0
   * - SET_IDLE
     - word 0 parallel port, word 1 TAP port: bits 19:0 limit in clocks, bit 30 enabled for command
       packets, bit 31 enabled for scan data. After a core reset both limits are 1,024 clocks. The TAP
       reset keeps both words
     - no payload
   * - SET_BUDGET
     - word 0 bits 15:0 budget, bits 31:16 reserved
     - word 0 the budget in force. BUDGET_ERROR if the new budget is below the weight of an array
       that is started and not done (waiting, running, stopping or stopped), or below the weight in use
   * - SET_RANKS
     - A / 4 words, rank of array 4i+j in bits 8j+7:8j of word i
     - no payload. PARAM_ERROR for another length
   * - READ_POWER
     - none
     - word 0 budget, word 1 weight in use, then the granted bitmap and the waiting bitmap, each
       ceil(A / 32) words, array 0 in bit 0
   * - SCAN_CAPTURE
     - none
     - no payload
   * - CHAIN_LOAD, CHAIN_CAPTURE
     - none
     - word 0 the chain CRC
   * - FUSE_PROGRAM, FUSE_VERIFY, FUSE_BOOT
     - none
     - word 0 bits 7:0 signature words, the header included (so 1 for blank fuses or a signature with
       no entry), bits 15:8 corrected bits, bits 23:16 words taken from copy B
   * - FUSE_READ
     - word 0 bits 5:0 fuse word address
     - the 32 data bits and the 7 check bits of that fuse word

Counters are 16 bits, saturate and are cleared only by the core reset. The TAP reset clears nothing at
the root. READ_COUNTERS takes all its words in the clock in which the root controller executes it, the
clock after its last word reaches the root controller, so a count made later appears in the next read.
A READ_COUNTERS packet counts itself among the accepted packets of its port.

SET_IDLE writes both ports' settings at once, in the clock after its last word reaches the root
controller. A packet under way on either port is judged by the new limit and enables from the next
clock, and the idle clocks it has already waited still count, so a packet whose gap is already past a
new, lower limit is given up in the next clock in which its framer could take a word. A SET_IDLE
refused with PARAM_ERROR changes nothing.

SET_RANKS writes each payload word's ranks as the word reaches the root controller, and the scheduler
picks with a new rank from the second clock after its word arrives. The new ranks apply to arrays
already waiting as well as to later starts, and a grant already made stands. A pick made while the
payload arrives can see some ranks new and some old. A SET_RANKS of the wrong length changes no rank.

Power
-----

Each array has a weight of (width + 2) x ports, where a 1R1W array has two ports. A started array raises
a request and runs when granted. It releases its weight when done or cleared, and keeps it while stopped.
The scheduler grants at most one array every two clocks: the best-ranked waiting array whose weight
fits the budget left after the grant still in flight. The rank is 8 bits, lower first, with ties to the
lower array index. After reset the rank is 12 - log2(depth), so the longest runs go first. The host can
load ranks from its own packing with SET_RANKS. Releases are applied one per clock. The weight in use
never exceeds the budget.

The weight in use is the sum of the weights of the granted arrays and of the arrays whose granted bit
has cleared and whose release has not yet been applied. A waiting array holds none, however long
it waits behind stopped arrays that keep theirs. A waiting array that is stopped keeps its request, so
it can be granted while it is stopped and holds its weight from that grant on. A stopped array
therefore holds power only if it was granted before or during its stop. Because START refuses an
array heavier than the budget and SET_BUDGET refuses a budget below a started array's weight or the
weight in use, a SET_BUDGET that keeps or raises the budget in force is always accepted.

The model's lower bound for a full run is the largest of three terms, for a budget B, arrays with weight
w_a and run time t_a, and array types k (arrays with equal weight and run time, n_k of them):

- the sum over arrays of w_a x t_a, divided by B,
- the longest single t_a,
- for each type k, ceil(n_k / floor(B / w_k)) x t_k.

The full large-build run must take no more than 110% of this bound, at the reset budget and two others.

Repair chain and fuses
----------------------

The repair registers of all arrays form one serial chain, from the root through node 0 slot 0, node 0
slot 1, and on to node N-1 slot 3, and back to the root, shifted one bit per clock. Each segment shifts
the register's packed form (col1, col0, row1, row0, 44 bits) with its most significant bit leaving
first. Each field is {valid, row or column}, with the valid bit most significant.

Every node registers the shift, update and capture controls together with the bit entering it, and
drives its four segments from those registers. Node n therefore acts on a control n + 1 clocks after
the root drives it. The root registers the bit leaving node N-1, so the bit that leaves the last
segment on a shift reaches the root N + 1 clocks after the root drove that shift. Controls keep their
order and spacing at every node, so the chain holds exactly 44 bits per array and behaves as one shift
register. The root waits for the last returning bit of a pass before it compares CRCs or starts the
next step.

A load shifts the whole chain twice with the same data. During the second pass the root computes
the CRC-32 of the bits returning from the chain and compares it with the CRC of the bits sent, and only
on a match pulses update, which copies every segment into its active register. Then a capture pass copies
every active register back into the chain, shifts it out and compares its CRC with the CRC sent. Only on a
match does the load count as done. Otherwise the root loads once more, and reports CHAIN_ERROR (or
``boot_error`` at boot) if the second attempt also fails. An update made by the first attempt stands,
so after a failed load the repair registers hold either all their earlier values or all the values
sent. The chain CRC is the reflected CRC-32 of the
bit stream, one bit per clock, from all ones, inverted at the end.

The fuse signature lists only repaired arrays. Word 0 holds 0xA5 in bits 31:24 and the entry count in
bits 7:0. Each entry is two words: word 0 holds the array number in bits 31:26, spare row 1 (valid and
row) in bits 25:13 and spare row 0 in bits 12:0; word 1 holds spare column 1 in bits 17:9 and spare
column 0 in bits 8:0. A signature longer than 32 words does not fit and is a FUSE_ERROR.

Each 32-bit signature word is stored as a 39-bit fuse word with a (39,32) SECDED code. The 32 data bits
fill the positions of a Hamming code numbered 1 to 38 that are not powers of two, in order. Check bit i
(i = 0 to 5) is the XOR of the data bits whose position has bit i set, and check bit 6 is the XOR of all
38 bits. The fuse word is {check[6:0], data[31:0]}. Copy A occupies fuse words 0 to 31 and copy B words
32 to 63. FUSE_PROGRAM captures the chain, compresses it and programs copy A and then copy B, and then
verifies by reading both back. FUSE_VERIFY only reads back and compares.

At boot, after every core reset, the controller reads copy A, corrects single-bit errors, takes a word
from copy B where copy A has a double error, decompresses the signature and loads the chain. A word that
is uncorrectable in both copies, or a header that is not valid, ends boot with ``boot_error``. Blank
fuses (all zero) are a valid empty signature. Boot then ends with ``boot_done``.

The fuse macro has a serial interface clocked by ``fuse_clk`` (a quarter of ``clk``). A transaction
starts with ``fuse_select`` rising. The controller sends, least significant bit first on ``fuse_data_out``
at rising edges, a 2-bit operation (1 read, 2 program) and a 6-bit word address. A read returns the 39
bits of the word on ``fuse_data_in`` on the next 39 rising edges. A program sends the 39 bits and then
waits while ``fuse_busy`` is high. A programmed bit can only go from 0 to 1. ``fuse_select`` falls to
end the transaction.

``fuse_clk`` runs continuously. The controller changes ``fuse_select`` and ``fuse_data_out`` only while
``fuse_clk`` is low, at the ``clk`` edge at which ``fuse_clk`` falls or at which a core reset takes
them low, and the macro samples them at rising edges. The first rising edge with
``fuse_select`` high takes operation bit 0, so the header occupies rising edges 1 to 8. The macro
drives read bit j after rising edge 9 + j, and the controller samples it before the next rising edge.
Program bit j is sampled at rising edge 9 + j, and ``fuse_busy`` rises at edge 47 and stays high while
the word is programmed. ``fuse_select`` stays low for at least one rising edge between transactions. A
program whose ``fuse_busy`` stays high for 65,536 ``fuse_clk`` periods ends the command with FUSE_ERROR.
A transaction starts only while ``fuse_busy`` is low, because a program cut off by a core reset can
leave the macro busy. One that finds it high for 65,536 ``fuse_clk`` periods is not started and ends
its command with FUSE_ERROR, or boot with ``boot_error``.

A core reset ends a transaction at once. ``fuse_clk``, ``fuse_select`` and ``fuse_data_out`` are low
from the second rising edge of ``clk`` after ``rst_n`` falls until the reset is released, so the macro
sees ``fuse_select`` low at its next rising edge. After the release ``fuse_clk`` starts low and boot
begins a read as soon as ``fuse_busy`` is low. A FUSE_PROGRAM cut off by a core reset has no response. Words whose transaction had not
begun keep what they held, and what the word in progress holds depends on the macro.

Root copy and commands
~~~~~~~~~~~~~~~~~~~~~~

The root keeps its own copy of the whole chain. Boot fills it from the fuses, and CHAIN_CAPTURE,
FUSE_PROGRAM and FUSE_VERIFY fill it from the active registers. After a boot or FUSE_BOOT that fails,
the root copy is not defined until it is filled again. The commands use it as follows:

- CHAIN_CAPTURE pulses capture and shifts the chain out into the root copy, then captures and shifts it
  out once more and compares the two CRCs. A mismatch repeats the pair once and then gives CHAIN_ERROR.
  Word 0 of the response is the CRC of the captured bits.
- CHAIN_LOAD loads the root copy into the chain with the checked load above. Word 0 of the response is
  the CRC of the bits sent.
- FUSE_PROGRAM runs CHAIN_CAPTURE, compresses the root copy and programs the n words of the signature
  into words 0 to n-1 of each copy. It then reads those words back and compares all 39 bits of each
  with the word programmed.
- FUSE_VERIFY runs CHAIN_CAPTURE and compresses in the same way, and then only reads back and compares.
- FUSE_BOOT clears the root copy and reruns the boot sequence. ``boot_done`` stays high, and
  ``boot_error`` takes the new outcome.
- FUSE_READ returns one fuse word as stored, without correction. Word 1 holds the check bits in bits
  6:0.

CHAIN_LOAD, FUSE_PROGRAM and FUSE_BOOT are refused with STATE_ERROR while any array is waiting, running,
stopping or stopped, because each of them can rewrite repair registers. A payload of the wrong length,
or a FUSE_READ address word with a bit above bit 5 set, is PARAM_ERROR. The state is checked first. A
failed chain check answers CHAIN_ERROR, and a signature that does not fit, a verify difference or an
uncorrectable or invalid signature answers FUSE_ERROR. Refused and failed commands carry no payload.

An array is listed in the signature when any of its four valid bits is set, in increasing array order,
so at most 15 arrays fit. A header is valid when it is all zero, or when bits 31:24 hold 0xA5, bits
23:8 are zero and the count is at most 15. Boot reads the header and then only the words it calls for.
An entry that names an array at or beyond A, or has a bit above bit 17 of its second word set, makes the
signature invalid. In word 0 of the FUSE_PROGRAM, FUSE_VERIFY and FUSE_BOOT responses, bits 15:8 count
every single-bit correction in every word read, check bits and words of copy B included, and bits
23:16 the words taken from copy B. Program and verify compare whole words, so they return zero in
both fields. After a fuse error the chain is not loaded, so the repair registers keep their values
(zero after a core reset).

TAP
---

The TAP follows IEEE 1149.1 with a 4-bit instruction register. Capture-IR loads 0101. IDCODE is the
reset instruction.

.. list-table:: Instructions
   :header-rows: 1

   * - code
     - instruction
     - data register
   * - 0010
     - IDCODE
     - 32-bit identification, a parameter of ``tmb_top`` (default 0x07B51001; the manufacturer field is
       left for the integrator)
   * - 1000
     - PACKET
     - 34-bit packet register
   * - 1001
     - STATUS
     - 32-bit status snapshot
   * - 1111
     - BYPASS
     - 1-bit bypass
   * - other codes, 0000 (EXTEST) included
     - BYPASS
     - 1-bit bypass; this block has no boundary register

The PACKET register exchanges one word each way per scan. Bits are shifted least significant first.
The crossing holds an inbound and an outbound FIFO of 8 words each.

.. list-table:: PACKET register
   :header-rows: 1

   * - bits
     - captured (to the host)
     - shifted in (from the host)
   * - 0
     - in_ready: a slot of the inbound FIFO is reserved for this scan
     - ignored
   * - 1
     - out_valid: bits 33:2 hold a response word
     - in_valid: bits 33:2 hold a word to send
   * - 33:2
     - response word
     - word to send

At the rising edge of TCK that leaves Update-DR the word shifted in is written into the reserved slot
when in_ready was captured as 1 and in_valid is 1. Otherwise the reservation is released and the word is
discarded. At the same edge the captured response word is removed from the outbound FIFO when out_valid
was captured as 1. A ``trst_n`` that falls before that edge writes and removes nothing. So the host learns
the fate of each word in the scan that carries it, and a host that shifts fewer than 34 bits loses the
captured response word. A scan that shifts fewer than 34 bits writes nothing, and a longer one writes
the last 34 bits shifted in. A scan that ends in
Test-Logic-Reset writes and removes nothing. A core reset that begins between Capture-DR and Update-DR,
or after the twelfth rising edge of TCK before Capture-DR, loses the word even when in_ready was captured
as 1, because the capture may not have seen it yet (see the capture rules below). A host fetches
responses by shifting words with in_valid 0.

.. list-table:: STATUS register
   :header-rows: 1

   * - bits
     - field
   * - 0
     - boot done
   * - 1
     - boot error
   * - 2
     - PACKET ready: bit 0 is set and neither TAP FIFO is being cleared
   * - 3
     - some array is RUNNING or STOPPING
   * - 4
     - some array has had a failing read since its last START or CLEAR_STATUS (as ``irq_fail``)
   * - 5
     - some array is DONE (as ``irq_done``)
   * - 6
     - ECC alarm (as ``irq_ecc``)
   * - 7
     - some ECC array has a nonzero uncorrectable count
   * - 15:8
     - TAP port errors: the sum of the TAP port's ``crc_errors``, ``header_errors``, ``seq_errors``,
       ``duplicates``, ``addr_errors`` and ``timeouts``, saturating at 255
   * - 23:16
     - response words waiting for the TAP, those in the outbound FIFO included (saturating at 255)
   * - 31:24
     - zero

Bits 4 to 6 are the ``irq_fail``, ``irq_done`` and ``irq_ecc`` registers of the clock whose status
word the capture shows.

The error sum in bits 15:8 leaves out ``accepted``, ``hunt_discards``, ``reset_drops`` and
``stale_drops``. It follows the 16-bit counters that READ_COUNTERS returns, so it is cleared only by
the core reset and keeps its value through a TAP reset.

Capture rules
~~~~~~~~~~~~~

The core offers its status word to a two-entry crossing FIFO in every ``clk`` cycle in which there is
room, and the TCK side moves each word it receives into a snapshot register. Capture-DR of STATUS loads
that register, so it never waits on ``clk``. Bit 0 of the snapshot is the core's ``boot_done`` of the same
cycle as the other bits. Bit 2 and PACKET's in_ready and out_valid are made on the TCK side from bit 0
of the same snapshot and from the state of the two PACKET FIFOs, which only the TCK side knows.

The words move only on TCK edges, so the age of a snapshot is counted in rising edges of TCK and not in
time. The following holds for every capture, whatever the host has done with TCK before it, with no idle
cycles and in the first cycles after TCK starts again:

* Unless STATUS reads zero after a reset, every bit except bit 2 comes from the core's status word of
  one ``clk`` cycle, taken after the twelfth rising edge of TCK before the capturing edge.
* Bit 2 is 1 only when bit 0 of the same capture is 1. PACKET captures in_ready or out_valid as 1 only
  when a STATUS capture on the same edge would show bits 0 and 2 as 1.
* After ``rst_n`` or a TAP reset, STATUS reads zero while the crossing is cleared, and reads the core's
  word again by the 32nd rising edge of TCK after the last reset ends (``rst_n`` released, or the TAP
  out of Test-Logic-Reset).
* When no reset has ended in the last 32 rising edges, bit 2 equals bit 0, and PACKET captures in_ready
  as 1 when the core's ``boot_done`` has been high since before the twelfth rising edge and the inbound
  FIFO has room.

So a capture made soon after TCK restarts can show the status from before the stop, and a capture in the
first 12 TCK cycles after ``rst_n`` falls can still show bits 2:0 as they were before the reset. A host
that wants the present status lets 12 rising edges of TCK pass, in any states, before the capturing
edge. No idle cycles are needed for a consistent capture.

ECC-protected arrays
--------------------

An array slot can be ECC-protected (column ``ecc`` of Array slots). An ECC array stores code words of
a (72,64) Hsiao SECDED code, W / 72 of them per row, so its stored width W is 72 or 144 and its
functional data width D is 64 or 128. Slot 2 is the ECC slot in both builds. The stored width, depth,
spares, repair register, weight, raw and repaired views and the redundancy analysis are those of any
other array, because check bits are ordinary stored columns.

Code
~~~~

Code word k of a row holds data bits 64k to 64k + 63 and its 8 check bits in stored (logical) columns
72k to 72k + 71. Data bit 64k + i sits in stored column 72k + i, and check bit j in stored column
72k + 64 + j. Each stored column has an 8-bit syndrome, given in the table below. Check bit j of a
written code word is the XOR of the data bits whose column syndrome has bit j set, so a code word
without error has a zero syndrome. The syndrome of a read code word is the XOR of the column
syndromes of its stored columns that read 1, over all 72 columns.

A decode gives each code word one of three results:

.. list-table:: Decode results
   :header-rows: 1

   * - code
     - result
     - when
     - data bits returned
   * - 0
     - none
     - syndrome zero
     - as read
   * - 1
     - corrected
     - syndrome equal to the syndrome of one stored column
     - as read, with that column's data bit inverted (no data bit changes for a check column)
   * - 2
     - uncorrectable
     - any other syndrome
     - as read

Every error of one stored bit is corrected and every error of two bits in one code word is
uncorrectable. Heavier errors can give any result.

.. include:: ecc_code.rst

Functional accesses
~~~~~~~~~~~~~~~~~~~

A functional write of an ECC array carries D data bits (``func_write_data`` bits D-1:0). The wrapper
encodes them, applies any injection (below) and writes the W stored bits through the column steering
in the clock in which the write is presented, as for every array. A functional read returns the D
corrected data bits on ``func_read_data`` with ``func_read_corrected`` (some code word was corrected)
and ``func_read_uncorrectable`` (some code word is uncorrectable) in the (L + 1)-th clock after the read
is presented, where L is the array's read latency. All three come from a register that loads only when
a read's data arrives, so they hold until the next functional read's data, with the conditions of
Top-level ports. Data bits D to 143 are zero. Non-ECC arrays keep their latency and drive both flags 0.

ECC is always on for functional accesses. Every other rule of Top-level ports holds with the latency
L + 1. The outputs are zero in every clock in which ``test_active`` is high, a read presented within
L + 1 clocks before it rises returns zero, and after it falls the outputs are not defined until the
first functional read has returned. A read whose data is defined by those rules is decoded from the
cells that the repair register selects, so rows and columns that a repair change adds hold data that the
tile never wrote, and report real ECC errors until they are rewritten.

ECC view
~~~~~~~~

START bit 6 selects the ECC view, which is the repaired view through the code. Writes store the code
words of a D-bit background, where background bit b counts data bits 0 to D-1, with any injection.
Reads are decoded, and a read fails when its corrected data differs from the expected D bits or any
code word is uncorrectable. A corrected read is not a fail. The compare of an ECC-view read ends one
clock later than in the other views. START with bit 6 on a non-ECC array, or with both bits 1 and 6
set, is PARAM_ERROR. RUN_RA after an ECC-view run is refused with STATE_ERROR, as after every run that
is not raw.

An ECC-view fail record carries the data syndrome (corrected data XOR expected) in words 2 to 5,
data bit b in bit b mod 32 of word 2 + b div 32, and zero above D. Word 6 holds the syndrome of code
word 0 in bits 7:0 and of code word 1 in bits 15:8, and word 0 the result of code word 0 in bits 13:12
and of code word 1 in bits 15:14. Word 0 bits 15:12 are zero in records of the other views, where word 6
keeps its meaning of syndrome bits 128 and up. Code word 1's fields are zero on a 72-bit array. The failing reads, rows and columns of READ_STATUS count ECC-view fails, and
the failing columns count the data syndrome bits. A data breakpoint compares the corrected data.

Syndrome events
~~~~~~~~~~~~~~~

Every decoded read with a nonzero syndrome in some code word is one event: a functional read, or an
ECC-view test read. Raw-view and repaired-view reads are not decoded. An event holds the array, the
logical row (the address bits below the array's address width), whether a spare row served the read,
the source (functional or test), and each code word's result and syndrome.

A functional read gives no event when its array's repair register is written (WRITE_REPAIR, APPLY_RA,
or a chain update of CHAIN_LOAD, FUSE_BOOT or boot, also one that writes the value it already holds) in
any clock from the one in which the read is presented to the one in which its data appears at the port.
Its data is not defined either (see Top-level ports). So a repair change never counts a false error.
Reads presented from the first clock of a core reset until ``boot_done`` is high give no event, and
neither does a read presented before a core reset whose data appears within it.

An event is counted in the clock in which it reaches its array's holding register or is dropped (see
Counts and log), at most 3 clocks after the read's data appears at the port or the ECC-view read's
compare. Its entry enters the log from the holding register at the earliest one clock later. A READ_ECC
or READ_STATUS decoded 3 or more clocks after the data of a functional read appeared includes that
read's event in its counts, and one decoded earlier may or may not.

Counts and log
~~~~~~~~~~~~~~

Each ECC array keeps saturating 16-bit counts of corrected code words, of uncorrectable code words and
of events not logged, and a first-uncorrectable register that holds the first event with an
uncorrectable code word, either source, until CLEAR_ECC. Every event adds its code words to the counts,
whether it is logged or not.

Each node has one log of 8 entries, shared by its ECC arrays, and a one-event holding register per ECC
array. A test event always goes to its holding register, and a functional event does only while
functional logging is enabled (it is after a core reset). A functional event while functional logging
is disabled is not counted as not logged. The holding registers move one event per clock into the
log, in turn when several are full, so the order of one array's events is kept. An event
that finds its holding register full, and the register not moving in that clock, is dropped and counted
as not logged. Functional traffic is never stalled. Each entry is stamped as it enters the log with the
node's 16-bit running event number, which starts at 0 after a core reset and counts logged entries
modulo 65,536. CLEAR_ECC does not restart it.

The node's ECC alarm is a register, one clock behind the counts and the threshold, that is high while
some ECC array of the node has a nonzero uncorrectable count, or a nonzero threshold and a corrected
count at or above it. ``irq_ecc`` is a register, high two clocks
after some node's alarm is high.

Injection
~~~~~~~~~

Each ECC array has an injection setting: up to two stored-column positions (0 to W-1, before the column
steering, so a position in a column replaced by a spare column lands in the spare column), a mode (off,
next write, every write) and the writes it applies to (functional writes, ECC-view test writes or
both). A write that the setting applies to has the stored bit of each valid position inverted after
encoding. Two valid positions that are equal invert that bit once. A next-write setting is taken by the first such write and is off from the next clock.
Raw-view and repaired-view test writes, and functional writes ignored while ``test_active`` is high, are
never injected. A core reset turns injection off in its first clock.

ECC commands
~~~~~~~~~~~~

.. list-table:: ECC commands
   :header-rows: 1

   * - opcode
     - name
     - multicast
     - slot mask
     - payload words
     - response payload words
   * - 0x28
     - SET_ECC
     - yes
     - at least one
     - 2
     - 2
   * - 0x29
     - CLEAR_ECC
     - yes
     - at least one
     - 0
     - 2
   * - 0x2A
     - READ_ECC
     - no
     - exactly one
     - 1
     - 6 + 2 per entry

All three are accepted in every array state. Each is PARAM_ERROR when its slot mask names a non-ECC
array, or its length differs from the table, or a reserved bit is set. SET_ECC and CLEAR_ECC answer with
the flag and count words of Node commands.

SET_ECC writes the node's functional logging enable and threshold, and the injection setting of every
masked array, in the clock in which the node controller decodes it. It is also PARAM_ERROR for a mode
of 3 or a position at or above W, whether or not its valid bit is set.

.. list-table:: SET_ECC payload
   :header-rows: 1

   * - word
     - bits
     - field
   * - 0
     - 0
     - functional logging enable
   * - 0
     - 31:16
     - corrected-count threshold, 0 for none
   * - 1
     - 7:0, 8
     - position 0, valid
   * - 1
     - 23:16, 24
     - position 1, valid
   * - 1
     - 27:26
     - mode: 0 off, 1 next write, 2 every write
   * - 1
     - 28, 29
     - applies to functional writes, to ECC-view test writes
   * - 0, 1
     - other bits
     - zero

CLEAR_ECC zeroes the counts and the first-uncorrectable register of every masked array, zeroes its
injection setting (positions included), empties its holding register and empties the node's log, entries of every array
included. The logging enable and the threshold stay.

READ_ECC returns one array's counts, first-uncorrectable register and injection, then up to 8 log
entries of the node from the head. Its payload word 0 holds an acknowledge number in bits 15:0, its
valid bit in bit 16 and the most entries to return in bits 23:20 (0 means 8, and above 8 is taken as 8).
A valid acknowledge removes every entry from the head up to and including the entry with that number
when an entry with that number is in the log, and removes nothing otherwise. The entries are then read
from the new head and stay in the log. So a READ_ECC sent again, one whose response was lost, and one
after a TAP reset never remove an entry that the host has not received. A host acknowledges the number
of the last entry it holds.

.. list-table:: READ_ECC response
   :header-rows: 1

   * - word
     - bits
     - field
   * - 0
     - 3:0, 7:4
     - entries returned n, entries left in the log after the acknowledge
   * - 0
     - 8
     - functional logging enable
   * - 0
     - 31:16
     - threshold
   * - 1
     - 15:0, 31:16
     - corrected code words, uncorrectable code words
   * - 2
     - 15:0
     - events not logged
   * - 2
     - 31:16
     - number of the next logged entry
   * - 3
     - 31:0
     - injection setting, as SET_ECC word 1. The mode reads 0 once a next-write setting is taken
   * - 4, 5
     -
     - first-uncorrectable event as an entry, with word 4 bit 0 its valid bit and bits 15:1 zero. Zero
       when not valid
   * - 6 + 2i, 7 + 2i
     -
     - entry i

.. list-table:: Log entry
   :header-rows: 1

   * - word
     - bits
     - field
   * - 0
     - 15:0
     - event number
   * - 0
     - 17:16
     - slot
   * - 0
     - 18
     - a spare row served the read
   * - 0
     - 19
     - source: 0 functional, 1 test
   * - 0
     - 31:20
     - logical row
   * - 1
     - 7:0, 9:8
     - code word 0 syndrome, result
   * - 1
     - 23:16, 25:24
     - code word 1 syndrome, result (zero on a 72-bit array)
   * - 1
     - other bits
     - zero

A READ_ECC takes every word in the clock in which the node controller decodes it.

ECC state in resets
~~~~~~~~~~~~~~~~~~~

A core reset clears the counts, the first-uncorrectable registers, the holding registers, the log,
the event number, the injection settings and the threshold, and enables functional logging. The
encoder and decoder are datapath and keep working, so functional accesses go on in reset as for every
array, with no event until boot is done. The TAP reset touches none of this.

Where requests meet
-------------------

.. list-table:: Concurrent requests
   :header-rows: 1

   * - requests
     - outcome
   * - packets of both ports
     - each port's packets execute in its own order. The order between ports is free except across a
       root command, which is a fence for both
   * - responses on one port
     - each response leaves whole, in the order in which responses are completed. A framer's error
       response can therefore leave ahead of the response to a packet accepted before it, and the
       host matches responses by opcode and sequence number
   * - root commands of both ports
     - the root executes them one at a time in the order the injection takes them, which is free
       between ports. A later SET_IDLE, SET_BUDGET or SET_RANKS replaces what an earlier one wrote
   * - two commands to one array
     - executed in the order the node receives them. From one port that is the port's order. From
       two ports it is free
   * - tests on two arrays
     - each array runs on its own and has its own fail FIFO, so the interleaving of their records is
       free. Grants follow the ranks and the budget. The arrays of one node share its microcode and its
       two breakpoints
   * - a command and a running test on one array
     - STOP, READ_STATUS, READ_FAIL, SET_BP and CLEAR_BP act at once. START, CONFIG_ALG, WRITE_REPAIR,
       APPLY_RA, CLEAR_STATUS, RESUME and RUN_RA are refused with STATE_ERROR. READ_RA and READ_REPAIR
       answer at once
   * - STOP and the end of a run
     - the STOP acts if the last operation is still to be issued in the clock it is decoded, and is
       refused with STATE_ERROR otherwise, with no effect on the run
   * - STOP and a fail or breakpoint stop of one array
     - the array stops once. The STOP is answered by the rule above, and the stop cause is the request
       that reached the sequencer first, a fail or breakpoint when both arrive in one clock
   * - READ_STATUS or READ_COUNTERS and changing state
     - the response is one snapshot of the clock in which the command is decoded (READ_STATUS) or
       executed (READ_COUNTERS)
   * - READ_FAIL and records being appended
     - the read returns records present when it executes. Later records stay for the next read
   * - READ_FAIL of one array from both ports
     - executed in the order the node receives them, which is free. Both acknowledge records of the
       one FIFO, so a host reads an array's fails through one port only
   * - RUN_RA and the last fails of a run
     - RUN_RA is accepted only at DONE, and the analysis covers every fail of the run, also those
       still on their way to it when the array entered DONE
   * - a breakpoint and a fail on the same operation
     - both are recorded as causes, the fail first. The fail record is written, and the stop cause is
       fail when stop on fail is set, otherwise the breakpoint
   * - two breakpoints on one operation
     - breakpoint 0 is the cause
   * - WRITE_REPAIR or APPLY_RA and a repair chain or fuse command
     - ordered by the fence. CHAIN_LOAD and FUSE_BOOT overwrite every repair register when they
       succeed. FUSE_PROGRAM and FUSE_VERIFY use the registers in force when they run
   * - CHAIN_LOAD, FUSE_PROGRAM or FUSE_BOOT while an array is waiting, running, stopping or stopped
     - refused with STATE_ERROR. CHAIN_CAPTURE, FUSE_VERIFY and FUSE_READ are carried out
   * - SET_BUDGET and a waiting START
     - ordered by the fence. A budget below a started array's weight is refused. A START that follows
       a SET_BUDGET is checked against the new budget
   * - SET_BUDGET and grants or releases in progress
     - the new budget is decided in a clock in which every release has been applied and no grant is
       made. Every earlier grant counts in the weight in use that it checks, and every later pick
       uses the new budget
   * - scan data and SCAN_CAPTURE
     - a scan packet injected before the capture is shifted before its strobe, and one injected after
       it waits for the strobe (see Capture)
   * - SCAN_CONFIG or SCAN_READ and scan data injected after it
     - the scan data is not delivered to the node's scan unit until the command has been answered
       there (see Unload for what SCAN_READ reports)
   * - SCAN_CONFIG and scan data injected before it
     - the data is kept. Packets that have not started to shift use the new settings, and the unload of
       a packet shifting when the settings change is not defined (see Scan)
   * - SET_IDLE and a packet under way on either port
     - the packet is judged by the new settings from the clock after the root executes SET_IDLE, with
       the gap it has already waited counted
   * - SET_RANKS and waiting arrays
     - waiting arrays are picked by the new ranks word by word as the payload arrives. Grants already
       made stand
   * - a TAP reset and a running test
     - the test is untouched. Responses to TAP commands still in flight are dropped
   * - a TAP reset and a TAP command that has started to leave the framer
     - the command is executed, and its response is dropped
   * - a TAP packet and a TAP reset that brought back an epoch still carried by a response on its way
     - the packet waits in the framer until that response has reached the egress and been dropped
       (see Egress reservations and epochs)
   * - a core reset and a running test
     - the test ends. After boot the array is IDLE and its RAM holds what the test had written
   * - a core reset and packets or responses in flight
     - every one is lost with no response, staged scan data included. Both ports start again from
       sequence 0 once boot is done
   * - boot and packets
     - no packet is taken until boot is done. FUSE_BOOT is fenced like every root command, so no
       ring packet of either port is injected while it runs
   * - functional and test accesses
     - functional accesses are ignored while test_active is high
   * - a functional read and write of a single-port array in one clock
     - the write is done and the read is dropped; the read data keeps its previous value
   * - a functional read and write of one address of a 1R1W array in one clock
     - the read returns the old value
   * - a functional access and a change of the array's repair register
     - a write uses the register of the clock in which it is presented. A read is defined only when the
       register does not change until its data has been taken (see Top-level ports)
   * - a core reset and a fuse transaction
     - the transaction ends at once. A FUSE_PROGRAM cut off has no response, and the words whose
       transaction had not begun keep what they held. Boot's first read waits until ``fuse_busy`` is
       low
   * - an event and CLEAR_ECC
     - an event that reaches its holding register in the clock in which CLEAR_ECC is decoded is
       kept. It is counted after the clear and enters the emptied log. An event still in a masked
       array's holding register in that clock is emptied with it and takes no event number
   * - READ_ECC and an event entering the log
     - whether the READ_ECC returns an entry that enters the log in its decode clock is free. The
       counts can include an event whose entry has not yet entered the log
   * - READ_ECC and an acknowledge number not in the log (removed earlier, or not yet logged)
     - nothing is removed, and the response is OK
   * - SET_ECC and a write in its decode clock
     - the write uses the settings from before the SET_ECC. When it takes a next-write injection,
       the setting that SET_ECC writes stands after that clock
   * - SET_ECC and an event in its decode clock
     - the event is logged or not by the functional logging enable from before the SET_ECC
   * - SET_ECC lowering the threshold below a count already reached
     - the node's alarm rises in the second clock after the decode, and ``irq_ecc`` two clocks later
   * - a functional read of an ECC array and a write of its repair register
     - the read gives no event, and its data is not defined (see ECC-protected arrays)
   * - READ_ECC of one node from both ports
     - executed in the order the node receives them, which is free. Both acknowledge entries of the one
       log, so a host reads a node's log through one port only

March C- cycle budget
---------------------

March C- has six elements and ten operations per address, so it issues 10N operations. The time from
the node controller accepting START to the array's DONE is 10N plus a fixed overhead that must not exceed
32 cycles in every view. The ECC view adds one clock to the compare.

.. list-table:: Fixed overhead
   :header-rows: 1

   * - step
     - cycles
   * - START decode to sequencer start pulse
     - 1
   * - power request to the root scheduler (two registers)
     - 2
   * - scheduler pick and grant (two-clock grant cycle)
     - 2
   * - grant back to the node (two registers)
     - 2
   * - grant to first operation issued
     - 1
   * - last operation issued to the wrapper's request register
     - 1
   * - request register to read data (latency 1 or 2)
     - 2
   * - compare (two stages), the fail capture's halt and done
     - 4
   * - total
     - 15

A read's compare result leaves the wrapper 3 + L clocks after the read issues, where L is the array's
read latency. In diagnosis mode its fail FIFO slots return to the sequencer's free count one clock
later, so the reads of 4 + L consecutive operations hold slots at once. In March C- any 6 consecutive
operations need at most 8 slots, counting two for a raw-view read of row 0 or 1, so a fault-free
diagnosis run issues at the full rate.

The measured figure is reported with the make target that measured it.
