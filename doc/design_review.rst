Design review findings
======================

The plan of the router was reviewed before design work by working concrete
cases through it: operations that meet on the same state, full queues, errors
and resets in mid-operation, and the recomputed budgets. A second reading of
the plan against the requirements added the cases marked R. Each row gives
the failing case, its severity, the fix now in the specification, and the
test or run that covers it. Row R7 was found later by the Murphi model of the
tunnel protocol, and row R8 by the review of its fix. Rows S1 to S3 come
from the review of the change that registered the guard start windows and
split the crossbar arbitration, and row M1 from the review of the plan that
moved the counters and the schedule banks into RAMs. Rows D1 to D3 come from
the review of the shared read path of the tunnel receive queues. Row X1 was
found by the crossbar progress proof, and row X2 comes from the review of
its fix. Rows T1 to T7 come from the review of the change that presents the
heads of the tunnel receiver parser's item and route queues from registers
and checks the writer's queue limit for every queue. Rows T1 to T3 record
cases that were worked and found no fault. Row G1 was found by tracing the
gate-level test on the netlist of the released RTL. Rows L1 to L6 come from
the review of the plan that packed the tunnel receiver's free list and held
its count in a register, and rows V1 to V8 from the review of the plan that
replaced the 26 tunnel queue readers by one read engine shared in time. Row
V9 was found by the Murphi model of that engine. Rows E1 to E5 come from the
review of the plan that protects the routing table copies and the schedule
banks with a SECDED code, and rows P1 to P6 from the review of the
specification and unit ports written from that plan. Rows C1 to C5 come from
the review of the plan for per-protocol guard rows, and rows U1 to U6 from
the review of the specification and unit hooks written from that plan. Rows
Q1 to Q3 come from the review of the change that lets the read engine move
two chunks a visit for queues 25 and 26. Rows B1 to B5 come from the review of the
plan for backbone time, and rows A1 to A6 from the review of that mode as
built, which worked its cases through the specification, the RTL of the
sync frame unit, the time-code unit and the slot timer, and the model. Rows
K1 to K8 come from the review of the changes that mend five faults seen at
the top-level ports: the input port's close at a stopped link, packets cut
by a tunnel turn-off before any data was staged, tunnel registers taken once
per frame, codes that reach the slot engine while a division runs, and the
width of the receiver's per-frame event counts. Rows K7 and K8 record cases
that were worked and found no fault.

