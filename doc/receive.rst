Receive path
============

The receive path (``thr_rx``) takes flits from the router port, checks each packet whole,
decides for every data packet whether it is new, and hands new events to the reorder buffer.
It keeps the state that the transmit side turns into SACK, NAK and tick-close acknowledgments,
and it tells the reorder buffer when every configured peer has closed a tick. Below the wrapper
the unit is built from these files:

* ``thr_rx_inbuf`` is the input buffer of one virtual channel, with the CRC and the checks.
* ``thr_rx_parser`` splits the link into the two buffers and drains the control channel.
* ``thr_rx_data`` reads data headers in place, filters piggybacked acknowledgments and streams
  the events of accepted packets.
* ``thr_rx_ctx`` holds the receive contexts and their pipeline, and decides every data packet.
  Its parts are in modules of their own:

  * ``thr_rx_ctx_issue`` arbitrates between the six kinds of operation and counts what each
    has in flight.
  * ``thr_rx_ctx_read`` registers the granted operation, reads the context RAM and merges the
    writes that the read missed, up to the S2 register.
  * ``thr_rx_ctx_restart`` steps a restart through the cores of one peer.
  * ``thr_rx_ctx_filter`` classifies the operation in S2 (epoch, window, duplicate).
  * ``thr_rx_ctx_update`` computes both outcomes of S3 and the SACK, NAK or SKIP_ACK item.
  * ``thr_rx_ctx_bits`` keeps the status bitmaps, their scanners, the aging phases and the
    per-peer closure summary.
  * ``thr_rx_ctrl_queue`` holds the control queue and the receiver-not-ready state per peer.
  * ``thr_rx_pb_offer`` keeps the contexts offered for the piggybacked acknowledgment of each
    peer.

* ``thr_rx_scan`` finds the next set bit in a wide bitmap, two pipeline stages deep.
* ``thr_tick_tracker`` keeps the tick-close records and the newest applied tick per peer.
  ``thr_tick_close`` computes the closure from them, times out and fails peers, and queues the
  tracker's error records.
* ``thr_rx_pkg`` holds the context word, the operation and the check functions.

The ports and the behaviour seen at them are specified in the interface document. This chapter
describes how the unit meets them.

Input buffers and credits
-------------------------

Each channel has its own buffer in flops, 32 flits for data and 16 for control, which are the
credits advertised to the router. The link is registered at the port, because the CRC step takes
most of a cycle, and a flit is then written at the write pointer of its channel. The
CRC is advanced 128 bits per cycle over the payload, and the header checks are taken from the
header flit and held. The cycle after the last flit, the CRC is finished over header bytes 0 to
11 and the verdict is formed. A good packet moves the commit pointer, so the reader sees it
whole. A bad packet moves the write pointer back to the packet's first flit, and a header
arriving in that same cycle is written there. A packet longer than the longest one of its
channel (8 flits on data, 5 on control) is not stored past that length, and its extra flits
return their credits at once.

When ``init_done_i`` rises, the full credits are returned one per cycle per channel. After
that, a counter collects the flits that leave the buffer (read, skipped, rolled back or not
stored) and returns one credit per cycle per channel while it is non-zero. The sum of pending
credits, credits held by the router and flits stored is always the buffer depth, which an
assertion checks.

The verdict takes the first cause that applies in this order: CRC, length, type, field,
destination, source. A packet longer than its channel allows is a length error whatever its
type. Tails of the two channels arrive on different cycles, so at most one verdict is given per
cycle. One cycle after the verdict, a dropped packet pulses ``rx_drop_valid_o`` with its cause
and ``parser_err_valid_o`` with the record (cause, id = source field, tick = ``cur_tick_i``).
All status outputs of the unit leave through registers.

Control channel
---------------

The control drain reads one committed flit per cycle. The header's epoch is compared with
``pair_i`` of its source as the header is read. A stale header other than RS_REQ, RS_ACK and
RS_CONF is dropped there with its payload rows, and its epoch error waits in a one-entry
register for the shared drop report. SACK, NAK and SKIP_ACK go to an output register towards
``ack_o`` (SKIP_ACK as ``ACK_SKIP``). A SKIP goes to a one-entry register towards the context
pipeline. RNR leaves with its pause and release tick on ``rnr_valid_o`` and resync messages on ``rs_rx_valid_o``, both
registered pulses without backpressure. The ``tc_ack`` fields of every control header that is
not stale and not a resync message, and the received-packet pulses, leave through registers one
cycle after the header is read. A tick-close header and its payload rows are passed to the tick
tracker, which registers them before it decides whether to keep the record. The drain waits
only while the register that a header needs is still full, or while the tracker is selecting or
loading the record of the same peer that the tick-close would overwrite (at most six cycles for
a record of four rows).

