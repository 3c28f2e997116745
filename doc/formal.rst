Formal proofs
=============

The proofs cover the units whose faults a random test reaches least easily: the common FIFO
(``thr_fifo``), which carries every queue of the block, the error log (``thr_err_log``), whose
overflow count must account for every report it could not keep, the transmit credit counters of
the scheduler (``thr_tx_sched``) together with the framer (``thr_framer``) that loads the flits
they count, the block lists of the reorder buffer, the ingress queue, the packet assembler
and its input window, and on the send side the context update (``thr_send_ctx_update``), the
timer wheel's lists and the retransmit slot directory (``thr_send_dir``) with the new-data
queue (``thr_send_admit``). Each proof pairs the unit with
a small reference model or ghost state in a wrapper under ``dv/formal``. The wrapper drives the
unit's inputs freely after a reset in the first cycle and compares the unit with the model every
cycle. SymbiYosys reads the RTL through Yosys with ``read_slang`` and ``SYNTHESIS`` defined, so
the RTL's own concurrent assertions are left out and the proofs rest on the wrapper's immediate
assertions only.

``make formal`` runs every task below except ``reach`` and ``count`` of ``retx_slot``, writes each run to
``build/formal/<file>_<task>`` and its log to ``build/formal-<file>_<task>.log``, and fails on
any result other than the one expected. The cover run of ``retx_slot`` takes 11 minutes on a
directory of 64 slots, more than the target's share of the CI time, and is run by naming it
(``make formal FORMAL_TASKS=retx_slot:reach``). Task ``count`` has not ended in a proof (see
Retransmit slots) and is run the same way. The Time column
gives process time, measured with each group of tasks on its own branch on the shared machine
under load (load average 28 to 35), except the ``asm_packets`` rows, which come from one run of
the whole target at a load average of about 60, and the ``wheel_lists`` rows, which come from a
run of those two tasks alone beside other jobs on the machine, whose load was not recorded. That run passed every task
in 47.3 minutes of wall time, of which the five new tasks took 3.9 minutes of process time and
the two ``retx_slot`` tasks 36 minutes of wall time. The time of the whole target in CI is
given with the CI run in the verification chapter.

============ ======== ================= ========================= ============ ========
File         Task     Size              Mode                      Result       Time
============ ======== ================= ========================= ============ ========
fifo         depth4   4 entries, 4 bits k-induction, depth 6      proved       < 1 s
fifo         depth3   3 entries, 4 bits k-induction, depth 5      proved       1 s
err_log      count4   16 entries,       k-induction, depth 2      proved       < 1 s
                      4-bit count
err_log      count3   16 entries,       k-induction, depth 2      proved       < 1 s
                      3-bit count
err_log      count2   16 entries,       k-induction, depth 2      proved       < 1 s
                      2-bit count
err_log      records  16 entries,       k-induction, depth 2      proved       71 s
                      8-bit count
tx_credit    typical  router of 32 and  k-induction, depth 8      proved       7 s
                      16 credits
tx_credit    minimum  router of 8 and   k-induction, depth 8      proved       6 s
                      5 credits
tx_credit    reach    router of 8 and   cover, depth 24           all six      11 s
                      5 credits                                   reached
ing_banks    banks    4 banks of 2      k-induction, depth 1      proved       67 s
ing_banks    reach    4 banks of 2      cover, depth 10           both reached 12 s
ing_knockout ports8   8 ports, queue    k-induction, depth 2      proved       13 s
                      of 8
ing_knockout reach    8 ports, queue    cover, depth 12           all four     6 s
                      of 8                                        reached
rob_free     prove    8 blocks, stack   k-induction, depth 1      proved       37 s
                      of 2
rob_free     reach    8 blocks, stack   cover, depth 24           all four     16 s
                      of 2                                        reached
rob_blocks   prove    2 bins, 4 blocks  k-induction, depth 1      proved       21 s
rob_blocks   reach    2 bins, 4 blocks  cover, depth 40           all five     14 s
                                                                  reached
asm_window   prove    4 copies          k-induction, depth 1      proved       9 s
asm_window   reach    4 copies          cover, depth 10           all three    7 s
                                                                  reached
