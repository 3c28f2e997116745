Formal proofs
=============

The proofs cover the units whose faults a random test reaches least easily: the common FIFO
(``thr_fifo``), which carries every queue of the block, the error log (``thr_err_log``),
whose overflow count must account for every report it could not keep, the transmit credit
counters of the scheduler (``thr_tx_sched``) together with the framer (``thr_framer``) that
loads the flits they count, and on the send side the context update (``thr_send_ctx_update``)
and the retransmit slot directory (``thr_send_dir``) with the new-data queue
(``thr_send_admit``). Each proof pairs the unit with a small reference model in a
wrapper under ``dv/formal``. The wrapper drives the unit's inputs freely after a reset in the
first cycle and compares the unit with the model every cycle. SymbiYosys reads the RTL through Yosys with ``read_slang`` and ``SYNTHESIS``
defined, so the RTL's own concurrent assertions are left out and the proofs rest on the
wrapper's immediate assertions only.

``make formal`` runs every task below except ``pairdown`` and ``reach`` of ``retx_slot``, writes
each run to ``build/formal/<file>_<task>`` and its log to ``build/formal-<file>_<task>.log``,
and fails on any result other than the one expected. The two bounded runs of ``retx_slot`` take
2 and 11 minutes on a directory of 64 slots, which the target's time in CI cannot take. They
are run by naming them, as in ``make formal FORMAL_TASKS=retx_slot:pairdown``. The whole target took
332 s on the shared machine under load (load average about 28), 249 s of them in task ``slots``
and 48 s in task ``records``. The Time column gives process time.

========== ======== ================= ========================= ============ ========
File       Task     Size              Mode                      Result       Time
========== ======== ================= ========================= ============ ========
fifo       depth4   4 entries, 4 bits k-induction, depth 6      proved       < 1 s
fifo       depth3   3 entries, 4 bits k-induction, depth 5      proved       1 s
err_log    count4   16 entries,       k-induction, depth 2      proved       < 1 s
                    4-bit count
err_log    count3   16 entries,       k-induction, depth 2      proved       < 1 s
                    3-bit count
err_log    count2   16 entries,       k-induction, depth 2      proved       < 1 s
                    2-bit count
err_log    records  16 entries,       k-induction, depth 2      proved       71 s
                    8-bit count
tx_credit  typical  router of 32 and  k-induction, depth 8      proved       7 s
                    16 credits
tx_credit  minimum  router of 8 and   k-induction, depth 8      proved       6 s
                    5 credits
tx_credit  reach    router of 8 and   cover, depth 24           all six      11 s
                    5 credits                                   reached
send_ctx   window   context update    k-induction, depth 2      proved       5 s
send_ctx   wheel    context update    k-induction, depth 2      proved       1 s
send_ctx   reach    context update    cover, depth 2            all eight    2 s
                                                                reached
retx_slot  slots    64 slots          k-induction, depth 2      proved       147 s
retx_slot  pairdown 64 slots          bounded, depth 12         fails as     109 s
                                                                expected
retx_slot  reach    64 slots          cover, depth 12           all seven    633 s
                                                                reached
========== ======== ================= ========================= ============ ========

FIFO
----

The model is a queue with its head in slot zero. Each cycle the wrapper asserts that the
fill level equals the model's, that ``push_ready_o`` and ``pop_valid_o`` follow from it, and
that ``pop_data_o`` equals the model's head whenever ``pop_valid_o`` is high. Together these
mean that nothing pushed is lost, nothing is returned twice and the order is kept. For the
induction step the wrapper also asserts that both pointers stay below the depth, that their
distance equals the fill level modulo the depth, and that each occupied slot of ``mem_q``
holds the model's entry at the same position. Depth 3 is proved as well because the pointers
of a depth other than a power of two have unused values.

Error log
---------

The model keeps its own copy of the log and its own overflow count. Every report that is not
logged adds one to the count: each valid report beyond the one that is logged, each report
refused by a full log and each loss counted on ``err_lost_i`` (up to three per source and
cycle). The count is cleared by
``clear_overflow_i`` (losses in the clearing cycle count after the clear) and saturates at the
counter's maximum. The wrapper asserts that the count, the overflow count,
``logged_o`` and ``lost_o`` match the model. Task ``records`` also compares ``head_o`` and the
stored records with the model, where a report in a cycle with several sources takes the record
of the lowest source. With the stored records held to the model it is 2-inductive, so it
covers the full and the overflowing log as well.

