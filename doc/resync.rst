Resync unit
===========

The resync unit (``thr_resync``) runs the resync handshake of every peer pair and drives the
pair state that the send side, the transmit back end and the receive side use. It keeps the
handshake state of each endpoint in flops, decides each resync packet that the parser passes
on, hands RS_REQ, RS_ACK and RS_CONF to the control generator, and runs pair restarts through
the send and receive sides. The protocol is given in the interface specification, section
Resync and stream failure. This chapter describes how the unit implements it.

Ports
-----

======================== === ================== ===========================================================
Port                     Dir Type               Description
======================== === ================== ===========================================================
``init_done_i``          in  logic              Init sweep ended
``cfg_i``                in  thr_cfg_t          ``enable``, ``local_ep``, ``epoch``, ``reset_id``, masks,
                                                ``tc_resend``
``resync_req_valid_i``   in  logic              One-cycle pulse of a ``RESYNC`` write
``resync_req_peer_i``    in  EP_W bits          Peer written, valid with the pulse
``rs_rx_valid_i``        in  logic              Resync packet from the parser, one-cycle pulse
``rs_rx_i``              in  thr_rs_msg_t       Its type, source (``peer``), reset id, epoch and kept bit
``rs_tx_valid_o``        out logic              Resync packet to send
``rs_tx_ready_i``        in  logic              Taken by the control generator
``rs_tx_o``              out thr_rs_msg_t       Type, destination (``peer``), reset id, epoch, kept bit
``send_restart_*``       out valid, peer        Restart request to the send side, held until ready
                         in  ready, done        ``done`` pulses once when the restart has ended
``rx_restart_*``         out valid, peer        The same for the receive side
                         in  ready, done
``pair_o``               out thr_pair_t per     ``up`` and ``epoch`` of every pair, from flops
                             endpoint
``restarted_o``          out logic              Pulses once per finished restart (``STAT[41]``)
======================== === ================== ===========================================================

State per peer
--------------

================ ======= =================================================================
Flop             Bits    Meaning
================ ======= =================================================================
active           1       The block has been enabled since reset and the peer is in
                         ``PEER_MASK`` or ``SUB_MASK``
kept             1       The pair has been up since reset
dirty            1       The pair has been up since its last restart
request          1       The own request is open
await            1       An RS_ACK was sent and its RS_CONF is awaited
need             1       An RS_ACK with kept clear closed the request, and no request from
                         the peer has been answered since the own request opened
answered         1       A request from the peer has been answered since the own request
                         opened
restart          1       A restart is waiting or running
up               1       ``pair_o[p].up``
req, ack, conf   3       A copy of RS_REQ, RS_ACK or RS_CONF is due
reconf           1       An RS_CONF is due for an RS_ACK that came after the request closed
recent           1       A first copy went out since the last period boundary
epoch            4       Pair epoch, ``pair_o[p].epoch``
their id         8 + 1   Reset id of the last request answered, and a valid bit
previous id      8 + 1   Reset id of the request answered before that one, and a valid bit
================ ======= =================================================================

At the full size this is 36 flops per peer, 2,304 in all. The up flop is loaded from the next
values of the others, so it changes in the same cycle as they do. It is set when the peer is
active, no request is open, no RS_CONF is awaited, need is clear, no restart is waiting or
running and conf is clear. Kept and dirty are set whenever up is. The epoch of a peer is
loaded from ``EPOCH`` when its request opens after reset.

Received packets
----------------

A packet from the parser is registered and decided in the next cycle against the state of
its peer. Packets from a peer that is not active are dropped.

========= =============================================== ================================================
Type      Condition                                       Action
========= =============================================== ================================================
RS_REQ    reset id = their id                             ack due, answered set, need cleared
RS_REQ    reset id = previous id                          none
RS_REQ    any other reset id, request open, peer higher   none (deferred)
RS_REQ    any other reset id, otherwise                   previous id := their id, their id := reset id,
                                                          await, ack due and answered set, need cleared,
                                                          epoch chosen as in the specification; if dirty,
                                                          restart set, dirty cleared and epoch plus one;
                                                          if await was set, request clear and the chosen
                                                          epoch is the pair epoch, the pair epoch plus one