asm_packets  prove    2 open, 4 slots,  k-induction, depth 4      proved       24 s
                      6 events
asm_packets  bounded  2 open, 4 slots,  bounded, depth 12         passed       161 s
                      6 events
asm_packets  reach    2 open, 4 slots,  cover, depth 12           all nine     25 s
                      6 events                                    reached
send_ctx     window   context update    k-induction, depth 2      proved       5 s
send_ctx     wheel    context update    k-induction, depth 2      proved       1 s
send_ctx     reach    context update    cover, depth 2            all eight    2 s
                                                                  reached
retx_slot    slots    64 slots          k-induction, depth 2      proved       193 s
retx_slot    pairdown 64 slots          bounded, depth 12         passed       98 s
retx_slot    reach    64 slots          cover, depth 12           all seven    633 s
                                                                  reached
retx_slot    count    64 slots,         k-induction, depth 2      no answer    2,218 s
                      256 streams
wheel_lists  prove    4 streams,        k-induction, depth 4      proved       21 s
                      8 slots
wheel_lists  reach    4 streams,        cover, depth 30           all eight    7 s
                      8 slots                                     reached
============ ======== ================= ========================= ============ ========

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

Reorder blocks
--------------

The block lists of the reorder buffer are proved in two parts, whose contract is the way the
store takes, gives back and links blocks. Both read a copy of the package with smaller sizes,
which the proof script writes from the package and checks before it is read.

Task ``prove`` of ``rob_free`` pairs the free list (``thr_reorder_free``, eight blocks and a
stack of two) with a link RAM of flops that serves it as the store does: the list reads links
in write cycles and writes them in read cycles, the store links blocks it holds in write
cycles, and the drain reads links in read cycles. The store is free within its rules: it takes
a block only in a write cycle while one is ready, and gives back only a block it holds, in a
read cycle. The wrapper keeps a ghost free bit per block and, for each block on the list, its
place counted from the list head. Every cycle it asserts that a block taken is free and comes
from the stack, that the stack and the blocks above the fresh counter are free and apart, that
the list holds every other free block, ``list_count`` of them, at distinct places with the head
at place zero and each link leading one place on, and that the free count is the number of
free blocks. A walk of ``list_count`` links from the head therefore visits each listed block
exactly once. For the induction step it also asserts that a refill from the list lands in a
read cycle with room on the stack and returns the link of the head it was issued for.

Task ``prove`` of ``rob_blocks`` pairs the store (``thr_reorder_store``) and its free list with
two bins and four blocks of 16 events. The data and link RAMs are replaced by a model in
``dv/formal`` with the ports and the read timing of ``thr_ecc_ram``: a flop array, ready from
reset, whose read of an address being written returns the old word. The release side is free
within the rules of ``thr_reorder_deliver``: a bin is handed to the drain only while the drain
is idle and no row of that bin waits. Rows, bins, the drain credit, the tick and ``enable_i``
are free in every cycle. The wrapper keeps a ghost owner for every block (free, a bin, or the
drain), driven by the unit's own events (a block taken for a row, the hand-over of a bin to the
drain and a block given back), and a ghost place per block. A block taken for a bin gets the
place after the bin's tail, the drain keeps the places of its bin, and the free list moves
every place by one when it is pushed or popped at its head. Every cycle the wrapper asserts:

* a block is taken only when it is free and not on the free list, and given back only by the
  drain, and only the block it is reading,
* the unit's owner bits and free count match the ghost owners,
* the free list holds the free blocks that are neither on the stack nor above the fresh
  counter, as in ``rob_free``,
* each bin is non-empty exactly when it owns a block, its head has place zero and its tail is
  its own, and the drain is active exactly when it owns a block, from the current block to the
  last,
* every block of a list other than its last links to a block of the same owner one place on,
  and the places within each list are distinct,
* the store keeps the contract of ``rob_free``: takes in write cycles while a block is ready,
  gives in read cycles, links written in write cycles only to blocks it holds, and drain link
  reads in read cycles.

Since the places of a list are distinct and each link leads one place on, a walk from the head
of any bin or of the drain visits every block of its owner exactly once, so the free list, the
bin lists and the drain account for each block once. For the induction step the wrapper also
asserts that a link read by the drain returns the link of its current block, that the row
counts of the tails lie between one and four, and that block numbers in use name real blocks.

