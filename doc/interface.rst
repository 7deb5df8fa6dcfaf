Shaoyang-SpW interface specification
=====================================

Shaoyang-SpW is a scheduled SpaceWire router with ``N_LINKS`` link ports
(24 by default, 2 to 24 supported), a local node port and an Ethernet tunnel
port. Ports are numbered from 1. Ports 1 to ``N_LINKS`` are SpaceWire links,
port ``N_LINKS+1`` is the local node and port ``N_LINKS+2`` is the tunnel.
With the default size these are ports 25 and 26, and the rest of this manual
uses those numbers. Port 0, the configuration port, is not implemented.

In every port mask, port *p* is bit *p*-1. Masks are ``N_LINKS+2`` bits wide
unless stated otherwise.

The block has one clock (``clk``, 425 MHz in the reference flow) and one
synchronous active-low reset (``rst_n``). Every interface runs on ``clk``.

Top-level ports
---------------

Link *l* (1 to ``N_LINKS``) uses bit *l*-1 of each per-link vector, bits
9(*l*-1) to 9*l*-1 of each character vector, bits 6(*l*-1) to 6*l*-1 of
each time-code value vector and bits 2(*l*-1) to 2*l*-1 of each flag vector.

.. list-table:: Codec interfaces
   :header-rows: 1

   * - Port
     - Direction
     - Width
     - Description
   * - ``s_link_valid``, ``s_link_data``, ``s_link_ready``
     - in, in, out
     - N, 9N, N
     - characters received by each codec, into the router
   * - ``m_link_valid``, ``m_link_data``, ``m_link_ready``
     - out, out, in
     - N, 9N, N
     - characters for each codec to transmit
   * - ``link_running``
     - in
     - N
     - the codec's link is in the Run state
   * - ``link_error``
     - in
     - N
     - one-cycle pulse on a disconnect, parity, escape or credit error
   * - ``tc_rx_tick``, ``tc_rx_value``, ``tc_rx_flags``
     - in
     - N, 6N, 2N
     - a time-code received by the codec, valid in the tick cycle
   * - ``tc_tx_tick``, ``tc_tx_value``, ``tc_tx_flags``
     - out
     - N, 6N, 2N
     - a time-code for the codec to send, valid in the tick cycle

.. list-table:: Local node, MAC and configuration interfaces
   :header-rows: 1

   * - Port
     - Direction
     - Description
   * - ``s_ln0_axis_*`` to ``s_ln3_axis_*``
     - in
     - four transmit streams from the node (``tdata`` 32 bits, ``tkeep`` 4,
       ``tvalid``, ``tready`` out, ``tlast``, ``tuser``)
   * - ``m_ln0_axis_*`` to ``m_ln3_axis_*``
     - out
     - four receive streams to the node, same signals
   * - ``m_mac_axis_*``
     - out
     - frames to the MAC (``tdata`` 64 bits, ``tkeep`` 8, ``tvalid``,
       ``tready`` in, ``tlast``, ``tuser``)
   * - ``s_mac_axis_*``
     - in
     - frames from the MAC, same signals, ``tready`` out
   * - ``s_apb_*``
     - in
     - APB4 slave: ``psel``, ``penable``, ``pwrite``, ``paddr`` (16 bits),
       ``pwdata`` (32), ``pstrb`` (4), ``pprot`` (3); out ``prdata`` (32),
       ``pready``, ``pslverr``
   * - ``irq``
     - out
     - level interrupt, high while any enabled status bit is set

Every stream interface follows the AXI4-Stream valid/ready rule: a transfer
happens in a cycle in which valid and ready are both high, and a source that
raises valid keeps it high and its data stable until the transfer.

Characters and packets
----------------------

A character is 9 bits. With bit 8 clear, bits 7:0 are a data byte. With bit 8
set, the character is an end marker: ``0x100`` is EOP and ``0x101`` is EEP.
A codec never delivers another value with bit 8 set, and the router sends
none.

A packet is one or more data characters followed by an end marker. Its first
character is the leading character and holds its address. An end marker with
no data before it is an empty packet and is discarded at the input without
being counted.

Codec interface
---------------

The codec model delivers received characters on ``s_link_*`` and takes
characters to send on ``m_link_*``. A codec accepts characters only while its
link runs, so ``m_link_ready`` is low while ``link_running`` is low. A codec
that reports an error, or whose link stops, may withdraw a character it has
offered, in the cycle of the error pulse or while its link does not run.

A time-code tick is a one-cycle pulse. The codec must take every
``tc_tx_tick``, and the router takes every ``tc_rx_tick``.

Routing
-------

Addresses
~~~~~~~~~

The leading character selects the destinations.

.. list-table::
   :header-rows: 1

   * - Leading character
     - Meaning
   * - 0
     - configuration port, not implemented: spilled
   * - 1 to ``N_LINKS+2``
     - path address of that port, always deleted
   * - ``N_LINKS+3`` to 31
     - no such port: spilled
   * - 32 to 255
     - logical address, looked up in the routing table

A routing table entry holds a port mask, a header-deletion bit, a
distribution bit and a valid bit. The header-deletion bit removes the leading
character before the packet leaves the router. A packet left with no data
characters by header deletion leaves a link output as a lone end marker. A
lookup gives one of the following results, checked in this order.

.. list-table::
   :header-rows: 1

   * - Condition
     - Result
   * - entry read with an uncorrectable error (see Table protection)
     - table error: spilled
   * - entry not valid, or mask zero
     - unmapped: spilled
   * - mask has a port outside the source's allowed mask
     - not allowed: spilled
   * - distribution bit set
     - distribution to every port of the mask
   * - one port in the mask
     - unicast to that port
   * - two or more ports, none of them running
     - no running member: spilled at once
   * - two or more ports
     - group-adaptive, to one running member

A path address is checked against the source's allowed mask in the same way.
A port runs when its link is in the Run state (links), always (local node),
or while the tunnel is on (tunnel port).

A spilled packet is read from its input and discarded up to and including its
end marker. Each spill is counted once, by reason, at the input.

Ordering
~~~~~~~~

Packets from one input to one output leave in the order in which they
arrived. Packets from one tunnel queue leave in the order in which they were
committed. Packets that arrive through the tunnel's queue for
group-adaptive and distribution traffic are not ordered against packets in
the direct queue of the same output.

Crossbar
~~~~~~~~

Each output 1 to 25 chooses round-robin among 27 requesters: inputs 1 to 25,
the tunnel's queue for group-adaptive and distribution traffic (input 26) and
the tunnel's direct lane for that output. After each offer the requester
after the offered one has the highest priority, whether the offer is kept or
not. An output has at most one owner, from
its grant until the owner's end marker has passed.

Arbitration takes two cycles. In the first, every free output offers itself
to one requester. In the second, each input keeps one of its offers if its
request still stands in that cycle, and the grant takes effect in the cycle
after. A request first presented in cycle *t* is therefore granted in cycle
*t* + 2. An output whose offer is not kept arbitrates again in the next
cycle. A request for port 26 alone needs no offer and
is granted in cycle *t* + 1.

A unicast request waits at its output. A group-adaptive request is posted on
every member output whose port runs. When several members offer themselves
to the same input in one cycle, one is kept, chosen by a priority that
rotates per input, and the others are released and arbitrate again from the
next cycle.

At most one distribution packet holds reservations at a time. It is chosen
round-robin among inputs with a distribution packet waiting. Each member
output finishes its current packet and is then held for the reservation, and
the packet is granted when all members are held. A member is held when it
has no owner and is not draining. A reservation lapses when its input's
request drops or changes, and the next one is chosen round-robin. A
distribution grant follows its reservation by one cycle. A member whose port
does not
run at that moment is removed and counted. A packet with no member left is
granted to no output, and the crossbar reads and discards it. A reservation
is not ownership. A distribution character leaves its input only in a cycle
in which every owned output can take it.

