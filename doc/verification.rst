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
       the guard invariant in every cycle at each link guard and at port 25,
       slot publication and lookahead rules, tunnel frame
       rules and cell ownership
   * - ``formal``
     - SymbiYosys proofs: crossbar ownership and progress, the guard
       invariant, the input port's character stream, receive cell ownership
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
       group-adaptive starvation case with its bound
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

``make formal`` runs SymbiYosys proofs at small sizes. Each proof has its
own folder under ``formal`` with a harness and an ``.sby`` file, and each
proved property is also written as a concurrent assertion in the unit's bound
checker, so every Verilator simulation runs it. A harness replaces the
unit's neighbours by free inputs constrained only by their documented
contract, listed below. An undecided or failing proof fails ``make formal``.
A proof that fails on the current RTL stays in the tree and is left out of CI
only through the ``KNOWN_FAILING`` list in ``formal/Makefile``, which
``make -C formal known-failing`` runs.

.. list-table:: Proofs
   :header-rows: 1
   :widths: 14 40 26 20

   * - Target
     - Property
     - Size and environment
     - Engine and result
   * - ``xbar``
     - an output has at most one owner and keeps it until its end marker, a
       distribution grant takes exactly its running members, no input sends
       before its grant, every grant had its request in the decision cycle,
       a pending offer sits on an output without owner
     - ``N_LINKS`` = 2 (four inputs), every input free, sources hold valid
       and data until taken
     - k-induction, length 8, unbounded, passes
   * - ``guard``
     - no grant of a guarded port takes effect in a cycle whose published
       row does not allow the port, or, while published unsynchronized, on
       a fail-closed port, judged by the mode bits in force in that cycle
     - ``syw_guard`` alone. Schedule and mode bits are free inputs. The only
       schedule rule is that the lookahead (``synced_ahead``, next row)
       equals what is published two cycles later. The mode in force is the
       register value of two cycles earlier. A grant answers a request of
       the previous cycle, which the port raises only with its start window
       open.
     - k-induction, length 6, unbounded, passes
   * - ``port-in``
     - the FIFO receives exactly the characters of the specification's
       framing (reset discard, empty packets dropped, one EEP on an error
       pulse or a stopped link, placed before a character accepted in that
       cycle), in order, nothing added; the FIFO returns them in order; a
       character of a granted packet leaves the port unless the packet was
       cut or it is a deleted path address; a packet that is not granted
       leaves nothing; characters leave only inside a grant, with one end
       marker per grant and no grant before the previous end marker
     - ``syw_port_in`` with a 4-entry FIFO, ``N_LINKS`` = 2. One entry of
       the expected stream is chosen freely and followed through the port.
       Codec, route responses, verdicts, start window and output readiness
       are free. A grant answers the request of the previous cycle, and a
       cut is raised only inside a granted packet.
     - BMC, depth 14 cycles from reset, bounded, passes
   * - ``cells``
     - every receive cell is in exactly one place (free list, fetch in
       flight, prefetch queue, taken by the open frame, held by queue 0 or
       queue 1) across take, commit, rollback and release, the places add
       up to the cell count, and ``free_total`` counts the free list and
       the prefetched cells
     - ``syw_tun_rx_cells`` (free list in a register file) with 4 cells.
       The writer, the queues, the contexts and the readers are abstracted
       as free inputs: at most two prefetched cells taken a cycle, never in
       a rollback cycle, commit and rollback never together, a commit hands
       the frame to a freely chosen queue, a release names a cell held by
       the queue that releases it.
     - k-induction, length 2, unbounded, passes
   * - ``progress-posted``
     - a unicast or group-adaptive request and a direct-lane request held
       for 48 cycles has been granted
     - ``syw_xbar`` at ``N_LINKS`` = 2, every output, lane and the tunnel
       running and ready, sources that always have their next character,
       packets of at most 3 characters, requests held with their mask until
       the grant and raised only between packets, no distribution traffic
     - BMC, depth 52, fails (known issue)
   * - ``progress-distribution``
     - a distribution request held for 36 cycles has been granted
     - as above, with every kind of traffic
     - BMC, depth 42 cycles from reset, bounded, passes
   * - ``progress-all``
     - every request, of every kind, held for 48 cycles has been granted
     - as above, with every kind of traffic
     - BMC, depth 52, fails (known issue)

A bounded proof covers only behaviour that starts close enough to reset. The
input port proof covers the first 14 cycles after reset. The distribution
progress proof checks only requests raised in the first 6 cycles (depth minus
bound). Runs of the input port proof and of the posted and distribution
progress proofs with abc pdr were stopped after 30 to 50 minutes without a
result. All proofs run on the RTL that holds the
two-stage crossbar, the registered start window and the free-list cell
allocator.

The progress bounds are checked in simulation only where the proof's
environment has held since reset (``N_LINKS`` = 2, nothing stalled), so the
existing unit benches, which run at 4 and 24 links with backpressure, never
enable them. The cell properties in the receive checker compare the
allocator with the checker's shadow maps at the full 1,024 cells, and the
input port checker follows one expected FIFO entry after another instead of
a freely chosen one.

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
   * - A unicast, group-adaptive or direct-lane request at an output that
       every waiting distribution packet includes is never granted while
       distribution packets keep arriving (``progress-all``, in
       ``KNOWN_FAILING``).
     - After a distribution grant the reservation is free in the next cycle
       and the next distribution packet reserves the output at once, so the
       output is never open to other requesters. Found by the progress
       proof at four ports, on the single-stage and on the two-stage
       crossbar.
   * - A direct-lane request at four ports without any distribution traffic
       waited more than 48 cycles (``progress-posted``, in
       ``KNOWN_FAILING``), and more than 64 cycles in a run with that bound.
     - The likely cause, read from the RTL and not yet confirmed, is that an
       output whose offer is not kept keeps its priority, so it can offer
       again and again to group-adaptive inputs that keep other outputs
       while the direct lane waits. Whether any bound holds is not decided.
       The single-stage crossbar exceeded 30 cycles in the same proof.
   * - The input port proof is bounded at 14 cycles and the distribution
       progress proof at 42 cycles from reset.
     - abc pdr did not decide them within 30 minutes, and k-induction needs
       invariants over every FIFO entry and every arbiter state that are not
       yet written.
   * - The input port proof takes the guard's verdict, start window and cut
       as free inputs, and the progress proofs assume packets of at most 3
       characters with every output ready.
     - Kept small for the solvers. The guard is proved on its own, and the
       longer packets and backpressure of the unit benches are not covered
       by the bounds.
   * - With ``OVERRUN`` = 1, a packet whose path address is deleted and
       whose start window closes in the cycle after its grant leaves the
       port as a lone EEP, an empty packet that the far end discards.
     - Found by reasoning while writing the input port proof, which allows
       it (one end marker per grant). Not run in simulation.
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