SACK, NAK and SKIP_ACK keep the epoch of their header in the acknowledgment register. An entry
whose epoch no longer matches ``pair_i`` of its peer is dropped there unless it is already
offered on ``ack_o``. The comparison is registered, so it acts one cycle after the pair epoch
changes, because ``ack_valid_o`` and the send side's ready form one path within the cycle.
Piggybacked acknowledgments are checked only as their header is read.

Data front end
--------------

Data headers are read in place at a header pointer that runs ahead of the event streamer, and
each header is registered as it is read. The range of (tick - emit tick) over the packet's events is found by the input buffer while the
payload arrives and kept in a 16-entry queue beside the buffer and taken with the header. When the registered header
moves on, its piggybacked acknowledgment is passed on as ``ACK_CUM`` for stream {ack core, source} if the
header epoch is the pair epoch and the (core, sequence) pair differs from the last one passed
on from that peer. The header then waits in a register for the context pipeline.

Context pipeline
----------------

The contexts live in ``thr_ecc_ram`` with one read and one write port, one word per (source
endpoint, source core), cleared by the RAM's init sweep.

================ ===== ===========================================================
Field            Bits  Use
================ ===== ===========================================================
expected         16    E, the first sequence not yet received
received         31    R, bit i set when sequence E+1+i has been received
required         16    Requirement from the newest tick-close applied
refused_valid    1     The packet at E was refused by the reorder buffer
refused_tick     16    Its emit tick
sack_count       4     Packets accepted since the last SACK was built
nak_valid        1     A NAK was made due for this context
nak_seq          16    The E it was made due for
nak_time         16    Cycle count when it was made due
lost             1     The word was rebuilt after an uncorrectable error
lost_wait        1     A requirement was written since the word was rebuilt
================ ===== ===========================================================

Six kinds of operation share the pipeline, one issued per cycle: data decisions,
requirement writes from the tick tracker, control builds, rechecks, stream-skips and
restarts. A restart takes every issue slot until its last context is issued. Otherwise data
goes first, but when another kind waits it takes every other issue slot. For builds and
rechecks, waiting is judged from the group that the scanner has chosen, which comes from a
flop, because the candidate itself is selected too late for the data grant. A slot can
therefore stay empty when the chosen group has emptied since. In those slots a
stream-skip goes first, and the other three take turns. A
stream-skip takes the place of a build, because both push one item into the control queue, so
it is issued under the same rule of room as a build (see the control builder below). Only one
stream-skip is in flight at a time, because the record of an applied one has a single
register. The granted operation is registered before the RAM read, so the read address of
every macro is driven by a flop.

======= ======================================================================================
Stage   Work
======= ======================================================================================
Issue   Arbitration, the granted operation is registered
S0      RAM read at the registered context
S1      Read data returns and picks up the write of the previous cycle that the read missed,
        the pair state of the peer is compared with the packet's epoch
S2      Classification (epoch, window, duplicate, candidate, stream-skip applied) with the
        word being written in this cycle forwarded
S3      Admission request on ``adm_*`` for a candidate, and both outcomes computed
S4      Admission answer, write back, bitmaps and reports
======= ======================================================================================

Every operation writes its word back in S4. The registers of S1 and S2 take each S4 write to
their context as it happens, and S2 also sees the word that S4 is writing in the same cycle.
An operation in S2 waits while S3 holds the same context, because S3's outcome is not known
until the answer arrives. Two packets of one stream therefore take two cycles each, which is
the link rate for the shortest data packet. An operation in S0 that cannot move reads the RAM
again. An operation in S1 that cannot move keeps its word in a register, which takes the S4
writes to its context like the S2 register. S2 classifies the word three ways (as held, as
written by an admitted packet and as written by a refused one), and the admission answer picks
one, because it arrives late in the cycle.

Only a read that the operation uses is counted as corrected or uncorrectable, because an
operation that waits in S0 reads its word again every cycle. A read with an uncorrectable error
is replaced in S1 by the lost word (all fields zero, ``lost`` set), logged as ``ERR_CTX_ECC``
with the context as id, and ``skip_flag_o`` pulses. A data packet of a lost context is
classed as an epoch error, a build clears the due bits without an item, a requirement write
sets ``lost_wait``, and a lost context is blocked exactly when ``lost_wait`` is set.

Error injection applies to the context RAM when ``inject_i`` is armed with ``MEM_RX_CTX``.
The next write in S4 gets data bit 0 of its word flipped, and bit 1 as well with two bits
chosen, and ``inject_done_o`` pulses the cycle after. No further word is changed until
``inject_i`` has been disarmed. The RAM wrapper does this, and the tick-close record RAM takes
``MEM_TICK_REQ`` in the same way.