The split keeps each induction within a minute. With eight blocks and four bins in one proof,
the same properties had not decided after nine minutes on the shared machine. With four blocks
the stack of four holds every free block, so the store proof never reaches the free list, which
``rob_free`` covers. Task ``reach`` of each file shows that the proofs are not vacuous. It
reaches a push onto the list in the cycle of a refill from it, a list of three blocks, a take
in the cycle that reads the list for a refill, a drain that crosses from one block to the next,
a row that extends a bin by a new block, a hand-over beside a row write, every block in use,
and a block given back while a refill lands.

The proofs leave out the RAM errors and the sweep that follows them. The RAM model never
returns an uncorrectable word, and the wrapper asserts that the sweep stays idle. The
staging, the admission count and the stream are outside the proofs. In simulation the store
keeps the same ghost owner (``ghost_take_free``, ``ghost_drain_gives_own``,
``ghost_orphan_given``, ``ghost_rebuild_gives_free``, ``ghost_swept_owner_bit``,
``ghost_drain_owner_bit``), where a block left behind by a cut list becomes an orphan when its
drain ends, so the sweep is checked there. The row counts are checked by
``tail_rows_in_range``, ``drain_rows_in_range``, ``drain_index_in_last_block`` and
``link_wait_after_first_row``, and the free list by ``stack_in_range``, ``list_in_range``,
``fresh_in_range``, ``refill_has_room`` and ``refill_from_list``.

Ingress queue
-------------

The ingress queue is proved in two parts, whose contract is the order in which winners enter
the queue. Task ``banks`` of ``ing_banks`` pairs the shifter and the four banks
(``thr_ingress_fifo``, two entries per bank) with a reference queue of eight entries that is
pushed in lane order and read two entries at a time. It assumes what the concentrator
guarantees: pushes are packed from lane 0 and never exceed the free entries, and lane 1 is
read only with lane 0. The wrapper asserts that the fill level, both valid outputs and both
output entries follow the reference, so the four banks act as one queue that loses, repeats
and reorders nothing. For induction it also asserts that the bank pointers differ by the fill
level modulo four, that each bank holds the entries of the reference whose positions fall in
it, and that each held entry sits where the read pointers put it. Pushed entries differ only
in their ``core`` field, with every other bit zero, because the banks move whole entries and
never look into them.

Task ``ports8`` of ``ing_knockout`` joins the concentrator (``thr_knockout``, eight inputs and
four outputs) with the port registers and the credit counter of ``thr_ingress``, written in
the wrapper as the unit writes them, and a queue kept as its count only. A port may offer in
any cycle while its register is empty, and the queue may be read in any cycle. Every event
is numbered per port when it is stored. The wrapper asserts that a grant goes only to an
occupied register, that the winners are packed and at most one of them belongs to a port,
that the events stored by a port equal those still in its register, those on their way in
the winner register and those already pushed, and that each winner carries the next number
of its port. Together with the bank proof this means that no stored event is lost or
duplicated and the events of one port leave the queue in the order they were stored. The
wrapper also asserts that the credits, the queue, the winners on their way and the winners
owed by the second stage add up to the queue size, so the queue never overflows. For the
induction step it asserts that the second stage works only on registers of its own set and
owes exactly what it will grant.

Task ``reach`` of each file shows that the proofs are not vacuous. It reaches a full queue,
four pushes with two reads in one cycle, four winners in one cycle, a second stage held back
by the credits, no credits at all, and a register that sits out a set.

The ingress proofs leave out the tick markers, the port checks and the policer, and the
wrapper's copy of the port registers and credits stands in for those lines of
``thr_ingress``. Their simulation counterparts are the unit's assertions
``store_into_empty``, ``grant_only_eligible``, ``one_entry_per_grant``, ``credits_balance``,
``winner_was_granted`` and ``winners_distinct``, the queue's ``lane0_is_oldest``,
``lane1_is_second`` and ``lanes_follow_count`` against a reference queue of its own, and the
concentrator's ``carry_sits_out`` and ``owed_within_carry``.

Assembler
---------

