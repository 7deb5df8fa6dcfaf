Verification plan
=================

The router is verified by simulation against one transaction-level reference
model, by bound SystemVerilog checkers that run in every simulation, by
SymbiYosys proofs at small sizes and by Murphi models of the tunnel's
segment, sequence, session and commit rules. The reference model
(``dv/model/sywmodel``) and the top-level tests were written from the
interface specification without reading the RTL. Unit testbenches compute
their expected values from the specification in the test or take them from
the reference model.

Every simulation runs on Verilator with ``--assert``, random initial state
(``--x-initial unique --x-assign unique`` and ``+verilator+rand+reset+2``)
and fixed seeds. ``make test`` runs all of them in parallel through pytest.
The state is random until the design's first reset edge, so every checker
includes ``rtl/include/syw_check_reset.svh``, which holds the checker's own
state in reset and disables its assertions until that edge has been seen.

Environment
-----------

.. list-table::
   :header-rows: 1

   * - Part
     - Contents
   * - ``dv/model/sywmodel``
     - routing, the EEP rule of a link input, time-codes, slot engine,
       guards, local node, tunnel frames, records and reassembly, the fates
       of a packet caught by turning the tunnel off, table protection (the code words as the bits
       flipped in each word, injection, copy selection, counters, log and
       scrubber); register map parsed from ``sw/syw_regs.h``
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
       rules, the receive parser's queues and cell ownership
   * - ``formal``
     - SymbiYosys proofs: crossbar ownership and progress, the guard
       invariant, the input port's character stream, receive cell ownership,
       the tunnel receive parser's queue heads and queue room, the SECDED
       encoder and decoder
   * - ``model``
     - Murphi models of the tunnel protocol and the receive buffer

The scoreboard checks the three invariants at the block's ports. Every
accepted packet leaves each destination once, ended by EOP or EEP, or is
counted as spilled in the counters. At the local node the model's protocol
map decides, so a packet with one data character or an identifier whose
entry is not valid must not arrive and is expected in LN_PID_DROP. Packets
never interleave at an output, which is what one owner per output looks
like from outside. No guarded port's leading character is delivered unless
an allowed start window lies between its acceptance and its first output
character. The exact grant cycle is not visible at the ports, and the bound
guard and local node checkers cover it: every grant of a guarded port in a
cycle with the slot rules in force lies in a cycle whose published row
allows the port, or published as unsynchronized on a fail-open port.

Tests
-----