An output taken by a distribution grant is not held for the next reservation
until it has been free for one offer stage, its turn. In its turn the output
offers itself to a waiting unicast, group-adaptive or direct-lane requester
like any free output, and the reservation holds it from the next cycle. On
each output, distribution packets and other packets therefore alternate at
worst, and neither kind can hold an output indefinitely. With every port
running and ready, every request held until its grant, every source
presenting its characters without gaps and packets of at most *L*
characters, the following bounds hold. *R* is the number of requesters of
an output (every input and the output's direct lane, 27 at full size) and
*I* the number of inputs. A grant counts from the cycle in which the
request is first presented.

.. list-table::
   :header-rows: 1

   * - Case
     - Bound
   * - reservation waiting for its members
     - 2\ *L* + 1 cycles
   * - distribution grant after the previous distribution grant, when the
       next reservation is waiting
     - 2\ *L* + 3 cycles
   * - grant of a distribution request
     - *I*\ (2\ *L* + 3) - 1 cycles
   * - two offer stages of an output
     - *L* + 2 cycles apart without distribution traffic, 4\ *L* + 4 with it
   * - grant of a unicast, group-adaptive or direct-lane request with no
       other such requester at its output, after a distribution packet
       there has ended
     - *L* + 3 cycles from the request
   * - grant of such a request in any other state of its output
     - 4\ *L* + 5 cycles from the request
   * - offer stages of an output that pass over a waiting unicast,
       group-adaptive or direct-lane request
     - the number of other requesters of that output, at most *R* - 1
   * - grant of a unicast, group-adaptive or direct-lane request with
       other requesters at its output
     - (*R* - 1)(*L* + 2) + 2 cycles without distribution traffic,
       (*R* - 1)(4\ *L* + 4) + 3\ *L* + 4 with it
   * - packets carried by one output between two offer stages
     - one distribution packet and one other packet

Distribution traffic makes the wait of the other requests long, because
every offer that passes over a request can cost a full gap between offer
stages. The offered requester sends its packet (*L* + 2 cycles with the
offer), a reservation then holds the free output while another member
serves its own turn (up to 2\ *L* + 1 cycles), and the distribution packet
follows (*L* + 1 cycles) before the output's next turn. The first offer
stage after a request can be 3\ *L* + 2 cycles away, and the grant follows
an offer by two cycles. At four ports (*R* = 5, *I* = 4) with *L* = 3 the
grant bounds are 22 cycles without distribution traffic, 77 cycles with it
and 35 cycles for distribution requests, proved by ``make -C formal
progress-posted``, ``progress-all`` and ``progress-distribution``. All
three are reached.

Between two distribution packets an output has no owner for two cycles, as
between two other packets.

The tunnel port is not arbitrated. Each input 1 to 25 has its own lane into
the tunnel transmitter, so a packet for port 26 is granted as soon as the
tunnel is on.

Each output has a two-entry stage, so the next packet can be granted while the
previous end marker waits for the codec. When a link stops while its output
is owned, the output discards its stage and reads and discards the rest of
the current packet. It keeps discarding, and is not granted, until that
packet's end marker has passed, even if the link runs again. One drain is
counted for every packet whose end marker is discarded at that output,
including a packet of which only the end marker was still in the stage. The
EEP owed after reset is discarded without being counted. A packet for a
port that does not run waits and is spilled by the head-of-line timeout.

Head-of-line timeout
~~~~~~~~~~~~~~~~~~~~

Every crossbar source has a head-of-line timer: the 25 inputs and the 26
tunnel receive queues. The timer starts when the packet's request is first
presented and is cleared by its grant. The timer counts in steps of 64
cycles, so a packet that is still not granted between (``HOL`` - 1) x 64 and
``HOL`` x 64 cycles after its request is spilled and counted. The tunnel
queues use port 26's register. ``HOL`` = 0 disables the timer. At an input a
new ``HOL`` value applies at once to the waiting packet. A tunnel queue takes
the value when its packet's request starts, so a new value applies from its
next packet.

Errors at the input
~~~~~~~~~~~~~~~~~~~

When a link reports an error (a ``link_error`` pulse) or stops running
(``link_running`` falls) while its input is inside a packet (at least one
character accepted and no end marker yet), the input appends an EEP to that
packet and counts it. The EEP is owed once, in the cycle of the pulse or of
the fall, and only for a packet that is open in that cycle. Characters that
arrive after the error belong to a new packet. A character accepted in the
cycle of the pulse or of the fall arrives after the error: the EEP is placed
before it, and it starts the new packet. An end marker accepted there is an
empty packet. A packet that starts while the link does not run is carried
like any other, up to its end marker or the next error or stop.

Latency
~~~~~~~

On an idle path, with the guard on and the slot allowed, the first character
of a packet is valid at the output at most 10 cycles after its address
character is accepted. This holds for a kept logical address and for a
deleted path address whose next character is offered in the following cycle.

Local node
----------

Transmit streams
~~~~~~~~~~~~~~~~

Each transmit stream carries whole packets for one transport protocol. Byte
0 of a beat is ``tdata[7:0]`` and is sent first. Every beat but the last of a
packet has ``tkeep`` = ``0xF``. The last beat, marked by ``tlast``, has
``tkeep`` of ``0x1``, ``0x3``, ``0x7`` or ``0xF``, and its ``tuser`` selects
EEP (1) or EOP (0) as the end marker. ``tuser`` is ignored on other beats.
The first byte is the address.

The transport scheduler offers the leading character of one stream to port
25 without taking it. Until the grant the offer can be withdrawn, and
``tready`` stays low on every stream. After the grant only the granted stream
sees ``tready``, and the packet runs to ``tlast`` even past the end of its
slot.

.. list-table:: Transport scheduling
   :header-rows: 1

   * - Mode
     - A stream may start a packet when
   * - scheduling off
     - always, round-robin among streams
   * - whole-slot
     - the current row's protocol field is valid and names this stream
   * - priority
     - the current row allows port 25, and no stream with a packet waiting
       has a higher configured priority (equal priorities: lower stream
       number first)

In the scheduled modes the rule must also hold for the next row while the
closing flag is set, and nothing starts while the slot engine is not
synchronized. The rule is evaluated two cycles before the grant takes effect,
with the rows and closing flag of that cycle and ``synced_ahead``, so the grant
falls in a synchronized cycle whose published row satisfies it.

Receive streams
~~~~~~~~~~~~~~~

The first character of a packet at output 25 is its logical address and the
second is its protocol identifier. The 256-entry protocol map, indexed by the
identifier, gives a valid bit and a stream number. A packet whose entry is
valid is delivered whole, address and identifier included, on that stream,
four characters a beat, with ``tkeep`` marking the filled bytes, ``tlast`` on
the last beat and ``tuser`` set on the last beat if the packet ended with EEP.
A packet whose entry is not valid, or that has one data character, is
discarded and counted. An end marker with no data before it is discarded
without being counted. The map resets to valid, stream 0, for
every identifier.

Time-codes
----------

The router keeps a six-bit time counter and two flags, both zero after reset.
Time-codes are received from links 1 to 24 and from the tunnel (port 26),
each enabled by its port's receive enable, and are sent on the same ports,
each enabled by its transmit enable.

In slave mode a received code of value *v* is handled by the forwarding rule.

.. list-table::
   :header-rows: 1

   * - Value
     - Action
   * - *v* = counter + 1 (mod 64)
     - counter and flags updated, code forwarded to every other port with its
       transmit enable set, and given to the slot engine as an epoch
       time-code
   * - *v* = counter
     - ignored
   * - any other value
     - counter and flags updated, not forwarded, counted, and given to the
       slot engine as an out-of-sequence code

A code that arrives alone in cycle *t* takes its turn in cycle *t* + 1, and
leaves on ``tc_tx_tick`` and reaches the slot engine in cycle *t* + 2. Codes
that arrive in the same cycle are handled one a cycle in increasing port
order, with the tunnel last. Each port holds one pending code, and a newer
code replaces it.

In master mode the router increments its counter at the start of each of its
epochs and sends the code, with the flags of ``CTRL.TC_FLAGS``, on every port
with its transmit enable set, in the cycle in which ``epoch_start`` is
published. Received codes pass through the same pending registers, and are
counted one a cycle as they are handled and then ignored. A code replaced
before its turn is not counted. A pending code is handled by the mode in force
in the cycle of its turn. Backbone mode takes its codes from sync frames of the
Ethernet backbone (see Backbone time).

Slot engine
-----------

Epochs and slots
~~~~~~~~~~~~~~~~

An epoch has C_TS slots (2 to 64) of duration D_TS. D_TS is held in cycles
with 8 fraction bits. The configured value must lie between 1,024 cycles and
100 ms (42,500,000 cycles). Boundary *k* of an epoch lies floor(*k* x D_TS)
cycles after the epoch start, and boundary C_TS is the end of the epoch. The
method follows the epoch and slot definitions (equations 1 and 3) of the
reference "Protocol for Deterministic Data Delivery in SpaceWire Networks",
section on the STP-ISS scheduling mechanism.

The engine keeps an internal timeline and publishes it ``SLOT_LEAD`` = 3
cycles later. Every published output (``slot_index``, the current row,
``slot_start``, ``epoch_start``, ``synced``) equals the internal value of three
cycles earlier. ``slot_start`` pulses at every slot start, slot 0 included.
The engine also publishes a lookahead, taken from the same delay registers.
The closing flag is high in the two cycles before a published slot or epoch
start. The next row is the row that will be published two cycles later, and
``synced_ahead`` is the value ``synced`` will have two cycles later. The
guards and the local node form their start rules from this lookahead, two
cycles before the grant they allow takes effect.

Time-code cases
~~~~~~~~~~~~~~~

Only epoch time-codes (see Time-codes) take part. An epoch that a time-code
starts or restarts begins in the cycle in which the code reaches the engine. Let *t* be the cycle of the
code's arrival at the engine counted from the internal epoch start, and *b*
the internal boundaries of the current epoch. K is the relevancy window
(even, 2 to C_TS).

.. list-table::
   :header-rows: 1

   * - Arrival
     - Action
   * - *t* = 0 of an epoch started by the timer (the cycle the last slot
       expired)
     - on time, no correction
   * - *b*\ (C_TS - K/2) <= *t* < *b*\ (C_TS) (early)
     - epoch ends at once, dt = *b*\ (C_TS) - *t*,
       D_TS_new = D_TS - dt/C_TS
   * - 1 <= *t* < *b*\ (K/2) in an epoch started by the timer (late)
     - epoch restarts, dt = *t*, D_TS_new = D_TS + dt/C_TS
       (equation 2)
   * - anywhere else
     - irrelevant, counted
   * - third irrelevant code with no relevant code between
     - epoch ends, engine unsynchronized, dt measured from this code
   * - first epoch code after an irrelevant run
     - new epoch, D_TS_new = dt/C_TS (equation 5), synchronized
   * - out-of-sequence code after an irrelevant run
     - dt measured again from this code
   * - first epoch code after reset or after entering slave mode
     - new epoch with the configured D_TS, synchronized

The early case completes the reference, which stops short of a code that
arrives in the last K/2 slots. Each division is truncated to the 8 fraction
bits: the correction is floor(dt x 256 / C_TS) in units of 1/256 cycle.

A computed D_TS below 1,014 cycles or above 42,925,000 cycles is not applied.
These limits lie about 1% outside the configured range, so that a slave keeps
its 1,024-cycle or 100 ms slots when its master drifts by 200 ppm. The code
then counts as irrelevant (and as a range rejection), but an epoch that it
already ended or restarted stays so. After an irrelevant run, such a code
restarts the measurement of dt. The division takes up to 64 cycles, and a
code that arrives before it ends is handled by the table against the state
that every earlier code left, its range included. ``synced`` falls in the
cycle of the code that makes the engine unsynchronized and rises at most 64
cycles after the code that synchronizes it.

A new D_TS applies from the epoch that the code starts, and the division uses
the C_TS of that epoch. Writes of D_TS, C_TS and K apply from the next epoch
start. The engine takes a C_TS or K write in the third cycle after the APB
write completes, and an epoch start before that keeps the old value. A
correction replaces a D_TS written before the epoch start that the code
caused, and if the correction is rejected the written value stays in force.
``DTS_CUR`` shows the configured D_TS until the first code.

While unsynchronized, the timer is stopped, and no slot or epoch start happens
until the next epoch code. After the third irrelevant code the engine stays in
slot 0 of the epoch that code started. A code that would resynchronize but
whose computed D_TS is rejected still starts an epoch, the engine stays
unsynchronized, its timer stops again, and dt is measured from that code. A
rejected correction counts as an irrelevant code in the run it would have
ended. If it is the third, the engine becomes unsynchronized without another
epoch start, and dt is measured from it.

Watchdogs
~~~~~~~~~

A relevant code more than ``TOL`` cycles early sets the early flag and counts
an early event. A relevant code more than ``TOL`` cycles late sets the late
flag and counts a late event. An epoch started by the timer in which no code
has arrived when the window closes (internal boundary K/2) counts a late event
and sets the late flag, in slave mode while synchronized. Every relevant code
rewrites both flags, and a flag is set only when that code was more than
``TOL`` cycles early or late. A missed window sets the late flag and clears
the early flag. The flags are set when the code arrives, even if its
correction is then rejected. The correction is applied whatever the
tolerance.

A time-code sampled at the codec interface in cycle *t* gives a published
epoch start in cycle *t* + 5 (two cycles to the engine and the publication
delay). Every change of ``synced`` is counted, so entering master mode while
unsynchronized counts a synchronization gained event, and leaving it counts a
synchronization lost event. A rejected early or late correction counts its
watchdog event as well as setting the flag.

The first code after reset or after entering slave mode and a
resynchronizing code leave both watchdog flags unchanged. From reset until
the first code, ``DTS_CUR`` follows every D_TS write. An out-of-sequence code
while synchronized does not affect the engine.

Master mode
~~~~~~~~~~~

In master mode the engine runs from the configured D_TS without correction
and is always synchronized. Entering master mode starts a new epoch at once.
Leaving it makes the engine unsynchronized until its first epoch code.

Schedule tables
~~~~~~~~~~~~~~~

The schedule has 64 rows in two banks. A row holds the allowed mask of ports
1 to 25, the local node's whole-slot protocol field (valid bit and stream
number) and a class mask of four bits for every link port (see Per-protocol
guarding). APB reads and writes the shadow bank. The physical bank that is
active reads in STATUS, and the banks are numbered 0 and 1 in the ECC
registers and counters; bank 0 is active after reset. A swap request takes effect at
the next internal epoch start, whatever its cause, and the current row is
reloaded from the new active bank for slot 0. A request made in the epoch's
last slot therefore swaps at the end of that slot. A swap request is made in
the cycle after its APB write completes. A request made in the cycle
of an internal epoch start waits for the next one. SWAP_PENDING clears at the
internal epoch start, three cycles before the published row changes. Both banks
are cleared after reset by the initialization sweep (see Table protection).

