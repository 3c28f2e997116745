Transmit back end
=================

The transmit back end (``thr_tx``) turns queued slot numbers and control requests into
packets on the router port. It contains four blocks:

* the scheduler (``thr_tx_sched``) holds the retransmit and new-data queues, chooses the next
  data packet, requests its read from the send side, and grants the link at packet boundaries.
  The credit counters are kept here.
* the framer (``thr_framer``) builds the data header and its CRC from the packet information,
  buffers payload flits and drives the link registers and the statistics pulses.
* the control generator (``thr_ctrl_gen``) queues SACK, NAK, RNR and SKIP_ACK requests from the
  receive side, SKIP requests from the send side and resync packets from the resync unit, picks
  tick-close acknowledgments (PKT_TC_ACK) from the due bits and builds one-flit control headers.
* the tick-close builder (``thr_tclose_build``) keeps the per-endpoint change masks, reads the
  sequences of the listed cores and assembles tick-close packets.

The wire format, the CRC order and the port list are specified in the interface document. This
chapter describes the behaviour behind those ports.

Data packets
------------

The send side pushes ``thr_txq_entry_t`` entries into the retransmit queue (``retxq_*``) and the
new-data queue (``newq_*``). Each queue holds ``NUM_SLOTS`` entries, so it never pushes back
while every slot number is queued at most once.

A data packet is chosen (and its read requested on ``rd_req_*``) when fewer than
``PREFETCH_FLITS`` flits of earlier chosen packets are still waiting for the link. A
retransmission is chosen first. When the last three choices were all retransmissions and new
data waits, new data is chosen instead, so at most three of any four data packet starts are
retransmissions. The rule is applied to choices, which are also the order of starts on VC0.

The send side answers each request in order with one ``thr_pkt_info_t`` on ``rd_info_*`` and,
for a live slot without an ECC error, with ``desc.nflits`` payload flits on ``rd_flit_*``. The
framer accepts the information whenever its header register is empty and builds the header
with the CRC in the same cycle. The epoch field is ``pair_i[dst].epoch``, read in that cycle.
The CRC register starts from the payload residue in the
descriptor, takes header bytes 0 to 11 in one step and is inverted. The framer keeps up to
``FLIT_DEPTH`` payload flits, so the next packet's information and flits arrive while the
current payload streams.

Packets of the information are handled as follows:

.. list-table::
   :header-rows: 1

   * - ``live``
     - ``ecc_err``
     - action
   * - 1
     - 0
     - header and payload are sent, ``data_sent_o`` or ``retx_sent_o`` pulses
   * - 1
     - 1
     - nothing is sent and no credit is used
   * - 0
     - any
     - nothing is sent, no credit is used and nothing is logged

Each data header that carries a piggybacked acknowledgment is reported to the receive side
on ``ack_carried_*`` in the cycle in which the header is on ``link_tx_flit_o``. The report
holds the destination as ``peer`` and the header's ``ack_core`` and ``ack_seq``, so the receive
side knows which acknowledgment has left and need not send it again in a SACK.

The send side must deliver no payload flits for a slot that is not sent. The framer logs
nothing for a dropped slot, because the retransmit buffer has already logged RETX_ECC for the
same read and failed the stream.

A data header is sent only while the pair of its destination is up with the epoch that the
header carries, and only when the pair has stayed up since the information was taken. The
framer keeps a live flag beside the header register. It is loaded with ``pair_i[dst].up`` when
the information is taken and cleared in any later cycle in which the pair is down or its epoch
differs from the header's, so it never sets again for that header. While the flag or the
current pair state fails, the header is not offered to the scheduler. At the next packet
boundary at which no control packet or tick-close is granted, the header is dropped instead.
The register is emptied, ``drop_o`` tells the scheduler, and the payload flits of the packet
are taken from the flit queue without being sent. The drop takes one cycle per payload flit,
during which nothing else starts on the link.

This is the only point at which the transmit back end sees the pair state of a data packet.
The send side holds new data and retransmissions of a blocked endpoint before they reach
``newq_*`` and ``retxq_*``, but it sees the pair state a few cycles late, and packets already
in the queues, being read or framed are out of its reach. A packet of the run before a
restart is therefore dropped here if it is read before the send side's restart has reached its
stream, and read as dead otherwise. After a drop the slot returns to in flight when its read
ends, and the restart frees it. When the pair went down without a restart the slot is sent again by the resume
walk when the pair comes up. The scheduler takes a dropped header off its count of outstanding
flits and, for a retransmission, off the retransmissions that hold control packets back.

Link and credits
----------------

Every router-port output (``link_tx_valid_o``, ``link_tx_vc_o``, ``link_tx_last_o`` and
``link_tx_flit_o``) is driven from a flop of the framer, loaded one cycle after the grant. The
credit counter is decremented in the same cycle as that flop is loaded, so the ``CREDITS``
register and the port agree on every cycle. No path leads from a block input to a router-port
output without a flop.