``make test`` runs the unit tests (``dv/units``), the model self-tests
(``dv/model/tests``) and the top-level tests (``dv/top``). Each unit entry
builds its own Verilator model and runs one or more cocotb tests in it. The
top-level entries share one model of ``syw_top`` for each size
(``build/top4`` and ``build/top24``), which the first entry builds and the
others find up to date.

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
       spill, EEP on link error and stop, packets taken while the link does
       not run, reset discard and its end at an error pulse or a stop with a
       character accepted in that cycle, guard hooks, local node offer
       withdrawal, random traffic; routing table window, random lookups,
       arbitration, write meeting a lookup; RAM wrappers with macro models;
       FIFO
   * - ``dv/units/slot/test_slot.py``
     - every time-code case with hand-computed boundaries, range limits,
       200 ppm steps at 1,024-cycle slots, master mode, C_TS and K limits,
       swap rules, divider results, closing at irrelevant codes, codes
       during a rejected resynchronization
   * - ``dv/units/slot/test_slot_model.py``
     - the slot engine against the reference model: slot starts, rows,
       closing, synced, events, D_TS and watchdog flags, codes and
       out-of-sequence codes while a division runs, writes next to codes
   * - ``dv/units/slot/test_slot_ecc.py``
     - protected schedule banks against the reference model's SECDED code
       (4 and 24 links): stored code words bit for bit, sweep with rows
       read as zero and the timeline
       running through it, window reads and writes of both fields,
       injection of single and double errors in each field of both banks
       and of bits outside the word, row uses that correct or close a slot,
       row 0 of the active bank with the repair sequence and a clean scrub
       pass after it, double errors in both fields repaired one field at a
       time, a scrub pass repairing row 0 and the prefetched row while they
       are held, the write-back dropped or kept for a window write at seven
       offsets from the step, a read event delayed by a row use
   * - ``dv/units/guard/test_guard.py``
     - verdict table, registered start window, leaky bucket, maximum
       length, overrun, sync loss mid-packet on fail-open and fail-closed
       ports, leading characters in the last cycles of a slot with every
       request delay, grants at offsets -4 to +4 around a sync rise on a
       fail-open port, a sync loss on a fail-closed port, scheduling turned
       on, a guard turned on and FAIL_OPEN cleared. Its per-protocol cases
       (``guard_pp_bench``, against a model of the input port, its FIFO and
       the classifier) cover identifiers after zero to six path characters
       and after one and two logical addresses, none among the first eight,
       an end marker or inserted EEP before the identifier, an unmapped
       identifier, every verdict, a result parked behind a lookup, the input
       hold, a bucket of depth 2 with class discards and the start window of
       every select
   * - ``dv/units/classifier/test_classifier.py``
     - the guard protocol map window, every link of a group requesting at
       once with the wait bound, a lookup taken in the cycle of a map write,
       at 24 and 7 links
   * - ``dv/units/port_route/test_port_route.py::test_port_in_per_protocol``
     - the input port with a stand-in for the guard: per-protocol packets
       passed and discarded, a head waiting for a late result, stamped and
       unstamped packets in one FIFO, the window select of each class, the
       input hold and random traffic; the latency case checks that a
       stamped packet adds only the result's delay and an unstamped one no
       cycle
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
       addresses, clamping, pulses (including the session number write),
       counters with simultaneous events, read or clear collisions and drains of the same word, every event input
       high with back-to-back counter writes, interrupts, table windows,
       table protection registers, scrub pacer spacing, busy units, phase
       order, pass count and INTERVAL changes, error log priority and clear
       against a model, injection ARM, counters 35 to 48, window errors and
       the wait for the initialization sweeps, the class mask and guard map
       windows, the per-protocol counters with events on several links at
       once and ECC_LOG.WORD
   * - ``dv/units/tun_tx/test_tun_tx.py``
     - single packets of 1 to 17 characters, empty packets and late end
       markers, interleaved sources with MAC backpressure, maximum frame
       sizes, time-code records, VLAN, tunnel off mid-packet, packets cut
       before their first data character (around the turn-off, after the
       sweep, and held back by a full end queue), random turn-offs with
       every packet delivered or counted, frame registers written while
       frames are built and wait for the MAC, reset mid-frame, RESTART flag
       and session numbers over turn-ons, session register writes while
       off, while running and in the start cycle, frames of the old session
       waiting for the MAC when a new one starts, 1, 4 and 24 saturated
       lanes
   * - ``dv/units/tun_rx/test_tun_rx.py``
     - good, bad, malformed and ignored frames, VLAN, gaps and wrap, tunnel
       off and on, queue limit, buffer full, cell reuse over a long random
       run, minimum records at the worst burst, queue timeout, a timeout value
       lowered while a packet waits, grants swept around the timeout step,
       session
       changes and the RESTART flag with rollback, session after the tunnel
       is turned on, one and two time-code records a frame, allowed mask,
       the Murphi counterexample (a restart whose first frame is lost),
       every cell taken from the free list at least twice, ``VLAN``,
       ``ETHERTYPE``, ``SYNC_ETHERTYPE``, ``MAC_LOCAL`` and
       ``CTRL.TUNNEL_EN`` written while a frame's Ethernet header is parsed,
       in the cycle of its first unit and after each later unit, more than
       255 continuation records without a packet, packets ended by a later
       first segment and queue-limit drops in one frame, and (in
       ``tb_tun_rx_parse``) the writer held for 200 cycles until the
       parser's item and route queues are full with a lookup pending, then
       released. ``tb_tun_rx_engine`` covers the read engine's review
       findings: one queue busy at a time with packets of 1 to 130 bytes
       (``back_to_back_visits``), spilled last packets followed by a new one
       (``spill_then_idle``), frames in the first cycles after reset at 4
       and 24 links (``frame_at_reset``), a queue read while records for a
       held queue take the cell RAM every 2 to 6 cycles (``writer_phase``),
       cut-through reads of segmented packets with refused successors and a
       gap (``refused_then_commit``), first segments for every link while
       lane 25 streams (``head_burst``), every link waiting in
       cut-through while input 26 streams (``waiting_lanes``), and two
       chunks a visit on lanes 25 and 26 (``paired_chunks``): packets of 1
       to 300 bytes in segments of 1 to 100 bytes with minimum link records
       between them, first behind sinks that stall for 1 to 40 cycles at
       random, then queued and read at a byte a cycle while minimum records
       stream at the MAC limit. The case fails unless every pair cover
       point of the engine and lane checkers was reached, read from the
       checkers' ports, and lanes 25 and 26 took 16-byte fills.
   * - ``dv/units/tun_rx/test_tun_rx.py::test_tun_rx_rate``
     - the read rate at ``N_LINKS`` = 24 with frames at the MAC contract
       limit and packets of 64 characters and of several cells: every queue
       busy, queues 25 and 26 alone, and every queue busy with one link sink
       stalled. Link lanes are taken at 400 Mbit/s, lanes 25 and 26 in every
       cycle. A link lane must offer a character in every cycle its sink is
       ready from the cycle after its grant to its end marker, and lanes 25
       and 26 may idle at most once at the start of each cell. Every packet
       is compared with the model.
   * - ``dv/units/tun_rx/test_tun_rx.py::test_tun_rx_rate[minimum_records]``
     - every queue holding packets of an earlier burst at ``N_LINKS`` = 24
       while the MAC sends minimum records for every queue at its limit for
       1,600 cycles, spaced as the token bucket allows or in bursts of 8
       beats. Lanes are taken as above. Each lane's idle cycles with packets
       queued are logged, and so are the engine's writer, read and held
       fractions, the visit period and bytes of queues 25 and 26, and the
       fewest bytes left in their rings inside a packet. The case fails on
       a miss of the rate target above or a link lane idle between packets.
       In the last run no link lane idled, lanes 25 and 26 idled only in
       grant cycles and between packets (0.4 to 1.7% of the window), and
       their rings kept at least 8 bytes inside a packet.
   * - ``dv/units/tun_rx/test_tun_rx.py::test_tun_rx_engine``,
       ``head_burst_writer``
     - at 4 and 24 links, a frame of first segments for every queue, then
       after 0 to 30 cycles a frame of minimum records, which the writer
       stores during the head burst. Every packet is compared with the
       model, and the case fails unless a visit held for the cell RAM had
       four more in flight behind it (the event of ``c_every_stage_busy``),
       read from the checker's ``stage_valid`` and the engine's stage flops.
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
       errors, stops and backpressure (seeds 1, 2, 5, 10, 11 and 12); all 24
       ports; reset in mid-traffic with an access on every interface in the
       first cycle, once more with scheduling on, guarded ports and the
       tunnel busy both ways, a time-code in the first cycle and the tunnel
       used again after it; latency; time-code forwarding and master mode;
       local node one stream each way, and packets cut by a link error to
       one data character on their way to the local node, after a kept
       address and after a deleted one; tunnel one packet per frame each way
   * - ``dv/top/test_top.py::test_link_stop_open_packet``
     - a link stops after two characters of a packet and its codec offers
       the next packet while the link does not run: one EEP, counted, and
       the next packet whole at its output
   * - ``dv/top/test_top.py::test_link_stop_between_packets``
     - a whole packet delivered while the link does not run leaves whole,
       and no EEP is counted
   * - ``dv/top/test_top.py::test_link_stop_character_at_fall``
     - a leading character accepted in the cycle in which ``link_running``
       falls starts the next packet, and an end marker accepted there is an
       empty packet
   * - ``dv/top/test_top.py::test_link_error_mid_packet``
     - error pulses in mid packet, with a leading character in the pulse
       cycle, in the cycle of a stop, inside a packet started while the link
       does not run and between packets, each EEP owed once
   * - ``dv/top/test_top.py::test_ecc_*``
     - table protection against the model: single and double errors planted
       through ECC_INJECT in every routing copy (all four at 24 links) and in
       both fields of rows of both banks, with lookups from a source of
       every copy, window reads, counters, log and interrupts; the injection
       rules; table-error spills from a link, the local node and the tunnel;
       row 0 of the active bank and a closed slot at a guard and at the
       local node in both sharing modes; a scrub repair within one pass; the
       write-back race at every write offset around the scrub read; a
       routing write from the first cycle after reset; the repair of a bad
       active row; pslverr on window reads. The class mask words: errors at
       window reads and row uses in both banks, the class word window, a
       double error in a class word while per-protocol, released-mode and
       local node traffic runs in the same slot (row 2 and row 0, and at 24
       links a per-protocol link of another word unaffected), scrub repair
       of class words and of rows held for the slot engine, the scrub pass
       length (832 steps at four links and 1,664 at 24, counted in
       SCRUB_PASS) and the write-back race on a class word
   * - ``dv/top/test_protocol.py``
     - per-protocol guarding against the model, on a per-protocol port with
       the four classes in different slots: every class in allowed and
       disallowed slots; identifiers after zero to six path characters,
       after one and two logical addresses, and none among the first
       eight; an end marker and a link error before the identifier; an
       unmapped identifier; a bank swap and a sync loss between a leading
       character and its identifier; packets passed without a class check
       waiting and flowing when synchronization, scheduling or the guard
       comes on (offsets -4 to +4); header deletion with two logical
       addresses; the bucket charged at the result; mode switches with
       packets waiting and before an identifier; start window and overrun
       per class; a group at line rate (also at 24 links) with no link
       held; the latency from the identifier (also a whole group, also at 24
       links); a released-mode port beside per-protocol ports; back-to-back
       packets with lookups outstanding. Every verdict, the counters at
       0xC00, GUARD and globals 49 and 50, interrupt bit 2 and the guard
       invariant with the class at every grant are checked
   * - ``dv/top/test_full.py``
     - random traffic at ``N_LINKS`` = 24 with scheduling, guards, slave
       timing, the local node and the tunnel looped back through a lossy MAC
       all on at once (two seeds, a third with the scrubber on and single
       errors planted in the tables, and a fourth with six links in
       per-protocol mode and random class masks), see Full-size random
       traffic
   * - ``dv/top/test_backbone_timing.py``
     - slot timing in backbone mode with 1 cycle of first-beat jitter,
       corrections of 0 to 5 us and steps of +200 and -200 ppm, against the
       model and against the ideal boundary (planned dispatch plus
       PERMANENCE in the backbone's nanoseconds) within 8 cycles, with each
       mark's error and each boundary also held to the bounds of the
       specification's budget; sync frames ahead of, behind and between the
       tunnel receive target's frames, with the target met, no sequence gap
       or ignored frame and every mark due as computed from its planned
       stamp
   * - ``dv/top/test_backbone_marks.py``
     - marks on time, early and late inside the relevancy window and at its
       edges, and outside it up to the loss of synchronization, with a
       model slave driven by the codes of every link whose slot starts must
       equal the router's (B1); late marks 1 to 1,000 cycles after a
       timer-made epoch start, with no code at the timer's start and none
       on a link whose transmit enable is clear; redundant copies in one MAC
       burst at line pacing and at the tightest pacing of the MAC contract,
       with late copies among them and a copy known in the waiting mark's
       due cycle (B2, B3); overlaps and interrupt bit 19 across a clear;
       the mark number sequence (first mark 0 and not 1, equal numbers,
       jumps, a step back, the wrap to 0, re-entry) with SYNC_LAST, STATUS
       and counters 57 and 58 after every mark; the late rule at PERMANENCE
       and one unit either side, and at the known cycle (B3, B5); dues over
       the top of the correction field and the range of CLOCK_RATE,
       including a product half a cycle over a whole count, against the
       specification's formula computed in the test
   * - ``dv/top/test_backbone_frames.py``
     - rejected sync frames (bad frame, foreign domain, version 2, 59 and 65
       bytes, broadcast and a group address one bit off, a tag without
       ``VLAN.EN``, no tag or a wrong VID with it, a last beat 4,096 and
       4,200 cycles after the first, 14 bytes and 18 bytes behind a tag),
       each followed by a plain frame of the same due, and the accepted
       edges (60 and 64 bytes, also with only the last beat's highest byte
       kept, both destination addresses, the right VID with other priority
       bits, a span of 4,095 cycles); frames ending before their EtherType
       counted by the tunnel receiver as ignored frames and never by the
       sync unit; valid and rejected frames in master and slave mode
       counted only as valid or rejected, with no mark and only the
       master's own codes; marks missing for three epochs and resumed in
       phase (out of sequence first, then on time) and half an epoch off
       (irrelevant marks up to the loss of synchronization and
       resynchronization from the next in-sequence pair), with the timer's
       epoch starts sending no code (B1)
   * - ``dv/top/test_backbone_modes.py``
     - each of the six changes among master, slave and backbone mode in
       mid-epoch: leaving backbone mode with a mark waiting (dropped and
       counted), with a mark due in the cycle of the change (dropped) and in
       the cycle before it (handled by backbone mode), a frame whose due is
       known in the cycle of the change, entry with SYNC_LAST cleared and
       the first mark judged from 0, MASTER written while in backbone mode,
       received codes counted and ignored, and the next code judged by its
       window after leaving for slave mode; the same changes with guards on
       every link (two failing open, two closed) and packets led in from
       1,500 cycles before to 2,000 after the change, including leads 2 and
       3 cycles after it and long packets in flight, each packet's fate and
       the guard and spill counters against the guard model on the
       published schedule; a reset in mid sync frame with a mark waiting
       and a frame in conversion, the cut frame's tail judged as a frame of
       its own, and a read of SYNC_LAST and a write of PERMANENCE in the
       first cycle after the reset, the write's effect seen in the next
       mark's due
   * - ``dv/top/test_sched.py``
     - slot timing target; time-code at the last slot's expiry, loops, swap
       timing, range rule; guard invariant under random guarded traffic,
       leading characters at slot ends, third irrelevant code mid-packet on
       fail-open and fail-closed ports; scheduling turned on while
       unsynchronized, after sync was lost with scheduling off and with it
       on; in-slot idle target (idle cycles in total within each allowed
       slot) and protocol
       slots of the local node; mode changes in mid-traffic; swap requested
       early, midway and late in the last published slot; the guard invariant
       at the crossbar entry (the grant pulse) for waiting requests released
       4 cycles before to 4 cycles after synchronization is gained on
       fail-open ports, scheduling is turned on and a guard is turned on
   * - ``dv/top/test_sched.py::test_rejected_resync_pair``
     - after three irrelevant codes, codes A and B 20 cycles apart each
       start an epoch and count a range rejection, and C 3,000 cycles after
       B gives D_TS = 1,500 cycles. Counters, DTS_CUR, STATUS, published
       slot starts and synced are compared with the slave model
   * - ``dv/top/test_sched.py::test_rejected_resync_gaps_short``
     - the same with B 1 to 40 cycles after A, from reset at each gap
   * - ``dv/top/test_sched.py::test_rejected_resync_gaps_long``
     - the same with B 41 to 80 cycles after A
   * - ``dv/top/test_sched.py::test_jump_in_rejected_division``
     - an out-of-sequence code 1 to 80 cycles after A, from which the dt of
       C is measured
   * - ``dv/top/test_sched.py::test_code_in_rejected_correction_division``
     - an epoch code 1 to 80 cycles after a rejected early correction that
       is the third irrelevant code, itself a rejected resynchronization
   * - ``dv/top/test_sched.py::test_jump_in_rejected_correction_division``
     - an out-of-sequence code 1 to 80 cycles after that correction, from
       which dt is measured
   * - ``dv/top/test_sched.py::test_code_in_resync_division``
     - an epoch code, counted as irrelevant, and an out-of-sequence code,
       without effect, at twelve gaps of 1 to 80 cycles after an accepted
       resynchronization
   * - ``dv/top/test_sched.py::test_code_in_early_division``
     - the same after an early correction
   * - ``dv/top/test_sched.py::test_code_in_late_division``
     - the same after a late correction
   * - ``dv/top/test_tunnel.py``
     - transmit target with 24, 4 and 1 links; receive target; minimum
       records at the worst burst; 24 interleaved 4,096-character packets;
       lost and bad frames mid-packet; frames of 1 and 13 bytes, 14-byte
       frames of another EtherType and of the tunnel's, and a frame marked
       bad, each between good frames; data records from source ports 0, ``N_LINKS`` + 2 and 31, of
       257 bytes and with padding past the frame; queue limit; segments that
       follow a later segment refused by its queue limit or for want of free
       cells; single packets of 1 to 17 characters; empty packets; tunnel off
       and on on both sides;
       stopped links; remote restart; first frame of a new session lost,
       with the losses ending at the expected number; the session register;
       a frame with two time-code records; resynchronization after a lost
       time-code;
       VLAN switched between tagged with TCI 0x0CA1 and untagged while
       frames are built, each frame one or the other;
       every header register and MAX_FRAME written toward random settings
       while frames are built, each frame matching one setting whole;
       VLAN written every 5 to 8 cycles while frames that each setting
       rejects arrive back to back, all ignored;
       MAC_LOCAL and ETHERTYPE written the same way while such frames
       arrive at a slow beat rate, all ignored;
       300 continuation records without an open packet in one frame and in
       two back to back, all counted;
       299 packets ended with EEP by a later first segment in one frame and
       in two back to back, all counted;
       300 first segments refused at the queue limit in one frame and in
       two back to back, all counted
   * - ``dv/top/test_tunnel.py::test_turn_off_offsets``
     - the write that turns the tunnel off completes 2 cycles before to 40
       cycles after the address of a 31-character packet at one character a
       cycle: the packet sent whole or spilled as the model allows at each
       offset, counted once in TX_SPILL and port 26's SPILL, and the fate
       changing once from sent to spilled
   * - ``dv/top/test_tunnel.py::test_turn_off_held_lane``
     - the tunnel turned off while the MAC holds tready low and a lane holds
       its input for want of staging space, at eight packet phases: every
       packet sent whole or counted once
   * - ``dv/top/test_tunnel.py::test_turn_off_random``
     - random traffic from every link to the tunnel and the other links
       while the tunnel is turned off and on 30 times: every packet leaves
       each destination once or is counted in TX_SPILL

Full-size random traffic
~~~~~~~~~~~~~~~~~~~~~~~~

``dv/top/top_full.py`` runs mixed traffic at ``N_LINKS`` = 24 with every
feature on at once. Every link port is guarded, and about half of them fail
open. Link 23 babbles: it sends without regard to its slots and has a bucket
of two tokens that gains one every 1,500 cycles. The other nodes start their
packets in slots that the schedule gives them, as estimated from the model,
so most of their traffic passes. The block is a time slave. Epoch codes
arrive on link 24 with up to 20 cycles of jitter (D_TS = 1,024 cycles,
C_TS = 4, K = 2, TOL = 64), and once in the run three irrelevant codes drop
synchronization, which the next code regains. The local node sends on three
streams, first in whole-slot sharing and then in priority sharing.

Packets to address 66 enter the tunnel with that address deleted. The MAC
model takes frames at 10 Gbit/s and hands them back to the receiver, losing
8% of them and marking another 8% bad, so these packets leave a link a second
time. Link errors, link stops (on every link but 24), random backpressure on
every output and on local stream 0, and the MAC throttle run throughout. In
mid-traffic, scheduling is turned off and on again, two ports change
FAIL_OPEN, one guard is turned off and on, and the local node switches
between the sharing modes three times. ``SYW_FULL_CYCLES`` sets the cycles of
traffic (30,000 by default), after which the test waits for the block to
settle and reads the counters.

.. list-table:: Checks of the full-size random test
   :header-rows: 1
   :widths: 25 55 20

   * - Check
     - Rule
     - Strength
   * - deliveries
     - every packet at an output, a local stream or the MAC equals its
       model output form and end marker, at a destination of its route, at
       most once; a packet cut at its source before its name is matched by
       content, and only to a candidate whose leading character was accepted
       before the output packet began and passes the slot check in the model
     - exact
   * - one owner per output
     - a packet whose characters mixed with another's matches no expected
       packet, at link outputs, local streams and tunnel records alike
     - exact
   * - looped packets
     - the second delivery equals what the tunnel receiver model emits for
       the frames that reached the receiver, in their order; a lost or bad
       frame therefore yields exactly the prefix ended by EEP, or nothing,
       that the receive rules give
     - exact for every delivery; the missing ones are bounded by RX_TIMEOUT,
       RX_QUEUE_DROP, RX_NO_CELL and DRAIN
   * - every packet leaves or is counted
     - per input, SPILL beyond the model's static spills plus GUARD is at
       most the packets missing whole plus those that the model's local node
       drops; over all inputs, the packets missing whole, dropped by the
       model's local node or cut by a stop are at most the spills, guard
       discards, LN_PID_DROP and drains, where an output drained before the
       packet's name had left stands for a packet already missing whole and
       is not counted again
     - bound, because a start-window spill or a head-of-line timeout depends
       on output timing that the model does not keep
   * - slot check
     - the slot engine model, driven by the codes sent, gives the published
       row and synced state; the mode bits reach the guards three cycles
       after their write; a packet whose leading character fails must not
       leave, and GUARD_SLOT, GUARD_UNSYNC and each port's GUARD follow
     - exact, except for leading characters in the 64 cycles after a
       resynchronizing code, where synced may rise late and either verdict
       is accepted; the babbler's bucket is checked through GUARD_TOKEN only
   * - start window
     - a delivered guarded packet must have an open window, by the mode in
       force from the cycle after the write, in some cycle between its
       acceptance and its first character at a link output
     - necessary condition only, because the grant cycle is not visible at
       the ports; the bound guard checker covers the exact rule
   * - counters
     - EEP of every link, SLOT_SYNC_LOST and SLOT_IRRELEVANT from the slot
       model, RX_FRAME, RX_BAD, RX_GAP and RX_EEP_END from the receiver
       model, TX_FRAME against the frames the MAC took, no length or
       overrun cut
     - exact
   * - table protection (with ``SYW_FULL_SCRUB``)
     - the scrubber runs at that INTERVAL, and a single error is planted
       every 800 to 3,000 cycles by writing a routing entry in use or a row
       of the shadow bank again with its own value, each word once; after
       the traffic and two more scrub passes every routing copy and bank
       has counted at least its planted errors, nothing was uncorrectable
       or spilled for a table error, the log holds a corrected error, and a
       further two passes count nothing
     - bound during the traffic, because a lookup of a bad word before the
       scrubber repairs it counts too; exact after the repair

``test_full_random_scrub_seed3`` runs seed 3 with ``SYW_FULL_SCRUB`` = 4.
Only single errors are planted, so the model predicts no table-error spill
and the routing checks stay exact.

The test leaves out distribution routes, addresses that spill at an input,
the maximum length and slot overrun rules, master mode and a table swap in
mid-traffic, which other tests cover. Packets delivered to the local node or
through the tunnel carry no output cycle, so only their slot check is judged.
The test fails when a run sees no slot discard, no token discard, no lost
frame or no bad frame.

A seed of this test sets both the random initial state of the simulator and
the stimulus. A run of 30,000 cycles of traffic ends after about 40,900
simulated cycles (96.3 us) and took 48 to 57 s of wall time per seed, two
seeds at a time, at a load average of 7 to 20 on eight cores. An earlier
version with 60,000 cycles of traffic and a pause generator on every local
sink took 1,330 s for 76,900 cycles at a load average of about 35, which is
why CI runs 30,000 cycles. The figures come from ``make random-soak`` and
``dv/top/test_full.py``.

.. list-table:: Seeds run
   :header-rows: 1
   :widths: 30 20 50

   * - Seeds
     - Result
     - Failure
   * - 1 and 2 (``dv/top/test_full.py``, in CI)
     - passed
     - none, before and after the merge of the checker reset fix, and after
       the matching and drain fixes
   * - 4 with ``SYW_FULL_PER_PROTOCOL`` = 6
       (``test_full_random_per_protocol_seed4``)
     - passed
     - none; the six per-protocol ports delivered 129 packets with 114 class
       and 32 unclassified discards, and their CLASS, UNCLASSIFIED and GUARD
       counters lay within the model's range. Seed 2 had failed on the
       per-protocol RTL with two looped packets missing: one was a packet cut
       to its address on its way to the local node, which drops it and
       counts it in LN_PID_DROP, and the test expected it back. The test now
       checks such packets against LN_PID_DROP, and seed 2 passes.
   * - 3 with ``SYW_FULL_SCRUB`` = 4 (``test_full_random_scrub_seed3``)
     - passed
     - none; 15 single errors planted (4 in routing copy 1, 4 in copy 2, 7
       in schedule bank 0), each found at least once and none left after
       the repair. Seeds 1 and 2 passed again on the same RTL.
   * - 101 to 120, first run
     - 11 passed, 9 failed
     - 103, 106, 107, 110 and 114: a tunnel receive reader checker
       (``a_held_bounded`` or ``a_fetch_fits``) fired at 0 ns, before the
       first reset, because it was not yet held off until reset; the
       checker has since been given that guard. 101, 119 and 120: one or
       two more packets missing than counted; 109: one discard more than
       missing packets at the babbler. Two testbench gaps that can explain
       them were found and fixed: a
       packet cut to one data character and dropped by the local node
       (LN_PID_DROP) was not added, and the lone EEP owed after reset could
       stand in for a discarded packet cut right after its deleted address
   * - 101, 103, 106, 107, 109, 110, 114, 119 and 120, after both fixes
     - 9 passed
     - none; the stimulus moved by 100 cycles, so the failing traffic was
       not replayed
   * - 121 to 130, after both fixes
     - 7 passed, 3 failed
     - 121: one packet more missing than counted, so the accounting gap is
       not fully explained by the two testbench fixes. 128: packet (19, 33)
       is matched at output 20 to an output packet whose first character
       left in cycle 7,160, before its leading character was accepted in
       cycle 14,476. 130: two packets of fail-closed ports 9 and 21 left
       although the model has the engine unsynchronized at their leading
       characters (cycles 21,467 and 22,987), each of those inputs shows one
       discard more than missing packets, and 5 looped packets are missing
       against 2 receive losses and 2 drains. All three were testbench
       faults. In 128 and 130 the packet named had been cut by a link error
       right after its address, and the scoreboard matched it by content to
       an earlier output packet of the same content (a looped packet cut to
       its address by a lost or bad frame), so the looped packet went missing
       and the discarded packet seemed to have left. In 121 a group packet
       was drained at output 17 before its name had left, and the drained
       part was counted as a second missing packet beside the packet itself
   * - 121 to 130, after the matching and drain fixes
     - 10 passed
     - none
   * - 101 to 120, after the matching and drain fixes
     - 20 passed
     - none

All 32 runs on the final test (seeds 1, 2 and 101 to 130) passed. They took
58 to 174 s of wall time per seed, two at a time, at a load average of 9 to
29. The failing runs of seeds 101, 109, 119 and 120 in the first soak run had
other stimulus, so their causes were not shown, but their messages match those
of seeds 121 and 130.

Seed 130 looked like a fault of the fail-closed rule after scheduling is
turned on again while unsynchronized. The directed case
``test_scheduling_on_unsynchronized`` of ``dv/top/test_sched.py`` decides it
from the slot check and the slot engine model. A fail-closed port discards
and a fail-open port passes while the engine is unsynchronized, whether sync
was lost with scheduling off or on, and both pass again after the
resynchronizing code.

Coverage
--------

``make coverage`` runs the tests of ``make test`` again on models built in
``build/cov`` with ``--coverage-line --coverage-user``, so the models of
``make test`` are not rebuilt. ``dv/sywrun.py`` selects these builds when
``SYW_COVERAGE=1`` is set, and every run writes its own coverage file.
``dv/coverage/report.py`` merges the files with ``verilator_coverage`` and
sums each point of ``rtl/*.v`` over instances and runs. Checkers, benches and
testbench code are not counted.

The instrumented models are compiled at ``-O1`` (``OPT_FAST`` and
``OPT_GLOBAL``) in place of the ``-Os`` of Verilator's makefile, with
``--output-split 5000 --output-split-cfuncs 500``, because gcc spends far
longer on the large functions of the full-size model at ``-Os``. Toggle
coverage is not collected. The full-size model (``N_LINKS`` = 24) is built
in the background with two make jobs (``COVERAGE_BUILD_JOBS``) while the
other entries run on six pytest workers (``COVERAGE_JOBS``), so the target
keeps to the eight cores of CI. The 17 entries marked ``full_size`` run
once that build is done. A build that fails or runs past
``COVERAGE_BUILD_TIMEOUT`` (40 minutes) fails the target, and its log is
kept in ``build/cov/top24_build.log``.

A line is hit when any point that lists it was hit. Branches are the arms of
every ``if``, ``case`` and conditional operator, which Verilator 5.052 reports
partly as branch points and partly as line points of the arm. A unit is the
set of files named after it (``syw_tun_rx*.v`` for the tunnel receiver), and
every unit must reach 90% of its lines and 90% of its branches. Files that
contain only instances and continuous assignments (``syw_top.v``,
``syw_lnode.v``) carry no points and are listed as such. Exclusions, each
with its reason, are kept in ``dv/coverage/exclusions.txt``. The target fails
on a run that left no coverage file, on a line of the coverage data or of the
exclusion file that cannot be read, on a file with logic but no points, on an
exclusion that matches nothing, on a cover point of the plan that is in no
checker and on a missed cover point that is not listed under known issues.
Missed lines and branches are written to ``build/cov/missed.txt``.

The figures below were measured by ``make coverage`` as the last stage of
``.ci/run`` on the RTL with backbone time, over the unit, model and
top-level entries at both sizes, with the SECDED modules carrying no points
(continuous assignments only). Every unit is above both limits, and all 128
cover points are hit. The remaining misses are mostly ``default`` arms of
full state ``case`` statements and rare paths of the receive parser. The
routing table's constant function ``copy_count``, evaluated only at
elaboration, is excluded like the RAM wrappers' tiling functions.

.. list-table:: Coverage measured on ``make coverage``
   :header-rows: 1

   * - Unit
     - Lines hit
     - Branches hit
   * - classifier
     - 16 of 16 (100.0%)
     - 7 of 7 (100.0%)
   * - csr
     - 596 of 597 (99.8%)
     - 247 of 248 (99.6%)
   * - fifo
     - 24 of 24 (100.0%)
     - 11 of 11 (100.0%)
   * - guard
     - 154 of 154 (100.0%)
     - 86 of 87 (98.9%)
   * - lnode
     - 223 of 223 (100.0%)
     - 82 of 82 (100.0%)
   * - port_in
     - 192 of 192 (100.0%)
     - 73 of 73 (100.0%)
   * - ram
     - 17 of 17 (100.0%)
     - 12 of 12 (100.0%)
   * - route
     - 112 of 112 (100.0%)
     - 61 of 61 (100.0%)
   * - rr_arb
     - 12 of 12 (100.0%)
     - 6 of 6 (100.0%)
   * - slot
     - 390 of 393 (99.2%)
     - 192 of 195 (98.5%)
   * - tcode
     - 86 of 86 (100.0%)
     - 24 of 24 (100.0%)
   * - tun_rx
     - 1,023 of 1,034 (98.9%)
     - 433 of 442 (98.0%)
   * - tun_sync
     - 132 of 132 (100.0%)
     - 73 of 73 (100.0%)
   * - tun_tx
     - 700 of 704 (99.4%)
     - 202 of 204 (99.0%)
   * - xbar
     - 137 of 137 (100.0%)
     - 34 of 34 (100.0%)
   * - all units
     - 3,814 of 3,833 (99.5%)
     - 1,543 of 1,559 (99.0%)

Cover points
------------

Each cover point is a ``cover property`` in a block at the end of a bound
checker. Points that join two units sit in ``syw_top_check``, which is bound
to ``syw_top`` only. Verilator counts their hits in the coverage data, and
``make coverage`` lists every point as hit or missed.

.. list-table::
   :header-rows: 1
   :widths: 30 40 30

   * - Cover point
     - Properties and condition
     - Test
   * - every spill reason, counted
     - ``c_spill_address``, ``c_spill_unmapped``, ``c_spill_denied``,
       ``c_spill_no_member``, ``c_spill_timeout``, ``c_spill_window``: the
       input port's spill event
     - ``test_top.py::test_routing``, port_route unit
   * - table-error spill
     - ``c_spill_table`` in ``syw_port_in_check`` and ``syw_tun_rx_check``:
       the table-error spill event
     - port_route unit, tun_rx unit
   * - table protection in the CSR
     - ``c_log_replaced``: a logged corrected error replaced by an
       uncorrectable one; ``c_route_read_error``, ``c_schedule_read_error``:
       ``pslverr`` on a window read; ``c_pacer_waits_busy``: a due step held
       by a busy unit; ``c_pass_counted``: a scrub pass completed;
       ``c_window_waits_ready``: a table window access before the sweeps end
     - csr unit
   * - table protection in the routing table
     - ``c_lookup_corrected``, ``c_lookup_uncorrectable``,
       ``c_scrub_corrected``: a lookup or scrub read of each copy finds a
       corrected or an uncorrectable word (counted over the copies);
       ``c_window_uncorrectable``: ``tbl_err``; ``c_write_back_made``,
       ``c_write_back_dropped``: a scrub write-back made, or dropped after a
       window write; ``c_lookup_in_sweep``, ``c_window_waits_for_sweep``: a
       lookup answered and a window request held during the sweep;
       ``c_scrub_wrap``: the last word of the last copy scrubbed
     - port_route unit (``test_route``, ``test_route_small``)
   * - table protection in the schedule banks
     - ``c_row_zero_uncorrectable``: row 0 uncorrectable at an epoch start;
       ``c_row_use_corrected``: a corrected row use;
       ``c_scrub_write_back_dropped``: a write-back dropped after a window
       write; ``c_scrub_repair_held_row``: a write-back to row 0 or the held
       next row; ``c_event_delayed``: a read event delayed by a row use of
       its bank
     - slot unit (``test_slot_ecc``)
   * - per-protocol results in the guard
     - ``c_result_pass``, ``c_result_unsync``, ``c_result_unclassified``,
       ``c_result_class``, ``c_result_token``: a result of each verdict;
       ``c_pass_class``, ``c_pass_unclassified``: a pass with a class and a
       pass unclassified; ``c_parked_behind_lookup``: a result parked behind
       an outstanding lookup; ``c_input_hold``: the input held;
       ``c_queue_full``: four results queued; ``c_shared_event``: a result
       and a released leading character discarded for one reason in one
       cycle
     - guard unit (``test_guard``, per-protocol cases)
   * - guard protocol map lookups
     - ``c_group_contends``: every link of a group requests at once;
       ``c_take_at_write``: a lookup taken in the cycle of a map write
     - classifier unit (``test_classifier``)
   * - per-protocol packets at the input port
     - ``c_pp_head_waiting``: a stamped head waits for its result;
       ``c_pp_discard``: a discarded result; ``c_pp_pass_class0``,
       ``c_pp_pass_class1``, ``c_pp_pass_class2``, ``c_pp_pass_class3``,
       ``c_pp_pass_unclassified``: a pass with each window select; ``c_input_hold_stall``: the hold meets a valid
       character
     - port_route unit (``test_port_in_per_protocol``)
   * - class mask words in the schedule banks
     - ``c_class_word_corrected_at_use``,
       ``c_class_word_uncorrectable_at_use``: a corrected and an
       uncorrectable class word at a row use; ``c_class_word_write``,
       ``c_class_word_read``: window accesses of a class word;
       ``c_class_scrub_repair``: a scrub write-back of a class word
     - slot unit (``test_slot_ecc``)
   * - per-protocol registers
     - ``c_class_window_write``, ``c_class_window_read``: class mask window
       accesses; ``c_guard_map_write``, ``c_guard_map_read``: guard map
       window accesses; ``c_class_count_read``,
       ``c_unclassified_count_read``, ``c_class_total_read``,
       ``c_unclassified_total_read``: reads of the new counters
     - csr unit (``test_csr``, ``test_csr_four_links``)
   * - link error and link stop mid-packet
     - ``c_link_error_mid_packet``, ``c_link_stop_mid_packet``: an error
       pulse or the cycle in which the link stops while the checker's packet
       framing has a packet open; ``c_eep_link``: the EEP event that counts
       it; ``c_stopped_start_carried``: a packet started while the link does
       not run takes its end marker
     - ``test_top.py::test_random_traffic``, port_route unit
   * - output link stop mid-packet (drain)
     - ``c_output_stop_mid_packet``: an owned crossbar output whose port is
       not running
     - ``test_top.py::test_random_traffic_seed2``, xbar unit
   * - disconnect on one destination of a multicast packet
     - ``c_multicast_disconnect``: an input owns two or more outputs and one
       of them is not running
     - ``test_top.py::test_distribution_member_disconnect``,
       ``test_top.py::test_routing``
   * - reset in mid-traffic, access in the first cycle
     - ``c_reset_mid_traffic``: reset asserted while an input owns an output;
       ``c_access_first_cycle``: a setup phase sampled at the reset release
       edge or the edge after it
     - ``test_top.py::test_reset``,
       ``test_top.py::test_reset_scheduled_tunnel_busy``
   * - time-code in the cycle the last slot expires
     - ``c_code_at_expiry``: a time-code reaches the slot engine in the cycle
       of the timer's epoch start (the on-time case)
     - ``test_sched.py::test_code_at_last_slot_expiry``, slot unit
   * - third irrelevant code while a guarded packet is mid-flight
     - ``c_third_code_guarded_packet``: the slot engine takes a third
       irrelevant code while a link port with scheduling and guard on and
       synchronized has a granted packet open
     - ``test_sched.py::test_third_irrelevant_code_in_flight``
   * - swap requested in the last slot and in an epoch-start cycle
     - ``c_swap_last_slot``: a swap request while synchronized in slot
       C_TS - 1; ``c_swap_epoch_start``: a swap request in an internal epoch
       start cycle
     - ``test_sched.py::test_swap_in_last_slot``,
       ``test_sched.py::test_time_code_corners``, slot unit
   * - early, late, irrelevant, resynchronization, range rejection
     - ``c_code_early``, ``c_code_late``, ``c_code_irrelevant``,
       ``c_code_third_irrelevant``, ``c_code_resync``, ``c_range_reject``:
       the slot timer's time-code cases and a rejected correction
     - slot unit and ``test_slot_model.py``
   * - codes while a division runs
     - ``c_div_irrelevant``, ``c_div_third``: an irrelevant and a third
       irrelevant code while an accepted value is pending;
       ``c_div_resync_after_loss``, ``c_div_resync_after_reject``,
       ``c_div_resync_after_rejected_correction``: a resynchronizing code
       during the division of an accepted code, a rejected resynchronization
       and a rejected correction; ``c_div_code_after_correction``: a code in
       a running epoch during a correction's division; ``c_div_jump_restart``,
       ``c_div_jump_synced``: an out-of-sequence code unsynchronized and
       synchronized; ``c_value_with_code``, ``c_value_with_epoch_code``: a
       value landing with a code and with a code that starts an epoch;
       ``c_value_after_written_dts``: an epoch start that takes a written
       D_TS while a value is pending
     - ``test_slot_model.py``, slot unit
   * - sync frame verdicts
     - ``c_mark``: a mark waiting; ``c_rejected``: a sync frame rejected;
       ``c_late``, ``c_late_corr``: a late frame, also with its correction
       at or above PERMANENCE; ``c_late_due_known``: a due equal to the
       cycle in which it is known; ``c_due_after_known``: a due one cycle
       after it is known; ``c_duplicate``, ``c_duplicate_in_due_cycle``: a
       duplicate, also in the waiting mark's due cycle; ``c_overlap``: a
       frame of another number while a mark waits; ``c_back_to_back``: two
       frames converted one burst apart
     - tun_sync unit
   * - waiting mark dropped by a mode change
     - ``c_mode_drop``: a mark dropped on leaving backbone mode;
       ``c_mode_drop_due``: dropped in its due cycle
     - tun_sync unit
   * - marks in the time-code unit
     - ``c_mark_epoch``, ``c_mark_duplicate``, ``c_mark_out_of_seq``: the
       three outcomes of the sequence rule; ``c_mark_wrap``: an epoch mark
       after number 0xFFFF_FFFF; ``c_mark_with_pending``: a mark taken with
       two or more received codes waiting; ``c_backbone_ignored``: a received
       code counted and ignored; ``c_backbone_entry_clears``: entry clears the
       last number
     - tcode unit
   * - backbone entry in the slot engine
     - ``c_backbone_entry_synced``, ``c_backbone_entry_from_master``: entry
       while synchronized and from master mode; ``c_backbone_first_code``:
       the first mark after entry
     - slot unit
   * - lost frame in the middle of a segmented packet
     - ``c_lost_frame_mid_packet``: a frame with a sequence gap while a
       source context holds a committed open packet
     - ``test_tunnel.py::test_lost_frame``
   * - bad frame in the middle of a segmented packet
     - ``c_bad_frame_mid_packet``: a rollback while a source context holds a
       committed open packet
     - ``test_tunnel.py::test_bad_frame``
   * - full queue drops a whole packet
     - ``c_queue_full_drop``: the receiver's queue drop event
     - ``test_tunnel.py::test_queue_limit``
   * - register written in a frame's header
     - ``c_setting_in_header``: ``VLAN``, ``ETHERTYPE`` or
       ``SYNC_ETHERTYPE`` differs from the values the tunnel receiver took
       for the frame when it takes a later unit of the frame's Ethernet
       header
     - tun_rx unit ``settings_written_in_header``
   * - every receive cell reused
     - ``c_every_cell_reused``: each of the 1,024 cells has been taken from
       the free list twice
     - tun_rx unit ``every_cell_taken_twice``
   * - tunnel read engine meets the writer and the open packets
     - ``c_writer_takes_ram``, ``c_writer_takes_retry``,
       ``c_writer_takes_head_read``: a visit waits because the writer has
       the cell RAM, also twice in a row and in a head visit;
       ``c_refused_successor``: a successor read refused as an open
       packet's reserve; ``c_queue_waits``: a queue waits for a commit
     - tun_rx unit ``writer_phase``, ``refused_then_commit``,
       ``waiting_lanes``
   * - tunnel read engine under load
     - ``c_every_stage_busy``: a visit waits for the cell RAM while four
       more are in flight; ``c_crossing_with_data``: a visit leaves a cell
       and moves the successor's first chunk
     - ``test_tun_rx_rate``, ``test_tunnel.py::test_receive_target``, tun_rx
       unit ``head_burst_writer``
   * - two chunks a visit on lanes 25 and 26
     - ``c_pair_full``: a visit moves 16 bytes; ``c_pair_crossing``: a
       crossing visit moves two chunks of the successor;
       ``c_pair_to_cell_end``, ``c_pair_end``: two chunks that take the
       last byte of a cell that does not end the packet, and of the packet;
       ``c_pair_short_of_room``: a visit that could take two chunks takes
       one for lack of room; ``c_pair_head``: a head visit moves more than
       8 bytes; ``c_pair_behind_end``: a lane takes a fill of
       more than 8 bytes for the packet behind the end; ``c_pair_wraps``:
       such a fill wraps around the end of the ring
     - tun_rx unit ``paired_chunks``, ``test_tun_rx_rate``
   * - spill walk of a tunnel queue
     - ``c_spill_walk_crossing``, ``c_spill_walk_end``: a walk leaves a cell
       and ends a packet; ``c_finish_in_discard``: the lane in discard takes
       the end
     - tun_rx unit ``spill_then_idle``, ``test_tunnel.py::test_stopped_link``
   * - tunnel lane ring and the next packet
     - ``c_fill_while_taking``: a chunk arrives while the output takes a
       byte; ``c_ring_full``: the ring is full; ``c_head_behind_end``,
       ``c_next_packet_ready``: the next packet loads behind the end marker
       and is requested after it
     - ``test_tun_rx_rate``, tun_rx unit ``back_to_back_visits``
   * - tunnel queue timeout at its edges
     - ``c_grant_in_last``: a grant in the cycle after the timeout step;
       ``c_timeout_after_end``: a timeout of a packet whose end is already
       in the lane
     - tun_rx unit ``timeout_edges``
   * - tunnel transmit packet cut before its first data character
     - ``c_cut_nothing_staged``: a lane counts a packet whose first data
       character arrives while the tunnel is off; ``c_cut_after_sweep``: the
       same once the turn-off has swept the lanes
     - tun_tx unit ``tunnel_off_before_first_data``, ``random_turn_offs``
   * - tunnel transmit frame registers written during a build
     - ``c_register_write_in_build``: a frame register changes while the
       builder is not idle
     - tun_tx unit ``frame_registers_during_build``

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
``make -C formal known-failing`` runs. The list is empty.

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
       framing (reset discard, ended by an error pulse or a stop, empty
       packets dropped, one EEP on an error pulse or in the cycle a link
       stops, placed before a character accepted in that cycle, which is not
       discarded), in order, nothing added; the FIFO returns them in order; a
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
     - ``syw_tun_rx_cells`` (free list packed in a register file) with 4
       cells in two list words of two lanes. The writer, the queues, the
       contexts and the read engine are abstracted as free inputs: at most
       two prefetched cells taken a cycle, never in a rollback cycle, commit
       and rollback never together, a commit hands the frame to a freely
       chosen queue, a release names a cell held by the queue that releases
       it. The list is never read and written at the same word in one cycle.
     - k-induction, length 2, unbounded, passes
   * - ``cells-lanes``
     - as ``cells``
     - as ``cells``, with 8 cells in two list words of four lanes, as the
       receiver packs them
     - k-induction, length 2, bitwuzla, unbounded, passes (28 minutes of
       one core in a regression run beside layouts)
   * - ``progress-posted``
     - a unicast, group-adaptive or direct-lane request is granted at most
       22 cycles after it is first presented
     - ``syw_xbar`` at ``N_LINKS`` = 2, every output, lane and the tunnel
       running and ready, sources that always have their next character,
       packets of at most 3 characters, requests held with their mask until
       the grant and raised only between packets, no distribution traffic
     - k-induction, length 6, unbounded, passes
   * - ``progress-distribution``
     - a distribution request is granted at most 35 cycles after it is
       first presented
     - as above, with every kind of traffic
     - k-induction, length 6, unbounded, passes
   * - ``progress-all``
     - a unicast, group-adaptive or direct-lane request is granted at most
       77 cycles after it is first presented, a distribution request at most
       35 cycles
     - as above, with every kind of traffic
     - k-induction, length 6, unbounded, passes
   * - ``tun-rx-parse-n4``, ``tun-rx-parse-n24``
     - each head register of the tunnel receiver parser's item and route
       queues equals the entry at the queue's read pointer in every cycle
       after reset, the item queue is pushed only with a free entry, a
       lookup response finds the route queue not full and a lookup pending,
       a route that is not spilled names queue 1 to ``N_LINKS`` + 2, and
       the parser's copies of ``VLAN``, ``ETHERTYPE`` and
       ``SYNC_ETHERTYPE`` hold the configuration of the cycle that took a
       frame's first unit until it waits for the next frame
     - ``syw_tun_rx_parse`` alone at ``N_LINKS`` = 4 and 24. MAC beats,
       configuration, lookup readiness, response contents and writer
       readiness are free. A response follows each accepted lookup two
       cycles later, as the route unit gives it. The first cycle is a reset,
       and a reset may come in any later cycle.
     - k-induction, length 2, unbounded, passes
   * - ``ecc-w3``, ``ecc-w5``, ``ecc-w9``, ``ecc-w25``, ``ecc-w29``
     - the code word of every data word is the one defined under Table
       protection in the interface specification, and the all-zero data
       word gives the all-zero code word. A code word decodes to its data
       with neither flag, with any one bit flipped to its data with
       ``corrected`` set and ``uncorrectable`` clear, and with any two
       distinct bits flipped with ``uncorrectable`` set and ``corrected``
       clear. Any received word gives the flags of the definition and,
       unless it is uncorrectable, the data of the definition.
     - ``syw_ecc_enc`` and ``syw_ecc_dec`` at 3 data bits (protocol field),
       5 and 25 (allowed mask at 4 and 24 links) and 9 and 29 (routing
       entry at 4 and 24 links). The data word, the flip positions and the
       received word are free inputs.
     - BMC, depth 1, bitwuzla, complete, passes (about 25 s at 29 bits)
   * - ``tun-sync``
     - at most one mark waits (a frame is never accepted while one waits),
       a mark leaves only in backbone mode and only in the due cycle of the
       waiting mark, and after a reset neither a mark nor a frame in the
       conversion pipeline exists before a frame has ended on the MAC
       stream
     - ``syw_tun_sync`` alone with its cycle counter at 8 bits. The MAC
       stream, the registers and the time mode are free inputs, and reset
       may be asserted in any cycle.
     - k-induction, length 4, yices, unbounded, passes (under a second)

A bounded proof covers only behaviour that starts close enough to reset. The
input port proof covers the first 14 cycles after reset. Runs of the input
port proof with abc pdr were stopped after 30 to 50 minutes without a
result. All proofs run on the RTL that holds the
two-stage crossbar, the registered start window and the packed free list
of the tunnel receiver.

The progress limits are the bounds of the Crossbar section of the interface
specification at four ports and *L* = 3. The harness gives every waiting
request a ranking, its wait so far plus an upper bound of the cycles still to
come. That bound is computed from the state of the request's output (owner
and characters sent, pending offer, reservation and the readiness of its
members) and from the number of requesters ahead of the request in the
output's rotation. The harness asserts that the ranking never exceeds the
limit, together with the invariants that make it inductive. Among them are
one owner and one offer per output, the priority above the last offer,
outputs and lanes that never stall, a live reservation that waits at most
2\ *L* + 1 cycles for its members, and offer stages of an output at most
*L* + 2 cycles apart without distribution traffic and 4\ *L* + 4 with it.
These invariants read harness counters and stay in the harness, so the bound
checker carries only the grant bounds. With the posted limit lowered to 21
cycles, a BMC run of the posted harness to depth 26 fails with a direct lane
granted 22 cycles after its request, so that bound is reached. With the
limit lowered to 76 cycles, a BMC run of the ``progress-all`` harness with
abc bmc3 to depth 92 fails after 7 minutes with a unicast request granted
77 cycles after it was raised, so that bound is reached too. Its output
passes over it for offers to the other three inputs and the direct lane,
each 16 cycles after the previous one, and the first of them comes 11
cycles after the request. With the distribution limit lowered to 34
cycles, a BMC run of the ``progress-distribution`` harness to depth 46 fails
with a distribution request granted 35 cycles after it was raised.

The progress bounds are checked in simulation only where the proof's
environment has held since reset (``N_LINKS`` = 2, nothing stalled), so the
existing unit benches, which run at 4 and 24 links with backpressure, never
enable them. A unicast, group-adaptive or direct-lane request is held to 22
cycles until a distribution request has been seen since reset, and to 77
cycles after. The cell properties in the receive checker compare the
allocator with the checker's shadow maps at the full 1,024 cells, and the
input port checker follows one expected FIFO entry after another instead of
a freely chosen one.

The parser proofs hold the head register equal to the entry in every cycle,
with the queue empty as well, so the load in the reset cycle is part of the
proof. The receive checker compares the head only while the queue holds an
entry (``a_item_head_matches``, ``a_route_head_matches``), because the
entries are never reset and a four-state simulator would read unknown values
on both sides. The checker also carries ``a_item_push_room``,
``a_route_push_room``, ``a_resp_pending`` and ``a_route_queue_range``. The
pointer, count and route entry invariants that make the proof inductive stay
in the harness, because one of them counts the harness's own lookups in
flight.

The SECDED harness holds no state, so the one step of its BMC run takes
every value of the free inputs, and a pass is a complete proof at that
width. The expected code word, syndrome and corrected data are computed in
the harness from the definition in the specification, not from the
encoder's check masks. These properties are not repeated in a bound
checker, because the encoder and decoder have none. Broken copies of the
decoder, kept outside the repository, make the proof fail at 9 and 29 bits.
They leave an even-parity word with a nonzero syndrome unflagged, never
correct the highest data bit, or raise ``corrected`` for a syndrome outside
the word, and the failed assertions reported are ``a_double``, ``a_single``
and ``a_any_flags``. Data positions counted from 5 instead of 3 in the
included cover functions, so in both encoder and decoder, make it fail at 9
bits (``a_any_data``). With yices, a run at 25 bits was stopped
after 150 s and a run of all five widths in one harness after 10 minutes,
so the proof uses bitwuzla.

``make -C formal tun-rx-retime`` proves the tunnel receiver's parser
(``syw_tun_rx_parse``) cycle-equivalent to the RTL before its item and route
queues presented their head entries from registers. It uses the Yosys
equivalence commands (``equiv_make``, ``equiv_simple`` and ``equiv_induct``)
at ``N_LINKS`` = 4, matches every register and output by name, and passes in
about 20 s. The proof is an induction over states in which both versions
agree, and agreement after reset is left to the parser proofs above. The
target reads the older RTL from the repository history, so it is not part
of ``make formal``. The writer's change (the limit checked for
every queue) was proved equivalent to the older writer by the same commands
with undefined values modelled, because both versions read out of range for a
route queue number that no route takes. That proof needs about 2.5 minutes
and is not kept as a target.

``make model`` runs the Murphi models of the tunnel (``model/README.rst``):
the message model of records, frames, loss, bad frames and tunnel off and
on, and the receive buffer model with contexts, queues, cells, commit and
rollback, read through one engine with lanes, refused successor reads, the
head-of-line timeout and the spill walk. Five orders of the engine that lose
cells or park a queue for good, and five deliberate test bugs of the model,
must each end in a counterexample. The two-queue buffer model is bounded at
depth 16, and a bounded run on two threads does not always reach every
state within the bound. ``make formal`` runs in CI, ``make model`` does
not.

Mutants
-------

``dv/mutants/mutants.tsv`` lists deliberate test bugs, one-line faults
drawn across the units by ``dv/mutants/draw.py`` and planted in copies by
``dv/mutants/run.py``. ``make mutants`` runs the rows marked for CI. The
first draw gave 30 rows, a second draw of one control line added M031, and a
third draw added six rows (M032 to M037) in the tunnel receiver's read
engine and lanes when they replaced the queue readers, and a fourth draw
added eight rows (M038 to M045) in the protected routing table and schedule
banks, a fifth draw added eight rows (M046 to M053) among the lines
added or changed for per-protocol guarding, and a sixth draw added six rows
(M054 to M059) among the lines added or changed for backbone time, five in
the sync frame unit and one in the time-code unit. Rows M005, M008, M002, M023 and
M044 are dropped, because their lines are gone since the receive cell
allocator became a free list, since the queue readers became one shared
read engine, since the schedule window read decodes its field, since the
table copies gained the sweep and the scrubber, and since the scrubber
selects its word by number among the class mask words, so 54 rows are in
the set. Of these, 47 are killed by their unit's test, six are proved
equivalent (M009 on the routing table, M010 on the global registers, M017
on the crossbar, M029 on the tunnel receiver and M052 on the guard at
``N_LINKS`` = 24, M030 on the tunnel receiver at ``N_LINKS`` = 4), and M016
of the tunnel receiver is waived with half of its argument proved. Every row
is in CI. M031, which lets the receive input FIFO take a beat when full, is
killed by the tun_rx unit case ``mac_overrun``, in which the MAC breaks its
beat contract. M034, which never sets the read engine's waiting bit, is
killed only by the tun_rx unit case ``refused_then_waiting``, which checks
that a queue whose successor read was refused is not picked again before
the next commit.

``make mutants`` runs the proof of an equivalent row in place of its test
and fails when the proof does not pass. The proofs of M009, M010, M017 and
M029 are Yosys ``equiv_make`` and ``equiv_simple`` scripts in
``dv/mutants/equivalence`` that compare the unmutated unit with the planted
copy at ``N_LINKS`` = 24. A changed signal with a name is left unmatched, so
every matched register, output and submodule input of the two designs must
be shown equal through it. The change of M010 is a compare without a name
of its own, so nothing is left unmatched there. M009 changes a reset value,
which is stored, so ``equiv_simple`` traces the unmatched ``lookup_reg``
one cycle back (``-seq 1``), where both designs either load ``take`` or are
in reset. No further invariant is needed for any of the four.

.. list-table::
   :header-rows: 1

   * - Row
     - Fault
     - Why it cannot matter
   * - M009
     - the reset value of ``lookup_reg`` in every table copy of
       ``syw_route`` set to 1
     - ``lookup_reg`` is read only to gate ``pick_reg`` into
       ``resp_valid_next``, and reset clears ``pick_reg``, so no response
       follows reset with either value.
   * - M010
     - the compare that pulls K down to a newly written even C_TS in
       ``syw_csr_global`` changed from ``>`` to ``>=``
     - The branches differ only when K equals the new even C_TS, and then the
       faulty branch writes K with the value it already holds.
   * - M017
     - bit ``N_LINKS+1`` of ``lane_owned`` in ``syw_xbar``, the tunnel queue
       input, set to 1
     - The bit is read only in that input's ready term, together with bit
       ``N_LINKS+1`` of ``lane_ready``, which is the constant 1 because the
       tunnel queue has no lane.
   * - M029
     - the default cell RAM address of ``syw_tun_rx_write`` set to all ones
     - The RAM takes the writer's address only while ``data_we`` is
       asserted, and every path that asserts ``data_we`` also sets the
       address.
   * - M052
     - the padding of the guard's start window vector above the six window
       selects set to ones
     - The padding is read only through the select of the packet in flight,
       which the input port takes from ``SYW_WIN_PORT`` or a result window
       below ``SYW_WINDOWS`` (``a_pkt_win`` and ``a_res_win_range`` of its
       checker), so no select reaches it.

The proofs of M009 and M010 fail on a non-equivalent variant of their
fault, which was run on a copy and is not kept. For M009 ``lookup_reg`` was
also loaded with 1 in every cycle out of reset, and for M010 the compare was
moved one below the new even C_TS (``k_reg + 1'b1 >= cts_even``). Each variant leaves
unproven ``$equiv`` cells on the signal that the fault reaches
(``resp_valid_next`` and ``k_next``).

M030 stores all ones instead of zero as the reserved cell of a context
that the writer leaves idle or dropping. The stored values differ, so eqy
cannot match the designs. The miter ``M030.sby`` runs the unmutated and the
mutated writer, each with its own state unit, from the same inputs, and
every other unit of the receiver is replaced by free inputs. The two sides,
and their agreement on every output and register that neither M016 nor M030
changes, come from ``tun_rx_write_pair.sv``, which both miters share. It asserts
that every signal toward the rest of the receiver is equal, where a
context's committed reserved cell is compared only while the context is
open, because the descriptor port reads it only then. The induction is
strengthened by the invariant that every register of the two sides is
equal except the reserved cell, working or committed, of a context that is
not open, and that the state unit's entry index stays within the entries
it walks. The proof passes by k-induction of length 2 with bitwuzla. The same
miter with the committed reserved cells compared unmasked fails its
induction step, so the difference is visible to it.

M016 writes an all-ones route mask into the descriptors of the cells of a
later segment. It is waived, and its argument has a writer half, which is
proved, and a reader half, which is not.

The writer half is the miter ``M016_writer.sby`` at ``N_LINKS`` = 4 with
the full 1,024 cells, built like the one of M030. It asserts that every
output of the two writers and state units is equal, except the route mask
of a descriptor write that is not a first segment's write into its head
cell. That write is marked as the receive checker marks it for
``a_route_from_head``. The induction is strengthened by the invariant that
every register of the two sides is equal except ``rec_mask_reg`` while
``rec_head_reg`` is low, and reads past an array end are set to zero on both
sides as in M030. It passes by k-induction of length 2 with bitwuzla. The
same miter with the masks required equal on every descriptor write fails by
BMC at step 11, so the difference is visible to it. ``make mutants`` runs
the writer half as the row ``M016-proof``.

The reader half is that only the lane of the routed queue keeps a route, and
it takes the mask only from the descriptor that a head visit of the read
engine reads. A head visit reads the queue's head cell, which is the queue's
reserved cell at initialization or the ``next_pkt`` of the packet that the
engine finished last, so it was the queue's reserved cell when the packet's
first segment arrived, and the first segment writes its descriptor before
the frame commits. The writer and the state unit were read for a path on
which a later segment's cell becomes a queue's reserved cell (a rollback, a
gap, a new session, the tunnel turned off, a context reopened), and none was
found, but the engine's side of this argument was taken from reading the
RTL only. The receive checker asserts the half (``a_route_from_head``). It
fails when the routed lane takes its route from a cell whose last descriptor
was not a first segment's write into its head cell. The assertion runs in
every simulation that contains the receiver, but it covers only the states
that the tests reach. A proof needs the invariant that no cell last written
by a later segment is reachable as a packet head, which spans the cell
allocator, the descriptor RAM and the read engine. A cell ownership
invariant for it was tried on the queue readers and did not close, and no
proof of the whole receiver was tried on the engine, so the reader half is
not proved. It also relies on the parser never committing a frame in the
middle of a record, which no assertion or proof covers.

M052 is the only proof that assumes an input contract. Its miter
(``M052.sby``) runs the unmutated and the mutated guard from the same
inputs and assumes ``pkt_win`` below ``SYW_WINDOWS`` at every grant out of
reset, the condition under which the input port's checker asserts it. It
asserts every output and register of the two guards equal, and that the
stored select ``flow_win_reg`` stays below ``SYW_WINDOWS``, which closes the
induction. Without the assumption the induction step fails. The guard has no
logic that depends on ``N_LINKS``, so the proof holds at every size.

.. list-table::
   :header-rows: 1

   * - Proof
     - Method
     - Size
     - Wall time
   * - M009
     - Yosys ``equiv_simple -seq 1``
     - ``N_LINKS`` = 24
     - 7 s
   * - M010
     - Yosys ``equiv_simple``
     - ``N_LINKS`` = 24
     - 1 s
   * - M017
     - Yosys ``equiv_simple``
     - ``N_LINKS`` = 24
     - 103 s
   * - M029
     - Yosys ``equiv_simple``
     - ``N_LINKS`` = 24
     - 104 s
   * - M030
     - sby miter, k-induction of length 2, bitwuzla
     - ``N_LINKS`` = 4
     - 24 s
   * - M016, writer half
     - sby miter, k-induction of length 2, bitwuzla
     - ``N_LINKS`` = 4, 1,024 cells
     - 24 s
   * - M052
     - sby miter, k-induction of length 2, bitwuzla
     - ``N_LINKS`` = 24
     - 2 s

A complete ``make mutants`` run of the table before the fifth draw passed
in 566 s, with four rows at a time on eight cores that a layout and other
simulations shared. The proof times above come from the earlier runs. A
later run with eight rows at a time passed in 562 s on a machine that
layouts shared. After the sixth draw, ``dv/mutants/run.py --ci --jobs 2``
(the command of ``make mutants`` with two rows at a time) ended in 985 s
on a machine that layouts and simulations shared, with 47 killed, 7 proved
and 1 survived (M016, as its waiver expects). The
waived row M016 took 494 s of it, because a row that survives runs its whole
test file, so the runner starts waived rows first.

Gate-level checks
-----------------

``make gate`` simulates the netlist of ``make -C syn synth N_LINKS=4``
(``build/syn/results/asap7/syw_top_n4/base/1_2_yosys.v``) in Icarus. The
cells come from the platform's RVT models and ``empty.v``, and the RAM macros
from ``dv/units/port_route/asap7_macro_models.v``, because the platform's own
macro models do not match the macro pins. The cell models are used without
their specify blocks, so the simulation has neither delays nor timing checks.
The reduced size is used because synthesis at full size takes about 25
minutes.

The control outputs are the output ports of the netlist whose names end in
``valid``, ``ready``, ``tlast``, ``tick``, ``pslverr`` or ``irq`` (21 ports
and 30 bits at ``N_LINKS`` = 4). Both checks read them, and the inputs, from
the port declarations of ``syw_top`` in the netlist through
``dv/gate/netlist_ports.py``, so a port added to the block is driven and
watched without an edit.

Random start
~~~~~~~~~~~~

Icarus has no random register initialization, and the ASAP7 flop models
start unknown. A random start is therefore made by a second top-level
module, ``dv/gate/syw_gate_start.v``. ``dv/gate/reset_flops.py`` lists every
flop cell below ``syw_top`` in the netlist (cells ``DFFH``, ``SDFH`` and
``DFFASRH``) and writes a force of each flop output to a bit drawn from a
seed, and the matching release. The forces are applied at time 0 with
``rst_n`` low and released 0.1 ns after the first rising clock edge. The
flop models latch D on that edge, and D is computed from the forced
outputs, so every flop then holds a random state, as in the Verilator runs
of the RTL. The module prints the number of flops and the seed, and it
stops the simulation if ``rst_n`` is not low on that edge. The list fails
when the netlist has no flop cell or has a latch, a clock gate or a
negative-edge flop, which the start does not cover, and a forced path that
does not exist is an elaboration error in Icarus. RAM macro contents are not
part of the start and stay unknown.

The seed is set by ``SYW_GATE_SEED`` (default 1). The cocotb test uses that
seed, and the reset bench uses it and the next one.

Checks
~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Check
     - Stimulus and pass condition
   * - ``dv/gate/test_gate.py`` (cocotb, ``gate_top.py``)
     - From the random start, the top-level testbench sends nine packets:
       link to link, link to the local node, link to the tunnel, local node
       to a link and to the tunnel, and tunnel to a link. Every packet must
       match the reference model, the spill and EEP counters must match, and
       no control output other than a ``tlast`` may be unknown in any cycle,
       nor a ``tlast`` while its stream is valid. The simulator output must
       show the random start.
   * - ``dv/gate/syw_gate_reset_tb.v`` (Icarus), from the unknown state
     - Every flop and RAM word starts unknown, and no initial value is given.
       With idle inputs, ``rst_n`` is held low for 8 cycles, and every control
       output must then be known in each of the 200 cycles after its release.
   * - ``dv/gate/syw_gate_reset_tb.v``, from two random starts
     - The same bench and pass condition. In addition, in cycles 1 and 200,
       every flop whose register bit the RTL run of the bench knows must
       hold the RTL value in both runs, as detailed below.

The RTL run of the bench (``SYW_GATE_RTL`` defined) starts from the unknown
state and dumps every register. ``reset_flops.py`` matches each flop of the
netlist to a register bit by its instance path and the name that synthesis
gives it (``pack_count_reg[0]$_SDFF_PN0_`` is bit 0 of ``pack_count_reg``),
and writes a check of every flop whose bit the RTL knows at each of the two
points. Memories are not in the dump, and synthesis names some flops after a
port or a net, so not every flop is matched. The script prints how many
flops it matched to no register bit and their largest groups.

Synthesis re-encodes the state registers of FSMs (one-hot, for example), so
their bits cannot be compared with the RTL. A register is taken as
re-encoded when the netlist has a bit of it that the RTL register does not
have. Its flops are printed with their value wherever the RTL knows the
whole register. The bench prints every flop that differs from the RTL and,
from the unknown state, every flop that is unknown. ``reset_flops.py`` then
judges each flop over the three runs.

.. list-table::
   :header-rows: 1
   :widths: 60 40

   * - Flop after reset
     - Verdict
   * - equal to the RTL value in both random starts, whatever it is from the
       unknown state
     - passes. A flop unknown from the unknown state is listed as
       X-pessimistic.
   * - the same known value from the unknown state and from both random
       starts, but not the RTL value
     - passes and is listed. A value that the cell models give from the
       unknown state holds for every start, so the difference comes from
       X-optimism of the RTL.
   * - any other difference from the RTL value, including an unknown value
       from a random start
     - fails
   * - flop of a re-encoded register, the same known value from both random
       starts and, where known, from the unknown state
     - passes
   * - flop of a re-encoded register, otherwise
     - fails

Two details of the cocotb test are particular to a netlist. Icarus starts
undriven inputs at z and the synchronous reset needs a clock edge, so the
test drives every input low, the clock included, and clocks four reset
cycles before the testbench starts. The reference model's drivers read whole
output buses, whose idle lanes are unknown in a netlist, so unknown bits
read as random values (``COCOTB_RESOLVE_X=random``). A lane that is read
while it is valid therefore still fails on a data mismatch.

The target fails when a tool, the netlist, a cell or macro model or a source
is missing, when the netlist is older than an RTL source, an include file or
the synthesis configuration, when the port list of ``syw_top`` cannot be
parsed or does not have ``N_LINKS`` links, when the flop list fails as
described above, when the reset bench leaves a port of the netlist open or
Icarus reports a port of the wrong width, when a run of the reset bench does
not print its pass line, when the RTL dump lacks the check marker or no flop
matches a known register bit, when a bench log has a flop line that cannot
be parsed, lacks its result line or its random start, when a flop fails the
verdict above, and when the cocotb results do not hold a passing
``test_link_node_tunnel`` (a skipped test has not passed).
``dv/gate/test_harness.py`` tests these rules on small examples and runs
first. It also runs the random start on a netlist of two real flop cells,
one with the reset term of the fault below and one without reset, and checks
that the first resets only from a random start and that the second keeps the
value its seed gives. Every run of the reset bench goes ahead when an
earlier one fails, and both checks run even when one of them fails.

Results
~~~~~~~

The netlist of the RTL with per-protocol guarding passes every check of
``make gate`` with seed 1: the harness (54 tests), the cocotb test (9 of 9
packets, 6,277.49 ns simulated) and the reset bench from the unknown state
and from seeds 1 and 2 (21 control outputs known in each of the 200 cycles,
8,858 flop checks and 174 checks of re-encoded flops per run, none failing
the verdict). No flop stays unknown from the unknown state alone, so bit 0
of the local node receiver's ``pack_count_reg`` is not X-pessimistic in this
netlist. ``make -C syn synth N_LINKS=4`` took 12 min 17 s and passed its
margin check, and ``make gate`` took 5 min 25 s, on a machine that layouts
shared.

The netlist of the RTL with the table protection passed every
check of ``make gate`` with seed 1: the harness (54 tests), the cocotb test
(9 of 9 packets, 6,277.49 ns simulated) and the reset bench from the unknown
state and from seeds 1 and 2 (21 control outputs known in each of the 200
cycles, 7,974 flop checks per run, none with a value other than the RTL
value). From the unknown state one flop, bit 0 of the local node
receiver's ``pack_count_reg``, stays unknown at both checks and is listed
as X-pessimistic. It takes the RTL value from both random starts. An
earlier netlist of the table protection, whose route lookup cleared its
response status in cycles without a lookup register set, passed the same
checks with no flop unknown. Without any clearing the status register
loaded the decode of the unknown RAM word after reset, and the reset check
failed on bits of ``resp_status_reg`` of copies 0 and 3 (X-pessimistic from
the unknown state, and different from the RTL from the random starts). The
released form clears it in cycles without a response, which differs only in
cycles where no source is picked.
The netlist of the RTL with the tunnel receiver's read engine (121,749
cells) passed every check of ``make gate`` with seed 1: the harness (54
tests), the cocotb test (9 of 9 packets, 5,983.49 ns simulated) and the
reset bench from the unknown state and from seeds 1 and 2 (21 control
outputs known in each of the 200 cycles, 7,786 flop checks per run, two
flops with one known value from every start that is not the RTL value, and
no flop unknown from the unknown state alone). ``make -C syn synth
N_LINKS=4`` now passes its margin check. The rest of this section gives the
results of the earlier netlist of the released RTL (commit c3bfea5,
122,418 cells, 17,486 flops), simulated with seed 1 (and 2 for the reset
bench). ``make -C syn synth N_LINKS=4`` writes this netlist and then exits
nonzero on its margin check of the tunnel receiver (329.5 ps, a known
issue). Two runs of ``make gate`` on a shared machine took 309 s and
257 s, of which the cocotb test took 156 s and 139 s.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Check
     - Result (``make gate``)
   * - ``dv/gate/test_harness.py``
     - passes, 54 tests
   * - ``dv/gate/test_gate.py``
     - passes, 9 of 9 packets delivered as the model expects, counters match,
       no control output unknown, 5,983.49 ns simulated. ``make -C dv/gate
       top SYW_GATE_SEED=2`` gives the same result.
   * - ``dv/gate/syw_gate_reset_tb.v``
     - passes. In each of the three runs the 21 control outputs (30 bits)
       are known in each of the 200 cycles after reset. 7,450 flop checks
       (3,695 in cycle 1 and 3,755 in cycle 200) and 210 checks of the flops
       of 21 re-encoded registers are made in each run, and no flop fails
       the verdict.
       One flop (2 checks) is X-pessimistic, bit 0 of
       ``u_lnode/u_rx/pack_count_reg``. Two flops hold a value other than
       the RTL value from every start, bit 0 of ``resp_status_reg`` of copies
       0 and 3 of the route lookup (``u_route``) in cycle 200.

The X-pessimistic flop resets in silicon. The ASAP7 library has no flop with
a synchronous reset, so synthesis merges each reset into the flop's
next-state logic, and for this bit it built the logic so that with ``rst_n``
low the input of the flop is its output ANDed with its inverse. That is 0 for
either value, but a four-state simulator keeps X (design review G1). From
the unknown state, the first packet to the local node then makes the
receiver's ``s_out_ready`` and its stream outputs unknown, and the unknowns
reach every output through the crossbar, so the cocotb test fails with 4 of
9 packets delivered. From the random start the test passes with no force
on that flop.

The route lookup's ``resp_status_reg`` is loaded in every cycle from the
route table, whose RAM is not reset. With the table unknown, the RTL's
``if`` chain falls through to ``SYW_LK_OK`` (0), while the netlist gives 1
from every start. The status is read only with a valid response, which idle
inputs never give, so this is not a reset fault. Why the netlist's value is
known from the unknown state was not traced.

The netlist of commit 75e1977 (121,816 cells) passed both checks before the
random start was added, with the reset check from the unknown state only.
On the RTL before that commit, the reset check passed and the cocotb test
failed, because the packet from the tunnel to link 4 left with unknown data
characters. Two position registers of the tunnel receiver were not reset:
the ring head of each reader (``syw_tun_rx_reader``), which left the fill
position unknown even in an RTL run in Icarus, and the unit position of the
writer (``syw_tun_rx_write``), which the netlist kept unknown after a record
header, so the cell data written to the RAM was unknown. Any start value of
either register works in a two-state simulation, which is why the Verilator
runs with random initial state passed. Both registers are now reset.

Known issues
------------

Each line is a failing test, a missed target, a feature not yet built or a
weakness found by probing or reasoning, with its reason.

.. list-table::
   :header-rows: 1
   :widths: 45 55

   * - Issue
     - Reason
   * - With ``FLUSH`` = 2,600, a link that sends back-to-back packets of 31
       data characters to the tunnel at 400 Mbit/s is held back to 53% of
       its line rate (150 packets in 38 frames of four). Its lane holds the
       input once four such packets are staged, which is 124 bytes, so no
       source passes the 128 staged bytes that start a frame, and frames
       start only at the flush. Packets of 63 data characters run at the
       full rate.
     - Found by a probe at the ports, not by a test. The specification sets
       no rate for packets shorter than the 64 characters of the transmit
       target, and at a ``FLUSH`` below about 1,360 cycles (four such
       packets at 400 Mbit/s) the flush comes first.
   * - The testbench's MAC receive model gives every send that follows an
       idle source a fresh allowance of 8 beats, so two sends less than
       about 22 cycles apart can break the MAC delivery rule. A good frame
       of 2,422 bytes sent that way right after a 60-byte frame was counted
       as bad.
     - Found while writing the tests of receive events. The register and
       event tests space their frames to keep the rule, but the
       ``tunnel_corner`` tests send frames one after another this way and
       have not been checked against it.
   * - The tests of registers written while tunnel frames are built or
       parsed check that each frame matches one written setting as a
       whole, not the cycle in which the setting was taken. A mixed frame
       whose header happens to equal another setting in the allowed range
       would pass, and on receive only a mix across two writes is seen.
     - The builder's and the parser's start cycles are not visible at the
       ports. The bound checkers of the transmitter and of the receiver
       compare each frame with the registers of its start cycle.
   * - Three points of the review of the tunnel receiver's head registers
       remain open (design review rows T5 to T7). The writer's equivalence
       proof is not kept as a target. The parser pushes every lookup response
       into its route queue whatever the queue's count, so the queue is safe
       only while the route unit answers each accepted lookup two cycles
       later and never otherwise. The head assertions, now qualified by the
       queue's valid, have not run in a four-state simulator.
     - The writer proof was not written as a target, and like
       ``tun-rx-retime`` it would need the older RTL from the repository
       history. The response timing is asserted in every simulation
       (``a_resp_pending``, ``a_route_push_room``) and assumed by the parser
       proofs, but the route unit and the parser are not proved together.
       No four-state simulation of the RTL with its checkers is part of the flow.
   * - ``a_route_push_room`` is not shown to fire in simulation. The tun_rx
       case ``writer_held_queues_full`` holds the writer for 200 cycles by
       forcing its ``running`` input low, which idles it as a context sweep
       does. The first hold waits behind a logical address until the item
       queue holds 8 items and the route queue 4 routes, and the second
       holds at a frame boundary while two frames wait in the input FIFO.
       Every packet then arrives as the model predicts, and the case fails
       if the queues were not full while the parser had a unit to push. A
       copy of the parser whose item room check admits a push into a full
       queue fires ``a_item_push_room`` (at 2,568 ns). A copy whose route
       room check ignores pending lookups passes the case.
     - The writer takes a route only with the lookup's first data item, and
       each lookup brings at least two items, so the 8-entry item queue
       holds at most 4 outstanding lookups and the route room check never
       decides alone in the unit. This was found by reasoning and is not
       proved. The parser proofs fail on both copies, because they let route
       pops happen apart from item pops. At ``N_LINKS`` = 4 the longest real
       writer idle is the 5-cycle sweep, which is why the case uses a force.
   * - ``u_tun_rx`` (75,182 cells) and ``u_tun_tx`` (59,045 cells) are above the
       45,000 cells that a unit may hold to be laid out on its own at
       ``N_LINKS`` = 24 (``make synth``).
     - Sharing the read control in time took the receiver from 84,680 to
       72,189 cells. Two chunks a visit for queues 25 and 26 then took it
       from 71,737 to 73,813 cells (``make synth`` on the RTL before and
       after, 75,182 in the ``make synth`` of the current RTL), 1,411 of them in the engine (its 16-byte fill bus and the
       enables formed a stage early) and the rest in the lanes. The 26 lanes are 31,140 cells (1,130 for a
       link lane), most of it their rings of 16 or 32 bytes in flops with
       their write enables and output multiplexers, which the engine's one
       visit a cycle needs to keep every link at line rate. The engine holds
       8,431, and the parser, writer and state units 28,365. A further cut
       needs the rings in a shared RAM or a smaller writer and state unit.
       The receiver is laid out as its sub-units at ``N_LINKS`` = 24 and
       the transmitter whole at ``N_LINKS`` = 4. This is the second
       attempt at the limit (after the shared read path of the queue
       readers), so the miss is listed with its figure.
   * - ``make pnr`` times every port of a unit from the clock at a
       reference flop of the unit, at each corner. Under these constraints
       ``syw_route``, ``syw_lnode`` and ``syw_tun_tx`` (at ``N_LINKS`` = 4)
       met every check on the RTL with the table protection, ``syw_guard``,
       ``syw_port_in``, ``syw_classifier`` and ``syw_slot`` on the RTL with
       per-protocol guarding, and ``syw_csr``, ``syw_xbar``, ``syw_tcode``,
       ``syw_tun_sync`` and the tunnel receiver's parser, state unit, cell
       list, read engine and three kinds of lane on the RTL with backbone
       time, all at ``N_LINKS`` = 24. The receiver's writer
       (``syw_tun_rx_write``) misses WC setup by 215.7 ps (TNS -29,556.4
       ps) on 398 paths that run from an input to an output without a
       register, while its paths from an input to a register (225.0 ps),
       from a register to an output (239.9 ps) and between registers
       (640.4 ps) meet. The receiver's glue between its sub-units and the
       placement of its cell data and descriptor RAMs beside the logic are
       not laid out.
     - A path through a unit gets 941 ps, the period less both port
       budgets, and the writer's decode between its item and route inputs
       and its RAM and queue outputs takes about 1,157 ps. In the block
       these paths start at the parser's registers and end at the RAMs and
       the state unit, and ``make synth`` times them whole with no path of
       the receiver under 459.4 ps of slack before placement. The budgets
       are not relaxed for the writer, and the whole receiver does not fit
       one layout on this machine (its whole-unit run at ``N_LINKS`` = 4
       peaked at 21.9 GB with 11,826 violations after the first detailed
       routing pass).
   * - On a per-protocol port the first character leaves 11 cycles after
       the identifier for a kept logical address, 9 for a deleted path
       address and 12 for a deleted logical address
       (``test_protocol.py::test_identifier_latency``), so counted from the
       address character the latency target of 10 cycles is not met. The
       deleted logical address is exactly at the specification's bound of
       12 cycles.
     - The leading character cannot be routed before its class is known.
       The latency target holds for ports in the released mode
       (``test_top.py::test_latency``, 9, 7 and 10 cycles).
   * - The port-in proof runs with a 4-entry FIFO. A per-protocol header
       whose identifier is the fifth character or later never enters such a
       FIFO, so the proof covers the per-protocol rules for safety only
       (design review U4).
     - Every link port is built with the 8-entry FIFO that the bound of
       eight characters assumes, and liveness of the per-protocol wait is
       shown only in simulation.
   * - In ``test_protocol.py::test_bucket_charged_at_result`` the model takes
       the phase of the free-running refill counter from the cycle the guard
       was turned on. The test uses an interval of 65,535 over about 1,500
       cycles, so it is deterministic for its seed but not for every seed.
       In ``test_class_slots`` a passed packet near a slot end may be either
       delivered or spilled as a missed window, and only the spill counts are
       checked exactly. ``test_group_line_rate`` has no tag per packet, so it
       checks order and content per output but not the grant invariant.
     - The bucket's refill phase is not visible at the ports. The grant
       invariant with the class is asserted at every grant by the guard
       checker in every test.
   * - In the full-size random test with per-protocol ports
       (``test_full_random_per_protocol_seed4``) the start window is checked
       only as a necessary condition, as in the other seeds, and in
       ``test_ecc_class_word_in_use`` a passed packet that never left counts
       as a missed window only if a closed slot starts within a fixed reach
       after its leading character.
     - The per-packet grant cycle is not observed by these tests. The guard
       checker asserts the invariant with the class at every grant.
   * - The port clock reference of a unit is the flop at its median WC
       insertion delay after clock tree synthesis, so a flop whose own
       insertion delay differs from the reference gains or loses the
       difference at its ports.
     - Each layout row prints the spread of the routed insertion delays
       beside the reference's arrival. The routed reference lies within 3
       ps of the routed median in every unit laid out.
   * - ``syw_slot`` has combinational paths from its mode inputs
       (``cfg_master``, ``cfg_backbone``) through the row-use error decode of
       the held rows to its output ``ecc_uncorrectable``. In its layout such a
       path gets the period less both port budgets (941 ps), and the one from
       ``cfg_backbone`` is the unit's worst WC setup path, with 37.8 ps of
       slack.
     - It meets. In the block the path runs between CSR registers, and
       the full-size synthesis times it whole with at least 501.1 ps of
       slack. A register on the error report would remove it, at one cycle
       more of error report latency, and has not been built.
   * - Each unit is timed in layout against its own port budgets, and one
       parasitic extraction is used at both corners. OpenSTA warns
       (STA-1111) that some XOR, XNOR and half-adder arcs of the fast library
       have no match in the slow library, and the effect on the BC figures
       was not examined.
     - No timing across unit boundaries was run.
   * - The stimulus of a top-level test is drawn from cocotb's seed for that
       test, which cocotb derives from the seed of the pytest entry and the
       test's module and name. Only the simulator's random initial state
       follows the entry's seed alone, so a renamed module or test gets other
       traffic under the same seed.
     - cocotb 2.1 seeds every test this way. The random-traffic seeds 5, 10
       and 11 were kept for their initial state, which a rename does not
       change.
   * - In the full-size random test, a packet cut at its source before its
       name is matched by content. When two candidates were both accepted
       before the output packet began and both pass the slot check in the
       model, the first is taken, which can move a missing packet from one
       input to another in the accounting. The babbler's token discards are
       not predicted per packet, so a packet that the bucket discarded stays
       a candidate.
     - The output packet carries nothing else to tell the candidates apart.
       A wrong choice can fail the per-input bound. A packet that the model
       discards is never a candidate, so if it leaves it matches nothing,
       unless a looped packet of the same content is missing at that output.
   * - From the unknown state, the netlists of the released RTL and of the
       RTL with the table protection keep bit 0 of the local node receiver's
       pack count (``u_lnode/u_rx/pack_count_reg``) unknown through reset in
       Icarus (the netlist with per-protocol guarding does not), and the cocotb gate test fails from
       that start with 4 of 9 packets delivered (design review G1). ``make
       gate`` passes because its top-level test runs from a random start and
       its reset check lists the flop as X-pessimistic.
     - The netlist resets the bit in silicon, because its input with
       ``rst_n`` low is the bit ANDed with its inverse. Synthesis merges every
       synchronous reset into the next-state logic, and whether a four-state
       simulator can resolve the result depends on how ABC maps the module, so
       no RTL edit can guarantee it. Mapping the resets after ABC, or a proof
       that every reset flop's input is 0 with ``rst_n`` low, would also make
       the run from the unknown state pass. Neither was done.
   * - The reset check of ``make gate`` compares only the flops whose name
       matches a register bit in the RTL dump (7,408 of 17,486 at ``N_LINKS``
       = 4). Memories, among them the local node's protocol map that reset
       fills (768 flops), and flops that synthesis names after a port or a net
       are not compared.
     - Icarus leaves arrays out of its dump, and the names are matched as
       synthesis writes them.
   * - The reset check waives two kinds of difference from the RTL. A flop
       with the same known value from the unknown state and from both random
       starts passes when that value is not the RTL value (bit 0 of
       ``resp_status_reg`` of two route lookup copies on the released RTL).
       The flops of a re-encoded register are compared between the runs, not
       with the RTL (21 registers, 210 checks).
     - The first rests on the cell models being pessimistic. The RAM macro
       models are behavioral and keep their word on an unknown enable, so a
       value known through a macro is not proof for every start. A register
       re-encoded to the same bit names as the RTL is not recognized as
       re-encoded, and its flops are then judged by the first rule.
   * - A flop that does not reset passes the reset check when both random
       starts give it the RTL value, with a chance of one in four for each
       such flop. It is then only listed as X-pessimistic. In a probe on a copy of the
       netlist, not kept as a test, the next-state inputs of two reset flops
       of port 1 (``cut_seen_reg`` and ``g_fifo.held_valid_reg``) were tied to
       their outputs. The check failed on the first, which seed 1 starts at
       1, and listed the second, which both seeds start at its reset value 0.
       The run from the unknown state failed on 2,516 unknown control output
       bits.
     - More seeds lower the chance, at the cost of one more netlist build
       and run for each.
       A flop that never resets is also caught by the run from the unknown
       state whenever its unknown value reaches a control output.
   * - The random start covers the flop cells only. The RAM macro contents
       stay unknown, and the reset bench draws two seeds and the cocotb test
       one.
     - Icarus has no random initialization, and forcing a macro word would
       need the models to expose their arrays.
   * - ``make gate`` runs only the ``N_LINKS`` = 4 netlist, with cell models
       that have no delays and no timing checks, one cocotb test of nine packets
       and a reset with idle inputs. Most data registers of the tunnel receiver
       are not reset, and traffic that this test does not send may still meet
       gate-level unknowns from them.
     - Synthesis at full size takes about 25 minutes, and its netlist was not
       tried in Icarus. The RTL loads those registers before it uses them, so
       only a gate-level run can show whether a start value leaks.
   * - The accounting failures of the first soak run (seeds 101, 109, 119 and
       120) were not replayed with the same traffic after the testbench fixes.
       Their messages match those of seeds 121 and 130, whose causes were
       testbench faults, but this was not shown for them.
     - The earlier fixes moved the stimulus by 100 cycles, and every seed
       from 101 to 130 passes on the final test.
   * - In the full-size random test, which packets a start-window spill, a
       head-of-line timeout or a lost tunnel frame removes is not predicted, so the
       count of packets that left or were counted is checked as a bound, and the
       start window only as a necessary condition.
     - The model keeps no output timing, and the grant cycle is not visible at
       the ports.
   * - At ``-Os`` with the default output split, the instrumented full-size
       build had not finished after 15 minutes with four make jobs, two of its
       files still compiling, where the model of ``make test`` took 17 minutes
       (1,140 s of CPU time) on the same machine.
     - The build was stopped at its 15-minute limit to free the machine, so
       its full time is not known.
   * - Mutant M016 of the tunnel receiver is waived. Its writer half is
       proved, and its reader half, that the routed lane takes a mask only
       from a first segment's descriptor in its head cell, is not.
     - The reader half needs an invariant over the cell allocator, the
       descriptor RAM and the read engine. A cell ownership invariant for it
       did not close on the queue readers, and no proof was tried on the
       read engine (see Mutants). The checker assertion
       ``a_route_from_head`` holds in every entry of ``make test`` that
       contains the receiver, the 24-link top-level tests included, but it
       covers only the states that those tests reach. No test kills the mutant, because reading the
       RTL found no path to an output.
   * - The argument for M016's reader half relies on the parser never
       committing a frame in the middle of a record.
     - No assertion or proof covers this ordering. The parser proofs cover
       its queue heads and queue room only.
   * - The tunnel receiver works only with 10-bit cell numbers
       (``SYW_TUN_CELL_W`` = 10). The read engine decodes the next-cell and
       next-packet pointers of a descriptor at fixed bit offsets
       (``desc_rdata[19:10]`` and ``desc_rdata[29:20]``), which are right
       only for that width.
     - The width is defined once, as 10, for every build of the receiver,
       so no build decodes wrongly today. A change of the cell count would
       need the offsets taken from the width.
   * - The equivalence proofs of mutants M009, M010, M017 and M029 are run
       at ``N_LINKS`` = 24 only, and the miters of M030 and of M016's writer
       half at ``N_LINKS`` = 4 only. Both miters leave out every unit of the
       receiver but the writer and the state unit, whose inputs are free.
     - M009, M010, M017 and M029 are masked at every size for the reasons
       given under Mutants, but no proof is run at the other sizes. The
       miters hold every link's context as a register, and a run at 24 links
       was not tried. Free inputs include every sequence that the left-out
       units can produce, so they weaken no claim of the miters. The writer
       reads arrays with indices taken from its inputs, which can run past
       the array ends with free inputs, and the miters set such undefined
       reads to zero on both sides, as one netlist would resolve them alike.
   * - After a reset of the far end without a write of ``TUN_SESSION``, its first
       session number is 1 again. If the receiver was in session 1 and the first
       frame, the one with RESTART, is lost as well, a continuation can still join
       a packet left open before the reset.
     - No state survives a reset in hardware, so the specification makes the
       write after reset a software rule. The Murphi message model assumes it.
   * - A session number repeats after 65,536 turn-ons of the far end without a
       frame received in between.
     - The field is 16 bits wide.
   * - A new session counts no event of its own. Only the packets it ends and,
       when its first frame seen is not number 0, a gap are counted.
     - No counter was added. ``TUN_SESSION`` shows the current receive
       session.
   * - No test sends a data record with any of bits 21:11 set, which the
       receiver must accept because the zero bits of a record header are not
       checked on receive.
     - The random and directed frames are built by the model's frame
       builder, which keeps those bits at zero.
   * - A frame from a MAC that breaks the beat contract loses beats in the
       receive FIFO and is rolled back as bad.
     - The FIFO absorbs only the contracted bursts.
   * - A transmitter can idle when a queue holds cells shorter than about 11
       bytes (for example a packet sent as many 1-byte segments), and the reader
       toward the local node can fall below one character a cycle when the cell
       RAM is busy.
     - Each reader fetch costs one RAM access whatever its length. No target
       covers these cases.
   * - The latency with a deleted logical address is exactly the limit of 10
       cycles (``test_top.py::test_latency``).
     - The offer stage added one cycle to every grant, so no margin is left on
       this path.
   * - A path-addressed packet whose start window closes in the cycle after its
       grant, with ``OVERRUN`` = 1, leaves the port as a lone EEP.
     - Found by reasoning about the input port proof, which allows it. Not
       simulated.
   * - The two-queue Murphi buffer model is checked to depth 16 only, and the
       message model uses sequence numbers modulo 3 and treats session numbers as
       equal or different.
     - The unbounded and larger runs did not finish within five minutes.
   * - ``make model`` stops the message model at its five-minute limit when the
       machine is heavily loaded (twice at a load average of about 45 on eight
       cores). It needs about 90 s on two threads.
     - The limit is wall-clock time.
   * - The upper computed D_TS limit (42,925,000 cycles) is checked only in the
       slot unit bench, which advances the engine's epoch counter by a deposit
       instead of simulating about 86 million cycles.
     - Simulation time.
   * - A bench that never asserts reset gets no checking from the bound
       checkers, and the cover points of the slot, tunnel receive and top checkers
       reach internal signals by hierarchical name.
     - Checkers wait for the design's first reset edge, and the cover conditions
       are internal events with no port.
   * - ``syw_csr`` and ``syw_tun_rx``, changed by the table protection,
       have no finished layout with it. ``syw_route``, ``syw_slot`` and
       ``syw_port_in`` were laid out with it and met every check.
     - See the layout row above. Each copy of the routing table takes two
       ``fakeram7_128x64`` (36-bit words do not fit the 32- and 34-bit
       macros), so ``syw_route`` holds eight macros instead of four, and the
       schedule banks with the class mask words take five
       ``fakeregfile_64x64`` at 24 links (two at 4 links).
   * - A scrub step waits for a cycle without a lookup of its copy, so
       sources that request a lookup of one copy in every cycle stop the
       scrubber, and the schedule banks are then never scrubbed (review row
       P5).
     - Links cannot do this at line rate. The local node and the tunnel
       together could with packets of one or two characters. Not tested.
   * - The schedule banks hold a read event that meets a row use of its bank
       in a two-entry queue. It cannot overflow while window reads are at
       least three cycles apart, which the APB access timing of ``syw_csr``
       ensures, and the slot checker asserts that no event is lost. A
       scrub write-back can be postponed by an unbroken run of window
       writes, which the same timing rules out.
     - Assumptions on the CSR's access timing, asserted or reasoned, not
       tested against a faster master.
   * - The order in which ECC_LOG takes several errors found in one cycle is
       tested in the csr unit bench and the model's unit tests, not at the
       top level.
     - Several errors in one cycle need lookups of two bad copies in the same
       cycle, which the top-level tests do not arrange.
   * - The top-level test of the write-back dropped after a window write
       (``test_ecc_scrub_write_back_race``) finds the cycle of the scrub read from a
       first trial on the design and moves the window write around it. The
       outcome expected at each offset comes from the model, but the range of
       offsets comes from the design's own timing.
     - The scrub read cycle is internal. The route and slot unit tests drive
       the write at fixed offsets from the read itself.
   * - In the full-size random test with the scrubber on
       (``test_full_random_scrub_seed3``), the corrected counts during traffic
       are checked as lower bounds. They are exact only after the repair.
     - How many lookups read a bad entry before the scrubber repairs it
       depends on the scrub timing, which the model does not follow cycle by
       cycle.
   * - The SECDED proof covers the encoder and decoder alone. Their wiring
       in the units (bit packing, copy and bank, the actions on a flag) is
       checked by the unit and top-level tests only.
     - The proof is of the modules used by every store.
   * - The all-zero word is a code word, so a routing word or schedule field
       stuck at zero reads as an empty entry or a closed row without an error
       report.
     - A property of the code; the sweep writes that word on purpose.
   * - Some backbone time cases have no top-level test: a mark handled
       while received time-codes wait (the tcode unit bench and the cover
       point ``c_mark_with_pending`` have it), a received code whose turn
       falls in the cycle of a mode change (the mode-change cases keep
       codes away from the change), a register write between a sync
       frame's first and last beat, and ``tkeep`` gaps in beats before a
       frame's last. Master mode entered in the very cycle a timer epoch
       ends, which the model reads as one epoch start and one code, is not
       exercised at the top level. The backbone model takes received codes
       one at a time, without the order of codes that meet in one cycle, a
       newer code replacing a pending one or a code waiting behind a mark
       handled in its turn, and the backbone cases send codes apart.
     - The cases were not written. A register write in mid frame and a
       ``tkeep`` gap have no rule of their own in the specification beyond
       the register values taken at the last beat and the length rule.
   * - Weaker checks in the backbone top-level tests, found by a reading of
       them: the model slave of ``test_marks_in_window`` is driven by the
       codes seen on each link and takes the first as in sequence, so it
       checks the published slots against those codes (which
       ``check_backbone`` checks against the model); a guarded packet whose
       verdict the guard model leaves open expects its spill counts from
       whether it was delivered (no such packet occurred in the runs
       read); the interrupt bits of the bench count events after the cycle
       of the last IRQ_STATUS write, not in it; no mark is early by exactly
       one cycle past the window's edge.
     - Found by reading the tests, not by a failing run, and not yet
       changed.
   * - The slot-timing target in backbone mode holds for ``PERMANENCE`` plus
       the largest correction up to 41.1 us with a 200 ppm offset (36.1 us
       of ``PERMANENCE`` with corrections of up to 5 us), below the
       register's 65.5 us, and assumes that the MAC delivers a sync frame's
       first beat within one cycle of a fixed latency (design review A3,
       A5).
     - Limits of the budget, stated in the specification. The test runs at
       6 us with 0 to 1 cycle of stamp jitter, and neither limit is
       measured at its edge.
