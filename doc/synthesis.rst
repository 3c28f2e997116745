Synthesis and timing
====================

The design is synthesized at the ASAP7 slow corner (SS, RVT, NLDM) against
one clock of 2,778 ps (360 MHz) on ``clk_i``. The memory macros are taken
from their Liberty files, and the behavioural models in ``rtl/macros`` are
not read. The file lists in ``syn/`` name the same sources as the lists in
``rtl/`` without those models. Every unit under ``thr_top`` is kept as a
module of its own, so that cells, area and failing paths can be given per
unit. Every register stores the value of its source, never the complement,
so that the netlist can be compared with the RTL (see Equivalence below).
``make synth`` synthesizes two builds.

====== ========================================== ================
Build  Size                                       File list
====== ========================================== ================
full   32 core ports, 64 endpoints                syn/thr_full.f
layout 8 core ports, 32 endpoints (256 contexts   syn/thr_layout.f
       per side)
====== ========================================== ================

Reports are written to ``build/syn/full`` and ``build/syn/layout``. The
target fails when synthesis fails, when a constraint cannot be applied, when
a report cannot be read, or when any endpoint has negative setup slack. The
script and its options are listed in the tools README.

Constraints
-----------

All timing comes from ``syn/thr_top.sdc``. It uses standard SDC only and is
also read by the layout flow.

=================== =========== =========== =====================================
Item                Maximum     Minimum     Applies to
=================== =========== =========== =====================================
Clock period        2,778 ps                ``clk_i``
Input delay         833 ps      30 ps       every input but ``clk_i``
Output delay        833 ps      30 ps       every output
=================== =========== =========== =====================================

The maximum port delays are 30% of the period. The minimum delays assume
that every port is wired to a register of the neighbouring block on the
same clock. Such a register changes an input no sooner than its
clock-to-output at the fast corner (34 ps for the smallest ASAP7 register
at light load), and the path from an output into such a register is taken
to be longer than its hold time by as much. Both are rounded down to 30 ps,
so the hold repair cannot stop short of the basis.
``rst_ni`` carries the same port delays as the other inputs and is timed
for recovery at every register with an asynchronous reset. The constraints
hold no timing exception. Synthesis times setup and recovery only. Hold and
removal, and the minimum port delays with them, are timed by the layout
flow.

Port registers
~~~~~~~~~~~~~~

Every input enters a register before any logic beyond a short decode, and
every output leaves from a register, so that the 30% port budgets hold
after routing as well as in synthesis. The table gives the first or last
register of each port. Where a register adds a cycle, the interface
specification gives the port behaviour that results (Event ports, APB4
slave).

=================================== ===============================================
Port                                Register
=================================== ===============================================
``ev_valid_i``, ``ev_data_i``       transfer and event in ``thr_ingress_port``
``tick_i``, ``tick_num_i``          pulse and tick number in ``thr_ingress_port``
``ev_ready_o``                      ready in ``thr_ingress_port``
APB4 inputs                         request held from the setup phase in
                                    ``thr_apb_port``
``prdata_o``, ``pready_o``,         answer in ``thr_apb_port``
``pslverr_o``
``link_tx_credit_i``                ``thr_pin_reg`` in ``thr_top``
``link_rx_*`` inputs                link registers of the receive parser
``link_rx_credit_o``                credit register of each receive input buffer,
                                    loaded from the next pending count
``link_tx_*`` outputs               framer output registers
``m_axis_t*`` outputs               delivery port register
``m_axis_tready_i``                 steers the delivery port and skid registers,
                                    and also reaches the reorder occupancy count
                                    through logic (see the README)
``irq_o``, ``link_down_o``          interrupt register, init-done register
``rst_ni``                          asynchronous reset of every register, timed
                                    for recovery
=================================== ===============================================

Results
-------

Slacks come from the synthesis timer with ideal clocks and wire loads
estimated from fan-out, before any buffering or repair by layout. Four
sets of runs were made. The first is ``make synth`` on main at
dc1dbbe, before the changes below. The second is at commit
03469ef (dc1dbbe with the assembler change of the fourth retiming round and
registers kept in the polarity of their source): the full build by
``make synth`` and the layout build by the synthesis step of
``make equiv``, which runs the same script. The third is ``make synth``
on main at 4b97061, which adds the retimed receive scans and the split
receive contexts, and again on main at 9b105b1, which adds the send side's
registered wheel queue head and pause changes. The full build of main at
fe343b5, which adds the receive data grant from the scanners' chosen
groups, was synthesized alone by the same script. The total negative slack of
the first layout run was not kept.

========================= ========= ========= ========= ========= ========= ========= =========
Figure                    full      layout    full      layout    full      full      full
                          dc1dbbe   dc1dbbe   03469ef   03469ef   4b97061   9b105b1   fe343b5
========================= ========= ========= ========= ========= ========= ========= =========
Cells                     679,787   522,376   676,395   519,406   675,091   677,104   678,913
Registers                 138,431   106,558   138,431   106,558   138,575   139,144   139,164
Cell area (um2)           200,371   128,278   200,464   128,336   200,450   200,873   200,903
Worst setup slack (ps)    -111      -155      -78       0 (met)   -78       -24       -24
Total negative slack (ps) -2,612    not kept  -368      0         -391      -25       -142
Failing endpoints         31        149       6         0         7         2         8
========================= ========= ========= ========= ========= ========= ========= =========

The layout build meets the target on every main measured, with no
failing endpoint: 519,853 cells, 106,581 registers and 128,366 um2 at
4b97061 and 521,419 cells, 106,828 registers and 128,603 um2 at 9b105b1
(both ``make synth``), and 521,429 cells, 106,848 registers and 128,592 um2
at fe343b5 (synthesized alone by the same script). The netlist of fe343b5
is the one handed to layout.

The failing endpoints are grouped below by start and end register.

====== ======= ================================================================================== ========= ========
Build  Commit  Start and end                                                                      Endpoints Worst ps
====== ======= ================================================================================== ========= ========
full   dc1dbbe ``u_rx/u_ctx.u_due_scan.last_q[]`` to ``u_rx/u_ctx.u_due_scan.group_q[]``          3         -111
full   dc1dbbe ``u_send/u_peer.pause_q[]`` to ``u_send/u_peer.change_q[]``                        27        -96
full   dc1dbbe ``u_send/u_wheel.u_ins_fifo.read_ptr_q[]`` to the head RAM's read flop             1         -1
layout dc1dbbe ``u_assembler/age_first_taken_q`` to ``u_assembler/count_q[][]``                   149       -155
full   4b97061 ``u_send/u_wheel.u_ins_fifo.read_ptr_q[]`` to ``ce_in`` of the head RAM's macros   6         -78
full   4b97061 ``u_rx/u_ctx.u_bits.u_recheck_scan.group_q[]`` to ``u_rx/u_data.u_meta.count_q[]`` 1         -23
full   9b105b1 ``u_rx/u_ctx.u_bits.u_recheck_scan.group_q[]`` to ``u_rx/u_data.u_meta.count_q[]`` 2         -24
full   fe343b5 ``u_rx/u_tracker.hdr_q[]`` to ``u_rx/u_tracker.pend_valid_q[]``                       8         -24
====== ======= ================================================================================== ========= ========

The due scan and the assembler groups are gone. The send side's pause
group did not fail at 03469ef and 4b97061, although its RTL had not
changed, while the wheel path into the head RAM's chip enable missed by
78 ps. At 9b105b1 no send path fails. The receive path from the recheck
scan into the data path's metadata count appeared with the split of the
receive contexts and was the only one left at 9b105b1. At fe343b5 it is
gone, and the tick tracker's path from the held header into its pending
flags fails instead, so the full build still fails, and ``make synth``
with it.

Main at d19136e, which adds the timer wheel's error record, was
synthesized by ``make synth`` (the layout build first, then the full
build, each by the same script), and the tick tracker's path still failed
at full size. The commit c017166 (d19136e with the tick tracker's keep
decision split into two stages, see Retiming) was synthesized at full size
by the same script, and every endpoint meets the target. So does b942943,
the same change merged with main at 102aa68 (the RNR release tick on the
receive side, the shared SECDED columns and the framer's acknowledgment
report). The layout build of b942943 was synthesized for the equivalence
check below, by the synthesis step of ``make equiv``. The full build of
c7d2da2, which merges b942943 with main at 312a595, gave the same figures as
that of b942943.

The last full build is that of main at fe7d982, which adds the send side's
RNR exemption for packets emitted before the receiver's release tick and
the packet at U, synthesized alone by the same script as ``make synth``.
It meets the target: 727,617 cells, 145,554 registers and 207,442 um2,
with no failing endpoint (total negative slack 0). The send side grows to
169,510 cells and 24,720 registers (51,892 um2), from 126,956 cells and
18,803 registers at d19136e. The layout build of fe7d982 was not
synthesized.

The last main synthesized, at 2d477fe, adds the receive side's offer of a
pending acknowledgment to outgoing data packets, and fails at full size:
84 failing endpoints, worst slack -56 ps, total negative slack -1,818 ps,
with 740,271 cells, 147,158 registers and 209,339 um2. Every failing path
runs from the framer's report of a carried acknowledgment into the offer
registers of the receive contexts, so ``make synth`` fails on this commit.

===== ======= =========================================================================== ========= ========
Build Commit  Start and end                                                               Endpoints Worst ps
===== ======= =========================================================================== ========= ========
full  2d477fe ``u_tx/u_framer.ack_carried_peer_o[]`` to ``u_rx/u_ctx.u_offer.first_q[]``  19        -56
full  2d477fe ``u_tx/u_framer.ack_carried_peer_o[]`` to ``u_rx/u_ctx.u_offer.second_q[]`` 65        -24
===== ======= =========================================================================== ========= ========

The offer now registers the match of a report and applies it one cycle
later (e03b1a6, the receive chapter gives the rule). That commit, whose RTL
is the RTL of main at 557c20d, was synthesized at full size by the script
of ``make synth`` (``tools/synth.sh full``, 325 s): no failing endpoint,
741,979 cells, 147,171 registers and 209,407 um2. Its layout build was not
synthesized.

