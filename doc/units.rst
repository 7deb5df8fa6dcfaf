Shaoyang-SpW units and their interfaces
=======================================

The block is built from the units below, all instantiated in ``syw_top``.
Their port lists are in ``rtl/``, and the widths, fields and encodings they
share are the ``SYW_`` macros of ``rtl/include/syw_defs.vh``. This manual
gives the rules of every internal interface. What is seen at the block's own
ports is in the interface specification.

.. list-table::
   :header-rows: 1

   * - Unit
     - Parameters
     - Instances
     - Function
   * - ``syw_port_in``
     - ``N_LINKS``, ``PORT``, ``HAS_FIFO``, ``FIFO_DEPTH_LOG2`` (3)
     - one per link (``HAS_FIFO`` = 1), one for the local node
       (``HAS_FIFO`` = 0)
     - input FIFO of 8 characters (none on the local node port), leading
       character, route request, header deletion, EEP on link error,
       head-of-line timeout, spill
   * - ``syw_guard``
     - ``N_LINKS``, ``PORT``
     - one per link
     - slot check, leaky bucket, start window, maximum length, slot overrun
   * - ``syw_route``
     - ``N_LINKS``
     - 1
     - routing table in up to four coded RAM copies, lookup arbitration,
       allowed masks, group-adaptive member filter, sweep, scrubber, error
       injection
   * - ``syw_xbar``
     - ``N_LINKS``
     - 1
     - per-output round-robin, data path, distribution reservation, output
       stages, link-down drain, tunnel lanes
   * - ``syw_tcode``
     - ``N_LINKS``
     - 1
     - time counter, forwarding rule for codes and marks, master
       generation, enables
   * - ``syw_tun_sync``
     - ``TIME_W`` (``SYW_SYNC_TIME_W``, 20)
     - 1
     - sync frame stamp, capture and validity, conversion to a due cycle,
       late check, the waiting mark
   * - ``syw_slot``
     - ``N_LINKS``
     - 1
     - slot timer, corrections, relevancy window, watchdogs, divider,
       schedule banks with their SECDED code, sweep and scrubber
   * - ``syw_lnode``
     - ``N_LINKS``
     - 1
     - transport scheduler into port 25, protocol map from output 25
   * - ``syw_tun_tx``
     - ``N_LINKS``
     - 1
     - staging, records, frames built whole in a frame buffer, sequence
       and session numbers, flush
   * - ``syw_tun_rx``
     - ``N_LINKS``
     - 1
     - filter, parser, sequence and session check, reassembly buffer,
       queues, read engine and lanes
   * - ``syw_csr``
     - ``N_LINKS``
     - 1
     - APB slave, registers, table windows, counters, interrupts, scrub
       pacer, error log and injection
   * - ``syw_fifo``, ``syw_rr_arb``, ``syw_ram_1rw``, ``syw_ram_1r1w``
     - ``WIDTH`` and ``DEPTH_LOG2``, ``N``, ``WORDS``, ``WIDTH`` and
       ``ADDR_W`` (and ``FLOP_LIMIT`` on ``syw_ram_1r1w``)
     - shared
     - flop FIFO, round-robin arbiter, RAM wrappers

Port and index conventions
--------------------------

Port *p* is bit *p*-1 of a mask and slice *p*-1 of a packed vector of
per-port fields. Route lookup sources are ports 1 to 25 and the tunnel
receiver as source 26. Crossbar regular inputs are ports 1 to 25 and the
tunnel's queue as input 26. Crossbar outputs 1 to 25 have a character
stream each, and output 26 is the set of per-input lanes into the tunnel
transmitter. Every event output is a set of one-cycle pulses, at most one per
bit and cycle, counted by ``syw_csr``.

Route lookup
------------

A source raises ``lookup_valid`` with ``lookup_addr`` (32 to 255) and holds
both until ``lookup_ready`` is high in the same cycle. The response is valid
in the second cycle after that cycle (``resp_valid`` pulse). ``resp_status``
is OK, UNMAPPED, DENIED, NO_MEMBER or TABLE. With OK, ``resp_mask`` is the
destination set (unicast: one bit; group-adaptive: the running members;
distribution: the whole entry mask), ``resp_multi`` is the distribution bit
and ``resp_delete`` the header-deletion bit. With TABLE the entry was read
with an uncorrectable error and ``resp_mask`` is zero.

Copy 0 serves sources 1 to 8, copy 1 sources 9 to 16, copy 2 sources 17 to
24 and copy 3 the local node and the tunnel. A copy with no link source is
left out, so ``N_LINKS`` = 4 has copies 0 and 3 only. Each copy accepts at
most one lookup a cycle, round-robin among its waiting sources.

Every copy is a one-port RAM of 224 SECDED code words, one per logical
address. The data of a word is the window's entry (mask, deletion bit,
distribution bit, valid bit, ``N_LINKS`` + 5 bits), encoded by
``syw_ecc_enc`` at the write port. The word read for a lookup is decoded by
``syw_ecc_dec`` in the cycle after the read, in front of the status logic,
so the response timing is that of an unprotected table. A corrected word is
used as corrected. An uncorrectable word gives TABLE with a zero mask, which
is checked before every other status.