A stream-skip is applied in S3 when the context is lost or its sequence lies 1 to 32,767 after
E. It writes E, clears the bitmap, the refused head, the SACK count, the NAK holdoff and the
lost bits, and in S4 clears the SACK, NAK and aging bits, pulses ``skip_flag_o`` and leaves a
``ERR_STREAM_SKIP`` record in a one-entry register, which waits behind an ECC record in the
same cycle. No other stream-skip is issued while the record waits. Every stream-skip, applied
or not, pushes a SKIP_ACK item (peer, core, its sequence) into the control queue. A restart
writes a zero word to the context and clears its status bits and, for the peer, the
piggybacked acknowledgment offered to the transmit side.

Every control item takes the pair epoch of its peer as it is queued, and the control generator
drops it unsent if that epoch has changed by the time it is loaded. An item built for a peer
whose ``restarting_i`` bit is set is not queued, and no RNR cause of that peer is kept while the
bit is set, because both belong to the run before the restart.

An accepted packet at d = 0 advances E past every received sequence that follows it and shifts
R to match. An accepted packet at d >= 1 sets its bit of R and makes a NAK due unless a NAK for
the same E was made due or built less than ``nak_holdoff`` cycles ago. A refused packet at d = 0 records
its emit tick as the refused head, which the next advance of E clears. A refused packet, and
any data packet decided while ``rob_low_i`` is high, makes a receiver-not-ready item due for its
peer.

Status bitmaps
--------------

The unit keeps its status bitmaps with one bit per context in flops, because most of them
are updated for every context at once (an aging step or a tick change) as well as bit by bit
from S4.

============================ ================================================================
Bitmap                       Meaning
============================ ================================================================
sack_due                     A SACK should be built: after a duplicate, when ``sack_count``
                             reaches ``ack_count``, or from aging
nak_due                      A NAK should be built
age (three bitmaps)          A count per context of the ends of phases of ``ack_age``/8
                             cycles (rounded down, at least one) since its oldest packet not
                             yet acknowledged: 0 while nothing ages, 1 from the accept, and
                             the phase end that finds 5 makes a SACK due, 4 to 5 phases after
                             that packet
building                     A build of the context has been granted and has not yet left S4
blocked                      The context holds back the closure of the tick being judged
guarded                      E is behind the requirement but the head was refused, so blocked
                             depends on the tick
recheck                      A guarded context whose blocked bit must be computed again for
                             a new tick
count_reset                  A data header carried the context's E with R empty since its
                             last accepted packet, so the next accepted packet counts from
                             zero
============================ ================================================================

A scanner registers one bit per group of 32 contexts (8 peers in the scans over peers) that has
a bit set, and picks the first such group after the group of the last take, in rotation. The
groups at or after that start point are kept as a registered mask and searched beside the whole
set, so no rotation or add lies in the path to the chosen group. Each group also keeps the entry
taken from it last, and the entries after that one are registered as a mask beside the chosen
group. In the next cycle the first set bit of the chosen group after that entry is offered, or
the lowest set bit when none lies after it. A pick is taken at most every other cycle, because
the cycle after a take offers nothing, and the take is written to its group in that cycle. An
entry that stays pending is taken by the N-th take after it was set at the latest, whatever the
other entries do, because it is taken within G takes from its group of G entries and its group
is taken from within N / G takes, N being the number of entries in the scan (2,048 contexts at
the full size and 256 at the layout size, the number of endpoints in the scans over peers).

A scanner over sack_due | nak_due, without the contexts marked building, offers one context at
a time to the control builder. The build reads the context, forms a NAK (seq E, bitmap of the
sequences missing below the highest one received) when nak_due is set and a SACK (seq E,
bitmap R) otherwise, clears the due bit and, for a SACK, the count and the aging bits. A NAK
is made due for the E of its packet, but E can move before the build. The build therefore
forms the NAK from the E it reads and stores that E and the cycle as the context's holdoff, so
the same E is not NAKed again within ``nak_holdoff`` cycles. When R is empty at the build, E
has passed the gap and nothing beyond the new E has arrived, so nak_due is cleared without a
NAK.

Items wait in a four-entry queue on ``ctrl_o``. A build or stream-skip is granted in any slot
that the arbiter gives it while the queue count plus the builds and stream-skips in flight is
below four, so every operation in flight has an entry for its item and the pipeline never
waits on ``ctrl_ready_i``. Up to four builds can therefore be in flight while the queue is
empty. The scanner offers a candidate at most every other cycle, so builds are granted at most
every other cycle. While the pipeline does not wait, a build is counted in flight for the five
cycles from the cycle after its grant to S4, and its item stays in the queue for one cycle when
``ctrl_ready_i`` is high. When the next build is granted, at most three earlier ones are still
counted, so the four entries hold no build back while the transmit side takes every item as it
comes.