RS_ACK    reset id = ``RESET_ID``, request open           request closed, epoch := packet epoch, conf due,
                                                          need := not kept bit of the packet and not answered
RS_ACK    reset id = ``RESET_ID``, request closed, epoch  reconf due
          = pair epoch
RS_CONF   await, reset id = their id, epoch = pair epoch  await cleared, ack due cleared
========= =============================================== ================================================

Every other packet changes nothing. A ``RESYNC`` pulse for an active peer sets restart,
clears dirty and increments the epoch when the pair is dirty, and opens a request (request,
req due and recent set, answered and need cleared). The pulse is registered, and it waits a
cycle while a packet of the same peer is being decided, so that the two never update one peer
in the same cycle. A peer that becomes active while kept is clear opens a request. A peer
that leaves both masks drops its open request, its wait and its due copies, and is down.

Sending
-------

A peer has a copy due when one of req, ack, conf or reconf is set, it is active and no restart is
waiting or running for it. The due peers are picked in round-robin order into a register, and
the pick is checked again when the output register loads. A peer's RS_CONF goes before its
RS_ACK and its RS_ACK before its RS_REQ. The copy is built from the state in the load cycle:

======= ================ =========================================== ================
Type    Reset id         Epoch                                       Kept bit
======= ================ =========================================== ================
RS_REQ  ``RESET_ID``     pair epoch if kept, else ``EPOCH``          kept
RS_ACK  their id         pair epoch                                  not request
RS_CONF ``RESET_ID``     pair epoch                                  kept
======= ================ =========================================== ================

The due bit is cleared when the copy loads, and an RS_CONF clears both conf and reconf. A
free-running counter marks a boundary every ``TC_RESEND`` cycles. At a boundary, req is set
again for every open request and ack for every awaited RS_CONF, unless recent is set, and
recent is cleared. Recent is set whenever a request opens or a new request is answered, so the
first repeat comes one to two periods after the first copy.

The control generator queues two resync packets and builds their headers like those of the
other one-flit control packets, with the epoch of the message and no tick-close
acknowledgment.

Restarts
--------

Restarts run one peer at a time, lowest endpoint first. The unit raises both restart
requests for the peer together and holds each until its ready. A ``done`` pulse counts from
the cycle of its own handshake on. When both sides have signalled done, the restart bit
clears, ``restarted_o`` pulses and a due RS_ACK or RS_REQ of the peer may be sent. The answer
to a new request is therefore never sent before the pair has been restarted.

The pair goes down and takes its new epoch in the cycle in which the restart is decided, before
the send side has started on it. Packets of the peer that are already in the transmit queues,
being read or framed at that time are dropped by the framer, which sends a data header only
while its pair has stayed up on the header's epoch since the packet was read (transmit back end
chapter). The send side frees their slots in its restart.

Bring-up
--------

The bring-up handshake of two instances that are reset together takes one RS_REQ from the
higher endpoint, its RS_ACK, one RS_REQ from the lower endpoint once its own request has
closed, and an RS_ACK and RS_CONF each way. Each message crosses the control generator, the
link and the parser of the peer, and is decided in the cycle after the parser passes it on. No
target is set for its length, and no test in the suite measures it.

Decisions
---------

The specification leaves these points to the design. They are part of the rules that the
unit follows:

* In a crossing of two new requests the endpoint with the higher id answers first, and the
  other defers the request until its own has closed. Without the deferral, a side could take
  an answer while its answered flag still stood for an earlier life of the peer, and come up
  before it knew the peer's current reset id. The side that answers while its own request is
  open sends that request again at once, so the deferred request does not wait for a period
  boundary.
* The kept bit of RS_ACK says whether the sender has a request of its own open, which is what
  the requester must know to wait for that request. The sender's kept state would not do,
  because a side can have closed its request without having been up, and a requester waiting
  for a request that never comes keeps the pair down.
