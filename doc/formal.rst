Formal proofs
=============

The proofs cover the units whose faults a random test reaches least easily: the common FIFO
(``thr_fifo``), which carries every queue of the block, the error log (``thr_err_log``),
whose overflow count must account for every report it could not keep, and the transmit credit
counters of the scheduler (``thr_tx_sched``) together with the framer (``thr_framer``) that
loads the flits they count. Each proof pairs the unit with a small reference model in a
wrapper under ``dv/formal``. The wrapper drives the unit's inputs freely after a reset in the
first cycle and compares the unit with the model every cycle. SymbiYosys reads the RTL through Yosys with ``read_slang`` and ``SYNTHESIS``
defined, so the RTL's own concurrent assertions are left out and the proofs rest on the
wrapper's immediate assertions only.

``make formal`` runs every task below, writes each run to ``build/formal/<file>_<task>`` and
its log to ``build/formal-<file>_<task>.log``, and fails on any result other than the one
expected. The whole target took 386 s on the shared machine under load, 333 s of them in task
``records``, whose row gives its process time.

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

Known issues
------------

* The credit proof counts a flit when the framer loads it, one cycle before it is on the
  router port, and the router model is a bound on the router, not the network model of the
  top-level tests.
* The properties exist only as immediate assertions in the wrappers. They are not yet written
  as concurrent assertions and are not run on the simulator. The RTL's own assertions in the
  FIFO and the error log cover part of them (``count_up``, ``count_down``, ``pointers_match_count``,
  ``overflow_counts_losses``) and run in every simulation.