A context is marked building from the registered take, two cycles after its grant, which is
early enough because the scanner offers nothing in the cycle after a take, and the mark is
cleared as the build leaves S4. Without the mark the scanner would offer the context again
while its build is in flight, and every second build would spend an issue slot, and two cycles
of the context's stream in S2, on an item that is never pushed. The scanner reads the set from
a register updated with the bitmaps, so the mask adds nothing to the candidate path.

Piggybacked acknowledgments
---------------------------

Each peer has two entries (context core, E, R empty) and a sent bit in flops. ``pb_ack_o`` shows
the first entry. The last stage reports every accepted packet, applied stream-skip and restart
with the context's new E, and the offer applies it one cycle later, because the admission answer
arrives late in that cycle.

============== =========================================================================
Change         Effect on the entries of the peer
============== =========================================================================
Accepted       An entry of the same core takes the new E and R state, and a sent first
               entry becomes pending again. Otherwise the context becomes the first entry
               when that one is empty or sent, else the second when that one is empty,
               else it is not kept
Stream-skip    An entry of the same core takes the new E with R empty
Restart        Both entries are emptied
============== =========================================================================

The framer reports each data header that leaves with a piggybacked acknowledgment
(``ack_carried_*_i``: peer, core, sequence), registered, after the header has left. A report
that names the first entry with its current E moves the second entry up, or marks the first one
sent when there is no second. If the first entry's R was empty, the age bits of its context are
cleared, so the aging makes no SACK due for what the header carried. A SACK that is already due
is not cancelled. Such a report also sets the context's count_reset bit, because the SACK count
lives in the context word, which only the pipeline writes. S3 reads the bit with the due
bits, and an accepted packet that saw it stores a count of one and clears it in S4. A report
that lands while its context is in S3 leaves the bit set for the next accepted packet, which
then counts from zero, one packet late.

A report is held back while the last stage or the register behind it holds an operation on the
same context, because that operation can change E and set the age bits in the same cycle. The
match is registered and applied one cycle after the report, to keep the entry select, the
compare and the update out of one cycle. A report is therefore also held back when an operation
of the same peer changes the entries in its own cycle, and a match is held back when its
context is in S3 in the report cycle, because it may enter the last stage as the match is
applied. That compare is made in the report cycle and registered, which keeps it out of the
entry update. A held report waits in a one-entry
register and is compared again two cycles later, once the change that stopped it has reached
the entries, so it matches only if the context still holds the E it carried. A new report is
compared first and the held one a cycle later, which is free because headers leave at most
every other cycle. A report held while another one waits replaces it.

Restart
-------

``restart_ready_o`` is high while no restart runs. The cycle a request is taken, its peer
goes to the contexts, which issue one restart operation per core in consecutive cycles, to the data front end, which forgets the last piggybacked acknowledgment of the peer,
and to the tick tracker. ``restart_done_o`` pulses once the restart of the last core has left
S4 and the tracker has reported its own part done. Data of the peer that entered the pipeline
before the request is decided before the restart of its context.

Receiver not ready
------------------

Each peer has a due bit and a hold bit. A second scanner offers the due peers that are not
held. The item (type RNR, the peer, pause ``rnr_pause``, release tick ``rel_tick_i``)
enters the same four-entry queue on ``ctrl_o``, in a cycle with room and no build or
stream-skip in flight.
The release tick is taken in the cycle the item is queued, not when it leaves. A build waits while an RNR item is
offered. Queuing the item clears the due bit and sets the hold bit. When the item leaves on
``ctrl_o``, the peer and the cycle count enter a queue of held peers. Holds end in the order
they began, so only the head of that queue is compared, and its hold bit is cleared once
``rnr_pause`` cycles have passed. A peer therefore gets at most one RNR per ``rnr_pause`` cycles
on ``ctrl_o``, and a cause seen while it is held is sent when the hold ends.

Event streamer
--------------

Every decided data packet enters a queue of verdicts in packet order. The streamer frees the
flits of a dropped packet in one cycle. For an accepted one it frees the header, then presents
each payload flit as two events, event 2k on lane 0 and 2k+1 on lane 1. If only lane 0 is
taken, the second event is presented alone on lane 0 in the next cycle. The reorder buffer
must not raise ``ev_ready_i[1]`` without ``ev_ready_i[0]``, which an assertion checks.

Tick tracker
------------

Each peer has a pending record: tick and mask in flops and up to four rows of sequences in a
256 x 128 ``thr_ecc_ram``. A tick-close header is kept if its tick is after both the newest
applied tick and the pending tick of its peer and the pair with its peer is up. It then
replaces the pending record, which becomes valid again with the last row. Every tick-close
header, and every record applied, sets ``tc_ack_due_o`` of its peer until ``tc_ack_clear_i``
clears it. A header from a peer whose pair is down is therefore only made due for
acknowledgment. Reset and restarts clear the applied tick and nothing is applied while the
pair is down, so that acknowledgment names no tick and the peer sends the tick-close again
after ``tc_resend`` cycles.

