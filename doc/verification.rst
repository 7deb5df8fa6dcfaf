Verification plan
=================

The router is verified by simulation against one transaction-level reference
model, by bound SystemVerilog checkers that run in every simulation, by a
SymbiYosys proof of the crossbar's ownership rules and by Murphi models of the
tunnel's segment, sequence and commit rules. The reference model
(``dv/model/sywmodel``) and the top-level tests were written from the
interface specification without reading the RTL. Unit testbenches compute
their expected values from the specification in the test or take them from
the reference model.

Every simulation runs on Verilator with ``--assert``, random initial state
(``--x-initial unique --x-assign unique`` and ``+verilator+rand+reset+2``)
and fixed seeds. ``make test`` runs all of them in parallel through pytest.

Environment
-----------

.. list-table::
   :header-rows: 1

   * - Part
     - Contents
   * - ``dv/model/sywmodel``
     - routing, time-codes, slot engine, guards, local node, tunnel frames,
       records and reassembly; register map parsed from ``sw/syw_regs.h``
   * - ``dv/tb/sywtb``
     - codec models pacing characters at the link rate (400 Mbit/s by
       default: 10.6 cycles a data character, 4.25 an end marker), link stop,
       error and time-code injection, APB through cocotbext-apb, local
       streams through cocotbext-axi, a MAC model throttled to 10 Gbit/s with
       scapy for the Ethernet and 802.1Q headers, and the scoreboard
   * - ``rtl/checkers``
     - valid/ready rules on every handshake, FIFO overflow and underflow, one
       owner per output, distribution start only with every member granted,
       an output freed by a distribution packet offered to a waiting
       requester before the next reservation takes it,
       the guard invariant in every cycle at each link guard and at port 25,
       slot publication and lookahead rules, tunnel frame
       rules and cell ownership
   * - ``formal/xbar``
     - crossbar ownership proof at four ports
   * - ``model``
     - Murphi models of the tunnel protocol and the receive buffer

The scoreboard checks the three invariants at the block's ports. Every
accepted packet leaves each destination once, ended by EOP or EEP, or is
counted as spilled in the counters. Packets never interleave at an output,
which is what one owner per output looks like from outside. No guarded
port's leading character is delivered unless an allowed start window lies
between its acceptance and its first output character. The exact grant cycle
is not visible at the ports, and the bound guard and local node checkers
cover it: every grant of a guarded port in a cycle with the slot rules in
force lies in a cycle whose published row allows the port, or published as
unsynchronized on a fail-open port.

Tests
-----

``make test`` runs the unit tests (``dv/units``), the model self-tests
(``dv/model/tests``) and the top-level tests (``dv/top``). Each pytest entry
builds one Verilator model and runs one or more cocotb tests in it.

.. list-table:: Unit tests
   :header-rows: 1
   :widths: 30 70

   * - Entry
     - Checks
   * - ``dv/units/xbar/test_xbar.py``
     - random unicast, group-adaptive, distribution, lane and direct-lane
       traffic with backpressure, link and tunnel stops against an
       independent crossbar model (4 and 24 links); grant latency of two
       cycles through the offer and keep stages, data latency;
       group-adaptive starvation case with its bound; a unicast, a
       direct-lane and a group-adaptive source behind back-to-back
       distribution packets on their outputs, and a unicast source behind a
       group-adaptive input that keeps another output, with the progress
       bounds of the Crossbar section for both kinds
   * - ``dv/units/port_route/test_port_route.py``
     - address decode, deletion, every spill reason and its event, pipeline
       latency, head-of-line timeout and its race with the grant, window
       spill, EEP on link error and stop, reset discard, guard hooks, local
       node offer withdrawal, random traffic; routing table window, random
       lookups, arbitration, write meeting a lookup; RAM wrappers with
       macro models; FIFO
   * - ``dv/units/slot/test_slot.py``
     - every time-code case with hand-computed boundaries, range limits,
       200 ppm steps at 1,024-cycle slots, master mode, C_TS and K limits,
       swap rules, divider results, closing at irrelevant codes
   * - ``dv/units/slot/test_slot_model.py``
     - the slot engine against the reference model: slot starts, rows,
       closing, synced, events, D_TS and watchdog flags
   * - ``dv/units/guard/test_guard.py``
     - verdict table, registered start window, leaky bucket, maximum
       length, overrun, sync loss mid-packet on fail-open and fail-closed
       ports, leading characters in the last cycles of a slot with every
       request delay, grants at offsets -4 to +4 around a sync rise on a
       fail-open port, a sync loss on a fail-closed port, scheduling turned
       on, a guard turned on and FAIL_OPEN cleared
   * - ``dv/units/tcode/test_tcode.py``
     - forwarding rule, loops, port order, enables, master mode, tunnel,
       timing, random against a cycle model
   * - ``dv/units/lnode/test_lnode.py``
     - round-robin, whole-slot and priority scheduling with withdrawal and
       closing lookahead, offer held after the grant, mode changes, grants
       at a sync rise (exactly in the first synchronized cycle) and around
       scheduling turned on, receive map, short packets, backpressure
   * - ``dv/units/csr/test_csr.py``
     - reset values and access types from the register header, unmapped
       addresses, clamping, pulses, counters with simultaneous events and
       read or clear collisions, interrupts, table windows
   * - ``dv/units/tun_tx/test_tun_tx.py``
     - single packets of 1 to 17 characters, empty packets and late end
       markers, interleaved sources with MAC backpressure, maximum frame
       sizes, time-code records, VLAN, tunnel off mid-packet, reset
       mid-frame, RESTART flag, 1, 4 and 24 saturated lanes
   * - ``dv/units/tun_rx/test_tun_rx.py``
     - good, bad, malformed and ignored frames, VLAN, gaps and wrap, tunnel
       off and on, queue limit, buffer full, cell reuse over a long random
       run, minimum records at the worst burst, reader timeout, RESTART flag,
       allowed mask, the Murphi counterexample
   * - ``dv/model/tests``
     - self-tests of the reference model