The layout build of 45e00ae (main with the send contexts' silence
operation) was synthesized by the synthesis script with the options of
``make synth`` and a report of one path from each port added. It fails at
one group of ports: ``paddr_i[2]`` to ``u_regs/read_data_q[30]``, -27.0 ps,
total -70.1 ps (567,169 cells, 113,407 registers, 135,051 um2). The APB
address decoded the whole read multiplexer inside the setup phase behind
its 833 ps input delay. The port registers of 1631dd5 (Port registers
above) remove that path, and the layout build of 1631dd5, synthesized by
``tools/synth.tcl`` with two threads on a copy of its sources, meets the
target: worst slack +53.5 ps, no failing endpoint, 569,893 cells, 114,042
registers and 135,372 um2. Its netlist is the one handed to layout below.

The same build with one more change in the receive input buffer (the
credit pulse from a register set from the next pending count, with the
same cycle behaviour) failed at 795 endpoints, worst -164 ps, all from
``u_rx/u_ctx.u_offer.match_ctx_q[]`` to ``u_rx/u_ctx.u_offer.first_q[]``
and ``second_q[]``. The offer path is therefore close to the period at
layout size as well, and it moved by more than 200 ps after an edit
elsewhere in the receive unit. The change was taken out.
The same register is in the RTL from 951eabf, after the offer was
restructured in 40b0b3e.

The full build of 1631dd5 was synthesized by ``tools/synth.sh full`` (the
full half of ``make synth``, two threads, 963 s under a load average of
about 27) and fails, and so ``make synth`` fails on 1631dd5. Every failing
endpoint lies in the receive unit, which the commit does not change. The
full build of 45e00ae, synthesized by the same script on an export of that
commit, fails worse, so the failures predate the port registers.

========================= ========= ========= ========= =========
Figure                    full      layout    full      layout
                          45e00ae   45e00ae   1631dd5   1631dd5
========================= ========= ========= ========= =========
Cells                     738,260   567,169   743,430   569,893
Registers                 147,243   113,407   149,462   114,042
Cell area (um2)           209,291   135,051   210,082   135,372
Worst setup slack (ps)    -281      -27.0     -65.0     +53.5 (met)
Total negative slack (ps) -124,080  -70.1     -36,822   0
Failing endpoints         2,192     not kept  1,439     0
========================= ========= ========= ========= =========

====== ======= ========================================================================================= ========= ========
Build  Commit  Start and end                                                                             Endpoints Worst ps
====== ======= ========================================================================================= ========= ========
full   45e00ae ``u_reorder/u_stage.u_rowq.read_ptr_q[]`` to ``addr_in`` of the reorder data RAM's macros 72        -281
full   45e00ae ``u_assembler/open_q[]`` to ``u_assembler/count_q[][]`` and six other groups              422       -229
full   45e00ae ``u_rx/u_ctx.u_offer.match_ctx_q[]`` to ``first_q[]`` and ``second_q[]``                  1,682     -96
full   45e00ae ``u_reorder/u_deliver.rel_tick_q[]`` to ``wdata_in`` of the receive context RAM's macros  16        -52
layout 45e00ae ``paddr_i[2]`` to ``u_regs/read_data_q[30]``                                              not kept  -27.0
full   1631dd5 ``u_rx/u_ctx.u_offer.match_ctx_q[]`` to ``first_q[]``                                     639       -65.0
full   1631dd5 ``u_rx/u_ctx.u_offer.match_ctx_q[]`` to ``second_q[]``                                    768       -57
full   1631dd5 ``u_reorder/u_deliver.rel_tick_q[]`` to ``wdata_in`` of the receive context RAM's macros  32        -54
====== ======= ========================================================================================= ========= ========

The reorder and assembler groups of 45e00ae do not fail on 1631dd5, which
changes neither unit, so these paths move by more than 200 ps between
runs of different sources.

========================= ========= ========= ========= ========= =========
Figure                    full      layout    full      full      layout
                          d19136e   d19136e   c017166   b942943   b942943
========================= ========= ========= ========= ========= =========
Cells                     679,823   521,730   684,964   684,381   528,575
Registers                 139,158   106,844   139,498   139,637   107,257
Cell area (um2)           200,936   128,566   201,669   201,568   129,156
Worst setup slack (ps)    -22       0 (met)   0 (met)   0 (met)   0 (met)
Total negative slack (ps) -125      0         0         0         0
Failing endpoints         8         0         0         0         0
========================= ========= ========= ========= ========= =========

The 8 failing endpoints of d19136e all run from
``u_rx/u_tracker.hdr_q[]`` to ``u_rx/u_tracker.pend_valid_q[]``. The
layout-size netlist of d19136e is the one handed to layout. The split adds
340 registers and 4,749 cells to the receive side at full size.

The merged design, main at 2570ff5, was synthesized by ``make synth``
(three threads) and fails at both sizes. The commits after it, up to
3c101c0, pipeline or restructure the failing paths (see Retiming). Each
column below is a ``make synth`` run on a copy of the sources of the commit
named. The RTL of 3c101c0 is that of 700c79f with the stream pick of the age
candidate taken back, because it gave no gain (last two columns).

========================= ========= ========= ========= ========= ========= ========= ========= =========
Figure                    full      layout    full      layout    full      layout    full      layout
                          2570ff5   2570ff5   2cab418   2cab418   3c101c0   3c101c0   700c79f   700c79f
========================= ========= ========= ========= ========= ========= ========= ========= =========
Cells                     793,055   599,803   793,102   599,604   795,776   604,525   795,747   604,928
Registers                 153,994   116,009   153,998   116,013   154,284   116,298   154,284   116,298
Cell area (um2)           216,472   139,078   216,463   139,050   216,912   139,649   216,877   139,727
Worst setup slack (ps)    -398      -141      -128      -156      -222      -103      -234      -157
Total negative slack (ps) -33,086   -169      -1,506    -2,412    -222      -103      -235      -157
Failing endpoints         528       4         34        30        1         1         2         1
========================= ========= ========= ========= ========= ========= ========= ========= =========

====== ======= ========================================================================================= ========= ========
Build  Commit  Start and end                                                                             Endpoints Worst ps
====== ======= ========================================================================================= ========= ========
full   2570ff5 ``init_done_q`` to ``u_send/u_ctx.s1_q[]``                                                7         -398
full   2570ff5 ``u_assembler/u_store.open_q[]`` to ``u_send/u_dir.win_open_q``                           1         -224
full   2570ff5 ``u_send/u_admit.u_fifo.read_ptr_q[]`` to ``u_send/u_dir.release_q[]``                    207       -115
full   2570ff5 ``init_done_q`` to ``raddr_in`` of the send context RAM's macros                          224       -105
full   2570ff5 ``u_send/u_admit.u_fifo.read_ptr_q[]`` to ``u_send/u_dir.dir_q[]``                        87        -83
full   2570ff5 ``init_done_q`` to ``u_tx/u_sched.outstanding_q[]``                                       2         -59
layout 2570ff5 ``u_assembler/u_store.open_q[]`` to ``u_send/u_dir.win_open_q``                           1         -141
layout 2570ff5 ``u_rx/u_ctx.u_offer.match_ctx_q[]`` to ``u_rx/u_ctx.u_offer.first_q[]``                  3         -24
full   2cab418 ``u_assembler/u_store.open_q[]`` to ``u_send/u_dir.win_open_q``                           1         -128
full   2cab418 ``u_reorder/u_stage.u_rowq.read_ptr_q[]`` to ``addr_in`` of the reorder data RAM's macros 8         -109
full   2cab418 ``u_send/u_admit.u_fifo.read_ptr_q[]`` to ``u_send/u_dir.release_q[]``                    16        -78
full   2cab418 ``u_send/u_admit.u_fifo.read_ptr_q[]`` to ``u_send/u_dir.dir_q[]``                        1         -7
full   2cab418 ``u_reorder/u_stage.u_rowq.read_ptr_q[]`` to ``ce_in`` of the reorder data RAM's macros   8         -2
layout 2cab418 ``u_assembler/u_store.open_q[]`` to ``u_send/u_dir.win_open_q``                           1         -156
layout 2cab418 ``u_assembler/u_window.window_count_q[]`` to ``u_assembler/u_window.match_q[]``           29        -87
full   3c101c0 ``u_assembler/u_store.open_q[]`` to ``u_send/u_dir.win_open_new_q``                       1         -222
layout 3c101c0 ``u_assembler/u_store.open_q[]`` to ``u_send/u_dir.win_open_new_q``                       1         -103
full   700c79f ``u_assembler/u_store.open_q[]`` to ``u_send/u_dir.win_open_new_q``                       1         -234
full   700c79f ``u_assembler/u_window.window_count_q[]`` to ``u_assembler/u_store.count_q[]``            1         -0.01
layout 700c79f ``u_assembler/u_store.open_q[]`` to ``u_send/u_dir.win_open_new_q``                       1         -157
====== ======= ========================================================================================= ========= ========

``make synth`` on 0cfe4f5, which only reformats two files of 3c101c0,
gives the same cells, area and slacks at both sizes.

One path still fails at both sizes, so ``make synth`` fails on 3c101c0. It
starts at the assembler's open flags, runs through the search for the next
age candidate and the pick of its stream (about 1.5 ns), and ends in the
send directory's count of the live slots of that stream (256 compares and a
count, about 1.4 ns). The answer is needed in the next cycle, because an
expired candidate closes in the cycle after it is chosen and the age closes
of packets opened one per cycle must follow one per cycle. The assembler's
window path of 2cab418 and its count path of 700c79f do not come from a
change of the assembler, and both pass in the other runs.

Synthesis sizes the logic against its own estimate of the layout, which
adds buffers on large fan-outs. By that estimate the full build of 3c101c0
meets the clock with 27 ps to spare, while the timing report that the
target reads, with wire loads from fan-out and no buffering, fails by
222 ps. The target follows the report.

