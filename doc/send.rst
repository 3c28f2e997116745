Send side
=========

The send side (``thr_send``) keeps every packet that has been closed until a peer acknowledges
it. It assigns stream sequences, decides which packets the window admits, offers them to the
transmit scheduler, reads them back for the framer and retransmits them on a NAK or a timeout.
It contains seven blocks:

* the directory and free list (``thr_send_dir``), one entry of state, stream, sequence, length
  and emit tick per retransmit slot, in flops. The free-slot offer is in ``thr_send_dir_free``,
  the live counts of the window query in ``thr_send_dir_window`` and the backlog sums in
  ``thr_send_dir_backlog``.
* the send contexts (``thr_send_ctx``), one word per stream in a one-read one-write RAM behind a
  read-modify-write pipeline. Its input queues and issue are in ``thr_send_ctx_issue`` and its
  context update in ``thr_send_ctx_update``.
* the new-data queue (``thr_send_admit``), which keeps new packets in close order.
* the timer wheel (``thr_timer_wheel``).
* the peer control (``thr_send_peer``), which keeps the pause of every endpoint in flops and
  issues the per-peer and software operations on the contexts.
* the silence count (``thr_send_silence``), which fails the streams of an endpoint that has stopped
  acknowledging.
* the retransmit buffer (``thr_retx_buf``), the payload rows and descriptors with the read engine
  for the framer.

Types local to the block are in ``thr_send_pkg``.

Directory and free list
-----------------------

Each of the 256 slots is in one of six states.

============== =====================================================================
State          Meaning
============== =====================================================================
free           on the free list
assembling     taken by the assembler, not yet closed
parked         closed with a sequence at or past U + 32
queued         on the new-data or retransmit queue, or being read
in flight      sent, waiting for an acknowledgment or a timeout
held           due for transmission while its endpoint is paused
============== =====================================================================

Two flags go with the state. ``acked`` marks a queued slot that an acknowledgment covered. Such a
slot stays queued until its read ends, and is then freed. ``retx_pending`` marks a slot chosen
for retransmission that is not yet on ``retxq_*``. An acknowledgment frees such a slot at once,
because nothing outside the directory points at it. ``fresh`` marks a packet that has not yet
been read for its first transmission, and ``excused`` a slot of an endpoint that was blocked
when the slot was closed or when the block last changed. ``exempt`` marks a slot whose emit tick
lies before the release tick kept for its endpoint (see Peer control). It is set at the close
and set again for every slot of the endpoint when an RNR raises the release tick. It is only
read together with the endpoint's ``exempt_ok`` bit, so a flag left over from a forgotten tick
has no effect. ``renew`` marks a held or in-flight slot that the last raise made exempt (every
exempt one when no tick was kept before). It is cleared when the slot is queued for any
transmission, so a second raise before the resend walk has reached the slot keeps the mark.

The free list is the set of free entries. The slots are searched in eight groups of 32. Each
group registers its lowest free slot that is not already held, and every cycle the lowest group
with a candidate pushes it into a four-entry offer queue and marks it held. The group that pushes
leaves its own candidate out of the next search, so a group can push in consecutive cycles. The
head of the queue is offered on ``slot_valid_o`` and ``slot_id_o`` until ``slot_take_i``,
except while the backlog bound holds offers back (see below). The slot at the head does not
change until it is taken. One slot can be taken every cycle.

A take is registered before it reaches the directory. The entry becomes assembling and loses its
held mark one cycle after the take, which is long before the close of that slot can reach the
directory. A slot freed by an acknowledgment can be offered two cycles later at the earliest.
``free_slots_o`` is a population count over two register stages. It counts held slots as free,
lags an acknowledgment by two cycles and a take by three.

Every cycle the directory answers two matches over all entries:

* the context match compares (stream, sequence - base) with a 33-bit mask, optionally together
  with every sequence before the base. A cumulative acknowledgment A uses base A with all
  sequences before it, a SACK adds its bitmap at base A + 1 (the sequences before A only when A
  is taken), a NAK uses base F with the mask {bitmap, 1}, and a timer expiry uses base U with a
  mask of 1. Acknowledgments free or mark the covered slots. NAKs and expiries move covered
  in-flight slots to queued with ``retx_pending``, only the exempt ones when the request says
  so. A slot already queued is not queued again, so each listed packet goes out once.