The table window is a request held until a one-cycle ``tbl_ack``.
``tbl_addr`` carries the logical address (32 to 255), as ``lookup_addr``
does. A write goes to every copy in its ack cycle and takes that cycle from
their lookups. A read uses copy 3 and takes the cycle of its request from
the lookups of copy 3. ``tbl_rdata`` is the decoded entry, valid in the ack
cycle, and ``tbl_err`` is high with the ack when the word is uncorrectable
(``tbl_rdata`` is then zero). Entry data is the mask in bits
``N_LINKS+1:0``, then the deletion bit, the distribution bit and the valid
bit.

A source that abandons a lookup keeps it presented until ``lookup_ready`` and
ignores the response.

Initialization sweep
~~~~~~~~~~~~~~~~~~~~

After reset every copy writes the all-zero code word into one entry a cycle,
entries 0 to 223 in cycles 0 to 223 after reset, and ``tbl_ready`` is high
from cycle 224 until the next reset. Lookups are taken during the sweep
with the usual ``lookup_ready`` and response timing and answered UNMAPPED
with a zero mask, without a RAM read, so no unknown RAM data reaches the
inputs' request registers. Window requests are not acknowledged before
``tbl_ready``.

Scrubber
~~~~~~~~

A ``scrub_step`` pulse, allowed only while ``scrub_busy`` is low and
``tbl_ready`` is high, starts one step. ``scrub_busy`` is high from the next
cycle until the step has finished. The step reads the word at the scrub
position in the first cycle in which its copy takes no lookup and the window
makes no access, and the word is decoded in the next cycle. A corrected word
is re-encoded and written back in a later such cycle of the same copy. The
write-back is dropped when a window write to the same entry is made after
the read, and an uncorrectable word is not written. The position then moves
on: entries 0 to 223 of copy 0, then copies 1, 2 and 3 where they exist, then
copy 0 again. ``scrub_wrap`` pulses in the cycle ``scrub_busy`` falls after
the step that read entry 223 of copy 3.

A lookup takes its copy before the scrubber, so a copy kept busy by lookups
holds its step back.

Error injection
~~~~~~~~~~~~~~~

While ``inj_arm`` is high, the next window write stores its code word in copy
``inj_copy`` with bit ``inj_bit_a`` inverted, and also bit ``inj_bit_b`` if
``inj_double`` is high. A bit number at or above the code word width inverts
nothing, and the same bit named twice cancels. The other copies get the
correct word. ``inj_taken`` pulses in the ack cycle of that write, also when
copy ``inj_copy`` does not exist.

Error reports
~~~~~~~~~~~~~

Every decode that finds an error is reported on the ports of its copy *c*
one cycle after the decode, that is two cycles after the RAM read. At most
one read of a copy is made a cycle, so a copy reports at most one error a
cycle. Missing copies report nothing.

.. list-table::
   :header-rows: 1

   * - Port
     - Width
     - Meaning
   * - ``ecc_corrected``
     - 4
     - bit *c*: one inverted bit found and corrected
   * - ``ecc_uncorrectable``
     - 4
     - bit *c*: an uncorrectable word found
   * - ``ecc_index``
     - 4 x 8
     - bits 8\ *c* + 7 to 8\ *c*: logical address (32 to 255) of the word
   * - ``ecc_found``
     - 4 x 2
     - bits 2\ *c* + 1 to 2\ *c*: ``SYW_ECC_FOUND_USE`` (lookup),
       ``_WINDOW`` (window read, copy 3 only) or ``_SCRUB``

The window read of an uncorrectable word raises ``tbl_err`` in its ack
cycle and reports the error in the cycle after.

Crossbar request and grant
--------------------------

An input presents ``req_valid`` with ``req_mask`` and ``req_multi``
(distribution). There is no handshake on the request: it may change or drop
in any cycle. The crossbar decides in two stages. In cycle *t* each free
output offers itself to one requester (``offer_reg``). In *t* + 1 each input
keeps one offer whose request is still valid, and ``grant`` pulses in
*t* + 2. The request of the keep cycle decides the grant, so an input whose
``req_valid`` drops in that cycle is not granted. A lane request for port 26
alone and a distribution grant are decided in one cycle, from the requests of
that cycle, and pulse ``grant`` in the next. An input that sees its grant owns its
outputs from that cycle and must send its packet, even if it dropped its
request meanwhile. The crossbar ignores an input's request from its grant
until the cycle after the end marker of the granted packet has been
transferred, and ignores port 26 in the request of input 26. An input keeps
the valid/ready rule on its character stream even before its grant. A tunnel
direct lane works the same way with ``dir_req_valid`` and ``dir_grant`` and
names only its own output.

A distribution grant sets ``turn_reg`` on every output it takes. While the
flag is set, the reservation neither holds that output nor counts it as
ready, so the output is open for offers in its first free cycle. The flag
clears after that cycle.

After the grant, characters move on the input's ``valid``/``ready`` stream.
The end marker is the last character of the packet and releases the outputs
once it has been transferred. Port 26 in a request from inputs 1 to 25 is
granted at once while ``tunnel_running`` is high, because each of these
inputs has its own lane. The crossbar stages each lane in two registers and
never drains a lane. While the tunnel is off, the tunnel transmitter keeps
lane ready high and discards what arrives.

Guard hooks
-----------