Scheduling off
~~~~~~~~~~~~~~

With scheduling off, the engine still runs, but no guard checks slots and the
local node sends round-robin.

Guards
------

Each link port has a guard. The guard is active when ``GUARD_EN`` of its port
is set, and its slot rules apply when scheduling is also on.

.. list-table::
   :header-rows: 1

   * - Rule
     - Behaviour
   * - slot check
     - a leading character must arrive (be accepted) in a cycle whose
       published row allows the port; while unsynchronized it passes on a
       fail-open port and is discarded on a fail-closed port
   * - leaky bucket
     - a leading character that passed the slot check takes one token; the
       bucket holds up to ``DEPTH`` tokens, is full after reset, while
       ``INTERVAL`` = 0 and while the guard is off, and gains one token every
       ``INTERVAL`` cycles of a free-running interval counter; a leading
       character that finds no token is discarded; ``INTERVAL`` = 0 disables
       the bucket. A write that makes ``INTERVAL`` nonzero leaves the tokens
       of the old ``DEPTH``, at most the new one, so a full bucket needs
       ``DEPTH`` written first with ``INTERVAL`` = 0.
   * - start window
     - a passed packet can be granted only so that the grant takes effect in
       a cycle whose published row allows the port; in a cycle that is
       published as unsynchronized the window is open on a fail-open port
       and closed on a fail-closed one; a packet whose request is ready while
       the window of the cycle after it is closed is spilled and counted
   * - maximum length
     - a packet with more than ``MAX_LEN`` data characters (a logical
       address that is kept counts as one) is cut: the crossbar sees
       ``MAX_LEN`` data characters and an EEP, and the rest is
       discarded up to the node's end marker; 0 disables the rule, which
       applies whenever the guard is active
   * - slot overrun
     - a granted packet is cut the same way when it is still flowing
       ``OVERRUN`` cycles after the last cycle whose published row allows the
       port (on a fail-closed port, also the last synchronized cycle); the
       count runs only from the grant and restarts if the row allows the port
       again; 0 disables the rule
   * - sync loss
     - on a fail-closed port loss of synchronization closes the window; on a
       fail-open port it does not, so packets in flight continue

A discarded packet is read from the FIFO and dropped whole. Every discard and
cut is counted by reason. The guard invariant is that no guarded port's
packet is granted in a cycle in which the slot rules apply, the engine is
published as synchronized and the published row does not allow the port, and
that no fail-closed port's packet is granted in a cycle published as
unsynchronized. The rules in force in the cycle in which the grant takes
effect decide it, with no exception for sync changes or mode writes. A guard
rule uses the configuration in force in the cycle in which it is evaluated,
with the mode bits as stated in Run-time mode changes.

Per-protocol guarding
~~~~~~~~~~~~~~~~~~~~~

A link port can be switched at run time to per-protocol guarding
(``PORT_CTRL.PER_PROTOCOL``). Its packets are then sorted into four protocol
classes (0 to 3) by their protocol identifier, and each schedule row gives
every link port a class mask of four bits beside its allowed bit. A packet of
class *c* from a per-protocol port is in an allowed slot when the row's
allowed bit for the port and its class bit *c* are both set. This is the
switch form of the scheduling table for nodes and transport protocols in the
reference "Protocol for Deterministic Data Delivery in SpaceWire Networks",
section on the STP-ISS scheduling mechanism. Ports in the released mode are
handled exactly as described above.

The mode is taken for each packet when its leading character is accepted,
and stored with that character in the FIFO. ``PORT_CTRL.LA_TWO`` is taken at
the same time. A packet whose leading character was stored in the
per-protocol mode is a per-protocol packet, whatever the mode later.

Identifier. The guard follows the characters that its port accepts into the
FIFO, including the EEP that the port inserts on a link error or stop. The
characters of a per-protocol packet are numbered from 0, the leading
character. Data characters with a value of 0 to 31 at the start of the packet
are path addresses. The first data character of 32 or more is the logical
address, and with ``LA_TWO`` set the data character after it, of any value,
is a second logical address. The next data character is the protocol
identifier. This is the header as it arrives at this router, so header
deletion here or further on does not change it.

.. list-table::
   :header-rows: 1

   * - Header as it arrives
     - ``LA_TWO``
     - Identifier
   * - [40] [PID] ...
     - 0
     - character 1
   * - [3] [7] [40] [PID] ...
     - 0
     - character 3
   * - [40] [200] [PID] ...
     - 1
     - character 2
   * - [2] [40] [200] [PID] ...
     - 1
     - character 3

A packet is unclassified when an end marker (EOP or EEP, including an
inserted EEP) comes before its identifier, when its character 7 is accepted
and is not its identifier, or when its identifier maps to no class. The
bound of eight characters is the FIFO depth, so the character that decides
the class can always enter the FIFO while the leading character waits at its
head.

Guard protocol map. The identifier is looked up in the guard protocol map,
256 entries of a class number and a valid bit, written and read through its
own window. It is separate from the local node's protocol map. The map is
not double-buffered: a lookup reads the map in the cycle in which its read
port takes it, so a lookup taken in the cycle of a write, or earlier, gets
the old entry and a later one the new entry.
Software must change an entry only while per-protocol guarding is off on
every port whose traffic uses that identifier. The links are served in
groups of six (links 1 to 6, 7 to 12, and so on), each group by one read
port that takes one identifier a cycle in round-robin, so an identifier waits
at most six cycles for its lookup.

A port holds one identifier at a time. While its lookup is outstanding and
the leading character of a later per-protocol packet has been accepted, the
port accepts no further character (``s_link_ready`` low) until the result is
given. A later packet that ends before its identifier while the lookup is
outstanding (for example through an inserted EEP) gets its result in the
cycle after the outstanding one. A link at 400 Mbit/s is never held, because a lookup ends at most eight
cycles after its identifier and a later packet's second character follows
that identifier by more than 20 cycles.

Verdict. At the leading character the guard keeps the state of that cycle:
whether the slot rules apply and the engine is published as synchronized,
whether the port fails open, and the published current row's allowed bit and
four class bits of the port. When the packet's class is known, or the packet
is known to be unclassified, the guard gives the packet exactly one result,
in packet order, taking the first rule that applies:

.. list-table::
   :header-rows: 1

   * - Rule
     - Result
   * - slot rules applied at the leading character, the engine was
       unsynchronized and the port fails closed
     - discarded, closed while unsynchronized
   * - slot rules applied and the engine was synchronized, and the packet is
       unclassified
     - discarded, unclassified
   * - slot rules applied and the engine was synchronized, and the allowed
       bit or the class bit of the packet's class was clear
     - discarded, class not allowed
   * - the bucket is active and holds no token
     - discarded, no token
   * - otherwise
     - passed, with its class or as unclassified

The leaky bucket is checked and charged when the result is given, only for a
packet that passed every other rule, so a packet discarded for its class or
while unsynchronized takes no token. A per-protocol leading character takes
no token and counts no event, and is stored with the verdict PASS. Packets in
the released mode still take their token at the leading character, so around
a change of mode the two kinds can take tokens out of packet order. When a
result and such a leading character fall in one cycle, the result is checked
and charged first. A discarded packet is dropped whole at the FIFO head and
counted by its reason when its result is given. If a result and a released
leading character of the same port are discarded for the same reason in one
cycle, the second is counted in the following cycle.

The leading character of a per-protocol packet waits at the FIFO head,
neither routed nor requested, until its result is there, whatever the
synchronized state and the scheduling and guard enables. A change of mode
therefore never leaves a waiting packet without a result.