* the release match looks up one (stream, sequence) for the new-data queue, a parked slot for a
  window release, or a held or in-flight slot for a resend at the end of a pause.

A failure or a pair restart frees every slot of a stream with base N and all sequences before
it. A failure after an uncorrectable context error matches on the stream alone.

One ``retx_pending`` slot per cycle moves into the ``retxq_*`` output register, lowest slot
first. The lowest one is found with a prefix OR of log depth over the 256 slots.

Send contexts
-------------

A context holds N (next sequence), U (oldest unacknowledged sequence), the retry count, the
deadline, the on-wheel bit, the failed bit, the SKIP-wait bit and the wheel generation of its
last insertion. While the SKIP-wait bit is set the deadline is the time of the next SKIP
request. For the tick-close reads it also holds the emit tick of its last close, the first
sequence closed with that tick and the number of packets closed in the tick before it (10 bits,
saturating), and for a damaged word four copies of the top two bits of N. The release point of parked packets is not stored, because it is always
min(U + 32, N). The current timeout is not stored either. It is ``base_timeout`` shifted left by the retry count (at most 7), saturated at
2^20 - 1 cycles. Deadlines and the wheel use a 22-bit cycle count.

Close, acknowledgment, sequence read and timer check requests wait in two-entry input queues.
One operation per cycle is issued, in this priority: acknowledgment, sequence read, timer check,
peer control operation other than a rearm, close or marker, rearm. Two exceptions keep every
class moving. A read that went in the cycle before yields when a timer check, peer operation or
close waited in that cycle (a held marker included), and a read that was held in the cycle
before goes ahead of an acknowledgment. Reads and acknowledgments therefore each keep at least every other issue slot
whatever else is waiting, and a read takes every slot that no acknowledgment needs while
nothing else waits. An acknowledgment waits at most one cycle for a read, so reads do not make
``ack_ready_o`` drop while acknowledgments arrive at most every other cycle (by reasoning, not
measured). With a read accepted in every cycle that the queue has room
and acknowledgments offered in every cycle, the k-th read of a tick-close (from 0) is answered
within 6 + 4k cycles of the first request (``read_keeps_its_share``, ``make test``). An
operation is issued only while the new-data queue, the wheel's insertion queue and the SKIP
queue have room for it and for every operation already in the pipeline, so the pipeline never
stalls.

A sequence read carries the tick of the tick-close build that issues it (``seq_rd_tick_i``) and
answers as of the marker of that tick. A close that takes a sequence with an emit tick other
than the last one of its stream records that tick and its own sequence as the first of it, and
keeps the number of packets closed with the tick before as a count (zero when the recorded tick
was not the one before). With t the read's tick and L the recorded tick, a read returns N when
L is not after t (modulo 2^16, as for any tick), the first sequence of L when t is L - 1, and
that first sequence less the count otherwise. Emit ticks rise with the sequence, so the read
lists every packet up to the marker of its tick and none after it while the stream has closed
packets in at most two ticks after t.

The issue keeps that condition. The builder drives ``seq_rd_busy_i`` while a build still has
reads to offer, with their tick on ``seq_rd_tick_i``, and offers the reads of its builds in tick
order. A marker is not issued while a queued read, or a read still to be offered, is for a tick
before that of the last marker issued, nor within three cycles after another marker. The queued
reads are judged from the queue head and the read pushed in the cycle before, which stand for the
whole queue because reads are queued in tick order. The builder registers a marker from S3, so a
build it starts up to three cycles after the marker's issue carries the tick before. The gap
between markers lets that build show as busy before the next marker can pass its reads. At most
one marker therefore passes a read, and the closes issued before it have emit ticks at most two
after the read's tick (``read_exact_across_two_markers`` and
``read_exact_after_markers_in_a_row``, ``make test``). The wait lasts until the build's last read
has been issued, at most two cycles per read. Reads do not wait for closes queued before them,
because every close of the read's tick came before its marker, which has left the pipeline
before the builder issues the read.

============ =============================================================================
Stage        Work
============ =============================================================================
S0           arbitration, context RAM read
S1           RAM data returns, forwarding sources are chosen
S2           context update from the RAM word or a forwarded word
S3           context write, directory match and close write, pulses and queue pushes
============ =============================================================================