Tasks ``count3`` and ``count2`` build the overflow count narrower than the loss count of one
cycle (up to 19 with five sources). The sum in the log is as wide as the wider of the two plus
one bit, so a saturated count stays saturated however many reports are lost. The shipped
register block uses 8 bits.

Transmit credits
----------------

The wrapper joins the scheduler, with queues of four entries, and the framer as the transmit
back end joins them, and leaves every other input free: queue entries, packet information and
flits, control and tick-close headers with any flit count, and ``init_done_i``. Packet
information is assumed only while the scheduler holds a tag, as the send side answers reads
in order. A router model per channel holds the flits it has taken and the credits it still
owes. It owes its whole buffer after reset, a flit may leave its buffer in any cycle, and a
credit pulse is assumed only while it owes one.

Each cycle the wrapper asserts, per channel:

* the counter never exceeds the advertised credits and is never zero when a flit is loaded,
* the counter, the flits in the router and the credits owed add up to the advertised credits,
  and the counter moves by exactly the credit pulse minus the flit loaded of the cycle before,
  so every returned credit is counted once,
* a data packet, a tick-close and a one-flit control packet are granted only with credits for
  all their flits, and at most one of them per cycle.

For the induction step it also asserts that the router's two counts stay within the
advertised credits, and that while a packet is on the link no grant is made and the counter of
its channel covers its remaining flits. Task ``typical`` uses the block's own buffer sizes,
task ``minimum`` the smallest router the specification allows (8 and 5 credits), and task
``reach`` shows that the proofs are not vacuous: it reaches a grant of a seven-flit data
packet and of a five-flit tick-close, the last credit of each channel taken by a flit, a
control grant with every credit of VC1 at hand, and a data packet held back for credits.

Send window and wheel bit
-------------------------

The context word of a stream is only changed in the update stage of the context pipeline
(``thr_send_ctx_update``), one operation at a time. The wrapper gives that stage any operation,
any word and any endpoint state, and assumes of a word from the pipeline, or from the RAM
without an uncorrectable error, what every written word keeps: N - U below 2^15 - 1, no
failure while packets are outstanding, and the on-wheel bit set while packets are outstanding
or a SKIP is awaited. A word with an uncorrectable error is left free. The stage is built at
the package's full size, so the proofs hold for the shipped widths.

Task ``window`` asserts for every operation:

* a close is admitted only with a sequence below U + 32, and it enters the new-data queue as a
  close entry with the same sequence,
* a released or resent range ends at most at the new U + 32 and at N, and is never empty,
* a timer expiry queues only the packet at U,
* a written word keeps N - U below 2^15, and U moves forward by at most N - U.

Task ``wheel`` asserts that a written word is on the wheel by its on-wheel bit while it has
packets outstanding or awaits a SKIP, that a failed stream has none outstanding, that an
insertion is made only for a stream whose word is off the wheel, whose timer check is running
(the wheel has handed the stream over) or whose last insertion came before a flush, and that
only a timer check takes a stream off the wheel. Task ``reach`` reaches an admitted close at
U + 31, a parked close, a release by a cumulative acknowledgment up to U + 32, a release by a
SKIP acknowledgment, a full resend range, an insertion by a close and by a rebuild step, and a
stream that leaves the wheel.

These are one-step properties of the update. Together with the context pipeline's forwarding,
which is not proved here, they give the send window: a new packet leaves only through an
admitted close or a range, both below U + 32, and U never moves back while a slot of the stream
is live. A NAK retransmits only slots in flight, which entered through the window. The bound of
N - U by the window plus the parked slots rests on the directory and is assumed. The wheel's
own lists (a stream inserted once is handed out once) are not proved. The wheel checks them in
simulation (``once_on_wheel``, ``emit_from_wheel``).

Retransmit slots
----------------

The wrapper joins the directory (``thr_send_dir``) with the new-data queue
(``thr_send_admit``) and drives the context pipeline, the peer control, the scheduler and the
packet read freely. The task builds the package with 64 slots instead of 256, the fewest the
directory's groups of 32 allow. Its script derives this copy from the package by replacing that
one number, and stops when the number is not found. The wrapper keeps a ghost state per slot:
taken by the assembler (from the take to the close), handed to the scheduler (from the
``newq_*`` or ``retxq_*`` handshake to the read request) and being read (to ``done_i`` or
``discard_i``). It counts the references to each slot outside the directory's state: close
entries in the new-data queue, the queue's output register, the retransmit and release
registers, the ``retx_pending`` flag, the scheduler and the read.

