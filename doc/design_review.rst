Design review findings
======================

The plan of the router was reviewed before design work by working concrete
cases through it: operations that meet on the same state, full queues, errors
and resets in mid-operation, and the recomputed budgets. A second reading of
the plan against the requirements added the cases marked R. Each row gives
the failing case, its severity, the fix now in the specification, and the
test or run that covers it. A row whose cover is "not yet built" names a part
of the design that is still missing, and the case stands in the test plan.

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
     - pending
   * - 2
     - Local node packets queued in a port 25 FIFO start in one slot and leave
       in later slots, including slots of other protocols.
     - high
     - Port 25 has no FIFO. The scheduler offers a stream's head without
       taking it and may withdraw it until the grant.
     - pending
   * - 3
     - A group-adaptive request posted only on free members is always
       registered after unicast requests that stream to the same outputs, so
       it starves and times out.
     - high
     - The request is posted on every running member, one simultaneous grant
       is kept and the others re-arbitrate.
     - pending
   * - 4
     - A reader frees the committed tail cell of its queue while an
       uncommitted frame links a new packet behind it, and the cell is reused
       by another queue.
     - high
     - A reader frees a cell only when it moves to the cell's committed
       successor.
     - pending
   * - 5
     - The last bytes of a packet stay in a tunnel lane's gather register when
       the source goes quiet.
     - high
     - The lane writes its partial word with a byte mask at every packet end
       and before the builder reads.
     - pending
   * - 6
     - A queue-limit drop frees cells at once, and a rollback of the same
       frame restores a context that points at freed cells.
     - high
     - A drop is marked in the working context, and its cells are freed after
       the commit.
     - pending
   * - 7
     - A tunnel packet whose destinations are all down blocks queue 26 for
       ever, because input 26 has no head-of-line timeout.
     - high
     - Every tunnel queue reader has the head-of-line timeout, and a group
       with no running member is spilled at once.
     - pending
   * - 8
     - Turning the tunnel off and on joins the head and tail of a packet whose
       middle was ignored, because the first frame after enabling sets the
       expected sequence number.
     - high
     - Turning the tunnel off ends every open packet with EEP and discards
       staged transmit data.
     - pending
   * - 9
     - A fail-open port cuts its own scheduled packet when synchronization is
       lost, while unscheduled packets behind it pass.
     - medium
     - Loss of synchronization closes the window on fail-closed ports only.
     - pending
   * - 10
     - Two table copies give the tunnel 0.19 lookups a cycle, and a frame of
       short records overflows the 64-beat receive FIFO.
     - high
     - Four table copies, a MAC contract of 10 Gbit/s in bursts of 8 beats,
       and a receive pipeline of one record every two cycles.
     - pending
   * - 11
     - The receive throughput stream offers 110% of the links' capacity when
       counted in link characters.
     - medium
     - The specification states the overload and the time until the buffer
       fills.
     - pending
   * - 12
     - With five or fewer active sources the staged data can never fill a
       frame, so frames start only on the flush timeout.
     - medium
     - A frame also starts when a source has more than 128 bytes staged, and
       the timeout has a stated range.
     - pending
   * - 13
     - Minor: out-of-range computed D_TS, end queue full with empty packets,
       receive FIFO above the flop limit, ordering of queue 26.
     - low
     - Range check, end-queue backpressure, FIFO behind the RAM wrapper,
       ordering stated.
     - pending
   * - R1
     - 24 long packets arriving interleaved through the tunnel exhaust the
       64 KiB buffer, because each packet stays private until its last
       segment.
     - high
     - Cut-through: a queue may start a packet once its first segment is
       committed, and a packet that cannot complete ends with EEP.
     - pending
   * - R2
     - One lost time-code during resynchronization measures dt over three
       epochs, and the slave synchronizes to triple-length slots.
     - high
     - An out-of-sequence code restarts the measurement of dt while the
       engine is unsynchronized.
     - pending
   * - R3
     - An end marker that arrives after its data was sent leaves no staged
       byte, so no frame starts and the far end never closes the packet.
     - high
     - A queued end counts as staged data and is sent as a zero-length last
       segment.
     - pending
   * - R4
     - A slave with 1,024-cycle slots rejects every correction when its
       master runs 200 ppm fast and never resynchronizes.
     - high
     - Computed D_TS is checked against limits about 1% outside the
       configured range.
     - pending
   * - R5
     - A reset with the links running makes a payload byte a path address and
       joins a half-sent output packet to the next one.
     - high
     - After reset, running inputs discard up to an end marker, and running
       outputs, local streams and the MAC stream first close any open packet
       or frame.
     - pending
   * - R6
     - A dropped chain is forgotten when its source starts a new packet in
       the same frame, and its cells leak.
     - high
     - Dropped chains are linked to a discard queue whose reader frees them.
     - pending