The decision takes two cycles after the header register. In the first, the tick is compared with
the applied and pending ticks of every peer, and the results are registered with the up flag of
the header's peer from ``pair_i``. In the second, the results of the header's peer are selected
and the record is written. Rows pass through the same
two registers, so they still follow the decision on their header. A change of the same peer's
state at the end of the compare cycle is forwarded into the decision: a header kept in the
cycle before, the last row of a record, a tick applied or a restart. A record chosen in the
compare cycle still counts as pending there, so a header that is not newer than the record
being worked off is dropped.

The tracker takes one pending record at a time, chosen by a scanner. A record is offered to the
scanner only while its peer's applied tick is before the judged tick (``blocked_tick_i``) or the
peer has none, so the record waits while the applied one still covers the judged tick. This bit
is registered per peer, and the peer applied in the cycle before is masked, because its bit was
computed from its older tick. A record that waits is replaced by a newer header like any other
pending record. The chosen peer is
registered, and its record is read in the next cycle. A record that a tick-close replaced in the
cycle of the choice or in the next one is left pending for a later choice, because the rows of
the new record can reach the RAM in the first read cycle. The tracker checks the tick again
against the newest applied one, loads the rows into flops (the control drain waits for the same
peer during the load), issues one requirement write per listed core in ascending core order,
and sets the newest applied tick once the last write has left S4. The context pipeline holds at
most five requirement writes, one in each of the issue register and S1 to S4, which an assertion
checks against the tracker's count of writes in flight.

A row read with an uncorrectable error drops the record before any write is issued. The tick
is not applied, so it is not acknowledged, and the peer sends the tick-close again after
``tc_resend`` cycles. The error is logged as ``ERR_CTX_ECC`` with the peer as id.

Closure is judged from the blocked bitmap. The OR over each peer's contexts is registered with
the tick it was judged for, and ``closed_o`` is valid for tick t = ``rel_tick_i`` - 1 when
every peer in ``peer_mask`` has a newest applied tick at or after t, no blocked context, and no
packet with events still to hand over.

The reorder buffer releases a bin as soon as ``closed_o`` allows, so every packet the contexts
have accepted must have its events taken on ``ev_*`` first. The contexts count such packets. A
candidate is counted when it enters S3 and leaves the count when it is refused or when its last
events are taken. The count is visible two cycles before the packet's blocked bit can change,
and ``closed_o`` is registered from the count of the previous cycle, so a closure judged from
the new state of a context always sees its packet. Under steady traffic the count is seldom
zero. While the local tick has reached ``rel_tick_i`` and only the count holds back the
closure, data operations therefore wait in S2, where they are not yet counted, until the
streamer is empty.
The contexts register ``rel_tick_i`` - 1 at their input, because it arrives late from the
reorder buffer and reaches every context bit. The cycle after ``rel_tick_i`` changes, every
guarded context is marked blocked and queued for a recheck, so a stale bit can only delay a
release. Rechecks are issued at the scanner's cadence of one every other cycle, several in
flight, so with nothing else waiting N guarded contexts are rechecked within about 2N cycles. The summary carries the tick it was judged for, so the extra cycle delays a release by
one cycle and never closes the wrong tick. Each context keeps one
requirement, that of the record applied last. Because a record is applied only once the judged
tick has passed the applied one, requirement writes never raise the requirement of a tick that
the applied record already covers, and while they are in flight the applied tick still lies
before the judged one, so no closure is judged from a record half written.

Peer failure
~~~~~~~~~~~~

A 24-bit counter runs while the tick t being judged has been reached by the local tick and a
waited peer has not closed it. It restarts whenever the judged tick changes, so a tick that
waited behind an earlier one gets the whole timeout from that one's release. It saturates
instead of wrapping. When it has reached or passed ``tick_timeout``, every waited peer that has
not closed t is marked failed in the same cycle, and ``peer_fail_o`` pulses one cycle later. The
compare is a magnitude compare, so a ``tick_timeout`` written below a count that has already
passed it fails the peers in the next cycle. A zero ``tick_timeout`` turns failure off, but the
counter keeps running, so a value written later is judged against the whole wait. The peers
waited for are those in ``peer_mask`` without their failed bit.