An operation in S2 takes the newest of the words written by the operations one, two and three
ahead of it. Their writes are not yet visible to its S0 read, because the RAM returns the old
word when a read and a write meet on one address. The words of the operations two and three
ahead are merged with the RAM word in S1, so S2 only chooses between that word and the word in
S3. Back-to-back operations on one stream therefore see each other's results.

The timer values that do not depend on the context are formed beside the context update: the
restart time now + ``base_timeout`` and, for each retry count, the deadline and insertion time
after an expiry. The seven backed-off timeouts are registered from ``base_timeout``, so a new
value takes effect one cycle later.

============ =============================================================================
Operation    Context update in S2
============ =============================================================================
close        the packet takes sequence N and N becomes N + 1. It is admitted when N - U is
             below 32 and no SKIP is awaited, otherwise it is parked. A stream that was idle
             (U = N) and awaits no SKIP restarts its timer at ``base_timeout`` with the retry
             count cleared, and is inserted in the wheel if it is not on it.
             ``chg_valid_o`` pulses in S3. On a failed stream the close takes no sequence,
             its slot is freed and ``fail_drop_o`` reports its events.
marker       no change. ``mark_valid_o`` pulses in S3, after every close ahead of it has
             written its context.
sequence     no change. ``seq_rsp_valid_o`` pulses in S3 with N as of the marker of the
read         read's tick (see above).
ACK_CUM      taken when 0 < A - U <= N - U, otherwise ignored. U becomes A, the timer restarts
             at ``base_timeout`` and the retry count is cleared. Parked sequences from
             U + 32 up to min(A + 32, N) are released.
ACK_SACK     as ACK_CUM. The bitmap frees its slots whether A is taken or not, and only a
             taken A (or A equal to U) frees the sequences before it. No slot is freed
             while a SKIP is awaited.
ACK_NAK      no change. The listed in-flight packets are queued for retransmission. While
             the endpoint is paused only the exempt ones are (the packet at U when the NAK
             begins at U, the others only while the release tick is settled), and none
             while its pair is down.
ACK_SKIP     taken when a SKIP is awaited and A equals U. The SKIP-wait bit is cleared. On a
             stream that is not failed the timer restarts and parked sequences from U up to
             min(U + 32, N) are released.
timer check  a stream with nothing unacknowledged and no SKIP awaited leaves the wheel. A
             deadline still ahead is inserted again at min(deadline, now + ``base_timeout``).
             At an expired deadline, in this order: a stream awaiting a SKIP asks for it
             again and its deadline becomes now + ``tc_resend``. A stream whose endpoint is
             quiet (paused, or its pause ended less than ``base_timeout`` ago) is inserted at
             now + ``base_timeout`` with nothing else changed and pulses
             ``paused_expiry_o``, and its packet at U is queued if it is in flight and
             the pair is up. A stream at retry count 7 fails. Otherwise the packet with
             sequence U is queued, a retry is counted, the deadline becomes now plus the
             doubled timeout, the stream is inserted at now + ``base_timeout`` and
             ``timeout_o`` pulses.
resume       at the end of a pause or at an RNR. A range from U to min(U + 32, N) enters
             the new-data queue, which sends every held or in-flight slot in it again, or
             while the endpoint is paused the packet at U and the exempt slots that are
             held or marked ``renew``.
clear        a failed stream is cleared, awaits a SKIP, asks for it and goes on the wheel
             with its deadline at now + ``tc_resend``. Other streams are left as they are.
restart      the stream is set to N = U = 0 with no failure, retry or SKIP state, and every
             slot of it is freed.
fail         after an uncorrectable error in the retransmit buffer. A stream that is not
             failed fails, and goes on the wheel if it is not on it.
silent       one step of the walk over the streams of a silent endpoint. A stream with
             unacknowledged or parked packets (U differs from N) fails as at the retry limit
             but logs no RETRY_LIMIT, because the peer control logs EP_SILENT for the
             endpoint. A stream with nothing outstanding, failed streams included, is left as
             it is.
rearm        one step of the wheel rebuild. A stream that is on the wheel by its context but
             was last inserted before the flush is inserted at min(deadline,
             now + ``base_timeout``).
============ =============================================================================

A failure sets the failed and SKIP-wait bits, sets U to N, clears the retry count, frees every
slot of the stream, asks for SKIP (stream, N) and pulses ``stream_fail_o``. Only a failure at
the retry limit logs RETRY_LIMIT here, because the other causes are logged where the error is
seen or by the peer control. The stream stays on the wheel for the SKIP requests. A stream that fails while its timer
is on the wheel asks for its first repeat at that timer's check, which is at most
``base_timeout`` cycles away, and every ``tc_resend`` cycles after that.