.. list-table:: Top-level tests
   :header-rows: 1
   :widths: 30 70

   * - Entry
     - Checks
   * - ``dv/top/test_top.py``
     - spill reasons, header deletion, group-adaptive, distribution and a
       disconnect on one member; random traffic against the model with link
       errors, stops and backpressure (two seeds); all 24 ports; reset in
       mid-traffic with an access on every interface in the first cycle;
       latency; time-code forwarding and master mode; local node one stream
       each way; tunnel one packet per frame each way
   * - ``dv/top/test_sched.py``
     - slot timing target; time-code at the last slot's expiry, loops, swap
       timing, range rule; guard invariant under random guarded traffic,
       leading characters at slot ends, third irrelevant code mid-packet on
       fail-open and fail-closed ports; in-slot idle target and protocol
       slots of the local node; mode changes in mid-traffic
   * - ``dv/top/test_tunnel.py``
     - transmit target with 24, 4 and 1 links; receive target; minimum
       records at the worst burst; 24 interleaved 4,096-character packets;
       lost and bad frames mid-packet; queue limit; single packets of 1 to
       17 characters; empty packets; tunnel off and on on both sides;
       stopped links; remote restart; resynchronization after a lost
       time-code

Cover points
------------

.. list-table::
   :header-rows: 1
   :widths: 50 50

   * - Cover point
     - Test
   * - every spill reason, counted
     - ``test_top.py::test_routing``, port_route unit
   * - link error and link stop mid-packet
     - ``test_top.py::test_random_traffic``, port_route unit
   * - output link stop mid-packet (drain)
     - ``test_top.py::test_random_traffic_seed2``, xbar unit
   * - disconnect on one destination of a distribution packet
     - ``test_top.py::test_routing``
   * - reset in mid-traffic, access in the first cycle
     - ``test_top.py::test_reset``
   * - time-code in the cycle the last slot expires
     - ``test_sched.py::test_time_code_corners``, slot unit
   * - third irrelevant code while a guarded packet is mid-flight
     - ``test_sched.py::test_guard``
   * - swap requested in the last slot and in an epoch-start cycle
     - ``test_sched.py::test_time_code_corners``, slot unit
   * - early, late, irrelevant, resynchronization, range rejection
     - slot unit and ``test_slot_model.py``
   * - lost frame in the middle of a segmented packet
     - ``test_tunnel.py::test_lost_frame``
   * - bad frame in the middle of a segmented packet
     - ``test_tunnel.py::test_bad_frame``
   * - full queue drops a whole packet
     - ``test_tunnel.py::test_queue_limit``
   * - every receive cell reused
     - tun_rx unit ``cells_reused``

Formal and model checking
-------------------------

``make formal`` proves at ``N_LINKS`` = 2 (four ports) by k-induction that an
output never has two owners, that the owner is kept until its end marker,
that a distribution grant takes exactly the running members in its grant
cycle, that no input sends before its grant, that every grant had its request
in the decision cycle and that a pending offer sits on an output without
owner. The same properties run as
concurrent assertions in the bound crossbar checker in every simulation.

``make model`` runs the Murphi models of the tunnel (``model/README.rst``):
the message model of records, frames, loss, bad frames and tunnel off and
on, and the receive buffer model with contexts, queues, cells, commit and
rollback. The two-queue buffer model is bounded at depth 16. ``make formal``
runs in CI, ``make model`` does not.