Task ``prove`` of ``asm_window`` pairs the input window of the assembler
(``thr_asm_window``, four copies) with a reference queue that is filled in lane order and
read by the decide stage's lanes. The multicast unit is free to offer lane 1 with lane 0,
and the decide stage takes only copies it holds, lane 1 only with lane 0. The wrapper asserts
that the window takes copies only while it has room for them, takes every offered copy while
two slots are free, and that both lanes show the reference queue's two oldest copies, so the
window loses, repeats and reorders no copy. For the induction step it asserts that the fill
level and the held copies match the reference. Copies differ only in their stream, with every
other bit zero, because the window moves whole copies. Task ``reach`` reaches a full window,
two copies in and two out in one cycle, and a second copy refused for room. The window keeps
the same reference queue in simulation (``lane_a_is_oldest``, ``lane_b_is_second``). The CAM
match that the window registers is not part of the proof, and simulation checks it with
``match_current_a`` and ``match_current_b``.

The wrapper ``asm_packets`` joins the rest of the assembler at the smallest size at which two
streams and two ticks meet: two cores and two endpoints (the copies are held to streams 0 and
1), two open assemblers, four slots, packets of six events and an age limit of four cycles,
read through a copy of the package with these sizes. Six events keep the row layout of the
shipped fourteen: full rows of four events and a last row of two. Two parts are replaced. The
CRC step (``thr_crc32_step``) gives a free value, because no packet property depends on the
CRC. The input window is a queue of two copies (``asm_window_free.sv``) that shows its copies in
the lanes and matches them with the open entries directly, because the window and its
reference queue are proved above and simulation checks its registered match. Copies arrive in
tick order, a marker after the copies of each tick and the next tick one higher. Each copy
carries its number within its stream in the neuron field and its stream in the payload field.
The send side offers only slots that no packet holds and takes a slot back only after the
packet's close has left.

The wrapper keeps its own record of the copies taken and the events released per stream and
the first copy, tick epoch, stream and tick of every packet. Task ``prove`` asserts:

* the copies taken equal those held by open and closing entries plus those released, per stream
  and in total, so every copy taken is in exactly one packet,
* each copy is appended in its stream's order to an entry of its own stream, tick and tick
  epoch, so no packet holds copies of two ticks,
* packets leave their entries in stream order, each beginning with the copy after the last one
  released for its stream,
* a marker finds every entry closed, and the close names the packet's stream and tick.

For the induction step it asserts that the window's copies carry the next numbers of their
streams and the tick order above, that an open entry ends its stream's copies and holds the
decide stage's tick, that every closing entry has exactly one item in the close queue or in
the store's push register, that of two packets of one stream the one queued first ends where
the other begins, that each held slot belongs to exactly one live entry, the second close stage
or a close in the done queue, which name its stream and tick, that the pick stage's candidates
are single and open (or free), and the pointer relations of the close and done queues. The
proof reads these from the close queue's banks, the done queue, the store's push register and
the pick stage's search registers, so a change of those registers needs the wrapper changed
with it. Deliberate faults on a copy, a pair append that adds one instead of two and an age close
beside an append to the same entry, failed the proof.

Task ``bounded`` adds the row and descriptor checks: each row written holds the next copies of
its packet with zeros after the last, and the descriptor names the packet's tick and a count of
1 to 6 events. These depend on the staging registers and the tags of the write queues, which
the invariants above do not describe, so they are checked from reset to a depth of 12 cycles.
Task ``reach`` shows that the proofs are not vacuous and that the bound covers a whole packet.
It reaches a pair of appends to one stream (step 3), a sweep close (step 5), a marker waiting
while two streams hold open entries (step 5), an age close, a marker close and a release while
the window holds a copy of the next tick (step 7), a release of a full packet and the second row
of a packet written (step 9), and the descriptor of a full packet written (step 11).

The unit's concurrent assertions state the same properties at full size in simulation
(``events_conserved``, ``released_in_stream_order``, ``append_in_epoch_a``,
``append_in_epoch_b``, ``append_same_tick_a``, ``append_same_tick_b``, ``marker_after_closes``,
``close_names_stream``, ``close_names_tick`` and ``desc_names_tick``), and the invariants of the
induction step that the unit can see (``entries_consistent``, ``open_entry_ends_stream``,
``age_pick_single``, ``sweep_pick_single``, ``free_pick_single``).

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
own lists are proved on their own (Timer wheel below).