The send directory of 5b9ef85 keeps the live slots of every stream in a
registered count (Send side, Age-close gate), so the window query reads one
count instead of counting the matches of all 256 slots. ``make synth``
(three threads) meets the clock at both sizes on 5b9ef85.

========================= ========= =========
Figure                    full      layout
                          5b9ef85   5b9ef85
========================= ========= =========
Cells                     873,895   608,154
Registers                 172,840   118,720
Cell area (um2)           229,840   140,647
Worst setup slack (ps)    +101.9    +136.3
Total negative slack (ps) 0         0
Failing endpoints         0         0
========================= ========= =========

The worst path at full size runs from ``u_tx/u_tclose_build.send_ptr_q``
to ``u_tx/u_sched.outstanding_q[]`` and at layout size into
``u_assembler/u_store.crc_q[]``. The window path, from
``u_assembler/u_store.open_q[]`` to ``u_send/u_dir.u_window.win_open_new_q``,
has +123.2 ps at full size (2,616.6 ps of arrival, 1,498 ps of it in the
assembler) and is not among the 20 worst endpoints at layout size, whose
last has +147.9 ps. The counts cost area at full size, where 2,048 streams
of 9 bits take 18,432 registers with their write enables and read
multiplexers. Against 3c101c0 the full build grows by 78,119 cells, 18,556
registers and 12,928 um2 (6.0%), and the layout build, with 256 streams, by
3,629 cells, 2,422 registers and 998 um2. The send unit has 287,452 cells
and 69,928 um2 at full size and 199,610 cells and 44,514 um2 at layout
size.

The admission answer of the reorder buffer is taken from registers: the
window and reserve flags are found in the request cycle for each value
that R can take in the answering cycle, and the release logic reports
which one it took. The tick-close builder starts its round robin from a
registered mask and takes the pair epoch by the one-hot pick. ``make
synth`` (four threads) meets the clock at both sizes on 27096bb:

========================= ========= =========
Figure                    full      layout
                          27096bb   27096bb
========================= ========= =========
Cells                     942,066   632,809
Registers                 183,907   121,657
Cell area (um2)           239,115   143,741
Worst setup slack (ps)    +6.0      +93.4
Failing endpoints         0         0
========================= ========= =========

The worst path at full size runs from the RNR scan of the receive
contexts (``u_rx/u_ctx.u_ctrl.u_rnr_scan.group_q``) into the piggyback
offer memory (``u_rx/u_data.u_pb.mem_q``), and at layout size within the
offer logic of the receive contexts (``u_ctx.u_offer.event_ctx_q`` to
``first_q``). At full size the write data of the receive contexts' RAM
has +463 ps, its worst path starting at the admission unit's room
register (``u_reorder/u_admit.room_later_q``).

Units
-----

The tables give each kept module from the ``make synth`` run of main at
4b97061. Registers are the flip-flop cells of the module, and its area
includes its memory macros, whose share is given beside it. The row of the
top level holds the few cells outside the units. Each run writes the same
table to ``units.txt`` beside its reports.

Full size
~~~~~~~~~

=============== ========= ========= ====== =========== ============
Unit            Cells     Registers Macros Area (um2)  Macros (um2)
=============== ========= ========= ====== =========== ============
ingress         60,701    12,642    0      9,155       0
mcast           13,180    2,529     8      28,607      26,831
assembler       123,078   23,203    0      18,388      0
send            124,421   18,211    60     45,617      27,639
tx              66,271    15,608    0      10,351      0
rx              153,506   35,004    54     39,309      14,860
reorder         99,131    22,930    12     43,229      27,932
regs            22,815    6,111     0      3,995       0
resync          11,940    2,336     0      1,796       0
top level       48        1         0      5           0
total           675,091   138,575   134    200,450     97,262
=============== ========= ========= ====== =========== ============

Layout size
~~~~~~~~~~~

=============== ========= ========= ====== =========== ============
Unit            Cells     Registers Macros Area (um2)  Macros (um2)
=============== ========= ========= ====== =========== ============
ingress         30,784    7,102     0      4,472       0
mcast           9,027     2,021     20     4,733       3,440
assembler       120,543   22,972    0      18,050      0
send            124,489   19,643    29     34,174      16,236
tx              44,368    10,147    0      6,564       0
rx              72,947    17,094    9      13,949      2,477
reorder         99,151    22,930    12     43,275      27,932
regs            12,215    3,461     0      2,206       0
resync          6,288     1,210     0      940         0
top level       41        1         0      4           0
total           519,853   106,581   70     128,366     50,084
=============== ========= ========= ====== =========== ============

Arrays and memory macros
------------------------

Arrays above 4,096 bits are placed on the ASAP7 macros through the RAM
wrappers, and smaller ones are kept in flops. The macros are single-port
(``fakeram``) or have one read and one write port (``fakeregfile``), so an
array can move to a macro only when every cycle needs at most one access, or
one read and one write. The flop arrays above 4,096 bits in the netlists are
listed below. None of them has an access pattern that a macro can serve, and
each keeps its reason in the RTL. Nothing was moved, and no array was handed
to another unit for that reason.

========= ============== =========== =========== =======================================
Unit      Array          Full        Layout      Accesses in one cycle
========= ============== =========== =========== =======================================
assembler staging rows   64 x 192    64 x 192    two writes to different entries, five
                                                 reads (two flit CRC steps, two row
                                                 writes, one close)
reorder   bin staging    64 x 192    64 x 192    two writes to different bins, three
                                                 reads (two lanes and delivery)
send      slot directory 256 x 37    256 x 34    every entry compared with the match
                                                 ports
send      live slots per 2,048 x 9   256 x 9     one read-modify-write and two window
          stream                                 queries, each at any stream, and under
                                                 the rule at layout size
ingress   queue banks    4 x 16 x 81 4 x 16 x 79 four banks, each written by its own
                                                 lane and each under the 4,096-bit rule
========= ============== =========== =========== =======================================

The receive parser's first buffer is 32 x 128 bits, exactly at the rule,
and stays in flops.

Retiming
--------

The first synthesis of the complete RTL failed at 3,459 endpoints at full
size (worst -1,091 ps) and 986 at layout size (worst -411 ps). Two rounds
of changes in the RTL brought it to -0.2 ps and -30 ps:

* the receive contexts drive the read address of their memory macros from
  a register, and the admission answer selects among precomputed outcomes;
* the assembler compares copies from a registered input window, keeps
  per-entry row and full flags, and finds free and oldest entries a cycle
  ahead;
* the multicast lookup stores the first two endpoints of each bitmap, found
  in parallel, so the duplicator starts from flops;
* the knockout concentrator takes two sections per cycle, and the policer
  chooses between precomputed next levels;
* the send side keeps a small queue of free slots found by grouped
  searches, and its forwarding picks between two words only;
* the tick-close builder picks its endpoint one-hot and writes the packet
  length a cycle after the pick;
* the 16-byte CRC step is a constant matrix of balanced XOR trees.

A third round cleared the assembler and ingress paths:

* the assembler searches its stream CAM a cycle ahead, for every copy that
  can be a lane in the next cycle, and registers the match;
* the assembler forms its close set, its count increments and its pair flag
  per entry from the branches taken, instead of behind the selected entry;
* the knockout concentrator searches each section from a registered mask of
  the lines at or after the offset, so that no line is rotated.

A fourth round cleared the due scan and the layout-size assembler path
that came with the age hold:

* the receive scans search a registered mask of the groups after the last
  pick beside the whole set, instead of rotating by the last pick;
* the assembler forms the reductions of its age pick (any candidate, a
  partial row, a match with lane 0) for both candidates from flops and
  chooses between them last by the taken and hold flags.

A fifth round cleared the tick tracker at full size:

* the tracker compares a tick-close header's tick with every peer's
  applied and pending ticks in one cycle and registers the result bits,
  and selects the peer's bits and writes its pending record in the next.
  The rows of the record take the same extra cycle. Updates that land at
  the end of the compare cycle for the same peer (a header kept in the
  second stage, the last row of a record, a tick applied, a restart) are
  forwarded, and a header of the same peer kept in the select cycle
  replaces the picked record before it is loaded.

A sixth round cleared the paths of the merged design, all but one:

* the send contexts' issue and the transmit scheduler start from a register
  of the enable of their own, a cycle after ``init_done_q``, whose fan-out
  reaches every unit;
* the send admission keeps the sequence it sends to the directory (head
  sequence plus offset) in a register, loaded from the next entry on a pop;
* the reorder row queue keeps its head in a register, loaded with the entry
  at the read pointer of the next cycle, so that the store indexes its bin
  lists from a flop;
* the receive offer reads the event's peer from its registers and folds in
  a match applied to the same peer in the same cycle, instead of reading
  the entries after the match;
* the assembler sends the next age candidate's stream and its keep flag
  apart, and the send directory keeps the candidate's stream, answers the
  window for both streams and chooses after the registers.

Note that a change in one unit moves the slacks of others. After one
merge that left the ingress RTL unchanged, the concentrator went from
passing to -233 ps at full size. A path close to the period can therefore
fail after any merge, and the figures hold only for the RTL measured.

Equivalence
-----------

``make equiv`` synthesizes the layout build again, with the inner stages
of synthesis kept beside the netlist (the netlist is the same as that of
``make synth``), and proves the netlist equal to the RTL. The whole block
is too large for one check, so the check runs unit by unit. Each kept unit
of the netlist is compared with a reference written from its own sources at
the size of the build, and the top level is compared with a reference in
which the units are black boxes, so that its glue logic and the wiring of
every unit pin are checked. Units are kept with the ports of the text, so
their pins are the same in both. Memory macros are compared at their pins.

Each check proves that every power-up state of the netlist behaves, on
``clk_i``, as some power-up state of the RTL, with registers free to be
merged or moved by synthesis. Where the RTL holds an unknown value (five
constants, in send, tx, rx and resync), the netlist has to agree whatever
that value is. The design has one clock, so no clock crossing is
involved. A check passes only with a proof. A difference, a check that ends without an answer
within its wall-clock budget (3,600 s each, ``EQUIV_WALL``) or an input the
checker refuses fails the target. Reports and a summary are written to
``build/syn/layout/eq``.