Mutants
-------

``dv/mutants/mutants.tsv`` lists 30 deliberate test bugs, one-line faults
drawn across the units by ``dv/mutants/draw.py`` and planted in copies by
``dv/mutants/run.py``. ``make mutants`` runs the rows marked for CI. Of the
30, 23 are killed by their unit's test, one (M017) is proved equivalent by
eqy at ``N_LINKS`` = 4, two (M009, M010) are waived with the reasons in the
table, and four rows of the tunnel receiver (M005, M016, M029, M030) survive
and stay out of CI until a test kills them.

Known issues
------------

Each line is a failing test, a missed target, a feature not yet built or a
weakness found by probing or reasoning, with its reason.

.. list-table::
   :header-rows: 1
   :widths: 45 55

   * - Issue
     - Reason
   * - A remote restart whose first frame is lost, followed by losses that
       exactly cover the receiver's expected sequence number, lets a
       continuation join a packet left open before the restart.
     - The RESTART flag travels only in the first frame, and the
       transmitter keeps no state across a restart that could mark later
       frames. Found by the Murphi message model, reproduced by the tun_rx
       unit case ``restart_hidden_by_loss``.
   * - The crossbar's worst setup slack before placement is 4.6 ps
       (``make synth``), on the path from the slot engine's closing flag
       through the guard's start window and the port request into the
       output arbiters.
     - Wire delays after placement will take this margin. The proposed fix
       publishes the schedule one cycle later and drives the closing flag
       from registers; it moves the fixed time-code delay by one cycle and
       was not made.
   * - ``test_sched.py::test_slot_timing`` (1,024-cycle and mid-size slot
       cases) and ``test_sched.py::test_time_code_corners`` (code at expiry,
       swap timing, range rule) fail on their first published epoch start
       and swap cycle.
     - The tests take the code-to-publication delay as 4 cycles and the
       publication delay as 2, which are now 5 and 3. With those two
       constants changed in a local copy, both entries pass. The constants
       sit in the top-level test files and are not yet changed.
   * - The crossbar progress harness at four ports (every port running and
       ready, packets of up to three characters) is not yet proved with
       this crossbar. Its bound of 64 cycles for every request is exceeded:
       a bounded run to 72 cycles finds a direct lane granted after 64
       cycles, because its output is held by reservations most of the time
       and gives one turn to each of its four other requesters first. With
       a bound of 84 cycles, a bounded run finds no violation to a depth of
       86 cycles, the first at which one could appear.
     - The Crossbar section bounds every such wait, but the worst case at
       four ports is not computed, and the unbounded proof did not finish in
       the time it was given.
   * - The Crossbar bounds of 3\ *L* + 4 cycles for a lone requester and of
       one passed turn per other requester are derived from the rule.
     - The xbar unit cases check only the *L* + 3 and 2\ *L* + 3 bounds,
       in their own stimuli.
   * - No layout, gate-level test or coverage target.
     - ``make pnr`` and ``make coverage`` are not built. At 358,192 cells
       the layout must run unit by unit.
   * - Only the last time-code record of a received frame is delivered.
     - The receiver holds one time-code per frame until the commit.
   * - A frame from a MAC that breaks the beat contract loses beats in the
       receive FIFO and is rolled back as bad.
     - The FIFO absorbs only the contracted bursts.
   * - The two-queue Murphi buffer model is checked to depth 16 only.
     - The unbounded run did not finish within five minutes.
   * - The upper computed D_TS limit (42,925,000 cycles) is checked only in
       the slot unit bench, which advances the engine's epoch counter by a
       deposit instead of simulating about 86 million cycles.
     - Simulation time.
   * - Segments that follow a refused later segment of the same packet are
       not tested.
     - Not yet written.
   * - Random traffic runs on two fixed seeds at the top level.
     - CI time.
   * - Top-level random traffic with seeds 5, 10, 11 and 12 stops at time 0
       in the guard and tunnel lane checkers (``a_bucket_depth``,
       ``a_region_bound``, ``a_committed_order``).
     - At the first clock edge the reset input and the state are random,
       and ``disable iff (!rst_n)`` does not cover that edge. The input port
       checker waits for a first reset; the other checkers do not yet.
   * - Mutants M005, M016, M029 and M030 of the tunnel receiver survive
       their test.
     - No test or equivalence proof has been written for them yet. M029
       changes a RAM write address while the write enable is low, and the
       others change state that looks unused in the cases they reach.
   * - The equivalence proof of mutant M017 covers ``N_LINKS`` = 4 only.
     - At 24 links eqy did not finish.