Start window. A passed per-protocol packet carries its class to the grant.
It can be granted only so that the grant takes effect in a cycle whose
published row allows the port and the packet's class, or, in a cycle
published as unsynchronized, on a fail-open port. This also holds for a
packet that passed with no class check, while unsynchronized or with the
slot rules off, and is granted after synchronization returns or the rules
were turned on. An unclassified packet that passed has a closed window
whenever the slot rules apply, so it is spilled as a missed window. The slot
overrun rule counts from the last cycle whose window, for the flowing
packet's class, was open. For an unclassified packet that is the last cycle
in which the slot rules did not apply.

Latency. On an idle path, with no other identifier waiting at the port's
classifier read port, the first character of a per-protocol packet is valid
at the output at most 12 cycles after its identifier is accepted. Each
identifier of the same group served first adds one cycle. Because the
leading character waits for the identifier, the latency target counted from
the address character (see Latency) is not met on a per-protocol port. It
holds for ports in the released mode.

The guard invariant on a per-protocol packet is that it is granted in no
cycle in which the slot rules apply, the engine is published as
synchronized, and the published row does not allow both its port and its
class, and, if it passed unclassified, in no cycle in which the slot rules
apply.

Ethernet tunnel
---------------

Frame format
~~~~~~~~~~~~

Frame bytes are listed in transmission order. Byte 0 is ``tdata[7:0]`` of the
first beat. Multi-byte fields are big-endian.

.. list-table::
   :header-rows: 1

   * - Offset
     - Bytes
     - Field
   * - 0
     - 6
     - destination address (``TUN_MAC_REMOTE`` on transmit)
   * - 6
     - 6
     - source address (``TUN_MAC_LOCAL``)
   * - 12
     - 4
     - 802.1Q tag ``0x8100`` and TCI, present only when ``VLAN.EN`` is set
   * - 12 or 16
     - 2
     - EtherType (``ETHERTYPE``)
   * - H
     - 1
     - version, ``0x02``
   * - H+1
     - 1
     - flags: bit 0 RESTART, bits 7:1 zero
   * - H+2
     - 2
     - sequence number
   * - H+4
     - 2
     - record count
   * - H+6
     - 2
     - session number
   * - H+8
     - ...
     - records, each starting on a 4-byte boundary from H
   * - ...
     - ...
     - zero padding up to 60 bytes

H is 14, or 18 with the tag. The MAC appends the FCS. Frame sizes in this
manual exclude the FCS.

Each record starts with a 32-bit header.

.. list-table::
   :header-rows: 1

   * - Bits
     - Data record
     - Time-code record
   * - 31:30
     - type ``01``
     - type ``10``
   * - 29:25
     - source port, 1 to 25
     - zero
   * - 24
     - first segment
     - zero
   * - 23
     - last segment
     - zero
   * - 22
     - the packet ended with EEP (last segment only)
     - zero
   * - 21:11
     - zero
     - zero
   * - 10:0
     - length in bytes, 0 to 256
     - bits 7:6 flags, bits 5:0 value

A data record carries one segment of one packet: its data characters in
order, then zero padding to a 4-byte boundary. End markers are not carried.
A zero-length record carries only the end of a packet.

Transmit
~~~~~~~~

A packet granted to port 26 enters the tunnel transmitter on its input's own
lane, after header deletion, and is sent as segments in data records with
that input as source port. Segments of one packet appear in order in frames
of increasing sequence number, first to last, and the last segment carries
the end marker as its EEP flag.

A frame is started when any of these holds: the staged data could fill a
frame of the maximum size, a source has more than 128 bytes staged, the
oldest staged byte or end marker has waited ``FLUSH`` cycles, or a time-code
is waiting. The frame builder visits sources round-robin and takes from each
a segment that ends at the next packet end, at the remaining frame space or
at 256 bytes. A frame ends when it is full or no source has data. A frame
never exceeds ``MAX_FRAME`` bytes. ``tvalid`` stays high from the first to
the last beat of a frame, every beat but the last has ``tkeep`` = ``0xFF``,
and ``tuser`` is zero.

A time-code given to the tunnel (see Time-codes) is sent as a time-code record
in the next frame. A frame carries at most one time-code record, and a newer
code that is waiting for a frame replaces an older one.

Frames are sent in sessions. A session starts when the tunnel is turned on,
or, when it is turned on again before the transmitter has finished turning
off, when that finishes. The transmitter then sets ``TUN_SESSION.SESSION``
to its value plus one (modulo 65,536), and every frame of the session
carries the new value, including frames that are finished after the tunnel
is turned off. The sequence number is zero in the first frame of a session
and increases by one a frame. The first frame of a session has RESTART set,
and every later frame has it clear. A write to SESSION while the tunnel is
on changes only the value read back and the number that the next session
starts from. SESSION is zero after reset, so the first session after reset
is 1.

A session number must not repeat the one that the far end last received.
Turning the tunnel off and on cannot repeat it, but a reset can. After a
reset, software must therefore write SESSION before it turns the tunnel on,
with a value whose successor differs from the last session sent before the
reset (a boot count kept outside the router will do).

A packet that reaches the tunnel with no data characters is sent as one
zero-length record with the first and last segment flags set. A frame is full
when fewer than 8 bytes remain below ``MAX_FRAME``, and the staged data could
fill a frame when its data bytes alone reach ``MAX_FRAME`` less the Ethernet
and tunnel headers. A frame is built whole in a frame buffer before its first
beat is sent, so ``tvalid`` never drops within it. The registers that shape
a frame (``MAC_LOCAL``, ``MAC_REMOTE``, ``VLAN``, ``ETHERTYPE`` and
``MAX_FRAME``) are taken once, in the cycle in which the builder starts it,
and the whole frame is built and sent with those values.

A lane never drops a character. It holds its input back while its staging
space is full.

While the tunnel is off, port 26 does not run. Turning it off lets every
frame in progress (from the moment the transmitter starts to build it) finish,
discards the staged data, counts each packet that lost data characters or its
end marker as spilled, and the lanes read and discard the rest of those
packets. A discarded packet without data characters is not counted. A
time-code given to the tunnel while port 26 does not run is discarded.

Receive
~~~~~~~

``s_mac_axis_tready`` is high whenever the block is out of reset. The MAC
must not deliver more than 8 + *n*/2.72 beats in any *n* consecutive cycles
(10 Gbit/s in bursts of at most 8 beats). ``tuser`` on the last beat marks a
frame with a bad FCS. In backbone mode the MAC must also deliver the first
beat of a sync frame within one cycle of a fixed latency after the frame's
arrival (see Reference point).

A sync frame (see Backbone time) is discarded before this filter, uncounted.
Any other frame is ignored and counted when the tunnel is off, when its destination
address is not ``TUN_MAC_LOCAL``, when its EtherType is not ``ETHERTYPE``, or
when its tag does not match: with ``VLAN.EN`` set the frame must carry a tag
whose VID equals ``VLAN.TCI[11:0]``, and without it the frame must carry no
tag. A frame marked bad, or malformed (wrong version, a tunnel header or a
record running past the frame, an unknown record type, fewer records than its count), is rolled
back whole and counted. An ignored or rolled-back frame has no other effect.

A good frame takes effect at its last beat (commit). The first good frame
after reset or after the tunnel is turned on sets the current session and the
expected sequence number. A later frame starts a new session when its session
number differs from the current one or when it has RESTART set. Every open
packet is then ended with EEP and counted before the frame's records are
applied, and the expected number is taken as zero. A frame whose number
differs from the expected one is a gap. Every open packet is ended with EEP
and counted before its records are applied, and the gap is counted once. A
frame that starts a new session is therefore a gap only when its number is
not zero. The frame's session becomes the current one, and the expected
number is the frame's number plus one. Bits 7:1 of byte H+1 are ignored.
Because every frame carries its session, a restart is seen even when the
first frames of the new session are lost.

A data record belongs to the reassembly context of its source port. A first
segment ends an open packet of that source with EEP, then starts a new packet.
Its first character is routed like a leading character from port 26: a path
address is checked against port 26's allowed mask and deleted, a logical address is looked up with port 26 as source,
and addresses that spill at an input spill here too. A packet whose
destinations include port 26 is spilled. A unicast packet to port *p* is
queued for output *p*. Group-adaptive and distribution packets are queued
for input 26 with their route. A continuation segment with no open packet is
discarded and counted. The time-code record of a good frame is given to the
time-code unit at its commit.