The stages of synthesis describe the whole block as one flattened module,
so they guide none of these checks, and every check ran without them.

The table gives the checks of two layout-size netlists. The netlist of
commit 03469ef comes from a ``make equiv`` run, which checked
the first four units and was then stopped. The other six checks ran from
the same hook of that target, on a copy of that netlist and a clone of
03469ef. The netlist of main at 4b97061 comes from the ``make synth`` run
above and was checked by the same hook, in three runs side by side, whose
wall times are given in parentheses. Every check of both netlists ended in
a proof. The layout-size netlists of main at 9b105b1 and fe343b5 have not
been checked. Times are wall clock on the shared 8-core machine with a load
average of 20 to 45, two to four threads each, so they are upper bounds. Memory is the peak of the
checker.

========== ======= ======== ======= =========== ====================
Module     03469ef Wall (s) CPU (s) Memory (MB) 4b97061
========== ======= ======== ======= =========== ====================
ingress    proved  33       36      683         proved (148 s)
mcast      proved  9        9       488         proved (41 s)
assembler  proved  1,003    590     1,983       proved (932 s)
send       proved  2,124    1,434   2,590       proved (2,215 s)
tx         proved  358      138     1,004       proved (344 s)
rx         proved  825      322     1,220       proved (428 s)
reorder    proved  633      342     1,870       proved (612 s)
regs       proved  66       31      606         proved (100 s)
resync     proved  8        6       180         proved (13 s)
top level  proved  4        2       153         proved (3 s)
========== ======= ======== ======= =========== ====================

The layout-size netlist of b942943 (main at 102aa68 with the two-stage
tick tracker) was checked by the same two steps as ``make equiv``, run one
after the other on an export of that commit: the synthesis step above, then
the equivalence hook in tools/ with two threads, for the receive side and the top level
first and then for the other units in turn. Every check below ended in a
proof. Send, whose check took 2,215 s on the last netlist, was not checked,
because it did not fit in the time and memory left beside the layout runs.

========== ======== ======== ======= ===========
Module     b942943  Wall (s) CPU (s) Memory (MB)
========== ======== ======== ======= ===========
rx         proved   852      252     1,049
top level  proved   3        2       148
resync     proved   9        5       172
mcast      proved   43       12      494
ingress    proved   196      45      591
regs       proved   116      29      497
tx         proved   302      150     801
reorder    proved   746      388     1,478
assembler  proved   846      828     1,371
========== ======== ======== ======= ===========

The layout-size netlist of 2570ff5, synthesized by ``make pnr-macros``
with the stages kept (see Layout), was checked by ``make equiv
EQUIV_SYNTH=true EQUIV_THREADS=2``, which skips the second synthesis of
the same sources and runs the hook with two threads. The hook now takes
the units longest first, so that the send side shows first. The machine
ran at a load average of 20 to 33 beside the layout run.

========== ================== ========
Module     2570ff5            Wall (s)
========== ================== ========
send       no answer (exit 2) 3,610
assembler  proved             2,496
rx         proved             677
reorder    proved             117
tx         proved             65
ingress    proved             21
regs       proved             9
mcast      proved             5
resync     proved             3
top level  proved             3
========== ================== ========

Every check but the send side's ended in a proof, so ``make equiv`` failed
on the send side alone. The load average fell during the run, from about
30 to about 10.

The send unit has grown to 191,700 cells and 26,818 registers (124,489
and 19,643 at 4b97061, when its check took 2,215 s). The checker decided
every compare point but one, the D input of ``u_dir.win_open_q``: the
window query, which counts the matches of all 256 slots with
``$countones`` and compares the count with the window of 32. Its cone
holds 41,497 gates over 3,080 inputs and registers, and synthesis builds
the count as a chain of full adders (the same register ends the -141 ps
path of the netlist). A wide count that synthesis has restructured is a
known hard case for a SAT-based check, and the budget ran out on it. 435
golden registers had no partner (merged or constant), which the check
allows.

The stages of synthesis do describe the whole top, so the whole top can be
checked in one job with them as hints, which the per-unit jobs cannot use.
Such a job (the RTL of ``thr_top`` with no black box against the whole
netlist, ``hints: ['stages']``, one thread, 4,800 s) was run by hand beside
``make equiv``. It ended without an answer after 4,144 s (1,568 s of CPU,
4.7 GB): time or memory ran short while the ladder of stages was read, and
without it no relation between the registers was found. The checker
suggested naming the reset (``rst_ni`` at 0) in the job, which was not
tried in the time left. The send side of this netlist is therefore not
proved, by the unit job or by the whole-top job. A count kept in registered
groups, as the free-slot count of the same unit already is, would likely
make both the window path and its check smaller, and is for the owners of
the send side to weigh.

The layout-size netlist of 5b9ef85, whose send directory keeps the live
slots of every stream in registers, was synthesized by the first step of
``make equiv`` and its send unit checked by the hook in tools/ with three
threads (``thr_send`` alone, 2,400 s budget). It was proved equal to the
RTL in 1,497 s (1,170 s of CPU, 2,762 MB), with all 2,655 compare points
compared, the 416 outputs and the 2,239 pins of the 29 macros among them
(29,825 golden registers against 29,263 in the netlist). The other units
and the top level of this netlist were not checked again. The assembler,
the only other unit near the change, has the same RTL as on 2570ff5, where
it was proved.

The routed netlist of the same run was checked by ``make equiv-route``
(one thread): the final netlist of the router (``6_final.v``, written
before the extraction that failed, see Layout) against the synthesized
netlist that the router was given, as one flat job. It was proved equal in
290 s (136 s of CPU, 2.1 GB), with all 326,127 compare points compared, the
340 outputs and the 4,961 pins of the 70 macros among them. The routed
netlist has 115,758 registers against 116,009. The 251 missing ones were
already gone after floorplan, and the proof holds without them. The same check on the
netlist after floorplan, as a trial of the hook, was proved in 280 s. With
the unit proofs of ``make equiv`` this ties the routed netlist to the RTL
for every unit proved, and so not yet for the send side.

``make equiv`` on the layout-size netlist of 27096bb proved all ten checks,
one after another, in 448 s of wall time beside the tests. The netlist is
the one that the layout run of 27096bb below was given (the same file,
byte for byte). The column of 6ae8014 is the run of the previous landing.

========== ======== ======== ========
Module     27096bb  Wall (s) 6ae8014
========== ======== ======== ========
send       proved   205      proved
assembler  proved   90       proved
rx         proved   47       proved
reorder    proved   50       proved
tx         proved   22       proved
ingress    proved   13       proved
regs       proved   11       proved
mcast      proved   5        proved
resync     proved   3        proved
top level  proved   2        proved
========== ======== ======== ========

The send check that ended without an answer on 2570ff5 was proved on
877ec5e in 827 s and on cb995d8 in 361 s.

The full-size netlist has not been checked. The layout-size checks of one
netlist took 5,063 s one after another, and the full-size units are up to
twice as large (the receive side has 153,506 cells against 72,947), so that
check did not fit in the time available. The routed netlist has not been
checked either.

Run times
---------

Synthesis ran with four threads and the checks with three or four, on the
shared 8-core machine with a load average of 20 to 40. Full-size
synthesis of the commits above took from 193 s to 1,117 s under that load,
so the times below are upper bounds.

============================================= ========= ==========
Run                                           Commit    Wall (s)
============================================= ========= ==========
``make synth``, both builds                   dc1dbbe   529
``make synth``, full build                    03469ef   657
``make equiv``, synthesis step                03469ef   about 360
``make synth``, full build, stages written    4b97061   1,117
``make synth``, layout build, stages written  4b97061   633
``make equiv``, the ten checks in turn        03469ef   5,063
============================================= ========= ==========

Layout
------

The layout-size netlist is placed and routed whole by the stock
OpenROAD-flow-scripts with the settings in ``syn/config.mk``. The flow reads
the netlist and the SDC of synthesis and does not synthesize again.

=============================== ===============================================
Setting                         Value
=============================== ===============================================
Platform                        ASAP7, RVT cells, the platform's memory macros
Corners                         slow (WC) for setup, fast (BC) for hold
Hold repair margin              10 ps after the clock tree and after global
                                route (``HOLD_SLACK_MARGIN``), 0 ps in the
                                runs before 2125dbc
Core utilization                40%
Core margin                     12 um on each side (1 um, the flow default, in
                                the first two runs below)
Placement density               0.55
Macro halo                      12 um (2 um and 8 um in the first two runs)
Room in front of a pin edge     at least 11.5 um, 23 um between two pin
                                edges (checked after macro placement)
Macro move against M5 tracks    nearest track 4 nm beyond the inner end of
                                the pins (``MACRO_PIN_TRACK_INSET``, 0.004 um)
Macro placement                 ``syn/macro_place.tcl``, written by
                                ``make pnr-macros``
Via blockage over macros        V4 over every macro before detailed route
                                (``syn/macro_vias.tcl``)
Routing layers                  M2 to M7, clock nets from M4 (platform values)
Detailed-route iterations       at most 64 (flow default)
Router threads                  3 (``PNR_CORES``), 4 in the runs before c197d29
                                and in the run of 91763ae
=============================== ===============================================

Every pin of the ASAP7 macros sits on M4 along one vertical edge, at a
pitch of 0.144 um. The macro blocks M1 to M4 over its whole area (M4 of the
register files only from 100 nm inside the pin edge, see below), so each pin
is reached on M4 from the channel beside that edge and taken up to M5
there. The macro placer keeps the halo in front of pin edges, so two
pin edges that face each other stand twice the halo apart, and it stacks
edges without pins as close as 0.27 um. It also sets every macro so that
its pins lie on the M4 tracks, but leaves the M5 tracks anywhere across
them. ``syn/macro_align.tcl`` then moves each macro across by at most
24 nm, so that the nearest M5 track over the macro lies
``MACRO_PIN_TRACK_INSET`` beyond the inner end of its pins (the shift and
inset4 runs below). The core margin keeps the macros at least 12 um from
the die edge, along which the ports are placed.