Every insertion writes the current wheel generation into the context. Every operation inserts
with it, so a stream that is inserted after a flush is never inserted again by the sweep.

Memory errors
-------------

================== ==============================================================================
RAM                Outcome of an uncorrectable error
================== ==============================================================================
descriptor, row    logged by the retransmit buffer as RETX_ECC, and a fail operation is queued for
                   the stream (four entries)
context            the operation fails the stream instead of doing its work, with its slots
                   matched on the stream alone, and starts a wheel rebuild because the on-wheel
                   bit cannot be trusted. U and N become the middle of the quarter after the
                   one that holds N, from the majority of N's top two bits and their four
                   copies, and the SKIP carries it. A close on such a word drops its packet.
                   An operation that takes a newer word from the pipeline fails the stream in
                   the same way, unless an operation ahead of it has met the same damaged word
                   (its word carries a flag for that) or the stream has failed already.
                   A sequence read fails the stream in the same way, writes the word back and
                   answers with the new N. Markers do not use the word. A restart frees the
                   slots on the stream alone and rewrites the word.
wheel head or link the list being read ends there, and a wheel rebuild starts
================== ==============================================================================

A rebuild flushes the wheel in one cycle: every head is marked empty, the walk state is cleared,
and the insertion and due queues drop every entry queued before the flush (see Timer wheel). The
peer control then issues one rearm operation per stream, 2,048 at full size, at the
lowest priority. A rebuild request that comes while a sweep runs is held until the sweep
has ended, and then flushes and sweeps again. The context generation is one bit, so two
flushes before the sweep reaches a stream would make the stream's entry from before them look
current, and the stream would stay off the wheel with its on-wheel bit set. Insertions whose
context write came before the flush are dropped with the rest and put back by the sweep.

SKIP requests wait in an eight-entry queue for ``skip_ready_i``. RETRY_LIMIT and RESYNC_LOSS
records wait in a four-entry queue behind the memory error records, which are logged first. A
record that finds the queue full, and a memory error record that meets another one in the same
cycle, is lost. ``err_lost_o`` carries the number of records lost in the cycle, up to three.

Peer control
------------

Each endpoint has a pause counter and a quiet counter in flops. An RNR is registered and then
compared with the pause counter of its endpoint, and a longer pause replaces it. The endpoint is
blocked while its pause counter is not zero or its pair is not up (``pair_i``). When the pause
counter reaches zero the quiet counter is loaded with ``base_timeout``, and when the endpoint
stops being blocked a resume is noted for it. A pair that comes up loads no quiet time, because
nothing was refused.
The endpoint is quiet while it is blocked or its quiet counter is not zero.

Each endpoint also keeps the release tick of its newest RNR and a valid bit (64 x 17 flops). An
RNR raises the kept tick when its own tick lies after it or no tick is kept, and the valid bit
clears when the endpoint is no longer quiet. A raise sends the endpoint and the new tick to the
directory one cycle later, which sets ``exempt`` on the slots of the endpoint, and ``renew`` only
when the RNR leaves the endpoint paused. The
per-endpoint ``exempt_ok`` bit is the valid bit delayed by one cycle, so a tick taken afresh
exempts nothing until the directory flags have caught up. A tick that rises while valid only
widens the set of exempt slots, so the one-cycle lag of the flags can hold a packet that is
already exempt but never release one that is not. Every RNR that leaves its endpoint paused
also notes a resume. While the endpoint is paused, the range of that walk sends its first slot
(the packet at U) again, and any other slot that is exempt and either held or marked ``renew``.
An exempt slot in flight without the mark stays in flight, and a slot that is not exempt is
moved to held. A pair that is down holds every packet, exempt or not.

Every change of an endpoint's block is passed to the directory, one endpoint per cycle and two
cycles late, so that a NAK, expiry or close still in the context pipeline is caught. The
directory sets or clears ``excused`` on every slot of the endpoint, and when the endpoint has
become blocked, its retransmissions that are not yet on ``retxq_*`` go back to in flight,
except those that are exempt while the endpoint's pair is up and its tick settled.