``closed_error_o`` is registered with ``closed_o`` and is high while a failed peer in
``peer_mask`` has not closed t. A failed peer's bit is cleared once the judged tick has moved on
from the tick it failed on, which happens only after the bin of the failure has been released,
and its newest applied tick is after the tick it failed on and no older than t - 1. The peer is
waited for from the cycle in which this holds, which is the first cycle of the next judged tick
when its tick-closes are current. A comparison with its own close
of t alone would race with the other peers, whose tick-closes release bin t + 1 first. A cleared
mask bit or a restart also clears the failed bit.

Each failure leaves one ``ERR_PEER_TIMEOUT`` record (id the peer, tick t). The failed peers wait
in a bitmap with the tick of each, and a scanner offers them one at a time. A record of the row
RAM goes first, and the unit's error merge takes the tracker's record while the contexts report
nothing. ``rx_peer_failed_o`` pulses with the admission answer of a packet admitted from a
failed peer.

Restart
~~~~~~~

The one-cycle pulse on ``restart_valid_i`` clears the peer's newest applied tick, pending record,
acknowledgment due bit and failed bit, and a header of the peer registered in that cycle is not
kept. If the tracker works on that peer, it stops without applying the tick, and
``req_valid_o`` is low from the pulse on, so no requirement from before the restart follows the
contexts' clearing into the pipeline. ``restart_done_o`` pulses one cycle after the start.

Measured figures
----------------

The figures are measured by ``make test`` (tests ``rx_nak_once_per_gap`` and
``rx_window_duplicates_epoch``) at the layout size.

=============================================================== ======
Figure                                                          Cycles
=============================================================== ======
Last flit of a NAK on the link to the NAK on ``ack_o``          4
Last flit of a data packet to its admission request             9
=============================================================== ======

Tests
-----

The tests are cocotb modules in ``dv/tests/rx`` with their own reference model of the contexts
and of the reorder buffer's admission. They run at the layout size. The two tick-close
tests, where a record has up to four rows at the full size, and the tests of the context error,
control epoch, stream-skip, restart and SACK burst cases also run at the full size.

================================ ===============================================================
Test                             Checks
================================ ===============================================================
parser_every_cause               42 bad packets, each cause several ways, on both channels. Each
                                 is followed by a good packet with the same sequence, which must
                                 be accepted. Only the drop report and the log see the bad one,
                                 and every credit comes back
parser_vc_interleave_min_credits Data and control flits interleaved with the sender held at zero
                                 credit, and backpressure on events and acknowledgments
rx_window_duplicates_epoch       Out-of-order, duplicate, outside-window and wrong-epoch packets
                                 against the model, piggyback filtering, ``pb_ack_o``
rx_sack_coalescing               One SACK per ``ack_count`` packets in a burst, the age rule
                                 within its bounds
rx_nak_once_per_gap              NAK contents, once per gap per holdoff, a new gap after E moves,
                                 peer NAKs on ``ack_o``, ``tc_acked_*``
rx_receiver_not_ready            RNR after a refusal and while ``rob_low_i`` is high, the pause
                                 value, a second RNR only after the pause, none without a cause
rx_tick_close_every_core         Requirements of every listed core land in the right context
rx_tick_close                    Closure per peer, an old tick-close after a newer one, a lost
                                 tick-close, the refused-head rule before and at its tick, the
                                 empty peer mask, ``tc_ack_due_o``
rx_tick_close_back_to_back       Headers of one peer in consecutive cycles and right behind the
                                 last row of a record: only a newer one replaces the record
rx_tick_close_while_down         A tick-close with the pair epoch and old sequences while the pair
                                 is down is made due for acknowledgment but not applied. Once the
                                 pair is up without a restart, the next tick-close is applied at
                                 once and its own requirement alone closes the tick
rx_tick_close_waits              A tick-close for the tick after the judged one waits, so its
                                 missing packet does not hold back the judged tick, is applied
                                 and made due for acknowledgment when the release passes, and a
                                 second waiting tick-close replaces it
rx_peer_fail_held_stream         One peer is a tick ahead with a tick-close that lists a packet
                                 never sent, and it fails at ``tick_timeout`` (300) while the
                                 events of the other peer's packet are held in the streamer for
                                 750 cycles. It fails once, leaves one PEER_TIMEOUT record and
                                 stays failed until the tick is closed, with the error flag,
                                 within 5 cycles of ``ev_ready_i`` rising (three cycles for the
                                 six events, one for the count and one for ``closed_o``). Once
                                 the next tick is judged the peer rejoins, and that tick waits
                                 for its packet
rx_sequence_wrap                 65,530 packets at link rate, then duplicates, a gap and an
                                 outside-window packet across the wrap at 65,535
rx_random_with_reset             Random traffic from six streams with resends, stale copies,
                                 refusals and backpressure everywhere, a reset in mid-traffic,
                                 and a flit in the first cycle a credit allows