.. list-table::
   :header-rows: 1

   * - Signal
     - From
     - Meaning
   * - ``lead_valid``
     - port_in
     - a leading character is accepted from the codec in this cycle
   * - ``lead_verdict``
     - guard
     - verdict for that character, computed in the same cycle from
       registered state, stored with it in the FIFO
   * - ``start_window``
     - guard
     - registered start windows of the next cycle, one per window select,
       formed from the schedule lookahead and the mode bits; a grant decided
       while the head packet's window is open takes effect in a cycle that
       the guard rules allow; the port presents its request only while it is
       open
   * - ``pkt_grant``
     - port_in
     - the port's packet is granted (grant pulse)
   * - ``pkt_char``
     - port_in
     - a data character of the granted packet is transferred
   * - ``pkt_end``
     - port_in
     - the end marker of the granted packet is transferred
   * - ``cut``
     - guard
     - stop the granted packet: an end marker next in the FIFO passes as it
       is, otherwise an EEP is sent and the rest is discarded up to the
       node's end marker; for the length rule it is high in the cycle after
       the ``pkt_char`` that reaches the limit, and a character already
       presented and stalled is never replaced
   * - ``pkt_cut``
     - port_in
     - the EEP of a cut is transferred (with ``pkt_end``)

A packet whose verdict is not PASS is discarded whole at the FIFO head. A
packet ready to request while its window is closed is spilled as a missed
window on link ports. The local node port has no guard: its windows all come
from the local node's ``start_ok``, and a closed window only holds the
request back.

Per-protocol hooks
------------------

The guard of a link port follows the characters its port accepts and looks
identifiers up in ``syw_classifier``. Its results wait in a queue of four,
the most packets that an 8-entry FIFO holds, because every packet has at
least a leading character and an end marker.

.. list-table::
   :header-rows: 1

   * - Signal
     - From
     - Meaning
   * - ``char_valid``, ``char_data``
     - port_in
     - a character is accepted from the codec into the FIFO in this cycle
       (``lead_valid`` marks a leading one)
   * - ``char_close``
     - port_in
     - an EEP is inserted for a link error or stop in this cycle, ahead of
       any character accepted in the same cycle
   * - ``lead_pp``
     - guard
     - mode stamp for the leading character of this cycle, stored with it in
       the FIFO: the packet is a per-protocol packet
   * - ``input_hold``
     - guard
     - flop output; the port keeps ``s_ready`` low while it is high
   * - ``res_valid``, ``res_verdict``, ``res_win``
     - guard
     - head of the result queue: the verdict of the oldest per-protocol
       packet without a used result, and its window select
   * - ``res_pop``
     - port_in
     - the head packet took the result in this cycle
   * - ``start_window``
     - guard
     - registered start windows of the next cycle, one bit per window select
   * - ``pkt_win``
     - port_in
     - window select of the granted packet, with ``pkt_grant``
   * - ``lk_req``, ``lk_pid``
     - guard
     - flop outputs: an identifier waits for its lookup; held until
       ``lk_ack``
   * - ``lk_ack``, ``lk_result``
     - classifier
     - flop outputs: one-cycle acknowledge with ``{valid, class}`` of the
       map entry

A window select (``SYW_WIN_*``) is 0 to 3 for a passed packet of that class,
``SYW_WIN_PORT`` for a packet in the released mode and ``SYW_WIN_NONE`` for
an unclassified packet that passed. Bit *s* of ``start_window`` is the window
of select *s*. The port uses the select of its head packet, and the guard's
overrun rule the select of the flowing packet. A port whose head leading
character carries the per-protocol stamp waits in its idle state until
``res_valid`` is high, takes the result with ``res_pop`` in the same cycle,
drops a discarded packet whole without an event of its own, and otherwise
handles the packet as in the released mode, with the result's window select.
The local node port has no guard, and every bit of its ``start_window`` is
the local node's ``start_ok``.

The classifier drops a link from its arbitration in the cycle of the link's
acknowledge, because ``lk_req`` falls only in the cycle after it. A link's
request is taken within six cycles, and its acknowledge follows one cycle
later.

.. list-table::
   :header-rows: 1

   * - ``syw_classifier`` port
     - Meaning
   * - ``map_write``, ``map_addr``, ``map_wdata``
     - guard protocol map window write, one-cycle pulse in the access cycle,
       ``{valid, class}``
   * - ``map_rdata``
     - map entry ``map_addr`` in the same cycle
   * - ``lk_req``, ``lk_pid``, ``lk_ack``, ``lk_result``
     - one bit, identifier and result per link, link *l* in slice *l* - 1

Schedule class masks
--------------------

``row_cur_class`` and ``row_next_class`` carry the class masks of links 1 to
``N_LINKS``, four bits per link with link *l* in bits 4\ *l* - 1 to 4\ *l* - 4,
published like ``row_cur`` and ``row_next`` from flops. The window's
``sch_class_sel`` names class mask words (bit *g* for word *g*) beside the
fields of ``sch_wmask``, with their data in ``sch_class_wdata`` and
``sch_class_rdata`` in the layout of the class mask outputs. The csr names
exactly one word or field per access, and ``sch_err`` covers every word
named. ``ecc_field`` is ``SYW_SCH_FIELD_W`` bits per bank and names the word
as in ECC_LOG.WORD.

Local node offer
----------------