An acknowledgment whose endpoint's pair is not up is taken on ``ack_*`` and dropped before the
input queue, because it may come from before a restart of the pair and must not free a slot of
the new epoch.

The peer control issues one operation per cycle into the context pipeline, in this priority:
the 32 operations of a walk (a pair restart, then a silent endpoint, then an endpoint with a
resume noted, lowest endpoint first), a fail from the retransmit buffer, a clear from
``STREAM_CLEAR``, and the rearm steps of a wheel rebuild. A restart is accepted only between
the operations of other endpoints. ``restart_done_o`` pulses when the last restart operation leaves
S3, and RESYNC_LOSS is logged then if any of the 32 streams had an unacknowledged packet.

A resume walk stops one cycle after its endpoint ends a block, because the end comes late from
the RNR compare and is registered before it reaches the operation offer. The end notes a full
walk, which starts afresh from the rotated core, and the entries the stopped walk has queued,
including the one issued in the cycle of the end, are dropped as stale by the new-data queue. A walk noted by an RNR that has not started
when the pause ends is the same walk as the one the end notes, so it runs once and in full.

A restart walk goes from core 0 to core 31. A resume walk starts at the core after the last one
whose resend range loaded a packet into ``newq_*``, which is kept per endpoint (core 0 after
reset), and wraps from 31 to 0. A peer whose refusals keep the pauses chained leaves only short
gaps between them, and each gap resends only the first few packets of the walk. With a fixed
start the streams of the high cores would never be resent, and the peer could wait for them
forever to release a tick. The walk reports the cores it has not yet visited, so that the
context pipeline can hold the new packets of those streams.

Endpoint silence
----------------

The silence count (``thr_send_silence``) reads one directory entry per cycle, so a scan of the
256 slots takes 256 cycles and is the step of the count. Between two visits of an endpoint two
flags are gathered in flops: ``busy``, set when the scan finds a slot of the endpoint that was sent
and is neither acknowledged nor fresh or that is held, and ``alive``, set by a cycle in which the
endpoint is paused by an RNR and by a slot of the endpoint freed by an acknowledgment. A pair that
is down does not set ``alive``, so an endpoint that never comes up cannot hold its slots. The directory reports every
slot freed by the context match, and a failure, which frees through the same match, is masked
with the registered fail pulse of the same cycle.

Each endpoint is visited once per scan, at the slot index equal to its number, so one
incrementer serves all the 17-bit counts. A visit clears both flags and, in the next cycle,
writes zero when ``alive`` was set or ``busy`` was clear, and the count plus one otherwise. When
the new count reaches the limit, the timeout rounded up to whole steps plus one, the count is
cleared and the endpoint is noted as silent.

The peer control walks the 32 streams of a silent endpoint from core 0 with OP_SILENT, ahead of
resume walks and behind pair restarts. At the start of the walk ``ep_silent_o`` pulses and an
EP_SILENT record waits beside the record queue for a cycle in which the contexts push nothing.
The next silence walk waits until that record has gone in, so none is lost.

Backlog bound
-------------

The directory sums the flits, header included, of every parked or queued slot with ``fresh``
set and ``excused`` clear, in three register stages (8 slots, 32 slots, all), so the registered
sum shows a close three cycles after it is written. A second count holds the flits of the closes
taken at ``close_valid_i`` that the registered sum does not show yet (those in the context
pipeline and the last three written). A third count holds the closes that the assembler has
queued and not yet handed to ``close_valid_i``. The assembler reports them on ``close_new_i``
(one bit per close lane, markers left out) from a flop, in the cycle after it decides them, and
each counts as a packet of 8 flits, because its size is known only at the port. The flag of the
bound is registered from the sum, the two counts and the close taken in the same cycle, in three
versions for zero, one or two new closes, and ``close_new_i`` selects among them after the
register. No slot is offered in the cycle after the assembler decides a close that brings the
backlog to 540 flits or more, so only the packets open in that cycle can still close. While the
flag is set ``slot_valid_o`` is low, an offer already shown included, because the assembler takes
a slot only when it opens a packet. A close of fewer than 8 flits can hold the offers back for a
few cycles while it is in the assembler's close stages, until the port gives its size.
A change that raises the sum other than by a close (an endpoint that is no longer blocked, a
resend at the end of a pause, a held packet released at U) reaches the flag when the registered
sum shows it, four cycles later, so a packet opened in those cycles can close above the bound.
Such changes come with every peer event under load, and a hold of the offers on each of them cut
the rate of new packets. The bound
is a total because the slot offer is shared: the assembler takes a slot before it knows the
stream of the packet, so a bound per endpoint could only be enforced by holding back every
endpoint as well. Parked packets count because they are the backlog that grows when the link
or the peer falls behind (closes of admitted packets stop at the new-data queue by themselves),
and tick-closes list them. Slots of a blocked endpoint are excused, so that a pause or a pair
that is down never holds back the other endpoints. An endpoint that stops acknowledging
without an RNR still holds the others back once its parked packets reach the bound, until its
streams fail.