One packet is on the link at a time and its flits are contiguous. A transmit credit counter
per VC starts at zero after reset, counts one up per ``link_tx_credit_i`` pulse and one down
per flit. A packet starts only when its counter holds credits for every one of its flits, so
a packet never stalls on credits once started. A data packet also starts only when its first
payload flit is at hand. A gap inside a data packet can only come from the send side stopping
its flit stream.

At a packet boundary the next packet is granted in this order:

#. a one-flit control packet or a tick-close, alternating when both wait,
#. the next data packet.

While a retransmission waits (queued, being read or framed), at most one one-flit control
packet goes ahead of it, and tick-closes are held. When the waiting data packet lacks VC0
credits, neither one-flit control packets nor tick-closes are held, because the data packet
could not leave anyway and VC1 must not depend on VC0.

Nothing is requested or sent while ``init_done_i`` is low. The queues and the control request
port accept entries during that time.

Control packets
---------------

Requests from three sources are queued separately: SACK, NAK, RNR and SKIP_ACK items from
the receive side (``ctrl_*``, ``ITEM_DEPTH`` entries), SKIP requests from the send side
(``skip_*``, ``SKIP_DEPTH`` entries) and resync packets from the resync unit (``rs_tx_*``,
``RS_DEPTH`` entries). Each ready is low only while its queue is full. When the output register
is free, the next header is taken from the queues in rotation, starting after the queue served
last, so that no source waits behind more than two headers of the others. The header is built
with its CRC into the output register, so it carries the ``tc_newest_i`` value of the cycle in
which it was built.

Items and SKIP requests carry the pair epoch of the cycle in which they were built. One whose
epoch is no longer ``pair_i[dst].epoch``, or whose peer has ``restarting_i`` set, is loaded as
stale and dropped unsent, because it holds state of the run before a restart. A header in the
output register to a peer whose ``restarting_i`` bit rises is held back from that cycle and
dropped in the next. ``restarting_i[p]`` is high from the change of the pair epoch until both
walks of the restart have rewritten the old run's state, so no item, SKIP, TC_ACK or
tick-close acknowledgment of the old run leaves with the new epoch. Resync packets are never
dropped. No PKT_TC_ACK is picked for a restarting peer.

========= =========================== ===================================== =====================
Type      Destination                 Body                                  Epoch
========= =========================== ===================================== =====================
SACK, NAK ``item.peer``               core, sequence and bitmap of the item ``pair_i[dst].epoch``
RNR       ``item.peer``               pause of the item                     ``pair_i[dst].epoch``
SKIP_ACK  ``item.peer``               core and sequence of the item         ``pair_i[dst].epoch``
SKIP      endpoint of ``skip.stream`` core of the stream, ``skip.seq``      ``pair_i[dst].epoch``
RS_*      ``rs.peer``                 reset id, epoch and kept bit          ``rs.epoch``
TC_ACK    round-robin pick            none                                  ``pair_i[dst].epoch``
========= =========================== ===================================== =====================

Resync packets carry no tick-close acknowledgment and never clear a due bit, because the
receiver does not check their epoch. All these packets are one flit long and are granted under
the same rule as SACK and NAK, so at most one of them goes ahead of a waiting retransmission.

A PKT_TC_ACK is sent to a peer whose ``tc_ack_due_i`` bit is set when no request is queued and
no tick-close to that peer is being built or waiting. Peers are taken in round-robin order. A
PKT_TC_ACK already in the output register is dropped when a tick-close to the same peer carries
the acknowledgment, or when its due bit has fallen. The drop is decided into a flop, one cycle
after the due bit falls, so that the grant does not wait for a select by peer. The receive side
only lowers a due bit in answer to a clear from this unit, and a clear by a tick-close is seen
in the cycle of its grant, so by this reasoning no stale PKT_TC_ACK is granted.
Whenever a control packet to peer p is granted and carries the current ``tc_newest_i[p]``,
``tc_ack_clear_o[p]`` pulses in the grant cycle, one cycle before the header appears on
``link_tx_flit_o``. The receive side must give a new due bit priority over the clear, and
should drop a cleared bit in the next cycle. A due bit that stays set one cycle longer is
masked, and a slower receive side only causes a repeated PKT_TC_ACK.

Tick-close builder
------------------

The header of a tick-close carries ``pair_i[e].epoch`` of the cycle in which its header is
finished. No build starts for an endpoint whose ``restarting_i`` bit is set, because the restart
walk rewrites its send contexts one at a time. The epoch at the start of a build is kept with its
buffer. A build or finished tick-close whose endpoint starts a restart or whose pair epoch
changes before it has started to leave is dropped unsent, because its reads may hold the
sequences of the run before the restart, and ``valid_o`` is low from the cycle the restart
begins. Its resend timer is started then, so that the tick-close is built again from the new
run ``tc_resend`` cycles later. A tick-close that has started to leave goes out whole.