Timer wheel
-----------

Task ``prove`` of ``wheel_lists`` builds the timer wheel (``thr_timer_wheel``) with four streams,
eight slots of two cycles and a lag bound (``MAX_LAG``) of two slots, the slot sizes read through a
copy of the package. Its two RAMs are flop arrays without errors (``ecc_ram_model.sv``). The
context side is free: it enables the wheel, inserts any stream at any time, takes due streams
and flushes at will, in any cycles and back to back included. The one rule is that a stream is
inserted only while it is off the wheel.

The wrapper keeps a record of the inputs: a stream is on the wheel from its accepted insertion
to its due handshake, and a flush drops every stream but the due stream shown in that cycle,
which the wheel keeps. A ghost place for every stream follows the wheel's steps: in the
insertion queue, in the list of a slot at a place counted from its head, in the list that the
walk will read next, in the list it is walking, or in the due queue. Each cycle the wrapper
asserts:

* a stream is on the wheel by the record exactly when its ghost place is not off, so a stream
  with packets in flight is on the wheel,
* the insertion and due queues hold each stream queued since the last flush once if its place
  is there and never otherwise, so no stream is on the wheel twice. The entries queued before
  the last flush are the oldest ones, as many as the wheel's drop counts say, behind a due
  stream that the flush kept,
* every list is a chain: its head (the slot's head word, the walk's buffered head or the next
  word read) is the stream at place zero, each stream's link leads to the next place, the last
  has no link, and places within a list are distinct, with the link and head writes still on
  their way taken into account,
* a slot is marked in ``head_valid_q`` exactly when its list holds streams, so nothing is lost
  from a slot, and a stream is handed out only while it is on the wheel.

For the induction step it asserts the pointer relations of both queues, that each drop count
fits in its queue with the kept due stream, that old insertions wait only behind an old head,
and the exclusions of the wheel's pipeline (a head write only after an insertion read, no link
write beside it, no walk read beside a buffered head). Task ``reach`` reaches an insertion into a busy slot and a
late insertion redirected to the walk's slot, an emit through a link, a walk read while the
current list is still walked, a list of three streams taken by the walk, a flush with two
streams on the wheel, a due stream handed out after a flush and a flush while old entries still
wait in both queues. A deliberate fault on a copy, a link write that drops its valid bit, failed
the induction step. The design before the drop counts, which tagged old entries with a one-bit
generation, failed the induction step once the rule on flushes was taken out.

The wheel's concurrent assertions check the same lists at full size in simulation with shadow
lengths: ``insert_marks_slot`` and ``walk_marks_slot`` compare the slot's mark with the number
of streams inserted into it, ``walk_ends_with_lists`` compares the walk's state with the streams
it took and has not yet emitted, and ``due_once`` hands out only streams emitted and not yet
taken, beside ``once_on_wheel`` and ``emit_from_wheel``. They are excused from an
uncorrectable error of the wheel to the next flush, which drops every list, and hold again from
there.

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

The backlog bound's flags (``full_q``) are cut and left free, so an offer may be shown
or held back in any cycle. The bound limits new data, not the slot states, and its adders
would only slow the proof. The match ports themselves are free, so the proof holds for any
acknowledgment. That the context pipeline issues a freeing match only for an acknowledgment, a
failure or a restart, and the data path of the retransmit buffer, are left out.

Task ``count`` adds one assertion to those of ``slots``. For one stream, any but fixed, the
directory's live count (``thr_send_dir_window``, with the update not yet written) equals the
number of its slots that are parked, queued, in flight or held and not acknowledged. A close
and a match of one cycle come from one operation of the context pipeline, so the wrapper
assumes that they name one stream. The task also builds the package with 4 cores instead of 32,
which gives 256 streams instead of 2,048 and keeps the array of counts small. Its base case
passed, and its induction step gave no answer within 72 minutes of wall clock (2,218 s of
solver time, at a load average of 30 to 60), when it was stopped. The count is therefore
checked only by the assertions of ``thr_send_dir_window`` in simulation, at the queried, kept
and updated streams of every cycle.