The directory also drives ``age_hold_o`` to the assembler, registered, while the sum is at the
bound or fewer than 32 slots (half the open assemblers) are free. The assembler then holds its
age closes, because a packet closed by age could not leave sooner and would take a slot with
few events. Packets still close when full, at a tick marker or by eviction.

For the work-conserving age close the send side also drives ``close_gate_o`` and answers a window
query. Every field of ``close_gate_o`` comes from a flop:

============== ===================================================================================
Field          Meaning
============== ===================================================================================
``paused``     per endpoint, blocked by an RNR pause or a pair that is down (the peer control's
               block)
``below_mark`` the flits, header included, of queued slots with ``fresh`` set and ``excused``
               clear are below ``cfg_i.low_mark``, summed in the same three stages as the backlog
``slots_low``  fewer than 32 slots are free, as for ``age_hold_o``
============== ===================================================================================

``win_open_o`` answers ``win_stream_i`` one cycle later. It is set when the stream has fewer
than 32 live slots (parked, queued, in flight or held, and not acknowledged), so that its next
close would not park. The directory keeps this count per stream in flops. The operation in S3
adds one for a close that takes a sequence and, one cycle later, subtracts the slots that its
match freed or marked acknowledged, counted in groups of 32 in the cycle of the match. The
query takes the count written by that update when it is for the same stream, so the answer is
exact for the directory of the query's cycle. A packet freed by a SACK above U leaves a hole
that is no longer counted, so a stream with such holes can be shown open although its next close
parks. When the assembler keeps its candidate (``win_keep_i``) the answer is for the stream of
the cycle before, which the directory keeps as well. Both streams are answered and the choice is
made after the registers. ``age_hold_o`` stays until the assembler takes the gate.

New-data queue
--------------

Admitted closes and released ranges enter one eight-entry queue in pipeline order. A close entry
goes straight to the ``newq_*`` register. A range entry is taken apart one sequence per cycle
with the release match, and each slot found moves to queued. New data of a stream therefore
leaves in sequence order. A slot freed by an acknowledgment is skipped. An entry whose endpoint
is blocked moves its slot to held instead, without waiting for the ``newq_*`` register.

The head of the queue is the only point where new data is checked against the block, so an entry
is also held when its endpoint was blocked at any time after the context pipeline read its stream
(S1), even if the block has ended by the time it reaches the head. The resend at the end of that
block is issued after the entry and comes behind it in the queue, so the entry must not leave
before the held packets of its stream. For the same reason an entry is held while a resume has
been noted for its endpoint and the resume walk has not yet passed its stream.

A resend entry is stale when its endpoint has ended a block in or after the cycle before the
context pipeline read the block for it in S1. The queue takes the ends registered by the peer
control and keeps them for three cycles in all, to cover the entries still in S1 to S3, and marks
the queued entries of an endpoint at its end. A stale entry is
popped whole without a directory search, because the full walk noted at the end resends every
stream.

A held slot that an acknowledgment makes the packet at U, while its endpoint is paused with its
pair up, is marked for release in the directory. The directory finds it in the match of that
acknowledgment, as the slot at offset zero from the new U. One marked slot per cycle, lowest
first, moves to queued into a release register, and the queue loads that register into
``newq_*`` ahead of its own head. A range search does not see a marked slot, so the slot is never
loaded twice.