The assumptions are the rules of the other units. The assembler closes only a slot it holds.
The context pipeline pushes a close entry with the admitted close itself and never both drops
and admits a packet, a close entry is no resend, a range is never empty, the queue is never
pushed when full, and every live packet of a stream has its own sequence (at most one slot
answers a release search). The peer control blocks an endpoint whose pair is down. The
scheduler reads only slots handed to it (in the cycle of the handshake at the earliest), and a
read ends once.

Each cycle the wrapper asserts for every slot:

* the state is one of the six,
* the slot is assembling exactly while the assembler holds it,
* a queued slot has exactly one reference and any other slot none, so no slot is in two
  queues, handed out twice or read while free,
* an acknowledged slot is queued and not pending, and a slot marked for release is held.

For one slot, any but fixed, it also asserts that the slot becomes free only by a covering
acknowledgment, failure or restart match, by the drop of a close on a failed stream, or at the
end of a read or hold of a slot that such a match has marked, that the ``acked`` mark is set
only by such a match, and that a free slot leaves the free list only by its take. The offered
slot is free, held and owned by nobody, a slot is handed to the scheduler only while nothing
else points at it, and the ``newq_*`` register keeps its entry until it is taken. For the
induction step the wrapper asserts the free list's own invariants (offer queue entries held and
distinct, group candidates free and not held) and the pointers of both queues.

The backlog bound's flag (``backlog_full_q``) is cut and left free, so an offer may be shown
or held back in any cycle. The bound limits new data, not the slot states, and its adders
would only slow the proof. The match ports themselves are free, so the proof holds for any
acknowledgment. That the context pipeline issues a freeing match only for an acknowledgment, a
failure or a restart, and the data path of the retransmit buffer, are left out.

Task ``pairdown`` drops the assumption on the block and takes the pair state and the block with
the peer control's timing instead: the pair state is registered, and the block follows it one
cycle later. It checks only that the ``newq_*`` register keeps its entry and that a slot is
handed to the scheduler once, from reset to a bounded depth, and is expected to fail. In the
first cycle after
a pair goes down the new-data queue sees the pair down but the endpoint not yet blocked. A range
at its head then advances without room in the ``newq_*`` register and loads a slot over the
entry that waits there, and the overwritten slot stays queued with nothing pointing at it. The
shortest sequence that shows it (two slots offered and taken, an admitted and a parked close,
the close entry loaded into the register, a range and the drop of the pair) takes eight cycles
from reset, where the check fails, so a depth of 12 is enough. Task ``reach`` shows that the slot proof is not
vacuous: one slot is freed at the end of its read after an acknowledgment, freed in flight by
a covering match, handed out as a retransmission, held at the head of the new-data queue,
released at U, queued by a range and dropped at its close. The last of these, the
retransmission, is reached at step 11 of 12.

Known issues
------------

* The credit proof counts a flit when the framer loads it, one cycle before it is on the
  router port, and the router model is a bound on the router, not the network model of the
  top-level tests.
* The properties of the FIFO, the error log and the credit counters exist only as immediate
  assertions in the wrappers. They are not yet written as concurrent assertions and are not run
  on the simulator. The RTL's own assertions in the FIFO and the error log cover part of them
  (``count_up``, ``count_down``, ``pointers_match_count``, ``overflow_counts_losses``) and run in
  every simulation. The send-side properties run in simulation as concurrent assertions of
  ``thr_send`` (``slot_offer_unowned``, ``slot_close_taken``, ``slot_new_once``,
  ``slot_retx_once``, ``slot_read_handed``, ``slot_done_of_read``, ``slot_discard_of_read``,
  ``slot_read_ends_once``) and of ``thr_send_ctx_update`` (``window_close``, ``window_range``,
  ``expiry_at_unacked``, ``insert_off_wheel``, ``leave_wheel_at_check``).
* Task ``pairdown`` fails: a range of the new-data queue overwrites an entry waiting in the
  ``newq_*`` register in the first cycle after the pair of its endpoint goes down. Task
  ``slots`` assumes a block in the same cycle as the pair going down, so it does not see this.
* The slot proof is built with 64 slots and the context proofs check one operation at a time.
  The context pipeline's forwarding, the timer wheel's lists and the retransmit buffer's read
  engine have no proof.
* A cumulative acknowledgment more than 32 past U, which only a faulty peer can send because
  the packets beyond U + 32 were never sent, releases a range that starts before the new U, up
  to N - U - 32 sequences long. The new-data queue walks its freed sequences one per cycle.