The flow places the macros from the committed file ``syn/macro_place.tcl``
(``MACRO_PLACEMENT_TCL``), one ``place_macro -exact`` command per macro, so
the macro placer finds no macro left to place and nothing is moved after
it. The file is generated, and ``make pnr-macros`` writes it again: it
synthesizes the layout build, runs the flow to macro placement with the
macro placer, the move above, the room check and ``syn/macro_export.tcl``
(all from ``syn/macro_post.tcl``), and copies the result into ``syn/``.
The committed file was written by ``make pnr-macros`` on the layout-size
netlist of 2570ff5 (599,803 cells). The macro placer put the 70 macros in
47 s, the move shifted 69 of them, and the room check found no edge short
of room (least room 12.09 um). In the ``make pnr`` run that followed, the
macro placer found no macro left to place, the room check gave the same
least room, and an export of that run's placement by
``syn/macro_export.tcl`` was equal to the committed file line for line. The
earlier file, from the netlist of 45e00ae, named six receive-context macros
by a path that the receive contexts no longer have (``u_rx/u_ctx.u_ram``,
now ``u_rx/u_ctx.u_read.u_ram``). The placement names
the macro instances, so a change of the memories or of their wrappers
needs ``make pnr-macros`` again, and the flow stops on a name it cannot
find.

``syn/macro_room.tcl`` runs right after macro placement in every run
(``POST_MACRO_PLACE_TCL``) and fails the build
where a pin edge has less room in front of it than ``MACRO_PIN_ROOM``
(11.5 um), or less than twice that where the macro in front has pins on the
facing edge. Only the span of the pins counts, and the room is measured to
the die edge or to the nearest macro in that span. Each edge, its room and
what stands in front of it are written to ``2_2_macro_room.rpt`` among the
reports of the run. The script can also read a saved design named by
``MACRO_ROOM_DB``.

Pin access of the register-file macros
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The ``fakeregfile_128x64`` macros differ from the other macros of the
platform in their M4 obstruction. It starts 100 nm inside the pin edge,
while that of every other macro covers M4 up to the edge and over the pins.
The M4 supply stripes of the macro, 96 nm wide, end 48 nm inside the pin
edge, level with every third pin. Over the open strip the router can drop a
via from M5 onto a pin, and the M4 landing of that via (46 nm across) then
ends 1 to 25 nm from a stripe end, against 72 nm of spacing to a wide
stripe and 40 nm at a corner. The router places such vias and does not
remove them all in its later rounds where the channel is crowded. Whether
an M5 track crosses the pins only changes how often it takes them, which
is why the move of the macros against the M5 tracks (the shift and inset4
runs below) helped on one netlist and not on the next.

``syn/macro_vias.tcl`` (``PRE_DETAIL_ROUTE_TCL``) therefore places a
blockage on V4, the cut layer above the pins, over the whole area of every
macro before detailed route. The router then reaches every pin on M4 from
the channel and takes it up to M5 there. That is already the only way into
the pins of the other macros, where a via onto a pin would land on the M4
obstruction, so the blockage changes nothing for them. M5 and the layers
above stay open over every macro.

The cause and the remedy were shown on a small test block that is not part
of the repository: four ``fakeregfile_128x64`` macros with a flop on every
pin, two of them with their pin edges facing at 24 um, laid out by the same
flow on the same platform with a 2 um halo. Without the blockage the router
stopped after six rounds with 1,036 violations, 868 of them on M4 and 682
between a signal net and a supply stripe of a macro, 1,031 of them less
than 0.2 um from a pin edge and the rest within 2 um.
With the blockage it ended with none after nine rounds. The same block with
``fakeram_256x64`` macros, whose M4 obstruction reaches the edge, routed
clean both without and with the blockage, in the same seven rounds.

=================================== =================================================
Target                              Action
=================================== =================================================
``make pnr``                        Synthesizes the layout build, copies its netlist to
                                    ``build/pnr/netlist`` so that a later synthesis
                                    cannot change it under a running layout, and runs
                                    the flow to global route
``make pnr-route``                  Carries the last run on to detailed route without
                                    its earlier stages, and fails on any design-rule
                                    violation left
``make pnr-reroute``                Global and detailed route again on the clock tree
                                    of the last run, after a change of routing
                                    settings alone
``make pnr-macros``                 Writes ``syn/macro_place.tcl`` from the macro
                                    placer's result, as above
``make pnr-finish``                 Carries the routed design on to the final report
                                    (timing with extracted wires) and the GDS, which
                                    KLayout merges with the cells' own GDS, and then
                                    reads the figures of the run (below)