``syw_lnode`` offers the leading character of one stream on ``m_offer_*``.
Port 25 takes it only after its grant, or when it spills the packet. Until
then the local node may withdraw the offer by dropping ``m_offer_valid`` for
at least one cycle, and port 25 abandons its lookup or request. Once the
leading character is taken, the rest of the packet follows on the same
stream, ending with the EOP or EEP character. ``start_ok`` tells whether the
offered stream may be granted in this cycle, so that the grant takes effect
in the next. It is registered and formed from the schedule inputs of the
cycle before, with the closing-flag lookahead and ``synced_ahead``. The local node withdraws an offer only after a cycle with ``start_ok``
low, and never once port 25 has been granted (``offer_grant`` carries port
25's grant pulse). Should the offer still disappear in the cycle of the grant,
port 25 sends a lone EEP to the granted outputs, which the receiver drops as
an empty packet.

Schedule outputs
----------------

``row_cur`` and ``row_next`` carry the allowed mask of ports 1 to 25 in bits
``N_LINKS:0``, the protocol number above it and the protocol valid bit on
top, so their top three bits are ``{valid, stream}`` as in the protocol map.
``closing``, ``synced``, ``synced_ahead``, ``slot_start`` and ``epoch_start``
are as in the interface specification. Every schedule output is a flop
output. ``row_next`` and ``synced_ahead`` show the row and sync state that
will be published two cycles later.

Time-code paths
---------------

``syw_tun_sync`` gives a mark to ``syw_tcode`` with a one-cycle
``mark_valid`` pulse in the mark's due cycle, with ``mark_number`` and
``mark_flags``, from flops. It pulses ``mark_valid`` only while
``cfg_backbone`` is high, and ``syw_tcode`` handles the mark in the same
cycle, ahead of the pending codes, whose pick waits a cycle. ``syw_tcode``
shows the last cycle number on ``sync_last``. Both units and ``syw_slot``
take ``cfg_backbone`` from ``syw_csr``, where ``cfg_master`` is low in
backbone mode. On a rising ``cfg_backbone`` ``syw_slot`` becomes
unsynchronized and stops its timer until the next epoch code, which starts
an epoch with the configured D_TS, as on a falling ``cfg_master``. This
holds on entry from slave mode, where ``cfg_master`` was already low, as on
entry from master mode, where both change in the same cycle.

``syw_tcode`` pulses ``slot_tc_seq`` for an epoch time-code and
``slot_tc_jump`` for an out-of-sequence code. It sends codes to the tunnel
with a ``tun_tx_valid`` pulse, and ``syw_tun_tx`` holds one waiting code, a
newer one replacing it. ``syw_tun_rx`` delivers received codes with a
``tc_valid`` pulse at commit.

Configuration windows
---------------------

``sch_read``, ``sch_write`` and ``pid_write`` are one-cycle pulses.
``sch_read`` and ``pid_write`` come in the access cycle. ``sch_write``, with
its row, data and mask, leaves a register of ``syw_csr`` in the cycle after
the access completes, because the strobe fans out to the whole write mask of
the bank RAM.
``sch_rdata`` shows the decoded shadow row ``sch_row`` named by ``sch_read``
in the following cycle, from the bank that was the shadow bank at the read.
``sch_wmask`` names the fields of an access: a field is taken when any of its
bits is set. A write stores the whole field from ``sch_wdata`` and leaves the
other field as it is. On a read, ``sch_err`` in the following cycle is high
when a field named by ``sch_wmask`` is uncorrectable, and that field of
``sch_rdata`` is then zero. The csr names exactly one field, and a read with
both fields named reports as a row use does. ``pid_rdata`` shows the map entry
``pid_addr`` in the same cycle. ``swap_req`` and ``cfg_dts_write`` are
one-cycle pulses.

Schedule banks
--------------

Both schedule banks share one register file of 64 words, a word holding a
row of each bank with bank 1 in the upper half. A bank's row is 2 + *G*
SECDED code words, from the bottom: the allowed mask (``N_LINKS`` + 1 data
bits), the protocol field (stream and valid, 3 data bits) and the class mask
words 0 to *G* - 1 (24 data bits each, zero above ``N_LINKS``). A word is 316
bits at 24 links, which ``syw_ram_1r1w`` places in five
``fakeregfile_64x64`` macros, and 94 bits at four links, which take two.

Row 0 of both banks, the row after the current slot and the current row are
held in registers as code words. They are decoded where the row enters the
timeline, ahead of the first publication register, so the publication delay
is unchanged and an epoch start in any cycle, forced by a time-code or not,
and a swap find their row at once. A row whose allowed mask or protocol
field is uncorrectable is used as zero, so the slot allows no port, no
protocol and no class. An uncorrectable class mask word zeroes only the class
bits of its six links, and the rest of the row is used as decoded. Row-use
errors are taken from a decode of the two held rows of their own, so the
start pulse only selects a finished result. The row after the
current slot is read again whenever the slot changes, in a cycle without a
window access or a RAM write, and lands within four cycles, long before the
next slot start. Every RAM write to a held row (window write, scrub
write-back or sweep) updates the register as well.

After reset the unit sweeps the table, writing the zero code word to both
banks of one row a cycle, rows 0 to 63 in the 64 cycles that follow reset.
``sch_ready`` rises in the cycle after the last sweep write and stays high
until reset. Row fetches start after the sweep. The unit assumes that the
csr holds window accesses off until ``sch_ready``, and a window read or write
made before it is ignored, with no data, error or event.

An armed error (``inj_arm``) is stored by the window write made with it, in
every word that write names: the code word has bit ``inj_bit_a`` flipped,
and ``inj_bit_b`` as well with ``inj_double``. A bit number outside the code
word flips nothing, and ``inj_taken`` is high in the cycle of that write.

.. list-table::
   :header-rows: 1

   * - Port
     - Direction
     - Width
     - Function
   * - ``sch_err``
     - out
     - 1
     - a word read is uncorrectable, with ``sch_rdata`` and
       ``sch_class_rdata``
   * - ``sch_ready``
     - out
     - 1
     - initialization sweep done
   * - ``active_bank``
     - out
     - 1
     - physical bank now active (0 after reset)
   * - ``scrub_step``
     - in
     - 1
     - start one scrub step, only while ``scrub_busy`` is low and
       ``sch_ready`` high
   * - ``scrub_busy``
     - out
     - 1
     - a scrub step is under way
   * - ``scrub_wrap``
     - out
     - 1
     - the step that read class mask word *G* - 1 of bank 1 row 63 has
       ended
   * - ``inj_arm``, ``inj_double``
     - in
     - 1 each
     - error armed for the next window write, second bit flipped
   * - ``inj_bit_a``, ``inj_bit_b``
     - in
     - ``SYW_ECC_BIT_W`` each
     - code-word bits to flip
   * - ``inj_taken``
     - out
     - 1
     - the armed error was stored
   * - ``ecc_corrected``, ``ecc_uncorrectable``
     - out
     - 2 each
     - bit *b*: an error found in bank *b*
   * - ``ecc_row``
     - out
     - 2 x 6
     - row of the error, per bank
   * - ``ecc_field``
     - out
     - 2 x ``SYW_SCH_FIELD_W``
     - per bank: 0 allowed mask, 1 protocol field, 2 + *g* class mask word
       *g*
   * - ``ecc_found``
     - out
     - 2 x ``SYW_ECC_FOUND_W``
     - per bank: row use, window read or scrubber

A scrub step reads one code word. The words are taken in the order bank 0
rows 0 to 63, in each row the allowed mask, the protocol field and the class
mask words 0 to *G* - 1, then bank 1, 128 (2 + *G*) words in all. The read is made in the first cycle after ``scrub_step`` with no
window read or write, no row fetch and no RAM write, and the word is decoded
in the next cycle. A corrected word is written back, under the RAM's bit mask,
in a later cycle without a window read or write, because the register-file
macro does not define a read of the word written in the same cycle. The write-back is dropped when a
window write to the same word of the same row and bank comes after the scrub
read, because that write carries its own check bits. An uncorrectable word
is reported and left alone. ``scrub_busy`` is high from the cycle after
``scrub_step`` until the cycle after the decode, write-back or drop that ends
the step, and ``scrub_wrap`` pulses in the cycle it falls after the last word.

Each bank reports at most one error event a cycle. A row use at an internal
slot or epoch start decodes every word of the row and reports one event on
the bank the row came from, uncorrectable when any word is, with the first
word of the reported kind (allowed mask, protocol field, then the class mask
words in order). Row-use events
are reported in the cycle of the start. A window read reports in the cycle
of ``sch_rdata`` and a scrub read in its decode cycle. When such an event
meets a row use on the same bank it waits in a queue of two per bank and is
reported in the next cycle without a row use. The queue would overflow only
with RAM reads in three consecutive cycles. Scrub reads are at least three
cycles apart, one per step, and the unit assumes the same of window reads,
which the csr makes one per APB access. The checker asserts that no event is
lost.

Counters are kept in pairs in a two-port RAM, with a narrow pre-counter per
counter in flops. The port counters come first, then the global counters
(rounded up to a whole word), then the CLASS and UNCLASSIFIED counters of
each link, which share a word. That is 102 words at 24 links and 42 at four.
Every cycle one word is read, its two pre-counters are added to it and it is
written back in the next cycle, the words taken in turn. A counter access
takes the pipeline for its own word in its first access cycle. The word
written in the previous cycle is forwarded, because the RAM read of that
cycle returned the old word. An access never takes the pipeline in two
cycles in a row, so every word is drained within twice the number of words
(204 cycles at 24 links), and each pre-counter is as wide as its largest
increment per cycle times that gap needs. A valid bit per word makes words
not yet written since reset count from zero.

Table protection control
------------------------

``syw_csr`` paces the scrubbers of ``syw_route`` and ``syw_slot``, keeps the
error log and the injection register, and counts the errors that the two
units report. Its own logic for this sits in ``syw_csr_ecc``.

.. list-table::
   :header-rows: 1

   * - Ports
     - Direction
     - Use
   * - ``rt_ready``, ``sch_ready``
     - in
     - initialization sweeps done (TABLES_READY when both are high)
   * - ``rt_err``, ``sch_err``
     - in
     - the window read was uncorrectable, with ``rt_ack`` or in the cycle
       after ``sch_read``
   * - ``rt_scrub_step``, ``sch_scrub_step``
     - out
     - start one scrub step, a one-cycle pulse from a flop
   * - ``rt_scrub_busy``, ``sch_scrub_busy``, ``rt_scrub_wrap``,
       ``sch_scrub_wrap``
     - in
     - step in progress, last step of the unit's part of a pass finished
   * - ``rt_inj_arm``, ``sch_inj_arm``, ``inj_double``, ``inj_copy``,
       ``inj_bit_a``, ``inj_bit_b``
     - out
     - ECC_INJECT fields, ARM split by STORE
   * - ``rt_inj_taken``, ``sch_inj_taken``
     - in
     - the armed error was planted
   * - ``rt_ecc_*``, ``sch_ecc_*``
     - in
     - errors found, per routing copy and per schedule bank
   * - ``active_bank``
     - in
     - STATUS ACTIVE_BANK

The routing window request and the schedule window read are held back while
either sweep is still running, and the access waits with ``pready`` low. The
protocol map window and the registers do not wait. A routing read
acknowledged with ``rt_err``, or a schedule read with ``sch_err`` high in the
following cycle, completes with ``pslverr`` and reads zero whatever data the
unit returned.

The pacer works on the routing table until ``rt_scrub_wrap``, then on the
schedule until ``sch_scrub_wrap``, which adds one to SCRUB_PASS. A step goes
only to the unit of the current phase, only while that unit is neither busy
nor sweeping, and never in two cycles in a row. Because the step comes from a
flop, the pacer decides a cycle ahead. A step that is not held up starts
exactly INTERVAL cycles after the previous one. A step held up by a busy unit
starts in the cycle after the first cycle with ``scrub_busy`` low, and the
first step of a phase no earlier than the second cycle after the wrap that
ended the other phase. The cycles since the last step are counted up to
65,535 and kept there, so the first step after reset, or after INTERVAL was
0 for that long, starts at once. A new INTERVAL is compared with the cycles
already counted, so a step that is due by the new value starts in the second
cycle after the write completes.

The reports of one cycle reach the log in priority order (routing copies 0 to
3, then banks 0 and 1), each one applied after the last. An empty log takes
the first report, and a logged corrected error is replaced by the first
uncorrectable report. An uncorrectable error found in the same cycle as a
corrected one of higher priority is therefore the one logged. A report in the
cycle in which a clear of ECC_LOG completes is logged after the clear.

ARM of ECC_INJECT clears in the cycle after the ``inj_taken`` pulse of the
store that STORE selects. A pulse from the other store leaves it set.

Counter 35 adds the table-error events of all inputs 1 to 25 in a cycle,
like counters 0 to 6. Counters 36 to 48 count one event a cycle each, and
the SPILL counters of the inputs and of port 26 include the table-error
spills. Interrupt bit 16 is set by a corrected report of any copy or bank,
bit 17 by an uncorrectable one, and bit 0 by the table-error spills as well.

Table errors at the inputs
--------------------------

``syw_port_in`` treats a lookup answered with ``SYW_LK_TABLE`` like an
unmapped one. The packet is spilled, and ``SYW_EV_IN_SPILL_TABLE`` is pulsed
in place of ``SYW_EV_IN_SPILL_UNMAPPED``.

The tunnel receiver's parser queues a table-error bit with each route,
beside the spill bit, at the same time as before. The writer spills such a
packet like any other spilled first segment and pends
``SYW_EV_RX_SPILL_TABLE`` instead of ``SYW_EV_RX_SPILL``. The event is held
with the frame's other events, paid out after the frame is committed and
dropped if the frame is rolled back.

RAM wrappers
------------

``syw_ram_1rw`` and ``syw_ram_1r1w`` give read data in the cycle after the
read only. A user that needs the data later keeps its own copy, because the
platform macros do not hold their output.

Sync frames
-----------

``syw_tun_sync`` observes the MAC receive stream at the block's ports
(``mac_rx_*``, with ``s_mac_axis_tready`` as an input), beside the input FIFO
of ``syw_tun_rx``, and never holds it back. A free-running cycle counter of
``TIME_W`` bits gives the stamp of every first beat, and every cycle count of
the unit is taken modulo 2\ :sup:`TIME_W`. The longest span that must compare
correctly is the largest due offset (at most 2\ :sup:`18` cycles, as
``CLOCK_RATE`` is below 4) plus the longest valid frame (4,096 cycles), so 20
bits suffice.

The header and payload fields are captured beat by beat into the current
frame's registers. At the frame's last beat the fields, the stamp and the
verdict inputs move whole into the first stage of the conversion pipeline,
so the next frame, which can start in the following cycle, overwrites only
the capture registers. The pipeline accepts one frame a cycle and holds no
other state, so frames are converted in arrival order, each from its own
fields. The subtraction of the correction from ``PERMANENCE``, the 32 x 26
bit multiplication in partial products, the rounding and the addition of the
stamp are spread over the stages so that the due is known, with its verdict,
exactly ``SYW_SYNC_DUE_DELAY`` (8) cycles after the last beat. There is no
divider.

The waiting mark is one register set (valid, due, number, flags). It is
compared with the cycle counter every cycle, and ``mark_valid`` is set from
a comparison made a cycle ahead so that it leaves a flop in the due cycle.
``evt`` carries one pulse per frame and event (``SYW_EV_SYNC_*``), in the
cycle the due is known, and the mode drop in the cycle the waiting mark is
dropped.

``syw_tun_rx`` takes ``cfg_sync_ethertype``. Its filter discards a sync
frame as it ignores a foreign frame, but without the ignored-frame event.
The parser copies ``cfg_vlan_en``, ``cfg_vlan_vid``, ``cfg_ethertype`` and
``cfg_sync_ethertype`` in every cycle in which it waits for a frame's first
unit, so the copies hold the values of the cycle that takes it, and judges
the rest of the header by them. ``cfg_tunnel_en`` and ``cfg_mac_local`` are
judged only in that cycle.

Tunnel receive buffer
---------------------

``syw_tun_rx`` stores cells of 64 bytes as two 256-bit words of a one-port
RAM (word ``{cell, half}``) and their descriptors in a RAM with separate read
and write ports. Free cells form a list of 1,024 cell numbers, held four to a
40-bit word in a register file of 256 words. The list is read at one position
and written at another, both counted modulo 2,048. Position *p* is lane
*p* mod 4 of word (*p* mod 1,024) / 4, and a release writes its lane alone
through the write mask. A read of the word that a release writes in the same
cycle waits a cycle, because the register file macros do not define the data
read from a word while it is written. Until the write position
first wraps, a position below 1,024 names its own cell and is not read, so
the list needs no fill after reset. A rollback returns the read position to
its value at the last commit, which returns every cell the frame took. The
cells of a rolled-back frame are still stored there, because the free cells
and the frame's cells together never exceed 1,024. The free cell count that
the writer checks is held in a register. It is raised by each release and
lowered by each take, and a rollback loads it with the distance from the
frame's read position to the write position. It therefore equals the listed
and prefetched cells in every cycle, which ``make -C formal cells`` proves.

Every queue has a lane (``syw_tun_rx_lane``) that holds the bytes ready for
its output, and a single read engine (``syw_tun_rx_engine``) serves all 26
lanes in turn. The engine keeps the read position of every queue (its
context) in a register file of 32 words, one word per queue, and visits one
queue at a time. A visit reads the context, decides from it and from the
lane what to do, reads the descriptor RAM and the cell RAM, and writes the
context back. It moves one chunk of up to 8 bytes, and a chunk never
crosses an 8-byte boundary of the cell, so it is one 64-bit part of a cell
word after a deleted address byte has been dropped. A visit of queue 25 or
26 can move two adjacent chunks of one cell word.

.. list-table:: Read context, one register file word per queue
   :header-rows: 1

   * - Field
     - Bits
     - Content
   * - ``cell``, ``count``, ``pos``
     - 10, 7, 7
     - current cell, its byte count and the next byte to move
   * - ``end``, ``eep``
     - 1, 1
     - the current cell ends the packet, with EEP
   * - ``next``, ``next_pkt``, ``src``
     - 10, 10, 5
     - successor cell, first cell of the next packet (from the head
       descriptor) and the packet's source
   * - ``succ_valid``, ``succ_count``, ``succ_end``, ``succ_eep``, ``succ_next``
     - 1, 7, 1, 1, 10
     - descriptor of the successor, once its checked read was accepted

The context is 71 bits wide and is placed as two ``fakeregfile_32x46``
macros at ASAP7. Besides the register file the engine keeps in flops, per
queue, the head cell (the cell the lane's next packet starts in), a busy bit
and a waiting bit. The head cells are loaded from the queue reserves when
the state unit finishes its initialization. A word is read only for a
queue whose lane has left idle, and the head visit that took the lane out of
idle wrote that word.

Visits
~~~~~~

A visit takes seven stages. All stages up to the RAM stage hold while a
visit waits for the cell RAM, and the register file is then read again for
the visit in *t* + 2, because the macros do not hold their output.

.. list-table:: Visit pipeline
   :header-rows: 1

   * - Cycle
     - Action
   * - *t*
     - One eligible queue is picked and marked busy. Queues 25 and 26 are
       picked first, and the others round-robin.
   * - *t* + 1
     - The register file is read.
   * - *t* + 2
     - The context is registered.
   * - *t* + 3
     - The action and the bytes to move are decided from the context and
       the lane's state, room and ring position. A checked successor read
       is checked here against the committed reassembly context of the
       packet's source.
   * - *t* + 4
     - The descriptor RAM and the cell RAM are read. The writer keeps the
       cell RAM in every cycle it writes, and a visit that needs the cell
       RAM in such a cycle waits to the next cycle without a write. The
       ring write enables and the rotation of a data visit are formed.
   * - *t* + 5
     - The descriptor and the word arrive. The new context is formed, and
       the bytes are selected from the word and rotated to the lane's ring
       position. A head visit's first bytes are sized here from the
       descriptor.
   * - *t* + 6
     - The context is written, the lane takes its command (head, chunk,
       end) and the cell left behind is released to the free list.

The queue is free again in *t* + 6, so its next visit reads the context
written in that cycle. A queue whose lane takes a head or an end in *t* + 6
waits one more cycle, because the lane shows the change only in *t* + 7.
The lane counts a chunk arriving in *t* + 6 in its room at once.

.. list-table:: Eligibility and action
   :header-rows: 1

   * - Lane
     - Eligible when
     - Visit
   * - idle, or sending a packet whose end is in the ring, with no next
       packet loaded
     - the head cell differs from the committed reserve of the queue
     - Head: an unchecked descriptor read of the head cell and a read of
       its first word. The first chunk starts after a deleted address byte.
       The lane takes the head (and for queue 26 the route) with the first
       bytes, and with the end if the packet ends among them.
   * - request, last request cycle or sending, packet end not yet taken
     - the ring has room for 8 bytes and the queue is not waiting
     - Data: a cell whose bytes have all been moved is left for its
       successor once the successor's descriptor is in, and the first chunk
       of the successor moves in the same visit. A chunk is moved while the
       cell has bytes left, two chunks for queues 25 and 26 where the pair
       rule below allows. The successor's descriptor is read, checked,
       while it is not in and the cell does not end the packet. The end
       goes to the lane with the last byte of the packet, or alone for a
       cell without bytes left.
   * - discard (spilled)
     - the queue is not waiting
     - Walk: as a data visit without bytes and without the end marker.
       The walk ignores the byte position.

A data visit of queue 25 or 26 moves the chunk and the next 8-byte part of
the same cell word, up to the end of the cell, when the chunk starts at an
8-byte boundary in the first three parts of the word, more than 8 bytes of
the cell are left and the lane's room in *t* + 3 holds them all. Otherwise
it moves the chunk alone. A head visit of queue 25 or 26 whose lane has
room for 16 bytes in *t* + 3 moves the first 16 bytes of the cell, or 15
after a deleted address byte, and fewer if the cell is shorter. A data
visit that starts after a deleted address byte follows a head visit that
moved nothing, and it moves its 7 bytes alone.

A checked read is refused while its cell is still the reserve of an open
packet of the packet's source. A visit that is refused and has nothing
else to do sets the queue's waiting bit, and the next commit of the state
unit clears every waiting bit. A refusal seen in the cycle of a commit sets
no waiting bit, because the commit may have accepted the cell. A cell is
released only when the visit leaves it for its committed successor or
after the packet's end, and the head cell then becomes the packet's
``next_pkt``. An empty queue keeps its last cell as its reserve.

Lanes
~~~~~

A lane holds a ring of 16 bytes (queues 1 to 24) or 32 bytes (queues 25
and 26, which run at one byte a cycle). A fill brings up to 8 bytes, or 16
for queues 25 and 26, written at the ring position after the bytes held.
The engine rotates the fill to that position on a 16-byte bus, and ring
byte *b* takes byte *b* mod 16 of the bus. Once the packet being sent has its end in
the ring, the next packet's head and chunks are loaded behind it, and the
lane requests the next packet in the cycle after the end marker is taken.

.. list-table:: Lane states
   :header-rows: 1

   * - State
     - Behavior
   * - Idle
     - No packet is loaded.
   * - Request
     - The request is presented and the head-of-line timer runs.
   * - Last
     - The timer has run out. A grant of the previous cycle's request still
       wins, otherwise the timeout is counted and the ring emptied. The lane
       goes to discard, or to idle if the packet's end was already read.
   * - Send
     - The ring bytes are shown, then the end marker once the ring holds no
       byte of the packet and its end is in.
   * - Discard
     - Nothing is shown while the engine walks and releases the packet's
       cells. The end from the engine returns the lane to idle.

The head-of-line timer of every lane counts in one shared step count of the
unit. A lane entering request keeps the step count at which its timeout
falls, computed once for all lanes from ``HOL``, and compares it with the
shared count at every step.

Sizing
~~~~~~

One visit can start every cycle. A link drains a byte every 10.6 cycles at
400 Mbit/s, so a link needs a data visit every 85 cycles: 24 links take
0.28 visits a cycle. Queues 25 and 26 at one byte a cycle take 0.0625 to
0.125 each, depending on how many of their visits move two chunks. A
packet adds one head visit, and the end travels with the last chunk, so
64-byte packets add 0.035 a cycle for the links and 0.03 for queues 25 and
26. Crossings to a successor move data and add nothing. The total of at
most 0.6 visits a cycle leaves room for cells shorter than 8 bytes and for
held visits.

Because a queue has one visit in flight, the rate of queues 25 and 26 is
set by the period of one queue's visits. A visit's lane command comes 6
cycles after its pick, and the queue can be picked again in that cycle, or
one cycle later after a head or an end. Every cycle in which the stages
before the RAM are held adds one cycle. They are held for a cycle after each
cell RAM write that meets a read, at most twice in a row, because the
writer never writes in three cycles in a row. The writer writes at most
*n*/2 + 1 times in any *n* cycles, and queues 25 and 26 wait at most one
pick for each other, so a period of *p* cycles satisfies
*p* <= 8 + *p*/2, that is *p* <= 16, or 18 after a head or an end. Over
longer times the MAC contract allows at most one write per beat, 0.37 of
the cycles, so the mean period is at most 7 / (1 - 0.37) = 11.1 cycles even
if every write meets a read.

A visit of queue 25 or 26 with room for 16 bytes moves 16 bytes of a cell,
so a 64-byte packet takes four visits and two one-cycle waits for its head
and end. At the mean period of 11.1 cycles that is 46 cycles against the
65 cycles in which the output takes the packet and its end, 1.4 bytes a
cycle. Even at the writer's own bound of *n*/2 writes, where the mean
period rises to 14 cycles, it is 58 cycles. With one chunk a visit, eight
visits at 11.1 cycles would take 91 cycles. A visit moves two chunks only
when the ring has room for 16 bytes, so a nearly full ring is topped up by
single chunks and one that drains below 16 bytes by pairs. While the
supply leads, the ring therefore stays above 16 bytes, which covers the 8
extra held cycles of an 8-beat MAC burst. Queues 25 and 26 are eligible
once their ring holds 24 bytes or fewer, and the visit's bytes are in the
ring within 16 cycles. The two queues take at most one third of the
picks.

A link is eligible while it still holds 8 bytes, which last 85 cycles.
Even with every other cycle held by the writer it gets a turn behind the
other 23 links within about 70 cycles, and its chunk is in the ring 6
cycles later.

A transmitter can fall idle only where the cells are much shorter than a
chunk, for example a packet sent as many 1-byte segments, because every
cell takes at least one visit.