Task ``pairdown`` drops the assumption on the block and takes the pair state and the block with
the peer control's timing instead: the pair state is registered, and the block follows it one
cycle later. It checks that the ``newq_*`` register keeps its entry and that a slot is handed
to the scheduler once, from reset to a depth of 12. Before the new-data queue counted a pair
that is down as paused, it failed at step 8. In the first cycle after a pair went down the
queue saw the pair down but the endpoint not yet blocked, so a range at its head advanced
without room in the ``newq_*`` register and loaded a slot over the entry that waited there,
and the overwritten slot stayed queued with nothing pointing at it. The shortest sequence that
showed it (two slots offered and taken, an admitted and a parked close, the close entry loaded
into the register, a range and the drop of the pair) took eight cycles from reset, so a depth
of 12 covers it with margin. Task ``reach`` shows that the slot proof is not
vacuous: one slot is freed at the end of its read after an acknowledgment, freed in flight by
a covering match, handed out as a retransmission, held at the head of the new-data queue,
released at U, queued by a range and dropped at its close. The last of these, the
retransmission, is reached at step 11 of 12.

Known issues
------------

* The credit proof counts a flit when the framer loads it, one cycle before it is on the
  router port, and the router model is a bound on the router, not the network model of the
  top-level tests.
* The properties of the FIFO, error log and credit proofs exist only as immediate assertions in
  the wrappers. They are not yet written as concurrent assertions and are not run on the
  simulator. The RTL's own assertions in the FIFO and the error log cover part of them
  (``count_up``, ``count_down``, ``pointers_match_count``, ``overflow_counts_losses``) and run in
  every simulation. The reorder and ingress properties have the concurrent counterparts named
  in their sections, which state the same rules at full size but not the ghost places. The send-side properties run in simulation as concurrent assertions of
  ``thr_send`` (``slot_offer_unowned``, ``slot_close_taken``, ``slot_new_once``,
  ``slot_retx_once``, ``slot_read_handed``, ``slot_done_of_read``, ``slot_discard_of_read``,
  ``slot_read_ends_once``) and of ``thr_send_ctx_update`` (``window_close``, ``window_range``,
  ``expiry_at_unacked``, ``insert_off_wheel``, ``leave_wheel_at_check``).
* The assembler's packets are proved at two open assemblers and two streams, with the input
  window replaced by a queue of two and the CRC left free. The rows and the descriptor are
  checked only to a depth of 12 cycles, which covers the first full packet. The induction reads
  registers of the close queue, the done queue, the store and the pick stage by name.
* The timer wheel's lists are proved at eight slots and four streams without memory errors.
  The rebuild sweep of the send contexts, which decides by a one-bit generation in each context
  word which streams to put back after a flush, is in neither this proof nor the context proof,
  and two rebuilds before the sweep reaches a stream leave that stream off the wheel (README,
  Known issues).
* The reorder proofs leave out RAM errors, the sweep and the rebuild of the free list, and
  prove the store only at four blocks, where the free list is never used. The free list is
  proved at eight blocks against a store that keeps its contract, which the store proof asserts.
* The ingress proofs leave out the tick markers, and the port registers and credits of
  ``thr_ingress`` enter the concentrator proof as a copy in the wrapper.
* The reorder, assembler and timer wheel proofs read a copy of the package written by ``sed``
  in the proof script. The script fails if a size it changes is not found, but a renamed parameter would
  need the script changed with it.
* Task ``slots`` assumes that an endpoint is blocked in the same cycle as its pair goes down.
  The design shows the block one cycle later, so task ``pairdown`` checks that cycle with the
  real timing of the peer control, by a bounded run of depth 12. It first failed at step 8: a
  range of the new-data queue overwrote an entry waiting in the ``newq_*`` register, and the
  overwritten slot was never sent or freed. The new-data queue now counts a pair that is down
  as paused, and the run passes.
* The slot proof is built with 64 slots and the context proofs check one operation at a time.
  The context pipeline's forwarding and the retransmit buffer's read engine have no proof.
* A cumulative acknowledgment more than 32 past U, which only a faulty peer can send because
  the packets beyond U + 32 were never sent, releases a range that starts before the new U, up
  to N - U - 32 sequences long. The new-data queue walks its freed sequences one per cycle.