``PNR_VARIANT=NAME``                Keeps a run's results, logs and reports apart under
                                    ``build/pnr/*/asap7/thr_top/NAME`` (default
                                    ``base``)
``make gate``, ``make gate-route``  Gate-level test, described below
=================================== =================================================

Figures of a run
~~~~~~~~~~~~~~~~

After the flow's final report, ``syn/layout_report.tcl``
(``POST_FINAL_REPORT_TCL``) writes ``6_layout.rpt`` among the reports of
the run: the worst setup and hold slack at each corner of ``CORNERS``, and
the number of signal nets with two or more pins and no wire.
``make pnr-finish`` then runs ``syn/layout_report.py``, which reads that
report, the detailed router's ``5_route_drc.rpt`` and the flow's metrics of
the final report (``6_report.json``, cell area and utilization), and
prints the rows of the README's results table. It fails when a slack is
negative, a design-rule violation or an unrouted net is left, or a report,
a line of ``6_layout.rpt`` or a metric cannot be found or read. The netlist
is named by ``build/pnr/netlist/commit``, which ``make pnr`` writes from
``git describe`` (with ``-dirty`` for a netlist of uncommitted sources).

Runs
~~~~

The first two runs laid out the netlist of ``make pnr`` on main at
dc1dbbe: 522,376 cells, 106,558 registers and 128,278 um2 of cells, with a
worst slack in synthesis of -155 ps at 149 endpoints, all in the assembler.
The second reused the netlist of the first (``PNR_SYNTH=true``). The last
two lay out the layout-size netlist of main at d19136e, synthesized by the
layout half of ``make synth`` (``tools/synth.sh layout``): 521,730 cells,
106,844 registers and 128,566 um2, with no failing endpoint in synthesis.
It was copied to ``build/pnr/netlist`` and room12 was started with
``PNR_SYNTH=true``. Four threads were used on a machine shared with other
jobs, so the run times are upper bounds.

====== ========================================= ============================================================
Run    Settings                                  Commands
====== ========================================= ============================================================
base   macro halo 2 um                           ``make pnr``, then ``make pnr-route``
halo8  macro halo 8 um, and no timing repair     ``make pnr PNR_SYNTH=true PNR_VARIANT=halo8
       after clock tree synthesis                SKIP_CTS_REPAIR_TIMING=1``, then ``make pnr-route
                                                 PNR_VARIANT=halo8``
room12 macro halo 12 um, core margin 12 um,      ``make pnr PNR_SYNTH=true PNR_VARIANT=room12``, then
       pin-edge room checked                     ``make pnr-route PNR_VARIANT=room12`` and ``make
                                                 pnr-finish PNR_VARIANT=room12``
shift  the clock tree of room12, with every      ``syn/macro_align.tcl`` with an inset of -0.012 um on
       macro moved across so that an M5 track    room12's ``4_cts.odb``, then ``make pnr-reroute
       runs through the centre of its pins       PNR_VARIANT=shift``
inset4 as shift, with the nearest M5 track over  the same with an inset of 0.004 um and
       the macro 4 nm beyond the inner end of    ``PNR_VARIANT=inset4``, then ``make pnr-finish
       the pins                                  PNR_VARIANT=inset4``
====== ========================================= ============================================================

The timing repair after clock tree synthesis took 25 of the 30 minutes of
that stage in the first run, and the second run left it out so that it
could finish in the time available. Room12 repairs timing after clock tree
synthesis again. The first three runs each changed more than one setting,
so none of them measures one setting alone. Shift and inset4 change only the
place of the macros, by at most 24 nm, and route again from the clock tree
of room12 (global route and its timing repair included).

Results
~~~~~~~

The figures were read from the flow's logs and reports of each run. Run
times are wall-clock, floorplan to global route as the sum of the stages.
Slacks after global route come from the flow's estimate of the wires of
global route.

================================================= ========= ========= ========= =========== ===========
Figure                                            base      halo8     room12    shift       inset4
================================================= ========= ========= ========= =========== ===========
Design area (um2)                                 135,226   136,961   136,594   136,623     136,605
Utilization                                       42%       43%       42%       42%         42%
Worst setup slack after global route, WC (ps)     +131      +354      -0.4      +12.5       +9.0
Setup violations after global route               0         0         1         0           0
Worst hold slack after global route, BC (ps)      not kept  not kept  -0.03     +0.03       +0.01
Hold violations after global route, BC            0         0         1         0           0
Hold buffers, repair after clock tree synthesis   not kept  none      17,809    room12's    room12's
Hold endpoints repaired after global route, BC    1,133     13,178    576       574         575
Hold buffers, repair after global route           not kept  22,516    2,014     2,293       2,122
Wire length after global route (um)               5,779,693 5,704,768 5,863,249 5,863,391   5,863,557
Run time, floorplan to global route (minutes)     63        23        48        11          10
Peak memory to global route (GB)                  6.4       6.4       6.6       6.4         6.4
Detailed route run time (minutes)                 12        10        12        12, stopped 12
Peak memory of detailed route (GB)                8.1       8.3       8.0       8.0         7.9
Wire length after detailed route (um)             4,600,957 4,591,303 4,677,414 none        4,677,411
Violations after detailed route                   1,590     384       751       2,661 (4th) 0
Nets left open after detailed route               3         0         0         not known   0
================================================= ========= ========= ========= =========== ===========

The worst setup path after global route of the first run runs from
``ev_data_i`` into ``u_ingress/drop_valid_q`` with the 833 ps input delay,
and that of the second from the send side's admission FIFO into the slot
directory (``u_send/u_dir.dir_q``). In room12 the one setup violation runs
from ``ev_data_i[26]`` into ``u_ingress/port_event_q[5]`` and the one hold
violation from ``ev_data_i[240]`` into ``u_ingress/port_event_q[240]``, both
port paths. The hold buffers after clock tree synthesis are summed over the
passes of that repair. Shift and inset4 kept the clock tree of room12 with
those buffers, and their run times to global route are those of the global
route stage alone, which ends in the same timing repair. After it neither
had a setup or hold violation. The check of ``make pnr-reroute`` passed for
inset4 (``detailed route: 0 design-rule violations``).

=========================== ========= ========= ========= =========
Violation                   base      halo8     room12    inset4
=========================== ========= ========= ========= =========
Metal spacing               613       161       268       0
End-of-line spacing         192       53        233       0
End-of-line keep-out        346       66        123       0
Corner spacing              49        0         106       0
Cut spacing                 84        7         11        0
Short                       301       97        10        0
Cut short                   2         0         0         0
Open                        3         0         0         0
Total                       1,590     384       751       0
=========================== ========= ========= ========= =========

In the first run 1,277 of the violations were on M4, and nearly all sat
in the clusters of macros along the top and bottom edges of the die. The
five places with the most violations in the router's list were all on the
pin edges of ``fakeregfile_128x64`` macros. With a halo of 2 um the macro
placer had set 56 pairs of macros side by side less than 4 um apart. Global
route did not show this (18.7% of the routing resources used, 0.1% of the
die above capacity), because its grid does not see the access to pins.
With the 8 um halo 373 of the 384 violations sat on the pin edges of two
``fakeregfile_128x64`` macros on the bottom edge of the die, which the
router gave as pins hemmed in by obstructions or supply wires.

In room12 every pin edge had at least 12.13 um in front of it, 17 pairs of
pin edges faced each other at 24.0 um, and three edges faced the die edge
at 24.04 um. The route still did not close. The router reached 288
violations after its fifth round and ended with 751, all on M4, V4, M5 and
V5 at the pin edges of four ``fakeregfile_128x64`` macros: 362 at
x = 293.7 um and 323 at x = 334.7 um on the top edge of the core, 57 at
x = 205.0 um and 9 at x = 298.8 um on its bottom edge. Thirteen other
macros of the same kind routed clean. Nearly every violation lies between
the M4 landing of a via at a pin and the end of one of the macro's own M4
supply stripes, which stop 48 nm inside the pin edge. The pins are 24 nm
squares on the M4 tracks, but the M5 tracks fall anywhere across them. At
the two worst macros the nearest M5 track over the macro lay 26 to 28 nm
beyond the inner end of the pins, and another passed 2 to 4 nm inside their
outer end. At nine of the thirteen clean macros the nearest track over the
macro lay 2 to 10 nm beyond the inner end of the pins, but so it did at the
macro with 57 violations, so the place of the tracks is a likely cause and
not a proven one.

Shift moved each macro across by less than half a track (at most 24 nm),
so that an M5 track runs through the centre of every pin (7,810 pins), and
routed again from the clock tree of room12. Global route and its timing
repair met setup and hold. The detailed route went worse: after its fourth
round 2,661 violations were left against 949 in room12, 2,350 of them at 15
of the 17 register-file macros (92 to 250 each), and it was stopped in its
fifth round to free the machine for the next run. A track through the
centre of the pins is therefore no cure.

Inset4 moved each macro instead so that the nearest M5 track over the macro
lies 4 nm beyond the inner end of every pin, the place found at most clean
macros of room12 (``MACRO_PIN_TRACK_INSET`` of 0.004 um), and routed again
in the same way. Global route and its repair met setup and hold, and the
detailed route closed: 129 violations were left after its sixth round, 41
after its eighth, and none at the end, with no open net and no antenna
violation. The macro with 57 violations in room12 kept most of the late
ones (63 after the sixth round) before they were cleared.

With ``MACRO_PIN_TRACK_INSET`` set to 0.004 um in ``syn/config.mk``, the
flow makes the same move right after macro placement, before the rows, the
supply grid and the cells are laid out around the macros, so ``make pnr``
now differs from inset4 in that order. That flow has not been run to the
end, so a clean route of it is expected from inset4 but not shown. A run
of the whole flow with the centred pins of shift in the hook reached global
placement and was stopped when shift went worse.

The final report of inset4 (``make pnr-finish``) times the routed design
on extracted wires at both corners. Setup fails at 10 endpoints, worst
-70.2 ps and total -288.6 ps, the worst path running from ``ev_data_i[26]``
with its 833 ps input delay into ``u_ingress/port_event_q[5]``, the port
path that global route had estimated at +9.0 ps. The report gives a
shortest period of 2,848 ps (351 MHz) against the 2,778 ps target. Hold has
no violation, and
the report's worst hold path (``u_mcast/lookup_entry_q[123]`` into
``u_mcast/result_entry_q[123]``) has 16.7 ps. Slew, capacitance and
fan-out have no violation. The other nine failing endpoints were not
listed, and no timing repair after detailed route was tried. KLayout then
merged the GDS (889 MB, 3 minutes, 3.7 GB at most), with the memory macros
left as empty cells (``GDS_ALLOW_EMPTY``) and no other cell without a
layout. ``make pnr-finish`` took 8 minutes in all and passed.

The extraction of the final report refused the routed design of room12
because of its 11 shorts, so ``make pnr-finish`` stopped there and no
timing after detailed route was reported for it. Its GDS was then merged by
KLayout through the flow's own ``gds`` target, the last step of
``make pnr-finish``, called with the same variables: 11 minutes, 3.7 GB at
most, 889 MB of GDS. The platform has no GDS of its memory macros, so they
are left as empty cells (``GDS_ALLOW_EMPTY``), and KLayout found no other
cell without a layout.

Trial of the committed flow
~~~~~~~~~~~~~~~~~~~~~~~~~~~

The layout-size netlist of 1631dd5 (569,893 cells, +53.5 ps in synthesis,
see Results) was laid out by the committed flow with no step by hand:
``make pnr`` with ``PNR_SYNTH=true`` (the netlist of the synthesis run
above, byte for byte the output of the same script on the same sources,
was copied to ``build/pnr/netlist`` first), then ``make pnr-route`` and
``make pnr-finish``, with three router threads on the shared machine at a
load average of about 27. The macros were placed from
``syn/macro_place.tcl``, the macro placer found no macro left to place, and
the room check passed (least room 12.09 um).

``make pnr`` took 58 minutes: floorplan 3.3, global placement 19.8,
resizing 3.7, detailed placement 5.6, clock tree 12.5 and global route 7.2.
After global route and its repair the worst slacks over both corners were
+610.9 ps for setup and +1.1 ps for hold, with no setup or hold violation
and no antenna violation. The metrics count 293 slew violations (worst
limit slack -0.82), 42.6% utilization and 144,651 um2 of cells and
macros.

``make pnr-route`` took 8 minutes (detailed route 7.8) and passed its
check (``detailed route: 0 design-rule violations``). The router's count
fell from 63,506 after its first round to 611 after the fifth, 3 after the
sixth and none from the seventh on, with no antenna violation and 5.35 m of
wire. So the committed macro placement gives a clean route with no move by
hand, on this netlist.

``make pnr-finish`` timed the routed design on extracted wires at both
corners (``6_layout.rpt``, written by ``syn/layout_report.tcl``) and merged
the GDS. Every figure meets its target:

================================= ================ ====================
Figure                            Target           1631dd5
================================= ================ ====================
Setup slack, WC / BC corner       0 ps or more     +594.5 / +1,343.6 ps
Hold slack, WC / BC corner        0 ps or more     +46.1 / +19.6 ps
Design-rule violations            0                0
Unrouted nets                     0                0
Cell and macro area               reported         144,651 um2
Utilization                       reported         42.6%
================================= ================ ====================

The shortest period in the final report is 2,183 ps (458 MHz), and slew,
capacitance and fan-out have no violation. Against the run of d19136e, the
failing ``ev_data_i`` path is gone: the event pins now end in
``thr_ingress_port``. ``make pnr-finish`` took 6 minutes: the final report
3.5 (1.8 of them for the extraction) and the GDS merge by KLayout 1.8
(987 MB, the memory macros left as empty cells). Its last step,
``syn/layout_report.py``, read every figure above and passed. The whole
flow took 72 minutes from the netlist to the GDS.

Run of 2570ff5
~~~~~~~~~~~~~~

The RTL of main at 2570ff5 was laid out by the committed flow through its
make targets, on branch commits that change no RTL (the netlist is named
0c52c1f in ``build/pnr/netlist/commit``). ``make pnr-macros`` synthesized
the layout build (``tools/synth.sh layout`` with three threads and
``SYNTH_STAGES=1``, so that the same run served the equivalence check, 261
s) and wrote the macro placement above. That netlist misses the clock in
synthesis at four endpoints: -141 ps from ``u_assembler/u_store.open_q[]``
into ``u_send/u_dir.win_open_q`` (a count of 256 slot matches built as a
chain of full adders) and -24 ps at three endpoints of the receive offer
(``u_rx/u_ctx.u_offer.match_ctx_q[]`` into ``first_q[]``). It has 599,803
cells, 116,009 registers and 139,078 um2. ``make pnr PNR_SYNTH=true`` then
laid out the same netlist, followed by ``make pnr-route`` and ``make
pnr-finish``, with three router threads on the shared machine at a load
average of 20 to 33.

========================== ========== ==============
Stage                      Wall (min) Peak memory (GB)
========================== ========== ==============
Floorplan and macros       4.6        2.9
Global placement           19.1       5.3
Resizing                   3.7        3.6
Detailed placement         5.6        3.9
Clock tree                 24.5       6.8
Global route               16.5       6.9
Detailed route             24.0       8.8
========================== ========== ==============

``make pnr`` took 75 minutes. The clock tree stage's repair closed the
-141 ps path. After global route and its repair the worst slacks were
+194.6 ps for setup and +0.07 ps for hold, with no setup or hold violation,
6,151 hold buffers and no antenna violation, 148,201 um2 of cells and
macros (42.5% utilization) and 6.94 m of wire. Three stages went above the
6 GB that the team gives one process on the shared machine: the clock
tree (6.8 GB), global route (6.9 GB) and detailed route (8.8 GB).

``make pnr-route`` failed. The router fell from 64,632 violations before
its first round to 1,026 before its fifth and 366 during the sixth, then
stopped because the count no longer fell, with 406 violations left after 24
minutes: 204 metal spacing, 126 end-of-line spacing, 48 shorts, 24
end-of-line keep-out and 4 cut spacing, 397 of them on M4. All of them lie
at the pin edges of five ``fakeregfile_128x64`` macros (two of the
receive context RAM, one of the send context RAM and two of the reorder
link RAM), the same kind of macro as in room12 above. The
macro placement of this netlist passed the room check and carries the
4 nm inset, so neither the room nor the inset is enough to clear these
edges on every netlist. Why the other 12 ``fakeregfile_128x64`` macros routed
clean is not known.

``make pnr-finish`` was run on the routed design as it stood and failed
after 4 minutes (4.5 GB at most): the extraction of the final report found
46 faults of the layout (the shorts above) and kept no parasitics
(``RCX-0577``), as it had refused room12. No timing on extracted wires was
reported, the GDS was not merged and ``syn/layout_report.py`` was not
reached, so the run has none of the figures that script reads. The final
netlist (``6_final.v``) was written before the extraction and is the one
checked below.

Run of 91763ae
~~~~~~~~~~~~~~

The RTL of main at 91763ae was laid out with the via blockage of
``syn/macro_vias.tcl`` in the flow, on branch commits that change no RTL,
with four router threads (``PNR_CORES=4``). ``make pnr`` synthesized the
layout build: 604,660 cells, 116,357 registers and 139,726 um2, with one
endpoint failing by -40.3 ps (``u_assembler/u_store.open_q[2]`` into
``u_send/u_dir.win_open_new_q``, the window path of the age close, which
meets the clock in synthesis from 5b9ef85 on). The
committed macro placement, written for the netlist of 2570ff5, named every
macro of this netlist, the macro placer found none left to place, and the
room check passed (least room 12.09 um).

The machine was shared with the jobs of the other members, at a load
average of 25 to 64 on 8 cores, with 3 GB or less of memory available for
long stretches. Floorplan and macros took 1.8 minutes, global placement
17.3 (5.6 GB at most) and resizing 4.6. Detailed placement was ended after
14.8 minutes by the kernel's out-of-memory handler, which chose the layout
process (4.0 GB) when the machine as a whole ran out of memory. ``make
pnr-route`` then carried the flow on from detailed placement, with the
stages before it kept. Detailed placement took 23.4 minutes the second
time, the clock tree 25.4 (7.0 GB at most, 13,231 hold buffers) and global
route 8.5 (7.2 GB). The repair after the clock tree closed the -40.3 ps
path of synthesis. After global route and its repair the worst setup slack
was +222.2 ps, one hold violation of -0.88 ps was left (``ev_data_i[129]``
with its 50 ps minimum input delay into ``u_ingress_port.data_q[129]``),
and there was no antenna violation.

The via blockage was placed over all 70 macros, and detailed route closed
in 5.0 minutes (9.1 GB at most). The router left 66,571 violations after
its first round, 10,379, 2,673, 1,143, 785 and 224 after the next five, and
none from the seventh on, with no antenna violation and 5.60 m of wire.
``make pnr-route`` passed its check (``detailed route: 0 design-rule
violations``).

``make pnr-finish`` took 8 minutes: the final report 2.9 (6.8 GB at most)
and the GDS merge by KLayout 3.0 (1,056 MB, the memory macros left as empty
cells). On extracted wires every figure meets its target, and
``syn/layout_report.py`` read them all and passed:

================================= ================ ====================
Figure                            Target           91763ae
================================= ================ ====================
Setup slack, WC / BC corner       0 ps or more     +329.7 / +1,298.8 ps
Hold slack, WC / BC corner        0 ps or more     +29.6 / +1.2 ps
Design-rule violations            0                0
Unrouted nets                     0                0
Cell and macro area               reported         148,430 um2
Utilization                       reported         42.3%
================================= ================ ====================

The shortest period in the final report is 2,448 ps (408 MHz), and slew,
capacitance and fan-out have no violation. The hold violation left by
global route is gone on extracted wires, but the fast corner holds with
only 1.2 ps to spare. From the netlist to the GDS the flow took 93 minutes
of stage time (23 of them in the second detailed placement), besides the
14.8 minutes of the detailed placement that was killed.

``make equiv-route`` proved the final netlist of this run (``6_final.v``)
equal to the synthesized netlist that the flow was given, as one flat job
with its 70 macros compared at their pins, in 63 s.

Run of 0e3af3a
~~~~~~~~~~~~~~

The RTL of main at 0e3af3a was laid out on branch commit 2125dbc, the
first with the 10 ps hold repair margin, with three router threads. The
flow's record of the run reads ``2125dbc-dirty``, because the gate-level
test and this chapter were being edited in the work tree, and no RTL,
constraint or flow setting differed from 2125dbc. ``make synth`` met the
clock at both sizes (+32.2 ps full, +159.2 ps layout, in 131 s and 217 s),
and ``make pnr`` synthesized the layout build again to the same netlist:
620,386 cells, 119,762 registers and 142,148 um2. The committed macro
placement named every macro and the room check passed.

The machine was shared with the jobs of the other members at a load average
of 10 to 43 on 8 cores. Floorplan and macros took 3.5 minutes, global
placement 17.4 in its three steps (5.6 GB at most), resizing 1.5, detailed placement 1.7, the
clock tree 19.9 (6.2 GB, 13,925 hold buffers) and global route 11.6 (6.9 GB,
5,807 hold buffers). After global route and its repair the worst setup
slack was +527.7 ps and the worst hold slack +10.5 ps at the BC corner
(``u_ingress_port.data_q[434]``), with no antenna violation. The clock
reaches the registers about 390 ps after the clock port at the BC corner,
and the input delays refer to the ideal clock, so each input path carries
up to 340 ps of hold buffers.

Detailed route closed in 16.5 minutes (9.5 GB at most). The router left
65,683 violations after its first round, 9,760, 2,482, 1,062 and 749 after
the next four, and none from the sixth on, with no antenna violation and
5.80 m of wire. ``make pnr-route`` passed its check. ``make pnr-finish``
wrote the final report in 6.4 minutes (6.9 GB at most):

================================= ================ ====================
Figure                            Target           0e3af3a
================================= ================ ====================
Setup slack, WC / BC corner       0 ps or more     +542.3 / +1,264.6 ps
Hold slack, WC / BC corner        0 ps or more     +42.5 / +21.2 ps
Design-rule violations            0                0
Unrouted nets                     0                0
Cell and macro area               reported         152,062 um2
Utilization                       reported         42.6%
================================= ================ ====================

``syn/layout_report.py`` read every figure and passed, and KLayout merged
the GDS in 3.7 minutes (4.5 GB at most, the memory macros left as empty
cells). The shortest period in the final report is 2,236 ps (447 MHz), and
slew, capacitance and fan-out have no violation. Against the run of 91763ae
the BC hold slack rose from +1.2 ps to +21.2 ps, with 13,925 hold buffers
after the clock tree against 13,231.

Run of 27096bb
~~~~~~~~~~~~~~

The RTL of 27096bb, which changes the admission answer of the reorder
buffer, the endpoint pick of the tick-close builder and the rejoin of a
failed peer, was laid out as a new run with the settings of 6ae8014
below; no step was done by hand and no ECO was made. ``make pnr``
synthesized the layout build to 632,809 cells, 121,657 registers and
143,741 um2, the netlist that ``make equiv`` proved equal to the RTL.
Global placement took 1.6 minutes (5.6 GB at most), the clock tree 2.1
(7.2 GB, 15,092 hold buffers) and global route 1.8 (6.8 GB, 7,807 hold
buffers), and the worst setup slack after global route was +553.7 ps.
Detailed route took 2.4 minutes (9.3 GB at most): the router left 68,910
violations after its first round and none from the fourteenth on. ``make
pnr-route`` passed its check, and ``make pnr-finish`` wrote the final
report and merged the GDS (12 minutes from the netlist to the GDS):

================================= ================ ==================== ====================
Figure                            Target           27096bb              6ae8014
================================= ================ ==================== ====================
Setup slack, WC / BC corner       0 ps or more     +574.0 / +1,305.9 ps +414.7 / +1,229.5 ps
Hold slack, WC / BC corner        0 ps or more     +40.0 / +17.9 ps     +50.2 / +20.3 ps
Design-rule violations            0                0                    0
Unrouted nets                     0                0                    0
Cell and macro area               reported         153,653 um2          153,976 um2
Utilization                       reported         42.6%                42.7%
================================= ================ ==================== ====================

``syn/layout_report.py`` read every figure and passed. ``make
equiv-route`` proved the routed netlist equal to the netlist the flow was
given in 33 s, so with ``make equiv`` the routed netlist is tied to the
RTL of 27096bb for every unit.

Run of 6ae8014
~~~~~~~~~~~~~~

The RTL of 6ae8014, which changes the receive contexts (a fair scanner,
builds and rechecks at the scanner's cadence, a four-entry control queue
and SACK aging in eighth phases), was laid out as a new run with the same
settings as cb995d8 below; no step was done by hand and no ECO was made.
``make pnr`` synthesized the layout build to 629,612 cells, 121,613
registers and 143,593 um2, the netlist that ``make equiv`` proved equal
to the RTL (see Equivalence). The machine ran the test suite, the
equivalence checks and CI beside the flow, at a load average of 10 to 20.
Global placement took 9.2 minutes (5.6 GB at most), the clock tree 7.7
(6.2 GB, 16,358 hold buffers) and global route 4.6 (6.8 GB, 6,434 hold
buffers), and the worst setup slack after global route was +442.9 ps.
Detailed route took 4.7 minutes (9.2 GB at most): the router left 68,583
violations after its first round and none from the eleventh on, with
5.93 m of wire. ``make pnr-route`` passed its check, and ``make
pnr-finish`` wrote the final report and merged the GDS (38 minutes from
the netlist to the GDS):

================================= ================ ==================== ====================
Figure                            Target           6ae8014              cb995d8
================================= ================ ==================== ====================
Setup slack, WC / BC corner       0 ps or more     +414.7 / +1,229.5 ps +428.1 / +1,220.6 ps
Hold slack, WC / BC corner        0 ps or more     +50.2 / +20.3 ps     +48.4 / +19.1 ps
Design-rule violations            0                0                    0
Unrouted nets                     0                0                    0
Cell and macro area               reported         153,976 um2          152,459 um2
Utilization                       reported         42.7%                42.5%
================================= ================ ==================== ====================

``syn/layout_report.py`` read every figure and passed. ``make
equiv-route`` proved the routed netlist equal to the netlist the flow was
given in 54 s, one flat job with the 70 macros compared at their pins, so
with ``make equiv`` the routed netlist is tied to the RTL of 6ae8014 for
every unit.

Run of cb995d8
~~~~~~~~~~~~~~

The RTL of main at cb995d8 was laid out with the minimum port delays of
30 ps and the settings above, with three router threads. ``make pnr``
synthesized the layout build again to 624,267 cells, 120,417 registers and
142,799 um2, the netlist that ``make equiv`` proved equal to the RTL (see
Equivalence). The committed macro placement named every macro and the room
check passed. A run of 877ec5e earlier the same day, whose RTL was changed
afterwards, met the same targets (setup +487.4 / +1,240.8 ps, hold
+47.0 / +18.2 ps).

The machine ran the test suite and the equivalence checks beside the
flow, at a load average of 10 to 20. Floorplan and macros took 1.3
minutes, global placement 6.4 (5.6 GB at most), resizing 0.9, detailed
placement 1.2, the clock tree 9.2 (7.1 GB, 15,958 hold buffers) and
global route 6.0 (6.8 GB, 6,300 hold buffers). After global route and its
repair the worst setup slack was +468.1 ps. Detailed route closed in 5.0
minutes (9.2 GB at most): the router left 64,624 violations after its
first round, 9,259, 2,078, 840 and 574 after the next four, and none from
the sixth on but one in a later round that it cleared, with 5.73 m of
wire. ``make pnr-route`` passed its check, and ``make pnr-finish`` wrote
the final report and merged the GDS:

================================= ================ ====================
Figure                            Target           cb995d8
================================= ================ ====================
Setup slack, WC / BC corner       0 ps or more     +428.1 / +1,220.6 ps
Hold slack, WC / BC corner        0 ps or more     +48.4 / +19.1 ps
Design-rule violations            0                0
Unrouted nets                     0                0
Cell and macro area               reported         152,459 um2
Utilization                       reported         42.5%
================================= ================ ====================

``syn/layout_report.py`` read every figure and passed. Against the run of
0e3af3a, which had minimum port delays of 50 ps, the input paths carry
more hold buffers (15,958 and 6,300 against 13,925 and 5,807) and the BC
hold slack is +19.1 ps against +21.2 ps. ``make equiv-route`` proved the
routed netlist equal to the netlist the flow was given in 107 s, one flat
job with the 70 macros compared at their pins.

Gate-level test
~~~~~~~~~~~~~~~

``make gate`` runs layout-size pair tests on the synthesized layout netlist
(``build/syn/layout``) in place of the RTL of instance a of the pair
testbench, on the team simulator, with the RTL in instance b. The netlist
starts from X and runs on the platform's cell models without their timing,
and the memory macros run on the behavioural models of the RTL runs.
``make gate-route`` has the router write the netlist of the routed design
of the last run and runs the same tests on it. A missing netlist or cell
model fails either target.

The test copies the netlist into ``build/gate`` with its modules renamed
(``gate_thr_top`` and the units below it), so that the RTL of the same
names can run beside it, and copies the pair testbench there with instance
a changed to the renamed top. The event case sends every event to both
endpoints, so the copies for the other instance cross the link between the
netlist and the RTL, and half the cells are simulated.
``THR_GATE_PAIR=both`` in the environment puts the netlist in both
instances, as in the runs before 182183a.

By default both targets run the two short cases of
``dv/gate/cocotb_gate_short.py``, in this order:

``test_reset_known``
    Holds every input of both instances low, asserts the reset before the
    first clock edge and holds it for 10 cycles, then watches 40 cycles
    after its release. Every control output of both instances must be 0 or
    1 in the last reset cycle and in each of those 40 cycles:
    ``ev_ready_o``, ``m_axis_tvalid_o``, ``pready_o``, ``pslverr_o``,
    ``irq_o``, ``link_down_o``, ``link_tx_valid_o`` and
    ``link_rx_credit_o``. Outputs qualified by one of these (data, keep,
    last, user, flit, virtual channel and read data) are not checked.

``test_events_one_tick``
    Resets the pair again, configures one multicast group that reaches
    both endpoints, waits until both pairs are up and the first tick
    (1000) has been seen, then offers one event on each of the 8 core
    ports of each instance, all due in tick 1001. Ticks follow every 100
    cycles. The case ends when the scoreboard has every copy delivered (16
    events at each endpoint, the local and the remote copies), runs the
    scoreboard's final checks and requires tick 1001 among the delivered
    ticks at both endpoints. The counter check of the basic tests is left
    out, because its idle wait alone takes 1,500 cycles.

At RTL on the team simulator (``THR_SIM=team THR_GATE_NETLIST=rtl
python3 -m pytest dv/gate``, which runs the same cases on the RTL) both
cases pass in 7.0 us of simulated time. The memories are cleared after
each reset, which takes 5.7 us at layout size (``link_down_o`` falls at
5.87 us), so a case with a reset cannot be shorter than that. The traffic
from the first tick to the last delivery takes 0.6 us. ``GATE_MODULE``
and ``GATE_CASES`` select other tests, for example
``GATE_MODULE=cocotb_gate_basic GATE_CASES=test_tick_wrap`` for the
basic test that earlier runs used (18.8 us simulated), which
``dv/gate/cocotb_gate_basic.py`` runs unchanged with its counter checks.

Two earlier runs of ``make gate`` on the basic test gave no result. The
first, beside the first layout run, grew to 9.4 GB and was ended by the
kernel's out-of-memory handler after 51 minutes. It had no progress log, so
its simulated time is not known. The second ran after the first two layout runs
with no other job of the layout beside it. It took 9 minutes to build and
reach 1 us of simulated time, then about 5 minutes for each further
microsecond, used up to 12.4 GB, and was stopped at 3 us of the 18.8 us of
``test_tick_wrap`` after 21 minutes. At that rate the one test needs about
100 minutes on this machine under load. No gate-level run was made on the
netlist of d19136e, because the layout runs and the other jobs on the
machine left 5 to 11 GB free, less than the 12.4 GB it needs.

On the layout-size netlist of 2570ff5 (the netlist laid out above),
``make gate`` passed: both short cases passed on the team simulator, on
the netlist from X. ``test_reset_known`` found every control output of
both instances known in the last reset cycle and in the 40 cycles after
it. ``test_events_one_tick`` delivered all 16 events at each endpoint in
tick 1001, with the same simulated times as at RTL (memories cleared at
5.87 us, events delivered at 6.98 us), and the scoreboard's final checks
passed. The run started with 17 GB available on the machine and took 17
minutes in all: 26 s to build, 44 s for the reset case and 947 s for the
event case, 0.42 us of simulated time per wall minute over the whole run
(about 2 minutes a microsecond, 3 at the start while the whole-top
equivalence check still ran beside it). The processes of the run held at most 10.7 GB, and the machine
kept at least 7.1 GB available throughout.

On the routed netlist of 0e3af3a (run above) in instance a and the RTL in
instance b, ``make gate-route`` passed ``test_reset_known`` in under 3
minutes. ``test_events_one_tick`` reached 3 us of simulated time after 17
minutes at a load average of 15 to 28, with the simulator at 6.7 GB, and
was stopped there, so it has no result. ``make gate`` was not run on the
synthesized netlist of 0e3af3a.

On the routed netlist of cb995d8 (run above) in instance a and the RTL in
instance b, ``make gate-route`` passed both cases in 21 minutes beside the
CI run: ``test_reset_known`` in 54 s and ``test_events_one_tick`` in
1,169 s, with all 16 events delivered at each endpoint in tick 1001 at
6.98 us, as at RTL, and the simulator at 6.7 GB. ``make gate`` was not run
on the synthesized netlist of cb995d8.

On the routed netlist of 6ae8014 in instance a and the RTL in instance b,
``make gate-route`` passed both cases in 25 minutes beside the CI run:
``test_reset_known`` in 32 s and ``test_events_one_tick`` in 1,439 s, with
all 16 events delivered at each endpoint in tick 1001 at 6.98 us, as on
cb995d8. ``make gate`` was not run on the synthesized netlist of 6ae8014.

On the routed netlist of 27096bb in instance a and the RTL in instance b,
``make gate-route`` passed both cases in 13 minutes: ``test_reset_known``
in 18 s and ``test_events_one_tick`` in 763 s. ``make gate`` was not run on
the synthesized netlist of 27096bb.

Not run
~~~~~~~

The GDS has had no design-rule check of its own beyond the router's. On
the RTL of 2570ff5 the layout did not close (406 violations after detailed
route), and the via blockage that removes the cause was not tried on it.
``make gate-route`` ran to the end on the routed netlists of cb995d8, 6ae8014
and 27096bb only.
The GDS has its memory macros as empty cells. The full-size build has never
been laid out, and the full-size netlist has not been checked for
equivalence.


Synthesis warnings
------------------

The final runs of both builds gave no synthesis warning.