* A pair is restarted only when it has been up since its last restart, so a pair that has
  not carried data is never restarted twice, whatever the number of requests.
* The epoch is incremented when the restart is decided, not when it ends.
* A ``RESYNC`` write restarts the requesting side at once, so both sides of a software
  restart increment the same pair epoch and agree on it.
* RS_CONF has no timer. A lost RS_CONF is repaired by the repeated RS_ACK, which is answered
  by another RS_CONF.
* The previous reset id is kept so that a late copy of a request from before the peer's last
  reset is ignored rather than taken as new.
* A new request that finds the receiver awaiting an RS_CONF, with no request of its own open,
  moves the epoch on by one where it would otherwise stay. The peer may have come up on the
  unconfirmed answer and sent data on that epoch before its reset, and such data must not be
  taken into the new run. A receiver with its own request open may be in a crossing, where the
  two answers must agree, so it keeps the epoch of the rule.
* The requester counts as up once its RS_CONF has been handed to the control generator, so
  that the RS_CONF is queued ahead of the first data packet.
* The RS_CONF that answers a late RS_ACK has a due bit of its own (reconf), which the up flag
  does not look at. The answer therefore leaves the pair up, and data from the peer is still
  taken while it waits.
* A ``TC_RESEND`` of zero turns the repeats off, as it does for tick-closes.

Tests
-----

The unit test (``make test``, ``dv/tests/resync``) joins two units through a channel that
delays, reorders, drops and repeats resync packets, and answers the restart requests after
random delays. It checks that a pair up on both sides has one epoch, and counts restarts.

================================ ================================================================
Test                             Case
================================ ================================================================
``both_reset_lossless``          Both reset, EPOCH 3 and 7: pair up at 7, no restart
``both_reset_equal_epochs``      Both reset with equal EPOCH, 30% loss and 30% repeats
``both_reset_lossy``             Both reset, 50% loss and repeats, delays up to 500 cycles
``one_side_reset``               Three resets of one side with new reset ids: the other side
                                 restarts once per reset and the epoch rises by one each time
``late_copies``                  Every packet of the last handshake delivered again late, and
                                 requests from before the last reset: no restart
``software_restart``             ``RESYNC`` on one side, then on both sides in the same cycle:
                                 one restart per side and request, epoch plus one
``crossing_resets``              A second reset of one side while its first handshake is open:
                                 one restart in all
``resets_in_turn``               Twelve rounds in which one side is reset and then the other
                                 before the pair is up again: the pair comes up every time
``mask_change``                  A peer taken out of the masks is down, and up again with its
                                 epoch and without a restart when it is put back
``resync_while_open``            ``RESYNC`` on one side while the other side's handshake after
                                 its reset is open: one epoch, at most one restart
``resend_period``                Requests to a silent peer repeat every ``TC_RESEND`` cycles
``reset_while_awaiting``         The higher side is up while the lower still awaits its RS_CONF,
                                 and the higher side is reset with the same ``EPOCH``: the new
                                 pair epoch is the old one plus one, no restart
``late_answer_confirmed``        Two late copies of the RS_ACK that closed each side's request:
                                 each is answered by one RS_CONF, the pair stays up on both
                                 sides in every cycle, nothing else is sent, no restart
================================ ================================================================

The message model of the handshake (``make model``, the protocol model chapter) found the two
faults named above in earlier rules. Its run ``resync`` removes every packet at a reset, as the
specification assumes, and finds no error. Its run ``resync_one_side`` keeps a data packet
across the next reset of its sender and found the stale packet that the new epoch of an
awaiting receiver now keeps out. With packets kept across any number of resets the model still
finds a stale packet from two resets back, which the specification excludes by the lifetime of
packets.

Assertions
----------

The unit checks its three handshakes, that a pair is up only while active and kept, that a
restart bit is set for the peer being restarted and never while the pair is up, and that dirty
implies kept. Covers mark crossing requests, repeats, late copies, restarts on request and by
software, the wait for the peer's request, a held software request and an answer that moves the
epoch on.