.. list-table::
   :header-rows: 1
   :widths: 4 40 7 30 19

   * - No.
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 1
     - A guarded start checked in the lookup stage, before the grant, lets a
       leading character enter the crossbar in the next slot when the
       boundary falls between check and entry.
     - high
     - The grant is qualified in its own cycle. The slot engine decides each
       boundary two cycles before it publishes it and raises a closing flag
       with the next row meanwhile.
     - ``test_sched.py::test_guard`` (leading characters at slot ends and before an early code), guard unit, bound guard checker
   * - 2
     - Local node packets queued in a port 25 FIFO start in one slot and leave
       in later slots, including slots of other protocols.
     - high
     - Port 25 has no FIFO. The scheduler offers a stream's head without
       taking it and may withdraw it until the grant.
     - ``test_sched.py::test_local_node``, local node unit
   * - 3
     - A group-adaptive request posted only on free members is always
       registered after unicast requests that stream to the same outputs, so
       it starves and times out.
     - high
     - The request is posted on every running member, one simultaneous grant
       is kept and the others re-arbitrate.
     - xbar unit ``test_group_starvation``
   * - 4
     - A reader frees the committed tail cell of its queue while an
       uncommitted frame links a new packet behind it, and the cell is reused
       by another queue.
     - high
     - A reader frees a cell only when it moves to the cell's committed
       successor.
     - tun_rx unit ``cells_reused`` and ``segmented_and_interleaved``, Murphi buffer model
   * - 5
     - The last bytes of a packet stay in a tunnel lane's gather register when
       the source goes quiet.
     - high
     - The lane writes its partial word with a byte mask at every packet end
       and before the builder reads.
     - tun_tx unit ``reset_and_single_lengths``, ``test_tunnel.py::test_short_packets``
   * - 6
     - A queue-limit drop frees cells at once, and a rollback of the same
       frame restores a context that points at freed cells.
     - high
     - A drop is marked in the working context, and its cells are freed after
       the commit.
     - tun_rx unit ``queue_limit`` and ``bad_and_malformed``, Murphi buffer model
   * - 7
     - A tunnel packet whose destinations are all down blocks queue 26 for
       ever, because input 26 has no head-of-line timeout.
     - high
     - Every tunnel queue reader has the head-of-line timeout, and a group
       with no running member is spilled at once.
     - ``test_tunnel.py::test_stopped_link``
   * - 8
     - Turning the tunnel off and on joins the head and tail of a packet whose
       middle was ignored, because the first frame after enabling sets the
       expected sequence number.
     - high
     - Turning the tunnel off ends every open packet with EEP and discards
       staged transmit data.
     - ``test_tunnel.py::test_receive_off_on`` and ``test_transmit_off_on``
   * - 9
     - A fail-open port cuts its own scheduled packet when synchronization is
       lost, while unscheduled packets behind it pass.
     - medium
     - Loss of synchronization closes the window on fail-closed ports only.
     - ``test_sched.py::test_third_irrelevant_code_in_flight``, guard unit
       ``sync_loss_mid_packet``
   * - 10
     - Two table copies give the tunnel 0.19 lookups a cycle, and a frame of
       short records overflows the 64-beat receive FIFO.
     - high
     - Four table copies, a MAC contract of 10 Gbit/s in bursts of 8 beats,
       and a receive pipeline of one record every two cycles.
     - ``test_tunnel.py::test_minimum_records``, tun_rx unit ``minimum_records_burst``
   * - 11
     - The receive throughput stream offers 110% of the links' capacity when
       counted in link characters.
     - medium
     - The specification states the overload and the time until the buffer
       fills.
     - ``test_tunnel.py::test_receive_target`` (reports TUN_FREE)
   * - 12
     - With five or fewer active sources the staged data can never fill a
       frame, so frames start only on the flush timeout.
     - medium
     - A frame also starts when a source has more than 128 bytes staged, and
       the timeout has a stated range.
     - ``test_tunnel.py::test_transmit_1_link`` and ``test_transmit_4_links``
   * - 13
     - Minor: out-of-range computed D_TS, end queue full with empty packets,
       receive FIFO above the flop limit, ordering of queue 26.
     - low
     - Range check, end-queue backpressure, FIFO behind the RAM wrapper,
       ordering stated.
     - slot unit ``range_low`` and ``range_high_and_long_slot``, tun_tx unit
       ``empty_packets_and_late_end``, ``test_port_route.py::test_ram``
   * - R1
     - 24 long packets arriving interleaved through the tunnel exhaust the
       64 KiB buffer, because each packet stays private until its last
       segment.
     - high
     - Cut-through: a queue may start a packet once its first segment is
       committed, and a packet that cannot complete ends with EEP.
     - ``test_tunnel.py::test_interleaved_long_packets``
   * - R2
     - One lost time-code during resynchronization measures dt over three
       epochs, and the slave synchronizes to triple-length slots.
     - high
     - An out-of-sequence code restarts the measurement of dt while the
       engine is unsynchronized.
     - ``test_tunnel.py::test_resync_after_lost_code``, slot unit ``irrelevant_resync_and_jump``
   * - R3
     - An end marker that arrives after its data was sent leaves no staged
       byte, so no frame starts and the far end never closes the packet.
     - high
     - A queued end counts as staged data and is sent as a zero-length last
       segment.
     - tun_tx unit ``empty_packets_and_late_end``
   * - R4
     - A slave with 1,024-cycle slots rejects every correction when its
       master runs 200 ppm fast and never resynchronizes.
     - high
     - Computed D_TS is checked against limits about 1% outside the
       configured range.
     - slot unit ``ppm_step_near_limit``, ``test_sched.py::test_slot_timing``
   * - R5
     - A reset with the links running makes a payload byte a path address and
       joins a half-sent output packet to the next one.
     - high
     - After reset, running inputs discard up to an end marker, and running
       outputs, local streams and the MAC stream first close any open packet
       or frame.
     - ``test_top.py::test_reset``, port_route unit ``reset_discard``, tun_tx unit ``reset_in_mid_frame``
   * - R6
     - A dropped chain is forgotten when its source starts a new packet in
       the same frame, and its cells leak.
     - high
     - A refused first segment takes no cells, and a refused later segment
       ends its packet with EEP in the cell each open packet keeps in
       reserve, so no dropped chain is left to free.
     - tun_rx unit ``queue_limit`` and ``cells_reused``, Murphi buffer model
   * - R7
     - A transmitter that restarts at sequence 0 loses frames that exactly
       cover the receiver's gap, so a continuation joins a packet left open
       before the restart (found by the Murphi message model).
     - high
     - Every frame carries a session number that changes each time the
       tunnel is turned on, and a frame of a new session closes every open
       packet, so a lost first frame no longer hides the restart. Software
       sets the first session after a reset.
     - tun_rx unit ``restart_hidden_by_loss`` and ``session_change``, tun_tx
       unit ``restart_flag`` and ``session_register``, Murphi message model
   * - R8
     - A far end reset without a new session number repeats session 1. When
       the receiver expects number 0, the new first frame is no gap, and a
       packet left open before the reset stays open and blocks its queue
       until its source sends a first segment.
     - low
     - The RESTART flag is kept in the first frame of every session, and a
       frame with it set closes every open packet like a new session
       number. The case in which that frame is lost as well remains and is
       listed as a known issue.
     - tun_rx unit ``session_change`` (the flag with an unchanged session
       number)
   * - S1
     - A write that turns scheduling or a guard on, or clears FAIL_OPEN,
       while a packet waits to be granted lets a grant take effect in the
       write's effect cycle or the next, in a slot that does not allow the
       port, because the start window was formed from the old mode two
       cycles earlier.
     - high
     - The guards and the local node keep the mode bits two cycles behind
       the registers and form the start window from the undelayed value, so
       the window of a grant carries the mode in force in the grant cycle.
       These bits take effect there in the third cycle after the write.
     - guard unit ``races_at_mode_and_sync_changes``, local node unit
       ``races_at_sync_and_mode``, bound guard and local node checkers
   * - S2
     - The slot overrun count, stated as starting two cycles before the row
       change, starts one cycle before it once the window is registered.
     - low
     - The rule is stated from the last cycle whose published row allows
       the port.
     - guard unit ``slot_overrun`` and ``sync_loss_mid_packet``
   * - S3
     - The code-to-publication delay grows from 4 to 5 cycles, and the
       top-level slot tests still assume 4.
     - low
     - None in the design. The top-level slot tests take the delay as two
       cycles to the engine plus the reference model's publication delay of
       3 cycles.
     - ``test_sched.py::test_code_at_last_slot_expiry``,
       ``test_time_code_corners`` and ``test_guard``
   * - M1
     - Counter reads wait for the RAM pipeline, while the register map still
       says that every register access completes in its access phase, so
       software or a testbench that times out a read early sees a hang.
     - low
     - The specification names counter reads among the accesses that wait
       (exactly two wait states) and gives the first access cycle as the
       instant a read samples and a write clears.
     - csr unit ``counters_random`` (wait states of every counter access),
       bound csr checker ``a_count_read_waits`` and ``a_count_read_done``
   * - D1
     - A cell whose last chunk holds one or two bytes fills one of two fixed
       8-byte reader slots, so the successor's first chunk is requested with
       only those bytes and the output stage left, about 42 cycles against a
       59-cycle worst-case fetch wait, and the transmitter idles.
     - medium
     - Each reader keeps a 16-byte ring instead of two slots. A fetch carries
       its byte count and ring position, and the next one is requested once
       the ring has room, so at least 8 bytes are held at every request.
     - tun_rx unit ``segmented_and_interleaved`` and ``cells_reused``,
       ``test_tunnel.py::test_receive_target`` and
       ``test_interleaved_long_packets``, reader checker
   * - D2
     - A reader that releases the last cell of a packet only together with
       the next packet's head read keeps that cell while no packet follows,
       so an idle receiver reports one free cell too few.
     - low
     - A pending release is requested on its own in every reader state.
     - tun_rx unit ``single_packet_released`` and ``cells_reused`` (free
       cells of an idle receiver), tun_rx checker ``a_free_counted``
   * - D3
     - A check that the writer never writes the cell RAM three cycles in a
       row passes patterns that break the readers' wait bound.
     - low
     - The checker keeps a level that rises in a write cycle and falls in an
       idle one and asserts that it stays at 2 or below.
     - tun_rx checker ``a_write_density`` in every tun_rx and tunnel test
   * - X1
     - Two inputs that keep requesting distribution packets over the same
       outputs take them in turn for ever, because each reservation is made
       in the cycle after the previous distribution grant and holds the
       members in every free cycle. A unicast, group-adaptive or direct-lane
       request for one of these outputs is never offered it.
     - high
     - An output taken by a distribution grant is open for one offer stage
       in its first free cycle before a reservation can hold it, so the two
       kinds alternate at worst. The bounds are stated in the Crossbar
       section.
     - xbar unit ``test_dist_alternation`` (unicast, direct lane,
       group-adaptive), bound xbar checker ``a_turn_not_held`` and
       ``a_turn_offered``
   * - X2
     - An offer that is not kept leaves the output's priority unchanged, so
       group-adaptive inputs ahead at an output that keep other outputs are
       offered it again and again. With the turn of row X1 alone, a unicast
       request behind such an input never gets a turn (distribution packets
       of six characters, group-adaptive packets of five), and a direct lane
       waits more than 64 cycles on a free output (progress proof harness,
       bounded run to 72 cycles).
     - high
     - Every offer moves the output's priority past the offered requester,
       kept or not. A request then waits for at most one offer to each other
       requester of its output. With distribution traffic each such offer can
       cost up to 4\ *L* + 4 cycles, so waits of more than 64 cycles remain
       possible at four ports within the bound of the Crossbar section.
     - xbar unit ``test_dist_alternation_mixed``, proofs ``progress-posted``
       and ``progress-all``
   * - T1
     - None found. The item queue's head register was compared with the entry
       at the read pointer in these cases: a push into an empty queue, a pop
       and a push with one entry, a pop of the last entry without a push, a pop
       and a push across the pointer wrap from 7 to 0, a pop of a full queue, a
       reset with entries queued and a push into entry 0, and the cycles after
       reset. A full queue never takes a push, because the parser asks for a
       free entry even in a cycle in which the writer pops.
     - none
     - None needed.
     - ``make -C formal tun-rx-parse-n4`` and ``tun-rx-parse-n24``,
       ``make -C formal tun-rx-retime``, receive checker
       ``a_item_head_matches``, and a run on the parser alone that reached
       every case in a cover trace at ``N_LINKS`` = 4 and proved the head
       against the entry by k-induction from reset at 4 and 24, not kept as a
       target
   * - T2
     - None found. The route queue's head register was checked in the same
       cases at a depth of 4, with the wrap from 3 to 0. A full route queue
       with a pop and a push is reached only by a response that no lookup asked
       for, and the head still matches the entry there.
     - none
     - None needed.
     - ``make -C formal tun-rx-parse-n4`` and ``tun-rx-parse-n24``,
       ``make -C formal tun-rx-retime``, receive checker
       ``a_route_head_matches``, and the run of row T1
   * - T3
     - None found in the writer. Every per-queue check compares 12 bits for an
       11-bit ``QUEUE_LIMIT`` at ``N_LINKS`` = 4 and 24, and agrees with the
       muxed check for a route to the last queue (``N_LINKS`` + 2), for a count
       exactly at the limit (a segment fits when the count plus its cells
       equals the limit and is refused above it), for limit zero (every segment
       refused) and for a first segment that needs five cells (256 bytes, not
       the last segment). Queue numbers 0 and above ``N_LINKS`` + 2 select past
       both versions' vectors and give different results, but only spilled
       routes carry them (path address 0 or above ``N_LINKS`` + 2, a logical
       route with an empty mask), so the result is never used.
     - none
     - None needed.
     - A k-induction proof of the old check against the new one on the writer
       alone at ``N_LINKS`` = 4 and 24, with the parser's queue numbers
       assumed, not kept as a target. Without that assumption it fails at path
       address 0 (queue index 31, spilled).
   * - T4
     - The kept proof uses ``equiv_induct``, which shows only that the two
       parsers never diverge once their matched registers and outputs have
       agreed for two cycles. Agreement after reset is outside it. The tun_rx
       unit test runs at ``N_LINKS`` = 4 and resets only at its start, so its
       receive checker never sees a reset with entries queued.
     - low
     - A proof on the parser alone from reset, kept in ``make formal``. Each
       head register equals the entry at its queue's read pointer in every
       cycle after reset, and a reset may come in any cycle. It passes by
       k-induction of length 2 in about 2 s at each size.
     - ``make -C formal tun-rx-parse-n4`` and ``tun-rx-parse-n24``. Copies
       of the parser without the push bypass in the reset cycle, on a push
       into the empty item queue or on a pop of the route queue fail it.
   * - T5
     - The writer's equivalence proof is not kept, so the verification plan
       states a result that cannot be run again. Both the old and new writer
       rely on the parser never offering a queue number outside 1 to
       ``N_LINKS`` + 2 for a route that is not spilled, and no checker asserts
       that contract.
     - low
     - The receive checker asserts that every offered route that is not
       spilled names a queue from 1 to ``N_LINKS`` + 2
       (``a_route_queue_range``), and the parser proofs prove it. The
       writer's equivalence proof is still not kept as a target.
     - ``make -C formal tun-rx-parse-n4`` and ``tun-rx-parse-n24``, the
       tun_rx unit test and the ``N_LINKS`` = 4 tests of ``test_tunnel.py``.
       A copy of the parser whose single-port routes name the port below
       fails the proof.
   * - T6
     - No assertion states that the parser's item and route queues are never
       pushed while full. A response without a pending lookup pushes into the
       route queue regardless of its count and overwrites the head entry when
       the queue is full, in both versions.
     - low
     - The receive checker asserts that an item is pushed only with a free
       entry (``a_item_push_room``), that a response finds the route queue
       not full (``a_route_push_room``) and that it arrives only with a lookup
       pending (``a_resp_pending``). The parser still takes a response
       whatever the count, so the route queue relies on the route unit
       answering each accepted lookup two cycles later and never otherwise.
       The parser proofs show all three under that timing.
     - ``make -C formal tun-rx-parse-n4`` and ``tun-rx-parse-n24``, the
       tun_rx unit test, the ``N_LINKS`` = 4 tests of ``test_tunnel.py`` and
       the two reset tests of ``test_top.py``, in which none of the
       assertions fired. The unit test never brings a push to a full queue,
       which is a known issue. Copies of the parser that ignore the pending
       lookups in the room check or never count a response fail the proof.
   * - T7
     - The head assertions compare queue entries that are never reset. In a
       four-state simulator both sides read X after reset until the entry is
       written, and the assertion fails although the design is correct.
     - low
     - None in the design. The receive checker compares each head only while
       its queue holds an entry. The reset-cycle load of the heads, which
       matters only while the queue is empty, is now checked by the parser
       proofs alone.
     - Not run, because no four-state simulation of the RTL with its
       checkers is part of the flow (the gate-level checks simulate the
       netlist only).
   * - G1
     - In the ``N_LINKS`` = 4 netlist of the released RTL, bit 0 of the local
       node receiver's pack count (``u_lnode/u_rx/pack_count_reg``) stays
       unknown through reset in Icarus when the simulation starts from the
       unknown state. Synthesis merged the synchronous reset into the count's
       next-state logic, and with ``rst_n`` low the flop's input reduces to
       its output ANDed with its inverse. This is X-pessimism of the
       synthesized reset term. The first packet to the local node then makes
       the receiver's ready, valid and keep outputs unknown, the unknowns
       reach every output through the crossbar, and the cocotb gate test
       fails from that start. The tunnel receiver's head registers were
       suspected and are not the cause. The local node RTL is unchanged since
       commit 75e1977, whose netlist resets the bit.
     - low
     - None in the design. The RTL resets the register, and the netlist
       gives 0 for either value of the bit, so only a four-state simulation
       from the unknown state fails. The gate checks now start every flop of
       the netlist from a seeded random value, as the RTL tests do, and the
       reset check lists a flop that is unknown from the unknown state but
       equal to the RTL from two random starts as X-pessimistic.
     - ``make gate`` on this netlist. The cocotb test passes from the random
       start of seed 1 (9 of 9 packets, 5.98 us simulated). The reset check
       passes from the unknown state and from seeds 1 and 2, and lists this
       flop alone as X-pessimistic. A run of the cocotb test from the unknown
       state fails with 4 of 9 packets delivered.
   * - L1
     - The free list is now packed four cell numbers to a word, but the
       proof at 4 cells can hold only one word of four lanes, whose word
       address has no bits. A proof at 4 cells with two lanes checks only one
       bit of the lane select, so a fault in the second lane bit (select or
       write mask) would pass it.
     - medium
     - A second proof at 8 cells in two words of four lanes, as in the
       receiver.
     - ``make -C formal cells-lanes`` (unbounded, k-induction).
   * - L2
     - With four cells to a word, a fetch and a release can use the same
       list word in one cycle (read position 1,028 and write position 1,029
       both use word 1), which the unpacked list never did. The lanes differ,
       but the register file macros do not define what a read returns from a
       word written in the same cycle.
     - medium
     - A fetch from the word that a release writes in the same cycle waits a
       cycle. The prefetch queue keeps the writer supplied meanwhile.
     - ``a_no_word_clash`` in both free list proofs.
   * - L3
     - A free count register loaded with the previous cycle's count misses
       that cycle's takes. With 3 cells free, a first segment takes 2 in
       cycle *t*, and in *t* + 1 a later segment of another open packet that
       needs 2 cells sees 3, is accepted and takes the last one. The list
       runs dry in the middle of the segment and the writer stalls until a
       reader releases a cell, for ever if every output is held. The
       specification refuses that segment and ends its packet with EEP.
     - high
     - The count register adds each release and subtracts each take in the
       same cycle, and a rollback loads it with the distance from the frame's
       read position to the write position plus a release of that cycle, so
       it equals the listed and prefetched cells in every cycle.
     - ``a_free_total`` in both free list proofs, ``a_free_counted`` and
       ``a_formal_free_register`` in the receive checker, tun_rx unit
       ``buffer_full``.
   * - L4
     - A count that lags the releases by one cycle cannot be seen at the
       ports, but ``TUN_FREE`` would read one low for a cycle after each
       release.
     - low
     - None needed, because the count of L3 is exact.
     - As L3.
   * - L5
     - A registered cell RAM command in the writer needs the readers' view
       of the writer's RAM use and the RAM address multiplexer to move to the
       registered enable together. If only the RAM side moves, a read in the
       cycle of the delayed write is replaced by the write.
     - medium
     - Not built. The setup margin was won by raising the writer's cell RAM
       enable only when its item is consumed, so the record decode no
       longer reaches the RAM address.
     - ``make synth`` (u_tun_rx margin).
   * - L6
     - The area table still named eight list macros.
     - low
     - The table names two.
     - ``make synth`` (macro count).
   * - V1
     - A queue picked again before its lane has applied the previous visit
       sees the old lane state. An 8-byte packet in cell A with the next
       packet at B gets a data visit, then an end visit, and a third visit
       picked before the end reaches the lane finds the stale context (cell
       B, position equal to count, end set). It pushes a second end marker
       and frees B, which is the next packet's first cell or the queue's
       reserve. A spilled last packet has the same fault, and there a head
       visit reads the uncommitted reserve.
     - high
     - A queue stays busy until its lane has taken the visit's command, and
       a queue whose lane takes a head or an end waits one cycle more. The
       action is chosen from the lane's state at the decision.
     - tun_rx unit ``back_to_back_visits`` (one queue busy, packets of 1 to
       130 bytes with and without a deleted address byte, on a link lane,
       lane 25 and input 26), engine and lane checkers, and the model order
       ``END_WITH_FILL`` of ``make model``, which must fail.
   * - V2
     - The end of a spill walk left the head cell on the spilled packet. The
       head cell then differs from the queue's reserve, and the next head
       visit reads the uncommitted reserve.
     - high
     - Every end, the end of a walk included, sets the head cell to the
       packet's ``next_pkt``.
     - tun_rx unit ``spill_then_idle`` (spilled last packets of one and five
       cells, then a new packet) and the model order
       ``WALK_KEEPS_HEAD_CELL``, which must fail.
   * - V3
     - The first visits after initialization take one queue a cycle, so
       queue 26 would take its reserve about 26 cycles after
       ``init_done``. A frame queued during initialization commits within
       about 5 cycles and moves the reserve, so its packet is never
       delivered and its cell is never freed.
     - high
     - The head cells of all queues are loaded from the queue reserves in
       the cycle in which ``init_done`` is seen.
     - tun_rx unit ``frame_at_reset`` at ``N_LINKS`` = 4 and 24 (a frame for
       five queues in the first cycles after reset, from idle and with
       packets in flight) and the model order ``LATE_START``, which must
       fail.
   * - V4
     - A visit that lost the cell RAM to the writer was dropped. With one
       queue busy and its visits 4 cycles apart, minimum records for another
       queue every 4 cycles collide with every visit, and the queue sends
       nothing for a whole frame.
     - high
     - A visit that needs the cell RAM in a cycle in which the writer
       writes waits for the next cycle, and the stages before it hold. The
       writer writes the cell RAM at most *n*/2 + 1 times in any *n* cycles,
       so a read waits at most two cycles.
     - tun_rx unit ``writer_phase`` (input 26 or a link lane read alone
       while records for a held queue arrive every 2 to 6 cycles).
   * - V5
     - A lane waiting for a successor that is still an open packet's
       reserve was eligible again after every visit. With 20 lanes waiting
       in cut-through, queue 25 got 8 bytes every 22 cycles.
     - high
     - A refused visit with nothing else to do sets the queue's waiting bit,
       and the next commit clears every waiting bit. A refusal seen in the
       cycle of a commit sets none, because the commit may have accepted the
       cell. Without that rule a queue can stay parked on a committed cell.
     - tun_rx unit ``refused_then_commit`` and ``waiting_lanes`` (24 links
       in cut-through while input 26 streams), and the model order
       ``WAIT_MISSES_COMMIT``, which must fail.
   * - V6
     - Round-robin over 26 queues cannot give queues 25 and 26 a turn within
       the few cycles of slack that a 16-byte ring leaves at one byte a
       cycle. A frame with first segments for all 24 links gave queue 25 a
       gap of 17 cycles.
     - medium
     - Queues 25 and 26 are picked first and have rings of 32 bytes.
     - tun_rx unit ``head_burst`` at ``N_LINKS`` = 24 and the rate test
       ``test_tun_rx_rate`` (every queue busy).
   * - V7
     - Nothing was fetched before the grant, and the end marker, the cell
       crossing and the head each took a visit of their own, so queue 26
       with 8-byte packets managed 0.43 characters a cycle.
     - medium
     - Data visits run in the request states, a head visit reads the first
       word of its cell, the end goes with the last chunk, a crossing moves
       the successor's first chunk, and the next packet's head and chunks
       load behind the end marker of the packet being sent.
     - ``test_tun_rx_rate`` (lanes 25 and 26 never idle after the grant
       cycle), ``back_to_back_visits``, and the model order
       ``TIMEOUT_WALKS_READ_PACKET`` (below), which must fail.
   * - V8
     - The visit budget of the plan (0.58 a cycle) left out the end and head
       visits of queues 25 and 26, the visits lost to the writer and the
       polls of V5. Recomputed with every link at line rate and queues 25 and
       26 at one byte a cycle, 0.665 visits a cycle are needed.
     - medium
     - The sizing of the unit manual counts every visit, and the engine
       picks the two fast queues first so that a saturated engine slows the
       links, which have 85 cycles of slack.
     - ``test_tun_rx_rate`` (no idle cycle on any lane with every queue
       busy).
   * - V9
     - With data read before the grant, a whole packet can be in the lane's
       ring when its head-of-line timer runs out. A spill walk then starts
       from the next packet's head, which the engine has not loaded, and
       releases it.
     - high
     - A lane whose timer runs out after its packet's end was read goes
       straight to idle and empties its ring.
     - The model order ``TIMEOUT_WALKS_READ_PACKET`` of ``make model``,
       which must fail, and tun_rx unit ``timeout_edges`` (short packets
       spilled after their end was read, lane cover point
       ``c_timeout_after_end``).
   * - E1
     - Row 0 of each bank, held for the epoch start, bypasses the code, so
       an error in it is used as data and never reported.
     - high
     - Every held copy keeps its check bits and is decoded where it is used.
       A scrub repair of a held row reloads the copy.
     - ``test_top.py::test_ecc_row0_active_bank`` (row 0 of the active bank
       with a single error, corrected at every use, and a double error, which
       closes slot 0 to a guarded link, in both banks)
   * - E2
     - The window writes the allowed mask and the protocol field of a row
       separately. With one code over the whole row, a write of one field
       must merge with the other field as stored, so an error in the other
       field is either encoded as good data or blocks the write.
     - high
     - The allowed mask and the protocol field are separate code words.
     - ``test_top.py::test_ecc_half_row_write`` (double errors in both fields,
       the mask written alone, the protocol field still reporting its error
       on the next read, then written and repaired)
   * - E3
     - The sweep after reset takes 224 cycles. A window write made in that
       time to an entry the sweep has not reached is overwritten with zero.
     - medium
     - Routing and schedule window accesses wait until the sweep has
       finished (TABLES_READY).
     - ``test_top.py::test_ecc_window_write_after_reset`` (reset in mid-traffic,
       routing write from the first cycle after reset, a lookup of the entry
       right behind it, a packet sent in the sweep spilled as unmapped) and
       ``test_top.py::test_ecc_tables_ready``
   * - E4
     - A bad row of the active bank cannot be written through the window,
       which writes only the shadow bank, and the plan gave no way to repair
       it.
     - low
     - The manual states the repair sequence: the whole schedule into the
       shadow bank, a swap, SWAP_PENDING awaited, the bad row written again
       in the new shadow bank.
     - ``test_top.py::test_ecc_active_row_repair`` (the sequence on a row with
       errors in both fields, then a full scrub pass that finds no error)
   * - E5
     - The new spill reason table error is raised in the input ports and the
       tunnel receiver, so more units change than the lookup alone.
     - low
     - port_in and tun_rx are changed units, with the coverage and mutant
       runs repeated for both and the layout for port_in. The tunnel
       receiver has no finished layout (a known issue). The spill is counted by
       reason at its input (counters 35 and 36).
     - ``test_top.py::test_ecc_table_error_spills`` (spills from a link, the
       local node and the tunnel, each counted by reason and per port). The
       unit coverage, mutant and layout reruns are not covered by this test.
   * - P1
     - A read event delayed by one cycle after meeting a row use of the same
       bank can meet a second row use there: a scrub read of bank 0 one
       cycle before slot *k* starts, then an epoch start one cycle later
       (entering master mode, or a late time-code), counts one of the two
       events on bank 0 or loses it.
     - medium
     - A read event that meets a row use of its bank waits in a two-entry
       queue and leaves in the first cycle with no row use of that bank. The
       slot checker asserts that no event is lost.
     - slot checker assertion that no event is lost, cover point of a
       delayed event, slot unit ``test_slot_ecc``.
   * - P2
     - A scrub write-back of a bank word in the cycle of a row fetch or a
       window read of the same RAM word reads the word while it is written.
       The held next row keeps its flipped bit, and on the register-file
       macro the read is not defined.
     - medium
     - The write-back waits for a cycle with no window read or write, no row
       fetch and no scrub read, and a row fetch waits for a write-back cycle.
     - slot unit ``test_slot_ecc`` (scrub repair of the held next row).
   * - P3
     - The log order was not stated for several errors found in one cycle
       (a corrected word on copy 0 and an uncorrectable word on copy 1), nor
       for an error in the cycle of the log's clear.
     - low
     - Within a cycle the log takes an uncorrectable error first, then the
       routing table, the lower copy or bank and a row use before a read. An
       error in the clear cycle is logged after the clear.
     - csr unit ``test_csr`` (log priority and clear cases) and the model's
       log rule in the top-level table protection tests.
   * - P4
     - A table-error spill set no spill interrupt, because the new events sit
       above the bits that raise interrupt bit 0.
     - medium
     - Both table-error events raise interrupt bit 0, and port 26's SPILL
       counter counts the tunnel receiver's table-error spills.
     - csr unit ``test_csr`` and the top-level table-error spill cases.
   * - P5
     - A scrub step waits for a cycle without a lookup of its copy, so sources
       that request a lookup in every cycle stop the scrubber and the
       schedule is never scrubbed.
     - low
     - None. The links cannot request a lookup every cycle; the local node
       and the tunnel together could with packets of one or two characters.
       Listed as a known issue.
     - none (listed in the verification plan)
   * - P6
     - The rule that every read of a bad word counts once contradicted the
       rule that a row use counts one event for both fields.
     - low
     - The specification counts one event per row use, uncorrectable if
       either field is.
     - slot unit ``test_slot_ecc`` (row use with errors in both fields).
   * - C1
     - Port 3 is per-protocol and fail-open and the engine is
       unsynchronized. A class-2 packet passes with no class check and
       waits behind a busy output. Synchronization returns, row 0 allows
       port 3 for class 0 only, and the packet is granted in slot 0. Turning
       scheduling or the guard on while it waits does the same, and a
       flowing packet has no class window for the overrun rule.
     - high
     - Every packet of a per-protocol port is classified and waits for its
       result whatever the state, and carries its class to the grant. The
       guard registers a start window per class, and an unclassified packet
       that passed has a closed window whenever the slot rules apply. The
       overrun rule counts from the flowing packet's own window.
     - ``test_protocol.py::test_sync_gain_race``, ``test_scheduling_on_race``
       and ``test_guard_on_race``; ``test_window_and_overrun_per_class``;
       the per-class grant rule in ``make formal`` (guard proof) and the
       guard checker
   * - C2
     - Entry 40 deletes its header byte and the node sends [40] [200] [PID]
       for a network with regional addressing. With one logical address
       before the identifier, 200 is taken as the identifier.
     - medium
     - The number of logical addresses before the identifier (one or two)
       is a per-port setting, read from the header as it arrives at this
       router.
     - ``test_protocol.py::test_header_deletion`` and
       ``test_identifier_positions``
   * - C3
     - A double error in the class word of ports 1 to 6 would close slot 5
       for port 20 and the local node under the bank's rule for a bad row.
     - medium
     - An uncorrectable class mask word zeroes only the class bits of its
       six links. The allowed mask and the protocol field are used as
       decoded and the row use is still reported as uncorrectable. The log
       names the word and the scrub pass grows by the class words.
     - slot unit ``test_slot_ecc`` (class word errors at row use) and
       ``test_top.py::test_ecc_class_word_in_use`` (also at 24 links)
   * - C4
     - Moving an identifier to another class cannot be made atomic with a
       bank swap, because the guard protocol map is not double-buffered.
     - low
     - None. The map describes the network's protocols, not the schedule.
       The specification tells software to change an entry only with
       per-protocol guarding off on the ports concerned, and states which
       lookups see a write.
     - csr unit ``test_csr`` (guard map window) and classifier unit
       ``test_classifier`` (a take in the cycle of a map write)
   * - C5
     - With a bucket depth of 2, two class-1 packets in a class-0 slot take
       both tokens, and the class-0 packet behind them is discarded for want
       of a token.
     - low
     - On a per-protocol port the bucket is checked and charged at the
       result, in packet order, only for a packet that passed every other
       rule.
     - ``test_protocol.py::test_bucket_charged_at_result`` and the guard
       unit's per-protocol bucket case
   * - U1
     - A link error right after an unmapped identifier closes the next
       packet before its identifier, so two unclassified results would fall
       in one cycle. A released leading character and a result can also be
       discarded for the same reason in one cycle after a mode change. An
       event bit carries one pulse a cycle, so one discard would not be
       counted.
     - medium
     - A result decided without a lookup is given in the cycle after the
       outstanding one, so at most one result a cycle is given. When a
       result and a released leading character are discarded for the same
       reason in one cycle, the second is counted in the next cycle, and
       the result is charged first when both need a token.
     - guard unit per-protocol cases (``c_parked_behind_lookup``,
       ``c_shared_event``) with the checker's assertion that no event is
       lost; ``test_protocol.py::test_back_to_back_packets``
   * - U2
     - The unit manual still described a bank row of two code words, the
       scrub order of the release and a 2-bit error word, so a scrubber built
       from it would wrap after 256 schedule steps and never read the class
       words.
     - medium
     - The unit manual now gives 2 + *G* code words a row, the scrub order
       with the class words and the 3-bit word code.
     - slot unit ``test_slot_ecc`` (a pass of 128 (2 + *G*) steps with one
       wrap) and ``test_top.py::test_ecc_scrub_pass_length`` (also at 24
       links)
   * - U3
     - On a per-protocol port the first character leaves 11 to 13 cycles
       after the address character, above the latency target, because the
       leading character waits for its identifier.
     - low
     - None, because the class cannot be known earlier. The specification
       states the latency from the identifier (at most 12 cycles) and that
       the target counted from the address holds only in the released mode.
       Listed as a known issue.
     - ``test_protocol.py::test_identifier_latency`` and
       ``test_group_latency``; ``test_top.py::test_latency`` in the released
       mode
   * - U4
     - The bound of eight characters and the queue of four results assume
       an 8-entry FIFO, while the FIFO depth is a parameter of
       ``syw_port_in``. With 4 entries a header [1] [2] [3] [40] [PID] never
       lets the identifier in and the port stops.
     - low
     - None in the RTL. Every link port is built with an 8-entry FIFO. The
       port-in proof, which runs with 4 entries, proves safety properties
       only.
     - none (the depth is fixed by ``syw_top``)
   * - U5
     - The specification did not say which map entry a lookup gets when the
       map is written while its identifier waits.
     - low
     - A lookup reads the map in the cycle its read port takes it, so one
       taken in the cycle of the write or earlier gets the old entry.
     - classifier unit ``test_classifier`` (``c_take_at_write``)
   * - U6
     - A change of PER_PROTOCOL or LA_TWO had no row among the run-time mode
       changes, so the stamp of packets waiting or flowing was not stated.
     - low
     - Every packet keeps the stamp of its leading character. A leading
       character accepted from the cycle after the write completes takes the
       new setting.
     - ``test_protocol.py::test_mode_switch_with_waiting_packets`` and
       ``test_mode_switch_before_identifier``
   * - Q1
     - The change adds lines above three mutant rows of the read engine and
       two of the lanes, so ``make mutants`` would plant them at lines that
       no longer hold their text and fail as "line gone".
     - medium
     - The rows follow their moved lines and were run again.
     - ``make mutants`` (M033 to M037)
   * - Q2
     - The plan claimed a visit period of at most 14 cycles with 16 bytes a
       visit at the writer's own bound. A search over the writes that bound
       allows finds single periods of 13 to 17 cycles, and at 14 cycles a
       64-byte packet in five visits falls behind a lane drawing one byte a
       cycle.
     - medium
     - The sizing is taken on the MAC limit, at most one cell write per
       beat, which the receiver checker asserts (``a_write_per_beat``). A
       head visit of queue 25 or 26 also moves up to 16 bytes when the lane
       has room, so a 64-byte packet takes four visits.
     - ``test_tun_rx.py::test_tun_rx_rate[minimum_records]`` and the
       tun_rx unit case ``paired_chunks``
   * - Q3
     - The plan expected fewer cell RAM reads and a lower held fraction.
       A lane that keeps up is picked as soon as it has room for 8 bytes, so
       most visits still move one chunk and the reads barely fall.
     - low
     - The figures were restated: the gain is spare capacity per visit, not
       fewer reads. The rate bench logs the reads, the held fraction and the
       fewest bytes left in the rings of lanes 25 and 26.
     - ``test_tun_rx.py::test_tun_rx_rate[minimum_records]``
   * - B1
     - A late mark restarted the epoch after the router's slaves had taken
       the code the timer's epoch start sent, so the router's slots ran
       about 145 cycles behind those of its slaves for the rest of the
       epoch.
     - high
     - An epoch mark is forwarded as a time-code in the cycle it is handled,
       and no code is sent at an epoch start made by the timer.
     - tcode unit ``backbone_marks`` and the checker's
       ``a_backbone_no_timer_send``;
       ``test_backbone_timing.py::test_backbone_slot_timing`` compares the
       codes on every link with the published epoch starts;
       ``test_backbone_marks.py`` (``test_marks_in_window``,
       ``test_marks_outside_window``, ``test_late_after_timer_start``) drives
       a model slave on every link with the codes it receives and checks its
       slot starts against the router's; ``test_backbone_frames.py``
       (``test_missing_marks_in_phase``, ``test_missing_marks_off_phase``)
       checks that no code leaves at the timer's epoch starts while marks
       are missing.
   * - B2
     - With PERMANENCE above an epoch, one waiting mark dropped every
       second frame and the engine never saw another epoch mark.
     - high
     - PERMANENCE must be shorter than an epoch less the longest sync
       frame. A frame of the waiting mark's number is a counted duplicate
       and one of another number a counted overlap with an interrupt.
     - tun_sync unit ``duplicate_and_overlap``;
       ``test_backbone_marks.py::test_redundant_copies`` and
       ``test_overlap``
   * - B3
     - A serial conversion could not finish before the last beat, and
       copies one burst apart shared the multiplier.
     - medium
     - A 32-bit correction against PERMANENCE, late without conversion at
       or above it, the difference converted in a pipeline that takes a
       frame every cycle, and the cycle at which a due is known stated.
     - tun_sync unit ``back_to_back``, ``late_boundary`` and
       ``conversion_sweep``; the proof ``make -C formal tun-sync``;
       ``test_backbone_marks.py::test_redundant_copies``, ``test_late_rule``
       and ``test_correction_range``
   * - B4
     - A conversion that erred by a cycle, or by 200 ppm of a long
       correction after a step of the backbone's rate, broke the 8-cycle
       slot-timing budget.
     - medium
     - The conversion rounds to the nearest cycle, and the budget is stated
       term by term. See A1 for the rate term.
     - ``test_backbone_timing.py::test_backbone_slot_timing``, worst 1.93
       cycles over 87 boundaries with 1 cycle of stamp jitter, corrections
       of 0 to 5 us, steps of +200 and -200 ppm and PERMANENCE in the
       backbone's nanoseconds
   * - B5
     - A correction above PERMANENCE could give a far due on a wrapping
       counter, and a mark could wait behind received codes.
     - low
     - B3's late rule, and the mark handled ahead of received codes, which
       are ignored in backbone mode.
     - tun_sync unit ``late_boundary``; tcode unit ``backbone_marks`` and
       the cover point ``c_mark_with_pending``;
       ``test_backbone_marks.py::test_late_rule`` and
       ``test_correction_range`` at the top level. No top-level case
       handles a mark while received codes wait.
   * - A1
     - The slot-timing table takes the rate error on the correction (0.43
       cycle at 5 us), but the router converts PERMANENCE less the
       correction, 5 to 10 us at the reset value (0.43 to 0.85 cycle). The
       stated mark error of -0.94 to +1.94 cycles is then too narrow, and
       the epoch end can reach about -4.8 to +3.5 cycles for one sign of a
       200 ppm step, still inside 8.
     - medium
     - The rate term is stated on PERMANENCE less the correction, with
       PERMANENCE and the correction in the backbone's nanoseconds. The
       truncation term is now a cycle either way, because the early case
       subtracts a truncated correction and so rounds D_TS up. At the reset
       PERMANENCE e(n) lies within -1.352 to +2.352 cycles and every
       boundary within -6.056 to +7.056. Under the test's conditions
       (PERMANENCE 6 us, corrections of 0 to 5 us) the budget gives -1.012
       to +2.012 and -5.036 to +6.036 cycles. The test's ideal boundary
       takes PERMANENCE in the backbone's nanoseconds at the rate of each
       phase.
     - ``test_backbone_timing.py::test_backbone_slot_timing`` checks every
       mark's error against the budget of e(n) and every boundary from the
       second mark after a step against the budget and the 8-cycle target.
       A run of the test alone (it is part of ``make test-top``) gave e(n)
       from -0.702 to +1.318 cycles and a worst deviation of 1.93 cycles
       over 87 boundaries.
   * - A2
     - The published epoch start is stated as planned dispatch plus
       PERMANENCE plus the fixed path delay, which leaves out the MAC
       receive latency and the last link's delay between the correction's
       reference point and the first-beat stamp.
     - medium
     - The correction is taken to end at the first-beat stamp. The receive
       latency from the end of the backbone's correction to the first beat
       (last link, PHY and MAC) must be constant and is accounted for by the
       last bridge in the correction or by writing PERMANENCE less it. A
       latency left out delays every boundary by the same amount, and the
       published epoch start is stated with it.
     - A statement with no test. The latency lies outside the block, and
       the slot-timing test's corrections carry each frame to its first
       beat, so its latency is zero.
   * - A3
     - No bound on PERMANENCE is given for the slot-timing target, which
       fails above about 48 us for a steady 200 ppm offset, while the
       register allows 65.5 us.
     - low
     - With a steady offset the rate errors of successive marks share a
       sign, and a boundary lies at most 4.506 + (P + c_max) x f x 2 x
       10\ :sup:`-4` cycles late when the backbone's clock is fast. The target holds while PERMANENCE
       plus the largest correction is at most 41.1 us at 425 MHz, so
       PERMANENCE up to 36.1 us with corrections of up to 5 us. Above it
       the marks stay relevant, and a boundary can lie up to 10.5 cycles
       from ideal at 65.5 us. The review's 48 us took the truncation as 0
       to -1 cycle, and the stated limit takes it as a cycle either way
       (A1). Being a bound, the limit can be conservative.
     - A statement with no test. The slot-timing test runs at 6 us, and
       random stamps and corrections do not reach the worst case that the
       limit guards against.
   * - A4
     - The text says the engine is unsynchronized until its first mark,
       but after a reset or a backbone entry the first mark of a running
       count is out of sequence, so synchronization comes a cycle of the
       backbone later. RTL, model and forwarding rule agree.
     - low
     - The forwarding rule for marks and the Mode changes table say that
       the engine stays unsynchronized at the first mark of a running count
       and synchronizes at the second, one integration cycle later, with
       the configured D_TS.
     - tcode unit ``backbone_first_mark`` for the first number after
       entry; ``test_backbone_marks.py::test_mark_sequence`` (first marks 0
       and 0x1234, and 2 after re-entry) and
       ``test_backbone_frames.py::test_missing_marks_in_phase`` (an
       out-of-sequence mark, then one in sequence) compare the published
       epoch starts and STATUS with the model, which synchronizes at the
       second mark.
   * - A5
     - The stamp jitter of 0 to 1 cycle is the test's assumption. The MAC
       contract bounds only the delivery rate and allows about 19 cycles
       of first-beat variation.
     - low
     - The MAC must accept a sync frame's first beat 0 to 1 cycle after
       the instant given by the correction and the receive latency, which
       is stated as a requirement beside the delivery rate of its contract.
     - A statement with no test, as it binds the MAC outside the block.
       ``test_backbone_timing.py::test_backbone_slot_timing`` drives first
       beats 0 or 1 cycle after that instant.
   * - A6
     - The unit description says a rising ``cfg_backbone`` acts as a
       falling ``cfg_master``, but entry from slave mode also goes to idle,
       as the interface specification says.
     - low
     - The unit description says that a rising ``cfg_backbone`` makes the
       slot engine unsynchronized and stops its timer until the next epoch
       code, on entry from slave mode as from master mode, as the Mode
       changes table says.
     - slot unit ``backbone_entry_from_slave`` and
       ``backbone_entry_from_master``, the checker's
       ``a_backbone_entry_unsynced`` and the cover point
       ``c_backbone_entry_synced``
   * - K1
     - The plan for the slot engine decided the range of a dividing code in
       the code's own cycle with a product of the bound and C_TS and a
       41-bit compare. From the ``cfg_cts`` port that path holds the clamp,
       the multiply, two carry chains and the state decode, about 3.5 ns
       against 2.353 ns, and the early distance added a 32-bit subtract.
     - high
     - The products and the early distance are registered a cycle ahead, so
       only a compare of flops is left in the code's cycle. The engine takes
       C_TS and K two cycles after the ports, and the specification states
       that a C_TS or K write is taken in the third cycle after it completes.
     - ``make pnr UNIT=syw_slot``, ``make synth``, slot unit benches and
       ``dv/top/sched_division.py``
   * - K2
     - The slot model bench recorded only the rises of ``closing``, so it
       skipped the closing check for an epoch start one or two cycles after
       another. The change makes such starts possible: two rejected
       resynchronizing codes from two ports in one cycle reach the engine a
       cycle apart.
     - low
     - The bench checks ``closing`` and the next row in every cycle before
       each start, with a case of three rejected resynchronizations in
       consecutive cycles.
     - slot unit ``slot_model_bench``
   * - K3
     - The transmitter plan's case of a lane that holds the next packet's
       first character after 200 staged bytes cannot happen, because 200
       bytes do not fill the lane. The lane holds its input only when its
       staging or its end queue is full.
     - low
     - The held-lane cases fill the end queue behind a stalled MAC.
     - tun_tx unit ``tunnel_off_before_first_data``,
       ``test_tunnel.py::test_turn_off_held_lane``
   * - K4
     - The 8-bit count of cut packets still to be counted is safe only
       because the crossbar grants port 26 nothing while the tunnel is off,
       so a lane is cut at most once a turn-off. A unit bench that feeds the
       lanes while the tunnel is off is not bound by that.
     - low
     - None in the RTL. The assertion that the count never wraps names its
       premise.
     - tun_tx checker ``a_late_spills_room``, tun_tx unit
       ``random_turn_offs``
   * - K5
     - A packet counted at one turn-off, whose tail is still being
       discarded when the tunnel is turned on and off again, lost its
       discard at the second stop, so its next data character was counted
       as a second cut packet, or its tail was sent as a new packet.
     - high
     - A stop keeps the discard of a packet that is already being
       discarded.
     - tun_tx unit ``random_turn_offs``,
       ``test_tunnel.py::test_turn_off_random``
   * - K6
     - The turn-off sweep missed end-queue entries past the wrap of the
       lane's four-entry queue, because the offset from the head was
       computed one bit wider than the queue index, so those lost packets
       went uncounted. This was a fault of the released RTL.
     - high
     - The offset is kept to the width of the queue index.
     - tun_tx unit ``random_turn_offs``,
       ``test_tunnel.py::test_turn_off_held_lane``
   * - K7
     - None found. The receiver's plan was worked through the alternating
       VLAN writes of the fault, a write in the cycle the parser takes a
       frame's first unit, a first unit held back by a full item queue or a
       pending turn-off item, TUNNEL_EN falling in and after that cycle, the
       sync EtherType, a reset in mid frame, 300 events of one kind, the
       largest frame (65,535 records and a gap sweep of every context, 17
       bits) and the count left over across back-to-back frames.
     - none
     - None needed.
     - tun_rx unit ``settings_written_in_header`` and
       ``many_events_in_frame``, ``test_tunnel.py`` register and event
       tests, receive checker
   * - K8
     - None found beyond K1. The slot engine's plan was worked through the
       fault's sequence, a rejected correction as the second and as the
       third irrelevant code, a third irrelevant code in every cycle around
       the landing of a value, a D_TS written before and during a division,
       an out-of-sequence code after a rejected and after an accepted
       resynchronization, a code in the cycle of the result, master and
       backbone entry during a division, and the exactness of the three
       range rules against the divider's formula.
     - none
     - None needed.
     - slot unit benches, ``dv/top/sched_division.py``