Three masks of NUM_CORES bits are kept per endpoint e. Mask A holds the cores whose next
sequence to e changed since the newest tick-close that e acknowledged. Mask B holds the cores
that changed since the marker of the newest tick built for e, and mask M those that changed
since the newest marker. A ``chg_valid_i`` pulse sets the core in all three masks, a
``mark_valid_i`` pulse clears M for every endpoint, and a set in the same cycle wins over any
clear or copy.

A ``mark_valid_i`` pulse makes a first build of the marked tick due for every endpoint in
``sub_mask``. The next build is picked in three classes: first builds for endpoints whose newest
tick-close was acknowledged (or that have none), then the other first builds, then rebuilds.
Within a class the endpoints are taken in round-robin order. A first build records the tick as T[e],
copies M[e] into B[e] and marks it unacknowledged. Every build lists the cores of A[e] at the time it
starts, reads their sequences in ascending core order through ``seq_rd_*`` (at most one per
cycle and ``READ_DEPTH`` outstanding, each read with the tick of its build on
``seq_rd_tick_o``) and places them in the payload. The CRC runs over each
payload flit as it completes and then over the header. Two packet buffers let one tick-close
wait for the link while the next is read. When a second mark arrives before an endpoint's
build starts, only the newer tick is built for it. The flit count of a build is taken from a
registered copy of its mask in the cycle after the build starts. A build with listed cores
cannot finish before that, and a build with an empty mask has no flits.

An acknowledgment (``tc_acked_*``) from e whose tick equals T[e] copies B[e] into A[e] and stops
the resend timer. An acknowledgment of any other tick changes nothing. The reads of a build are
answered as of the marker of T[e], so a core whose packet of a later tick closed before the
build started is listed with its older sequence, and it stays in A[e] after the
acknowledgment until a tick-close for a later tick has been acknowledged. While T[e] is
unacknowledged, the tick-close is rebuilt from the current A[e] with the same tick when
``tc_resend`` cycles have passed since the previous copy started on the link. A rebuild never
clears B[e]. A ``tc_resend`` of zero turns resending off.

The timer of e is loaded in the cycle after its copy starts or its build is dropped, with
``tc_resend`` minus one, so the period is the same as for a load in the grant cycle and the
grant drives no timer. The load is void when T[e] has been acknowledged by then or a first
build for e started in the grant cycle, and an expiry of the timer in the grant cycle is taken
back, as a load in that cycle would have replaced it. Each buffer keeps its endpoint one-hot
beside the index, so the restart bit of the buffer at the send pointer, the pending bits and
the timer loads are AND-OR terms, and ``valid_o`` waits on ``restarting_i`` through no select
by endpoint. The control generator keeps the peer of its output register one-hot for the same
reason. The three classes of the pick each have their own round robin, and the class is chosen
from the three results, so that its test does not come before the round robin. The round robin
starts from a register of the endpoints above the last pick rather than from an index, and the
pair epoch kept with a new build is selected by the one-hot pick, so no decoder or select by
endpoint lies on the path of the pick.

A peer that never acknowledges, because its pair is down or it has been reset, is rebuilt
every ``tc_resend`` cycles with every core changed since its last acknowledgment, up to 32
sequence reads each time, and its first builds list as many. These builds come after the first
builds of the peers that answer, so they no longer hold them back at a marker. A rebuild that
is still reading when a first build of its own endpoint becomes due, or when its endpoint has
left ``sub_mask``, is cut: its next read is issued as its last, and its buffer is dropped
unsent when its turn to leave comes. The other peers then wait for one more read at most. A
rebuild is started only for an endpoint in ``sub_mask`` that has had its first build for the
newest marked tick, so an endpoint outside ``sub_mask`` gets no resends, and one that rejoins
waits for the first build of the next marker.

The send contexts answer each read as of the marker of the tick it carries. ``seq_rd_busy_o``
is high while the current build has reads left to offer, and the send contexts hold a second
marker back until those reads are issued, so every answer lists exactly the packets up to the
marker of its tick (see the send chapter). Builds are started in tick order, because a rebuild
carries the newest marked tick.

Parameters
----------

================== ======= ============================================================
parameter          default meaning
================== ======= ============================================================
``QUEUE_DEPTH``    256     entries of each data queue
``PREFETCH_FLITS`` 6       a data packet is chosen while at most this many flits wait
``TAG_DEPTH``      4       data packets chosen but not yet framed
``FLIT_DEPTH``     4       payload flits buffered in the framer
``ITEM_DEPTH``     4       queued control requests from the receive side
``SKIP_DEPTH``     2       queued SKIP requests
``RS_DEPTH``       2       queued resync packets
``READ_DEPTH``     8       sequence reads outstanding in the tick-close builder
================== ======= ============================================================