rx_context_ecc                   A one-bit error in a stored context is corrected and counted, a
                                 two-bit error is counted, logged with the context and flagged,
                                 and the lost context drops data, holds ticks only after a new
                                 requirement, and is rebuilt by the next SKIP
rx_context_ecc_injection         ``MEM_RX_CTX`` flips one bit of the next write, which is
                                 corrected, then two bits, which make the context lost until a
                                 SKIP; another memory's id changes nothing
rx_control_epoch_and_peer\_      Stale SACK, RNR, tick-close with payload and SKIP_ACK dropped
requests                         as epoch errors with their ``tc_ack`` ignored, SACKs held in the
                                 buffer across a change of the pair epoch, RNR on ``rnr_o``,
                                 resync messages whatever their epoch, SKIP_ACK on ``ack_o``,
                                 data from a peer that is not up
rx_stream_skip                   SKIP forward, behind, at E and repeated, the SKIP_ACK of each,
                                 log and flag only when applied, ticks released by a SKIP that
                                 reaches their requirement
rx_restart                       Every context of the peer back to E = 0 within
                                 ``NUM_CORES`` + 12 cycles, the other peer unchanged
rx_rnr_long_pause                Refusals spread over a pause of 1,500 cycles, each followed by
                                 an RNR once the pause ends
rx_rnr_release_tick              With ``rel_tick_i`` advancing every cycle across the wrap, each
                                 RNR carries the release tick of the cycle it was queued in,
                                 with ``ctrl_ready_i`` always high and at random
rx_piggyback_choice              Three contexts of one peer become pending, the first two are
                                 offered in order and their headers stop their SACK by age while
                                 the third sends one, a report of an older E changes nothing, and
                                 a context with a gap is moved on but still sends its SACK
rx_carried_restarts_count        A header that carried E with R empty after five packets: no
                                 SACK for the next seven, one after the eighth. A header with an
                                 older E: the SACK comes after eight packets since the last one
rx_held_report_retried           A report in the cycle the entries take another context of its
                                 peer is held back, then moves the second entry up, and no SACK
                                 follows by age
rx_sack_burst_every_core         One packet on every core of two peers at link rate. Each SACK
                                 leaves within ``ack_age`` + 32 cycles of its packet's accept,
                                 and in every run of SACKs (a pause of more than 16 cycles ends
                                 a run) they leave at one per four cycles or faster
rx_sack_steady_fair              Random traffic on every core of two peers for 4,000 cycles,
                                 0.3 packets of one to four events offered per cycle. Every
                                 packet is covered by a SACK within ``ack_age`` + 32 cycles of
                                 its accept, and at most two thirds of the runs of four or more
                                 contexts end with the highest context of the run
rx_rnr_every_peer_served         Peers 0 to 7, one group of the RNR scan, kept due by refusals
                                 and then by a low reorder buffer, with ``ctrl_ready_i`` high in
                                 a tenth of the cycles and ``rnr_pause`` 24: while a peer is due
                                 and not held, at most 13 RNRs leave for the others before its
                                 own, and no peer gets two within ``rnr_pause``
rx_recheck_every_core            Every core of two peers guarded by a refused head under a
                                 requirement, and eight changes of ``rel_tick_i``, three of them
                                 while a third peer streams: each tick is closed within 6 cycles
                                 per guarded context plus 24 of the change, and the lowest core
                                 of the first peer and the highest core of the second each hold
                                 the tick of their head until that packet is accepted
rx_recheck_rate                  The same guarded contexts and two changes of ``rel_tick_i``
                                 with nothing else to issue: each tick is closed within 2 cycles
                                 per guarded context plus 24 of the change
================================ ===============================================================

The scanner is also tested alone (``cocotb_rx_scan``) at 256 entries in groups of 32, 64 in
groups of 8 and 32 in groups of 8. Every offer must be of an entry pending in that cycle and
come with ``group_valid_o``, and nothing may be offered in the cycle after a take. An entry's
wait is counted in takes from the cycle it became pending, its own take included, and must not
exceed the number of entries.

======================== ===================================================================
Test                     Checks
======================== ===================================================================
scan_starved_high_entry  Every entry of group 0 is pending. Each one taken, except the top
                         one, is pending again one cycle later, and the top entry stays
                         pending. The top entry must be taken within the bound, three times
                         the bound of takes in all
scan_random_bounded_wait Sparse sets, a group whose entries are each set with probability
                         0.3 per cycle, and two sets per cycle anywhere, in seven phases of
                         1,500 cycles, with a user that takes an offer with probability 1, 0.8
                         or 0.5. Every wait stays within the bound, and the set drains after
                         the last phase
scan_cadence             Every entry pending and every offer taken, a taken entry pending
                         again one cycle later: the first take at most four cycles after
                         reset, then one take every other cycle. A random half of the
                         entries then drains in at most twice its count plus two cycles per
                         group plus four