The buffer holds 1,024 cells of 64 bytes. Each record's data starts a new
cell. A queue may start a packet once its first segment is committed and
follows the later segments as they are committed. A packet that can no longer
be completed (a gap, the tunnel turned off, a new first segment from its
source) is ended with EEP. Each queue has a limit in cells (``QUEUE_LIMIT`` of
its port, input 26 using port 26's). A first segment that finds its queue at
its limit, or no free cell, is dropped with the rest of its packet and
counted once. A later segment that finds the same ends its packet with EEP,
and the packet is counted as ended with EEP, not as a drop.

Each queue keeps one cell in reserve for its next packet, and each open
packet keeps one for its next segment, so ``TUN_FREE`` reads 1,024 less one
cell per queue on an idle receiver. A queue's limit counts every cell it
holds, including these reserved cells. A segment that needs *k* new cells is
refused when the count plus *k* exceeds the limit, or when fewer than *k*
cells are free. A first segment that is refused takes no cells. A packet ended
with EEP is delivered with what it has. A first segment of length zero ends
the open packet of its source and is discarded uncounted. A gap or turning the
tunnel off closes every context, including one that is discarding a dropped
packet.

The tunnel state and the registers that judge a frame (``CTRL.TUNNEL_EN``,
``MAC_LOCAL``, ``VLAN``, ``ETHERTYPE`` and ``SYNC_ETHERTYPE``) are taken
once, in the cycle in which the receiver starts to parse the frame, which can
be up to 64 beats after its arrival, and every field of the frame is judged
against those values. Turning the tunnel off or writing one of these
registers therefore takes effect between frames. A frame that fails the filter is counted as
ignored even when it is marked bad, and a frame that ends before its Ethernet
header is complete is ignored. A frame is also malformed if a data record has
source port 0 or above ``N_LINKS``\ +1 or a length above 256, or if the
frame holds more than one time-code record. The bits that a record header
keeps at zero are not checked on receive. Receive events of a frame are
counted after its commit, one a cycle and event.

The receive stream of the throughput target offers about 110% of what the
links can carry when counted in link characters. The buffer then fills in
about 600 us, after which packets are dropped and counted.

Backbone time
-------------

In backbone mode the router takes its epoch from the Ethernet backbone. The
backbone sends a sync frame once per integration cycle at a planned point of
its global time (the planned dispatch). Every bridge on the way adds the time
the frame spent in it to the frame's correction field. The router stamps the
cycle in which the frame's first beat arrives, and turns the rest of the way
to a common instant, PERMANENCE after the planned dispatch, into a count of
cycles. The result is the mark's due cycle. In that cycle the mark reaches the
time-code unit, which applies the forwarding rule to the mark's 32-bit cycle
number, passes the mark to the slot engine as slave mode passes a time-code,
and sends it on the SpaceWire ports as a time-code. The scheme follows the
gateway with external synchronization (integration options C and D) of the
Ethernet reference, section on time synchronization across the gateway.

The time mode is set by ``CTRL.BACKBONE`` and ``CTRL.MASTER``.

.. list-table::
   :header-rows: 1

   * - BACKBONE
     - MASTER
     - Time mode
   * - 0
     - 0
     - slave
   * - 0
     - 1
     - master
   * - 1
     - any
     - backbone

With ``CTRL.BACKBONE`` clear every rule of this manual outside this section
applies as it did before backbone mode existed, except that sync frames are
counted (see Sync frames).

Sync frames
~~~~~~~~~~~

A frame is a sync frame when its EtherType is ``SYNC_ETHERTYPE``, at byte 12,
or at byte 16 behind an 802.1Q tag (``0x8100`` at byte 12). ``SYNC_ETHERTYPE``
must differ from ``ETHERTYPE``; a frame of an EtherType equal to both is a
sync frame. The payload starts at H, which is 14, or 18 with the tag, and
multi-byte fields are big-endian.

.. list-table::
   :header-rows: 1

   * - Offset
     - Bytes
     - Field
   * - H
     - 1
     - version, ``0x01``
   * - H+1
     - 1
     - sync domain
   * - H+2
     - 1
     - bits 1:0 time-code flags, bits 7:2 ignored
   * - H+3
     - 1
     - ignored
   * - H+4
     - 4
     - cycle number
   * - H+8
     - 4
     - correction, unsigned, in nanoseconds with 16 fraction bits
   * - H+12
     - ...
     - padding, ignored

A sync frame is valid when all of these hold:

- its destination address is ``MAC_LOCAL`` or ``SYNC_GROUP``;
- it meets the tag rule of tunnel frames: with ``VLAN.EN`` set it carries a
  tag whose VID equals ``VLAN.TCI[11:0]``, and without it no tag;
- its last beat has ``tuser`` low;
- it is 60 to 64 bytes long;
- its last beat is accepted fewer than 4,096 cycles after its first;
- its version is ``0x01`` and its domain equals ``SYNC_DOMAIN``.

Every other sync frame is rejected. Both are counted in every time mode, but
only a valid sync frame in backbone mode forms a mark. The length is eight
bytes for every beat before the last plus the bytes of the last beat up to
its highest ``tkeep`` bit. The tunnel receiver takes ``SYNC_ETHERTYPE``
when it starts to parse a frame, up to 64 beats after its arrival, so
``SYNC_ETHERTYPE`` should be written before backbone mode is entered and
while no sync frames arrive. The tunnel receiver
discards every sync frame without counting it and without any other effect,
in every time mode and whatever ``CTRL.TUNNEL_EN``, so sync frames between
tunnel frames neither count as ignored frames nor touch the expected
sequence number. A frame that ends before its EtherType is complete is not a
sync frame.

Due cycle
~~~~~~~~~

Let *s* be the cycle in which a valid sync frame's first beat is accepted,
*c* its correction and *P* the ``PERMANENCE`` register, both in units of
2\ :sup:`-16` ns, and *R* the ``CLOCK_RATE`` register in units of 2\ :sup:`-24`
cycles per nanosecond. With *c* < *P* the mark's due cycle is

  due = *s* + floor(((*P* - *c*) x *R* + 2\ :sup:`39`) / 2\ :sup:`40`)

that is, the difference converted to cycles and rounded to the nearest cycle,
a half rounding up. A frame with *c* >= *P* is late and is not converted. Every register that
a sync frame is judged or converted by (the backbone time registers,
``MAC_LOCAL`` and ``VLAN``) is taken in the cycle of its last beat.

Both *P* and *c* count nanoseconds of the backbone's time. With *f* the
clock's true rate in cycles per such nanosecond, the due differs from
*s* + (*P* - *c*) x *f* by at most 0.5 cycle of rounding plus
(*P* - *c*) x \|\ *R* x 2\ :sup:`-24` - *f*\ \| cycles of rate error. The
rate error is therefore taken on ``PERMANENCE`` less the correction, the span
the router converts, and not on the correction. With ``CLOCK_RATE`` set to
the nearest value of the nominal rate, the part of that error that comes from
its quantization is below 0.002 cycle over the whole range of the register.
The rest is the offset between the backbone's clock and the router's, which
the slot-timing budget takes as 200 ppm at most.

The due of a sync frame whose last beat is accepted in cycle *L* is known in
cycle *L* + 8, and every count and interrupt of the frame (valid, rejected,
late, duplicate, overlap) is taken in that cycle. A valid frame is counted as
valid in every time mode, and also as late, duplicate or overlap where the
Marks table applies. The mark is late, counted and dropped, when its due is not
after that cycle (due <= *L* + 8). A minimum sync frame of 60 bytes delivered
at 10 Gbit/s arrives over 20 cycles from its first beat to its last, so its
mark is on time when (*P* - *c*) x *f* is at least 28.5 cycles. At 425 MHz
``PERMANENCE`` must therefore exceed the largest correction the backbone can
add by at least 68 ns.

Every valid sync frame is converted, in arrival order, from its own fields
alone. Two frames that arrive back to back, such as redundant copies in one
burst of the MAC, are both converted, and their dues are known eight cycles
after each one's last beat.

Reference point
~~~~~~~~~~~~~~~

The router takes a sync frame's correction to end in the cycle in which it
stamps the frame, when the frame's first beat is accepted on ``s_mac_axis``.
A backbone whose correction ends earlier, for example where the frame leaves
the last bridge, leaves out the delay of the last link and the receive
latency of the PHY and MAC from the wire to the first beat. Their sum, the
receive latency of the integration, must be constant, and is accounted for in
one of two ways:

- the last bridge adds it to the correction, or
- ``PERMANENCE`` is written as the backbone's permanence less the latency.

A receive latency that is not accounted for delays every mark, and with it
every slot boundary, by the same amount.

The MAC must accept a sync frame's first beat no earlier than its planned
dispatch plus the correction plus the part of the receive latency that the
correction leaves out, and at most one cycle after that instant, so that the
stamp errs by 0 to +1 cycle. This requirement on the MAC comes in addition to
the delivery rate of its contract (see Receive). The delivery rate alone
would let a MAC hold a minimum frame until its last byte and then deliver it
in one burst, which moves the first beat by about 19 cycles, well outside
the slot-timing budget.

Marks
~~~~~

One mark waits at a time. A mark is waiting from the cycle after its due is
known up to and including its due cycle. When the due of a valid sync frame
in backbone mode is known in cycle *K*:

.. list-table::
   :header-rows: 1

   * - Case
     - Action
   * - correction at or above ``PERMANENCE``, or due <= *K*
     - late: dropped, counted, interrupt (bit 18)
   * - a mark waits with the same cycle number
     - duplicate: dropped, counted
   * - a mark of another cycle number waits
     - overlap: dropped, counted, interrupt (bit 19)
   * - no mark waits
     - the frame's mark waits for its due cycle

The late rule is checked first, so a late frame is never counted as a
duplicate or an overlap. In its due cycle the mark is handled by the
time-code unit, ahead of every received time-code waiting there.

``PERMANENCE`` must be shorter than an epoch (C_TS x D_TS) less the longest
sync frame, 20 cycles. Marks of successive integration cycles then never
overlap, because the due of mark *n* is its planned dispatch plus
``PERMANENCE`` and frame *n* + 1 cannot complete before the planned dispatch
of cycle *n* + 1. An overlap therefore means a configuration error, and is
never silent.

Forwarding rule for marks
~~~~~~~~~~~~~~~~~~~~~~~~~

The time-code unit keeps the last cycle number, 32 bits, zero after reset
and after entering backbone mode, and readable in ``SYNC_LAST``. A mark of
number *n* is handled as follows.

.. list-table::
   :header-rows: 1

   * - Number
     - Action
   * - *n* = last + 1 (mod 2\ :sup:`32`)
     - epoch mark: last, counter and flags updated, sent as a time-code and
       given to the slot engine as an epoch time-code
   * - *n* = last
     - duplicate mark: counted, no other effect
   * - any other value
     - out-of-sequence mark: last, counter and flags updated, counted, not
       sent, and given to the slot engine as an out-of-sequence code

The counter takes the low six bits of *n*, and the flags those of the mark.
An epoch mark handled in cycle *D* leaves as a time-code in cycle *D* + 1 on
every port with its transmit enable set (link ports on ``tc_tx_tick``, the
tunnel as a time-code record), with the low six bits of *n* as value and the
mark's flags, whatever the slot engine's synchronized state. No code is sent
at an epoch start made by the timer, so the router's SpaceWire slaves restart
when the router does, early or late, and free-run with it while marks are
missing. Received time-codes in backbone mode pass through the pending
registers as in master mode and are counted and ignored when handled. The
first mark after reset or after entering backbone mode is an epoch mark only
when its number is 1. Any other number is out of sequence, and 0 is a
duplicate. A backbone whose count is already running therefore leaves the
slot engine unsynchronized at its first mark, and the engine synchronizes at
the second, one integration cycle later, with the configured D_TS.

The slot engine handles epoch and out-of-sequence marks exactly as it
handles epoch and out-of-sequence time-codes in slave mode (see Time-code
cases and Watchdogs), with the mark's arrival in cycle *D* + 1. An epoch mark
handled in cycle *D* therefore gives a published epoch start in cycle *D* + 4,
which is the fixed path delay of backbone mode. An epoch started by a mark is
published 4 cycles after the mark's planned dispatch plus ``PERMANENCE``,
counted in the backbone's nanoseconds, plus any receive latency that is not
accounted for (see Reference point). Its slot boundaries follow from that
start, to within the error terms below.

Slot timing
~~~~~~~~~~~

The ideal due of mark *n* is its planned dispatch plus ``PERMANENCE`` in the
backbone's nanoseconds. Each mark that is relevant starts an epoch at its due
and sets D_TS so that the epoch matches the last interval between marks. If
mark *n* lies e(*n*) cycles from its ideal due, the timer's next epoch end
lies 2e(*n*) - e(*n*-1) from ideal, and a boundary inside the epoch lies
between e(*n*) and that value in proportion to the part of the epoch it has
reached. The truncation of D_TS to 8 fraction bits and of the boundaries to
whole cycles widens this by up to one cycle either way. With every e(*n*)
between e\ :sub:`min` and e\ :sub:`max` at a steady rate of the backbone, each
boundary therefore lies between 2e\ :sub:`min` - e\ :sub:`max` - 1 and
2e\ :sub:`max` - e\ :sub:`min` + 1 cycles from ideal.

The error of one mark is the sum of these terms, with *P* - *c* the span that
the router converts and *f* the clock's rate (see Due cycle).

.. list-table::
   :header-rows: 1

   * - Term
     - Bound (cycles)
   * - first-beat stamp (see Reference point)
     - 0 to +1
   * - rounding of the conversion
     - -0.5 to +0.5
   * - rate error, 200 ppm of *P* - *c*, which is 5 to 10 us at the reset
       ``PERMANENCE`` with corrections of 0 to 5 us (10,000 ns x 0.425 x
       2 x 10\ :sup:`-4`), late when the backbone's clock is fast
     - -0.85 to +0.85
   * - quantization of ``CLOCK_RATE``
     - -0.002 to +0.002

At the reset ``PERMANENCE`` e(*n*) therefore lies between -1.352 and +2.352
cycles, and every boundary within -6.056 and +7.056 cycles of ideal, inside
the 8 cycles of the slot-timing target. After a step of the backbone's
integration cycle the first mark after the step lies outside this bound by
the step, and the slot engine corrects D_TS with it. Every boundary from the
second mark after the step lies within the bound.

The bound above takes the rate error of each mark with either sign. With a
steady offset the rate errors of successive marks share one sign, and with
corrections from 0 to *c*\ :sub:`max` a boundary then lies at most
4.506 + (*P* + *c*\ :sub:`max`) x *f* x 2 x 10\ :sup:`-4` cycles late when
the backbone's clock is fast, and at most 3.506 cycles plus the same rate
term early when it is slow. The slot-timing target therefore holds while

  *P* + *c*\ :sub:`max` <= 3.494 / (*f* x 2 x 10\ :sup:`-4`)

which at 425 MHz is 41.1 us, so ``PERMANENCE`` may be up to 36.1 us with
corrections of up to 5 us. The register allows up to 65.5 us. Above the
limit the marks stay relevant and the engine stays synchronized, but the
budget no longer keeps the boundaries within 8 cycles. With ``PERMANENCE``
at 65.5 us and corrections of up to 5 us a boundary can lie up to 10.5 cycles
from ideal. A smaller offset raises the limit in inverse proportion.

Mode changes
~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Change
     - Effect
   * - slave or master to backbone
     - the slot engine becomes unsynchronized, from slave mode as from
       master, until its first epoch mark, which is the second mark of a
       running count (see Forwarding rule for marks); last cycle number
       cleared
   * - backbone to slave
     - the slot engine goes on as it is, and the next epoch time-code is
       judged by its window
   * - backbone to master
     - as entering master mode
   * - leaving backbone mode with a mark waiting
     - the mark is dropped and counted

The change takes effect in the cycle after the APB write completes (see
Run-time mode changes). A due known in that cycle or later is judged by the
new mode. A mark that is handled in that cycle is handled by the new mode,
so in master or slave mode it is dropped and counted as at the change.
Guarded packets in flight are judged by the published schedule as always,
so a change that makes the engine unsynchronized closes or opens the guards
by their fail-open setting from the third cycle after it.

After a reset
~~~~~~~~~~~~~

A reset clears the waiting mark, the frames in conversion and the last
cycle number. After a reset the first beat accepted is taken as a frame's
first beat, as the MAC's contract requires (see Reset). A frame cut by a
reset is never completed. If the MAC goes on delivering its tail against
that contract, the tail is judged as a frame of its own, which is a sync frame only if its bytes at
offset 12 or 16 happen to hold ``SYNC_ETHERTYPE``. No mark is given after a
reset before a sync frame whose first beat came after the reset has
completed.

Registers
---------

The APB slave is 32 bits wide with byte addresses. Every access completes
with ``pready`` high, in the access phase for registers and counter writes,
and after a wait for counter reads and the table windows. An access to an address not listed completes with
``pslverr`` high, writes nothing and reads zero. ``pstrb`` and ``pprot`` are
ignored. An access whose address is not a multiple of 4 is unmapped. The
register header ``sw/syw_regs.h`` gives the same map. A field
whose value is clamped stores and reads back the clamped value.

Global registers
~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Address
     - Name
     - Access
     - Fields (reset value)
   * - 0x000
     - ID
     - RO
     - [31:8] block code ``0x535957`` (``SYW``), [7:4] major version,
       [3:0] minor version; release 1.0 reads ``0x53595710``
   * - 0x004
     - PARAMS
     - RO
     - [4:0] ``N_LINKS``, [12:8] number of ports
   * - 0x008
     - CTRL
     - RW
     - [0] SCHED_EN (0), [1] MASTER (0), [2] SHARE_PRIO (0: whole-slot),
       [3] TUNNEL_EN (0), [5:4] TC_FLAGS (0), [6] BACKBONE (0); the time
       mode is backbone with BACKBONE set, else master with MASTER set,
       else slave
   * - 0x00C
     - STATUS
     - RO
     - [0] SYNCED, [1] TUNNEL_RUNNING, [2] SWAP_PENDING, [3] EARLY,
       [4] LATE, [5] ACTIVE_BANK, [6] TABLES_READY, [13:8] SLOT_INDEX,
       [21:16] TIME_VALUE, [23:22] TIME_FLAGS
   * - 0x010
     - LINK_STATUS
     - RO
     - bit *l*-1: link *l* running
   * - 0x014
     - IRQ_STATUS
     - W1C
     - interrupt status, see Interrupts
   * - 0x018
     - IRQ_ENABLE
     - RW
     - interrupt enables (0)
   * - 0x01C
     - SWAP
     - RW
     - write 1 to bit 0 to request a swap; reads SWAP_PENDING
   * - 0x040
     - DTS_INT
     - RW
     - [25:0] integer cycles of D_TS (4,250)
   * - 0x044
     - DTS_FRAC
     - RW
     - [7:0] fraction of D_TS in 1/256 cycle (0)
   * - 0x048
     - CTS
     - RW
     - [6:0] slots per epoch (16), values outside 2 to 64 are clamped
   * - 0x04C
     - K
     - RW
     - [6:0] relevancy window (2), rounded down to even and clamped to
       2 to C_TS
   * - 0x050
     - TOL
     - RW
     - [15:0] watchdog tolerance in cycles (16)
   * - 0x054
     - DTS_CUR_INT
     - RO
     - [25:0] integer cycles of the running D_TS
   * - 0x058
     - DTS_CUR_FRAC
     - RO
     - [7:0] fraction of the running D_TS
   * - 0x05C
     - LN_PRIO
     - RW
     - [2s+1:2s] priority of local stream *s*, higher wins (0)
   * - 0x060
     - SCRUB
     - RW
     - [15:0] INTERVAL, cycles from the start of one scrub step to the
       start of the next, at least 4 (0: scrubber off, 1 to 3 act as 4)
   * - 0x064
     - SCRUB_PASS
     - RO
     - [31:0] scrub passes completed since reset, wraps
   * - 0x068
     - ECC_LOG
     - RW
     - first table error since the last clear: [0] VALID, [1] UNCORRECTABLE,
       [2] STORE (0 routing table, 1 schedule), [4:3] COPY (routing) or BANK
       (schedule), [5] FIELD (schedule: 0 allowed mask, 1 protocol field),
       [7:6] FOUND (0 lookup or row use, 1 window read, 2 scrubber),
       [15:8] INDEX (routing: logical address; schedule: row), [18:16] WORD
       (schedule: 0 allowed mask, 1 protocol field, 2 + *g* class mask word
       *g*); FIELD is 1 for the protocol field and 0 for every other word;
       writing 1 to bit 0 clears the log (0)
   * - 0x06C
     - ECC_INJECT
     - RW
     - [0] ARM, [1] DOUBLE, [2] STORE (0 routing, 1 schedule), [5:4] COPY
       (routing), [13:8] BIT_A, [21:16] BIT_B (0); ARM clears when the error
       is planted

A write to DTS_INT loads the configured D_TS from DTS_INT and DTS_FRAC, so
DTS_FRAC is written first. A configured D_TS outside its range is clamped,
and DTS_INT and DTS_FRAC read back the clamped value after a DTS_INT write. A
DTS_FRAC write alone changes only DTS_FRAC. K is clamped against the last
value written to CTS, even before that value applies. A CTS write below K
lowers K to the new C_TS rounded down to even, and a later, larger C_TS does
not raise K again.

Tunnel registers
~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Address
     - Name
     - Access
     - Fields (reset value)
   * - 0x080
     - MAC_LOCAL_LO
     - RW
     - address bits 31:0 (``0x00000001``)
   * - 0x084
     - MAC_LOCAL_HI
     - RW
     - [15:0] address bits 47:32 (``0x0200``)
   * - 0x088
     - MAC_REMOTE_LO
     - RW
     - address bits 31:0 (``0x00000002``)
   * - 0x08C
     - MAC_REMOTE_HI
     - RW
     - [15:0] address bits 47:32 (``0x0200``)
   * - 0x090
     - VLAN
     - RW
     - [15:0] TCI (0), [16] EN (0)
   * - 0x094
     - ETHERTYPE
     - RW
     - [15:0] (``0x88B5``)
   * - 0x098
     - MAX_FRAME
     - RW
     - [10:0] maximum frame size in bytes (1,514), clamped to 64 to 1,518
   * - 0x09C
     - FLUSH
     - RW
     - [15:0] flush timeout in cycles (1,024), clamped to 256 to 2,600
   * - 0x0A0
     - TUN_FREE
     - RO
     - [10:0] free cells of the receive buffer
   * - 0x0A4
     - TUN_SEQ
     - RO
     - [15:0] sequence number of the next frame the transmitter builds,
       [31:16] expected receive sequence number
   * - 0x0A8
     - TUN_SESSION
     - RW
     - [15:0] SESSION, transmit session number (0), [31:16] current receive
       session, read-only (0)

Bit 47 of an address is the first bit of its first byte on the wire, so
``0x020000000001`` is sent as ``02:00:00:00:00:01``.

Backbone time registers
~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Address
     - Name
     - Access
     - Fields (reset value)
   * - 0x0C0
     - SYNC_ETHERTYPE
     - RW
     - [15:0] EtherType of sync frames (``0x88B6``)
   * - 0x0C4
     - SYNC_GROUP_LO
     - RW
     - group address bits 31:0 (``0x00000000``)
   * - 0x0C8
     - SYNC_GROUP_HI
     - RW
     - [15:0] group address bits 47:32 (``0x0300``)
   * - 0x0CC
     - SYNC_DOMAIN
     - RW
     - [7:0] sync domain (0)
   * - 0x0D0
     - PERMANENCE
     - RW
     - [31:0] nanoseconds with 16 fraction bits (``0x27100000``, 10 us)
   * - 0x0D4
     - CLOCK_RATE
     - RW
     - [25:0] cycles per nanosecond with 24 fraction bits (``0x6CCCCD``,
       425 MHz)
   * - 0x0D8
     - SYNC_LAST
     - RO
     - [31:0] last cycle number of the forwarding rule for marks (0)

The registers take effect in the cycle after their APB write completes. A
frame uses the values in force at its last beat.

Port registers
~~~~~~~~~~~~~~

Port *p* (1 to 26) has a block at 0x400 + 0x20 (*p* - 1).

.. list-table::
   :header-rows: 1

   * - Offset
     - Name
     - Fields (reset value)
   * - 0x00
     - PORT_CTRL
     - [0] GUARD_EN (0), [1] FAIL_OPEN (0), [2] TC_RX_EN (1),
       [3] TC_TX_EN (1), [4] PER_PROTOCOL (0), [5] LA_TWO (0: one logical
       address before the identifier, 1: two)
   * - 0x04
     - ALLOWED
     - allowed destination mask (all ports)
   * - 0x08
     - HOL
     - [15:0] head-of-line timeout in units of 64 cycles (1,024)
   * - 0x0C
     - BUCKET
     - [7:0] DEPTH (4), [31:16] INTERVAL (0)
   * - 0x10
     - MAX_LEN
     - [15:0] (0)
   * - 0x14
     - OVERRUN
     - [15:0] (0)
   * - 0x18
     - QUEUE_LIMIT
     - [10:0] tunnel receive queue limit in cells (256)

Guard fields exist on link ports only and read zero elsewhere. Time-code
enables exist on link ports and port 26. Queue limits exist on ports 1 to 26.
Offset 0x1C is not mapped.

Table windows
~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Address
     - Window
     - Fields
   * - 0x1000 + 4 *a*, *a* = 32 to 255
     - routing entry for logical address *a*
     - [25:0] port mask, [28] DELETE, [29] DISTRIBUTION, [31] VALID
   * - 0x2000 + 8 *r*, *r* = 0 to 63
     - shadow schedule row *r*, allowed mask
     - [24:0] allowed ports 1 to 25
   * - 0x2004 + 8 *r*
     - shadow schedule row *r*, protocol field
     - [1:0] stream, [2] VALID
   * - 0x2400 + 0x10 *r* + 4 *g*, *g* = 0 to *G* - 1
     - shadow schedule row *r*, class mask word *g*
     - [4\ *k* + 3:4\ *k*] class mask of link 6\ *g* + *k* + 1, *k* = 0
       to 5, bit *c* for class *c*
   * - 0x3000 + 4 *i*, *i* = 0 to 255
     - protocol map entry for identifier *i*
     - [1:0] stream, [2] VALID
   * - 0x3400 + 4 *i*, *i* = 0 to 255
     - guard protocol map entry for identifier *i*
     - [1:0] CLASS, [2] VALID

Mask fields are as wide as the port count. *G* is the number of class mask
words of a row, one per group of six links (4 at 24 links, 1 at four). Class
mask bits of links above ``N_LINKS`` are written as zero whatever the write
data and read zero, and a class mask address with *g* of *G* or more is not
mapped. Routing entries are not
valid after the initialization sweep, and a swept schedule row allows no
port and no class. The guard protocol map resets to not valid for every
identifier. Schedule and both protocol map accesses take exactly one wait
state. Routing table reads and writes wait for a free cycle
of the table and complete in the cycle after its acknowledge. Routing and
schedule window accesses also wait until the initialization sweep after reset
has finished (TABLES_READY), 224 cycles after reset. A routing or schedule
window read of a word with an uncorrectable error completes with ``pslverr``
high and reads zero.

Table protection
~~~~~~~~~~~~~~~~

Every word of the four routing table copies and of both schedule banks is
stored with a SECDED code: a Hamming code with an overall parity bit. For
*k* data bits the code adds *r* + 1 check bits, where *r* is the smallest
number with 2\ :sup:`r` >= *k* + *r* + 1. The code word is, from bit 0 up,
the *k* data bits, the *r* Hamming check bits and the overall parity bit,
which makes the word's parity even. Data bit *i* sits at the *i*-th Hamming
position, counting from 3, that is not a power of two; Hamming check bit *j*
is the parity of the data bits whose position has bit *j* set. The all-zero
data word is the all-zero code word.

.. list-table::
   :header-rows: 1

   * - Store
     - Code words
     - Data (bit 0 first)
     - Width at 24 links
   * - routing table, copies 0 to 3
     - one per logical address 32 to 255
     - port mask, DELETE, DISTRIBUTION, VALID (the window's fields, packed)
     - 29 + 7 = 36
   * - schedule banks 0 and 1, allowed mask
     - one per row
     - allowed ports 1 to 25
     - 25 + 6 = 31
   * - schedule banks 0 and 1, protocol field
     - one per row
     - stream, VALID
     - 3 + 4 = 7
   * - schedule banks 0 and 1, class masks
     - *G* per row, word *g* for links 6\ *g* + 1 to 6\ *g* + 6
     - the class masks of the six links as in the window, zero above
       ``N_LINKS``
     - 24 + 6 = 30

Routing copy *c* serves the lookups of links 8\ *c* + 1 to 8\ *c* + 8 for
*c* = 0 to 2, and copy 3 those of the local node and the tunnel and the
window's reads. A copy that serves no link does not exist (copies 1 and 2 at
four links). A window write writes every copy. A single flipped bit is
corrected wherever a word is decoded, and the corrected value is used; the
stored word is not changed by the read. A word with two flipped bits, or
with a syndrome that names no bit of the word, is uncorrectable and its data
is never used.

.. list-table::
   :header-rows: 1

   * - Where an uncorrectable word is found
     - Action
   * - routing lookup
     - the packet is spilled with reason table error and counted; the entry
       is not used
   * - schedule row use (the row of a starting slot, the row held for the
       next slot and row 0 held for the epoch start, decoded where used),
       allowed mask or protocol field
     - the slot allows no port and no protocol: guards refuse leading
       characters and the local node starts nothing in it
   * - schedule row use, class mask word *g*
     - every class bit of links 6\ *g* + 1 to 6\ *g* + 6 reads zero for
       that slot; the allowed mask, the protocol field and the other class
       words are used as decoded
   * - routing or schedule window read
     - ``pslverr``, reads zero
   * - scrubber
     - counted, the word is not written

Each error found is counted: corrected and uncorrectable, per routing copy
and per schedule bank (global counters 37 to 48). Every lookup, window read
and scrub read of a bad word counts once. A row is used once at each internal slot start
(row 0 at each epoch start), and a row use decodes both fields of the row
and counts one event on its bank, uncorrectable if any word of the row is,
so a row with a corrected mask and an uncorrectable protocol field counts
only the uncorrectable event. A row use decodes every word of the row: the
allowed mask, the protocol field and the *G* class mask words. A read that finds no error counts nothing. A
bank can count a row use and a read in the same cycle. The first error after
the log was cleared is recorded in ECC_LOG, and an uncorrectable error
replaces a logged corrected one; nothing else replaces a logged error. Of
several errors found in one cycle the log takes an uncorrectable one before
a corrected one, then the routing table before the schedule, then the lower
copy or bank, then a row use before a read. A row use logs the first word,
in the order allowed mask, protocol field, class mask words 0 to *G* - 1,
that has the reported kind. An error in the cycle of the
log's clear is logged after the clear. The corrected and uncorrectable
interrupts (bits 16 and 17) are set by every error of their kind, and a
table-error spill also sets the spill interrupt (bit 0).

Initialization sweep. RAM contents are unknown after reset, so the sweep
writes the code word of zero into every word of every copy and bank in the
cycles after reset: one entry of every routing copy and one row of both
banks a cycle, 224 cycles in all. A lookup made before the sweep has
finished is answered as unmapped without a read, which is the reset state of
the table. Schedule rows are fetched only after the sweep. TABLES_READY in
STATUS rises when the sweep is done, and routing and schedule window accesses
wait for it. A word is reported only when a read finds an error in it.

Scrubber. With INTERVAL nonzero, the scrubber starts a step every INTERVAL
cycles. A step is read, decoded and retired before the next one starts, so
steps start at least 4 cycles apart and INTERVAL values of 1 to 3 act as 4.
After reset the scrubber starts at the first word. A step reads one code
word: each routing entry of copy 0 in address
order, then copies 1, 2 and 3 (copies that exist), then for rows 0 to 63 of
bank 0 the allowed mask, the protocol field and the class mask words 0 to
*G* - 1, then bank 1. A pass is 224 steps per routing copy and 128 (2 + *G*)
for the schedule, 1,664 at 24 links and 832 at four, and SCRUB_PASS counts
completed passes. A step reads its word in
the first cycle that no lookup of that copy, window access, row fetch or
write to that store uses, and a step that is still waiting delays the next.
A word with one flipped bit is written back corrected in a later cycle that
no lookup of that copy, window access, row fetch or scrub read uses,
and a copy of that row held for the slot engine (row 0 or the next row) is
reloaded with it. The write-back is dropped if a window write to the same
word (the same entry, or the same word of the same row and bank) came after
the scrub read, because the new word already carries its own check bits. An
uncorrectable word is counted and left alone. A change of INTERVAL takes
effect from the next step; setting it to 0 lets a started step finish.

Error injection. With ARM set, the next routing window write (STORE 0) or
schedule window write (STORE 1) stores its code word with bit BIT_A flipped
in routing copy COPY (the other copies are written correct) or in the
shadow bank, and also bit BIT_B if DOUBLE is set. A bit number outside the
code word flips nothing; DOUBLE with BIT_B equal to BIT_A flips nothing.
ARM clears when the write is made, also when COPY does not exist. The
injection register is for tests and a driver's self-test.

Repair. Software repairs a bad word by writing it again. A routing entry is
written through the window, which writes every copy. A bad row of the shadow
bank is written again. A bad row of the active bank cannot be written
through the window, which writes the shadow bank: software writes its whole
schedule into the shadow bank from its own copy, requests a swap, waits for
SWAP_PENDING to fall, and then writes the bad row again in the new shadow
bank, which is the old active one.

Counters
~~~~~~~~

Every counter is 32 bits and wraps, and reads zero after reset. A read takes
exactly two wait states and returns the count of the events before its first
access cycle (the cycle after the setup phase), so an event in that cycle is
counted after the read. A write of any value clears the counter in its first
access cycle, without a wait state, and an event in that cycle is counted
after the clear.

Per-port counters sit at 0x800 + 0x10 (*p* - 1) for ports 1 to 26, and
the per-protocol discard counters of link *l* at 0xC00 + 8 (*l* - 1).

.. list-table::
   :header-rows: 1

   * - Offset
     - Name
     - Counts
   * - 0x0
     - SPILL
     - packets spilled at this input for any reason (port 26: the tunnel's
       receive spills and timeouts and its transmit spills)
   * - 0x4
     - EEP
     - EEPs appended on link error or stop (port 26: packets ended with EEP
       by the tunnel receiver)
   * - 0x8
     - GUARD
     - guard discards and cuts
   * - 0xC
     - DRAIN
     - packets drained at this output, and distribution members removed

.. list-table::
   :header-rows: 1

   * - Address
     - Name
     - Counts
   * - 0xC00 + 8 (*l* - 1)
     - CLASS
     - per-protocol packets of link *l* discarded for a class not allowed in
       their arrival slot
   * - 0xC04 + 8 (*l* - 1)
     - UNCLASSIFIED
     - per-protocol packets of link *l* discarded as unclassified

Both discards also count in the port's GUARD counter.

Global counters sit at 0xA00 + 4 *n*.

.. list-table::
   :header-rows: 1

   * - *n*
     - Counts
   * - 0 to 6
     - input spills by reason: address, unmapped, not allowed, no running
       member, timeout, window missed (table errors: 35); EEPs appended
   * - 7 to 11
     - guard: wrong slot, closed while unsynchronized, no token, maximum
       length, slot overrun
   * - 12, 13
     - outputs drained, distribution members removed
   * - 14, 15
     - out-of-sequence time-codes, time-codes ignored in master or
       backbone mode
   * - 16 to 21
     - slot engine: irrelevant codes, synchronization lost, synchronization
       gained, early, late, computed D_TS rejected
   * - 22
     - local node packets discarded by the protocol map
   * - 23, 24
     - tunnel frames sent, tunnel transmit spills
   * - 25 to 34
     - tunnel receive: good frames, bad or malformed frames, ignored frames,
       gaps, continuation without packet, queue-limit drops, no-cell drops,
       packets ended with EEP, spills other than table errors, queue
       timeouts
   * - 35, 36
     - table-error spills at inputs 1 to 25, table-error spills in the
       tunnel receiver
   * - 37 to 40
     - corrected errors in routing copies 0 to 3
   * - 41 to 44
     - uncorrectable errors in routing copies 0 to 3
   * - 45, 46
     - corrected errors in schedule banks 0 and 1
   * - 47, 48
     - uncorrectable errors in schedule banks 0 and 1
   * - 49, 50
     - guard: per-protocol packets discarded for their class, and as
       unclassified
   * - 51 to 56
     - sync frames: valid, rejected, late, duplicate while a mark of the
       same number waits, overlap, marks dropped at a mode change
   * - 57, 58
     - marks: duplicate, out of sequence

Interrupts
~~~~~~~~~~

A status bit is set by its event and cleared by writing 1. An event in the
cycle of the clear sets it again.

.. list-table::
   :header-rows: 1

   * - Bit
     - Event
   * - 0
     - any spill
   * - 1
     - EEP appended at an input
   * - 2
     - guard discard, per-protocol discards included
   * - 3
     - guard cut
   * - 4
     - output drained or distribution member removed
   * - 5
     - out-of-sequence time-code or mark
   * - 6
     - synchronization lost
   * - 7
     - synchronization gained
   * - 8
     - early or late watchdog
   * - 9
     - computed D_TS rejected
   * - 10
     - protocol map discard
   * - 11
     - tunnel frame bad, malformed or ignored
   * - 12
     - tunnel sequence gap
   * - 13
     - tunnel drop, orphan or packet ended with EEP
   * - 14
     - schedule swap done (SWAP_PENDING falls)
   * - 15
     - epoch start (published)
   * - 16
     - corrected table error
   * - 17
     - uncorrectable table error
   * - 18
     - late mark
   * - 19
     - overlapping sync frame

Reset
-----

While ``rst_n`` is low, every ready output (``s_link_ready``, the stream
``tready`` outputs, ``s_mac_axis_tready``) and ``s_apb_pready`` is low, every
valid output and tick is low, and every control register, pointer, counter,
valid bit and table held in flops returns to its reset value. RAM contents
survive reset and are treated as unknown. In the first cycle after reset,
every interface accepts a transfer, except the local node's transmit streams,
whose ``tready`` rises only at a grant.

A reset does not reach the codecs, the node or the MAC, so they may be in the
middle of a packet or frame. The router closes these cleanly.

- A link that runs in the first cycle after reset discards its received
  characters up to and including the first end marker, uncounted. A packet
  that starts on such a link after the reset is lost in this way, because
  the router cannot tell it from the tail of an earlier one. An error pulse
  or the link stopping ends the discard, and a character accepted in that
  cycle starts a new packet.
- Every link output whose link runs in the first cycle after reset sends one
  EEP before its first packet. The EEP is dropped if the link stops first.
- Every local receive stream first delivers one beat with ``tkeep`` = 0x1,
  ``tdata`` = 0, ``tlast`` and ``tuser`` set.
- The MAC transmit stream first delivers one beat with ``tkeep`` = 0x01,
  ``tdata`` = 0, ``tlast`` and ``tuser`` set, which the MAC drops as an
  aborted frame.

The local node's transmit streams and the MAC's receive stream must start
with a new packet or frame after a reset of the block.

Requests that meet
------------------

.. list-table::
   :header-rows: 1

   * - Case
     - Outcome
   * - APB write to a routing entry in the cycle a lookup reads it
     - the lookup returns the old or the new entry whole, order free
   * - swap request in the cycle of an internal epoch start
     - swaps at the next epoch start
   * - swap request in the last slot of an epoch
     - swaps at the end of that slot
   * - schedule row write whose access completes in the cycle of an internal
       epoch start that swaps the banks
     - the row is written in the cycle after, into the new shadow bank
   * - two outputs offer themselves to one group-adaptive input in one cycle
     - one offer is kept by the input's rotating priority, the rest
       re-arbitrate from the next cycle
   * - time-code in the cycle the last slot expires
     - on time, no correction, one epoch start
   * - counter read in the cycle it increments
     - returns the value before the increment
   * - counter clear in the cycle it increments
     - the increment is counted after the clear
   * - interrupt clear in the cycle of its event
     - the bit stays set
   * - head-of-line timeout in the cycle of the grant
     - the grant wins and the packet is sent
   * - link stop in the cycle an output is granted
     - the packet is drained and counted
   * - time-codes on several ports in one cycle
     - handled in increasing port order, one a cycle
   * - tunnel turned off during a frame
     - the frame in progress completes, staged data is discarded
   * - mark due in a cycle in which time-codes wait
     - the mark is handled first, the codes one a cycle after it
   * - due of a sync frame known in the due cycle of the waiting mark
     - the mark still waits, the frame is a duplicate or an overlap
   * - mark due in the cycle a mode change takes effect
     - handled by the new mode

Run-time mode changes
---------------------

Every mode bit takes effect in the cycle after its APB write completes, and
so do the D_TS load and the swap request. SCHED_EN, GUARD_EN and FAIL_OPEN
take effect at the guards, and SCHED_EN and SHARE_PRIO at the local node's
start rule, in the third cycle after the write completes, for leading
characters and grants alike. The start window of a grant is formed two cycles
before the grant takes effect, and the delay makes it judge the grant by the
mode in force in the grant cycle.

.. list-table::
   :header-rows: 1

   * - Change
     - Effect on packets in flight
   * - scheduling on or off
     - granted packets continue; waiting packets follow the new mode at
       their grant; guards judge new leading characters by the new mode
   * - master or slave
     - see Master mode; packets continue
   * - into or out of backbone mode
     - see Backbone time, Mode changes; packets continue
   * - guard on or off, fail open or closed
     - granted packets continue, subject to the cut rules in force;
       waiting packets are judged at their grant
   * - whole-slot or priority sharing
     - a granted local packet runs to ``tlast``; offers follow the new rule
   * - per-protocol guarding on or off, one or two logical addresses
     - every packet keeps the stamp of its leading character, waiting or
       flowing; a leading character accepted in the cycle after the write
       completes, or later, takes the new setting
   * - tunnel on or off
     - see Transmit and Receive