``PREFETCH_FLITS`` must be at least the send side's information latency plus two, or the link
idles between back-to-back packets. Each flit of prefetch is also a cycle that a retransmission
may wait, so the value trades link use against NAK recovery. At 8 the worst wait of a
retransmission in the unit test rose to 24 cycles, over this unit's share of the 32-cycle
recovery target, so the default is 6.

Measured results
----------------

The figures below come from the transmit unit test (``make test``, test module ``cocotb_tx``),
with the send side answering a request with information two cycles later and the first
payload flit three cycles later.

.. list-table::
   :header-rows: 1

   * - quantity
     - target
     - measured
   * - link utilization, data waiting, credits plentiful
     - 1 flit per cycle
     - 597 flits in 597 cycles
   * - ``rd_info`` accepted to header on the link
     - none set
     - 2 cycles
   * - ``retxq`` push to header, idle link
     - none set
     - 6 cycles
   * - ``retxq`` push to header, forced new start and one control packet ahead, 8-flit packets
     - 22 cycles
     - 22 cycles
   * - ``retxq`` push to header among control, SKIP, resync and tick-close traffic
     - 22 cycles
     - 15 cycles (worst seen)
   * - marker to the first tick-close of each answering peer, one of three peers silent, marks
       every 150 cycles, ``tc_resend`` 100
     - before the next marker
     - 75 cycles (worst seen, team simulator), 93 before rebuilds were cut and 76 with the
       silent peer left out of ``sub_mask``

The 22-cycle target is this unit's share of the 32 cycles from a NAK's arrival to the
retransmission leaving.

Tests
-----

Besides the figures above, the unit test checks every header field and CRC of every packet
type against the specification with zlib, the pair epoch of each destination in data,
control and tick-close headers (``pair_epoch_change``, ``framer_fields``), the order and fields
of SKIP, SKIP_ACK and resync packets and the rotation among their queues
(``ctrl_new_types``), the one-packet rule for these types ahead of a waiting
retransmission (``ctrl_priority``), the report of every piggybacked acknowledgment against
the header that carries it (``framer_fields``), and the rebuilds for a peer that never
acknowledges beside the tick-closes of the others (``tclose_silent_peer``). Every data packet
must leave with its pair up on one epoch from the cycle its information was taken to its
grant. ``pair_down_queued`` takes a pair down with packets in the scheduler's queues and
models the send side's restart 40 cycles later, so that some packets are read while the pair
is down. ``pair_down_in_framer`` takes it down while a header waits for credits with its
payload buffered, also with the pair up again at the new epoch before the credits come, and
while the link carries the packet before it. ``pair_down_random`` takes the pairs of three
peers down and up at random under random traffic. All three fail on the framer without the
pair check. ``tclose_restart_mid_build`` changes the pair epoch of a peer while the tick-close
to it reads its sequences, and requires the tick-close that reaches the peer afterwards to come
from reads made after the change. ``tclose_held_while_restarting`` holds a finished tick-close
back for want of VC1 credits while its pair restarts and marks a tick during the restart. It
requires no read for that endpoint and no tick-close to it until the restart has ended, and the
tick-close of the new tick to come from reads made after it. ``ctrl_old_run_dropped`` queues
SACK, NAK, SKIP_ACK, RNR, SKIP and TC_ACK for two peers behind missing VC1 credits, restarts one
pair and queues more items for it during the restart. None to that peer may leave, and every one
to the other must. Both fail on the design without ``restarting_i``. The bench answers every sequence read as of the marker of
the tick it carries. ``tclose_close_after_marker`` closes a packet of the next tick after a
marker and before the build for the marked tick starts, and requires the tick-close of the
following tick to list that core with its new sequence after the first build has been
acknowledged. ``tclose_closes_between_ticks`` does the same at random with short ticks, lost
tick-closes and lost acknowledgments, and requires every peer to hold exactly the sequences
as of the last marker. In every test the
router port is read before and after the inputs change in each cycle, and a change between
clock edges fails the test.

Assertions
----------

Every module carries concurrent checks on its handshakes (queues, packet read, control,
SKIP and resync requests and sequence reads). The scheduler checks the three-in-four rule, that a packet is
granted only with credits for all its flits, that no flit is sent with its counter at zero, and
that tick-closes never pass a waiting retransmission. The framer checks that grants come only
at packet boundaries, that the flits of one packet stay on one VC, and that a drop never
meets a grant and that it loads nothing onto the link. The tick-close builder
checks that mask M is always contained in mask B, and mask B in mask A, and that every
sequence response was asked for.