An exempt entry is not held by the pause. A close entry carries its exemption from S2, worked
out from the release tick and ``exempt_ok`` read at S1 together with the resume state, and a
close that finds its stream idle is the packet at U and exempt in any case. A slot found by a
range uses its directory flag, and the first slot of a resend range is the packet at U. The hold or skip of a found slot is decided in the
directory from the slot's own flags and the entry's bits, so the search result never reaches the
queue's advance. A range therefore waits for room in the ``newq_*`` register unless every slot
it finds is held for certain. An exempt entry is still held while its pair is down
or was down since S1, and while a resume walk has not yet passed its stream. Emit ticks rise
with the sequence within a stream, so the packets before an exempt one are exempt as well, and
a held one among them only exists when its exemption came with a later RNR. That RNR noted a
resume, so the entry either waits for the walk or finds the walk's range ahead of it in the
queue, and new data still leaves in sequence order.

Timer wheel
-----------

The wheel has 1,024 slot heads and a next pointer per stream, each in a single-port ECC RAM, and
1,024 head-valid flops. A stream is on the wheel at most once. Its check time T is rounded up to
the next multiple of 8 cycles, so the stream is never checked before T. An insertion into a slot
whose head is known empty writes the head in one cycle. Otherwise the head is read and written
back with the new stream in front, and the old head goes into the stream's next pointer.
Insertions wait in an eight-entry queue whose head is moved into a register before it is used,
so an insertion reaches the head port two cycles after it is queued at the earliest.

The cursor is the cycle count divided by 8. The walk reads the head of each slot the cursor has
reached and walks its list at one stream per cycle into a four-entry due queue. The head of the
following slot is read while a list is walked. An insertion into a slot that the walk has
already read goes to the next slot to be read. Insertions are clamped to 7,168 cycles ahead, and
a stream whose deadline is further away is checked and inserted again.

A flush marks every head empty and clears the walk. The entries that the insertion and due
queues hold at a flush are counted, not tagged: each queue keeps the number of old entries at
its front, and the insertion queue marks its head register old. Old entries are dropped one per
cycle as they reach the head, so flushes in any cycles, back to back included, leave none of
them current. A due stream already shown on ``due_valid_o`` is kept through a flush to end its
handshake, and the old entries behind it are dropped after it is taken.

Retransmit buffer
-----------------

============== =============== ================ ===========================================
Memory         Words x bits    Kind             Access
============== =============== ================ ===========================================
payload rows   1,024 x 256     ECC, 1 port      write on even cycles, read on odd cycles
descriptors    256 x 55        ECC, 1 port      read per request, assembler writes otherwise
contexts       NUM_STREAMS x   ECC, 1R1W        one read and one write per cycle
               112
wheel heads    1,024 x 12      ECC, 1 port      walk and insertion
next pointers  NUM_STREAMS x   ECC, 1 port      walk and insertion
               12
============== =============== ================ ===========================================

A read request is registered, then reads the descriptor and looks up the directory. The result
enters a two-entry information queue. ``desc.nflits`` in ``rd_info_o`` is the length held in the
directory, so the flit count never depends on a descriptor that could not be corrected. A live
slot without an ECC error also enters a two-entry job queue. Rows are read on the odd cycles
while the four-flit buffer holds at most two flits, so a packet streams one flit per cycle and
the next packet's information is ready before the current payload ends.

The read ends when the last row has been read. The slot then returns to in flight, or is freed
if it was acknowledged meanwhile. A slot read as dead (``live`` = 0) and a descriptor with an
uncorrectable error send no flits and end the read at once. An uncorrectable error in a
descriptor or a row is logged as ERR_RETX_ECC with the stream as id and the emission tick of the
descriptor. A row with such an error goes out as read. In both cases the stream of the slot
fails.

Port timing
-----------

=================== ========================================================================
Ports               Timing
=================== ========================================================================
init_done_o         high once every RAM has finished its sweep. Nothing is accepted before
                    ``init_done_i``.
slot_*              offer held until taken, one take per cycle
row_wr_*            ready on alternate cycles
desc_wr_*           ready unless a descriptor is read in that cycle
close_*, ack_*,     two-entry input queues. ``ack_ready_o`` drops when the new-data queue or
seq_rd_*            the wheel's insertion queue is nearly full. ``seq_rd_busy_i`` is high while
                    the builder has reads left in its current build.
newq_*, retxq_*     registered outputs
rd_req_*            one request per cycle while the information and job queues have room
rd_info_*           first information three cycles after the request
rd_flit_*           first flit two to three cycles after the information, then one per cycle
chg_*, mark_*,      one-cycle pulses from S3, four cycles after the request is accepted
seq_rsp_*
timeout_o           pulse from S3 of the expiring timer check
ecc_*, err_*        registered, one record per cycle. When several RAMs fail in one cycle the
                    retransmit buffer's error is logged and the others only pulse
                    ``ecc_unc_o``.
