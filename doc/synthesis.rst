Synthesis and timing
====================

The design is synthesized at the ASAP7 slow corner (SS, RVT, NLDM) against
one clock of 2,778 ps (360 MHz) on ``clk_i``. The memory macros are taken
from their Liberty files, and the behavioural models in ``rtl/macros`` are
not read. The file lists in ``syn/`` name the same sources as the lists in
``rtl/`` without those models. Every unit under ``thr_top`` is kept as a
module of its own, so that cells, area and failing paths can be given per
unit. ``make synth`` synthesizes two builds.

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
Input delay         833 ps      50 ps       every input but ``clk_i``
Output delay        833 ps      50 ps       every output
=================== =========== =========== =====================================

The maximum port delays are 30% of the period. ``rst_ni`` carries the same
port delays as the other inputs and is timed for recovery at every register
with an asynchronous reset. The constraints hold no timing exception.
Synthesis times setup and recovery only. Hold and removal, and the minimum
port delays with them, are timed by the layout flow.

Results
-------

The figures below were measured by ``make synth`` on the merged RTL of
this landing before its last change (the assembler's age hold, one
register and a gate on the age-close pick, which was not synthesized).
Slacks come from the synthesis timer with ideal clocks and wire loads
estimated from fan-out, before any buffering or repair by layout.

========================= =============== ===============
Figure                    full            layout
========================= =============== ===============
Cells                     679,790         522,611
Registers                 138,429         106,556
Cell area (um2)           200,427         128,280
Worst setup slack (ps)    -120            0 (met)
Total negative slack (ps) -1,792          0
Failing endpoints         61              0
========================= =============== ===============

The layout build meets the target and the full build does not, so
``make synth`` fails. The failing endpoints are grouped below by start
and end register.

====== ====================================================================== ========= =========
Build  Start and end                                                          Endpoints Worst ps
====== ====================================================================== ========= =========
full   ``u_send/u_peer.rebuild_q`` to ``u_send/u_ctx.s1_q[]``                 7         -120
full   ``u_rx/u_ctx.u_due_scan.last_q[]`` to ``u_rx/u_ctx.u_due_scan.group_q[]`` 3      -111
full   ``u_send/u_peer.pause_q[]`` to ``u_send/u_peer.change_q[]``            50        -27
full   ``u_send/u_peer.pause_q[]`` to ``u_send/u_peer.resume_q[]``            1         -22
====== ====================================================================== ========= =========

The receive-side paths of the run before (acknowledgment loop through the
send side, up to -122 ps at 251 endpoints) no longer fail in this run. The
remaining paths are in the send side's per-peer block (the wheel rebuild
flag into the first context stage, and the pause state into the change
and resume sets) and in the receive contexts' due scan. They are listed
among the known issues. The per-unit tables below are from the run before
this one.

Units
-----

The tables give each kept module from the run above. Registers are the
flip-flop cells of the module, and its area includes its memory macros,
whose share is given beside it. The row of the top level holds the few
cells outside the units. Each run writes the same table to ``units.txt``
beside its reports.

Full size
~~~~~~~~~

=============== ========= ========= ====== =========== ============
Unit            Cells     Registers Macros Area (um2)  Macros (um2)
=============== ========= ========= ====== =========== ============
ingress         60,786    12,642    0      9,132       0
mcast           12,721    2,529     8      28,570      26,831
assembler       124,842   23,202    0      18,424      0
send            124,403   18,184    60     45,568      27,639
tx              68,085    15,608    0      10,333      0
rx              153,121   34,875    54     39,261      14,860
reorder         99,745    22,930    12     43,284      27,932
regs            23,255    6,111     0      3,998       0
resync          11,974    2,336     0      1,799       0
top level       48        1         0      5           0
total           678,980   138,418   134    200,372     97,262
=============== ========= ========= ====== =========== ============

Layout size
~~~~~~~~~~~

=============== ========= ========= ====== =========== ============
Unit            Cells     Registers Macros Area (um2)  Macros (um2)
=============== ========= ========= ====== =========== ============
ingress         30,041    7,102     0      4,417       0
mcast           8,936     2,021     20     4,705       3,440
assembler       122,025   22,971    0      18,084      0
send            125,289   19,616    29     34,189      16,236
tx              44,314    10,147    0      6,487       0
rx              72,930    17,086    9      13,946      2,477
reorder         99,848    22,930    12     43,334      27,932
regs            12,642    3,461     0      2,206       0
resync          6,273     1,210     0      940         0
top level       41        1         0      4           0
total           522,339   106,545   70     128,312     50,084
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

Note that a change in one unit moves the slacks of others. After one
merge that left the ingress RTL unchanged, the concentrator went from
passing to -233 ps at full size. A path close to the period can therefore
fail after any merge, and the figures hold only for the RTL measured.

Layout
------

The layout-size netlist is placed and routed by the stock
OpenROAD-flow-scripts with the settings in ``syn/config.mk``: the memory
macros, the slow (WC) and fast (BC) corners, a core utilization of 40% and
a placement density of 0.55. The flow reads the netlist and the SDC of
synthesis and does not synthesize again. ``make pnr`` synthesizes the layout
build, copies its netlist to ``build/pnr/netlist``, so that a later
synthesis cannot change it under a running layout, and runs the flow to
global route. ``make pnr-route`` carries the same run on to detailed route
without repeating the earlier stages.

The block is laid out whole. The figures below are from one such run, on a
layout-size netlist synthesized before the third round of retiming: 459,516
cells and 96,175 registers, with a worst synthesis slack of -75 ps (the
release tick into the receive contexts, since registered in the RTL). The
run took the netlist of a ``make synth`` run instead of synthesizing again
(``make pnr PNR_SYNTH='$(PNR_TAKE)'``) and was then carried on by ``make
pnr-route``. Four threads were used on a machine shared with other jobs.

================================================= ==================
Figure                                            Value
================================================= ==================
Design area (um2)                                 126,356
Utilization                                       42%
Worst setup slack after global route, WC (ps)     +28
Setup violations after global route               0
Hold violations after global route, BC            0
Slew, capacitance and fan-out violations          0
Antenna violations after global route             0
Wire length after global route (um)               5,163,882
Run time, floorplan to global route               55 minutes
Peak memory to global route                       5.8 GB
Detailed route run time                           22 minutes
Wire length after detailed route (um)             4,107,385
Design rule violations after detailed route       2,184
Peak memory of detailed route                     7.3 GB
================================================= ==================

The worst setup path after global route runs from ``ev_data_i`` through the
tick range check of the ingress into the write enable of a port register
(``u_ingress/port_event_q``), with the 833 ps input delay. Hold repair at
the fast corner found 560 failing endpoints before it and none after.
Clock tree synthesis took 25 of the 55 minutes.

Detailed route did not close. The router stopped after four rounds because
the count of violations no longer fell (its lowest count was 675). The
2,184 violations left are these:

=========================== ========
Kind                        Count
=========================== ========
Metal spacing               963
End-of-line spacing         408
End-of-line keep-out        379
Short                       228
Corner spacing              148
Cut spacing                 54
Cut short                   3
Dead end                    1
=========================== ========

Timing after detailed route, the finishing stage, GDS, the equivalence
check of the routed netlist and the gate-level test were not run. The
netlists of the results above have not been laid out, and the full-size
build has never been laid out.

Synthesis warnings
------------------

The final runs of both builds gave no synthesis warning.