======================== ===================================================================

Every event, admission request, drop cause, acknowledgment and control item is compared with
the model as it appears. An RNR item must name a peer that was refused or sent while
``rob_low_i`` was high, carry ``rnr_pause`` and the release tick of its build cycle (exactly
when the queue was empty before it, else one seen since the last RNR to the peer), and come no sooner than ``rnr_pause`` cycles after
the previous one to that peer, and every refusal must be followed by one. The SACK and NAK contents must match a state the model's context has
passed through.

The receive-path testbench (``dv/tests/rxpath``) runs the unit with the reorder buffer against
the same model. These cases check the tick tracker's waiting records and failure paths:

============================== ==================================================================
Test                           Checks
============================== ==================================================================
tick_close_waits_for_release   The tick-close for t + 1 arrives before bin t + 1 is released, with a
                               packet of t and one of t + 1 missing: bin t + 1 is released once the
                               packet of t arrives, and bin t + 2 once the other one does
peer_timeout_and_rejoin        One of two peers stops closing ticks: it fails between
                               ``tick_timeout`` and ``tick_timeout`` + 20 cycles after the next tick
                               began, one PEER_TIMEOUT record with the peer and the tick, releases go
                               on, the flag is set from the first skipped tick to the rejoin, two
                               packets from the failed peer are counted, one of them with late events
timeout_lowered_while_waiting  One of two peers stops closing ticks. ``tick_timeout`` is lowered
                               from 65,536 to 600 after 1,500 cycles of wait, and later from 0
                               to 400 after 1,000 cycles: each time the peer fails within four
                               cycles of the write, the bin is released with the error flag and
                               one PEER_TIMEOUT record is left
restart_clears_tick_state      A restart of a failed peer clears its newest tick and its failure, and
                               the next release waits for its tick-close
tick_close_record_ecc          One flipped bit in a record is corrected with no record. Two flipped
                               bits drop the record with one CTX_ECC record for the peer, the release
                               waits, and the peer's resend is applied
============================== ==================================================================

Limitations
-----------

* An RNR cause seen while the peer is held is sent after the hold even when the reorder buffer
  has room again by then.
* The SACK count is cleared when the SACK is built, not when it becomes due, so a burst of one
  stream sees a SACK about every ``ack_count`` + 5 packets (13 at ``ack_count`` = 8 in
  ``rx_sack_coalescing``).
* Builds share the issue slots with data, requirement writes and rechecks. Two-flit data
  packets at the full link rate take every other slot, and the builds of the SACKs that the age
  rule makes due then need nearly all the others, so the builds fall behind while the
  requirement writes of the tick-closes are issued. A data operation that waits in S2 for the
  streamer before a release holds back the builds behind it too, which happens under loss and
  with a slow delivery port. In both cases an acknowledgment can come later than the bound that
  the interface specification gives under Receive contexts (221 cycles in
  ``test_release_steady_load`` with the delivery port ready in 60% of cycles).
* The piggyback filter keeps the last (core, sequence) per peer. Repeats that alternate between
  two cores of one peer are not filtered.
* The offer keeps two contexts per peer. A context that becomes pending while two wait is
  acknowledged by its SACK, and a header lost on the link leaves its context without a SACK
  for that state, so the sender's timeout recovers it.
* A carried acknowledgment leaves the SACK count as it is, so a context of a stream that sends
  steadily still sends a SACK every ``ack_count`` packets.
* The release tick of an RNR is checked by the unit tests only. The receive-path testbench
  leaves the transmit report of carried acknowledgments at zero, so there the first context
  kept stays first.
* The NAK holdoff compares 16-bit cycle stamps. A context whose E has not moved for 65,536
  cycles can have a NAK held back by up to ``nak_holdoff`` cycles.
* The context error test flips bits in the RAM model's array, so it depends on the hierarchy
  of the RAM wrapper's macro tiling. The tick-close record RAM's errors are tested in the
  receive-path testbench, by forcing the wrapper's flip mask.
* A lost context of an idle stream is not rebuilt until its sender sends a SKIP, as the
  interface document's rules for memory errors in the receive contexts require. A tick that a
  new requirement of that context holds waits for the SKIP or for the peer timeout.
* The STREAM_SKIP record holds the context and the current tick, as the error-log table of the
  interface document gives it, and not the skipped range, for which the record has no field.
* An acknowledgment already offered on ``ack_o`` when the pair epoch changes, or taken within
  a cycle of the change, is passed on, and so is a piggybacked acknowledgment that waits in its
  queue. The send side drops the acknowledgments of a peer whose pair is down, which covers
  them as long as they are taken while the pair is down.
* A restart while data of the peer is being decided has not been tested.
* A packet whose last flit never comes holds its channel until reset.