stream_fail_o       pulse one cycle after S3 of the failing operation
close_gate_o        registered, two to four cycles behind the directory
win_stream_i,       answer registered one cycle after the query
win_open_o
ep_silent_o         pulse at the start of the walk of a silent endpoint
rnr_*               one RNR per cycle, no ready
skip_*              eight-entry queue
stream_clear_*      two-entry queue, one write per cycle, no ready
restart_*           ready while no per-peer operation is being issued, ``restart_done_o``
                    pulses after the last context write of the restart
pair_i              registered before use
paused_expiry_o     pulse from S3 of the expiring timer check
fail_drop_o         events of the dropped packet, one cycle after S3 of its close
=================== ========================================================================

Recovery latencies
------------------

The figures below were measured by the send unit test (``make test``) with an idle framer.

================================================ ============ ============
Path                                             Design bound Measured
================================================ ============ ============
NAK accepted on ``ack_*`` to ``retxq_valid_o``   6 cycles     6 cycles
deadline to ``retxq_valid_o``                    17 cycles    11 to 13
================================================ ============ ============

The timer bound holds for the first stream of a slot list while acknowledgments leave the
pipeline free. Each stream walked ahead of it in the same walk adds up to two cycles, each
insertion that takes the head or link port meanwhile adds one, and each acknowledgment issued
ahead of the timer check adds one. The wheel testbench checks the bound of 12 cycles from
deadline to ``due_valid_o`` plus these terms.

Known issues
------------

* The unit tests plant uncorrectable errors in the contexts through the injection port, and in
  the descriptors and wheel heads by damaging the stored code words in the memory models.
  Uncorrectable payload rows and wheel links are not tested. ``ecc_rebuilds_in_a_row`` damages
  a context a few cycles after the wheel heads, so that the second rebuild is asked for while
  the first sweep runs, and requires every stream in flight to be resent.
* A rebuild held behind a running sweep leaves a damaged wheel in use for up to one sweep.
* The wheel takes at most one insertion every cycle into empty slots and one every two cycles
  into occupied ones. A burst of re-insertions faster than that waits in the insertion queue,
  and a deadline that passes meanwhile fires at the next slot read after the insertion.
* An acknowledgment that is accepted before the close of the packet it covers reaches the
  pipeline first and is ignored as stale. A peer cannot acknowledge a packet that was not sent,
  so this needs a receive side that runs ahead of the transmit side.
* A change of ``base_timeout`` applies to a stream when it is next inserted in the wheel.
* NAK pacing is not built.
* While an endpoint is paused its held packets keep their slots, so a long pause can use up the
  free slots and then holds back every endpoint until it ends.
* The backlog bound does not limit packets that are already open in the assembler when it is
  reached, as the interface specification allows.
* A pause is applied at the head of the new-data queue. Packets already handed to the
  scheduler, up to the backlog bound of unsent flits, still leave during the pause.
* The count of packets closed in the tick before a stream's last close saturates at 1,023. A
  read for t - 2, with t the tick of the last close, on a stream that closed more packets than
  that in tick t - 1 lists some packets of t - 1, and the assertion ``read_lists_no_later_tick``
  fails. This needs a build that starts more than 1,023 closes of one stream after its marker
  (found by reasoning, no test).
* The emit tick of a stream's last close is compared with the read's tick modulo 2^16. A
  stream still listed in a tick-close whose last close lies more than 32,767 ticks before the
  read's tick would leave the packets of that close's tick out of the list (found by reasoning, no
  test).
* Exempt slots of a paused endpoint stay excused from the backlog bound, although their new data
  leaves during the pause.
* Every RNR that leaves its endpoint paused starts a walk over the 32 streams of that endpoint,
  which sends the packet at U of each stream again. The load this adds under chained RNRs was
  not measured at unit level.
* A packet released at U by an acknowledgment waits at most two cycles in its register, and it
  is handed to the scheduler even when the pair of its endpoint went down in those cycles. The
  framer drops it then (transmit back end chapter).
* A range of the new-data queue waits for room in the ``newq_*`` register during a pause even
  when every slot it finds is then held, so a scheduler that does not take new data slows the
  resend walks of paused endpoints.

