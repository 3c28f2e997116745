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
target fails when synthesis fails, when a constraint cannot be applied, or
when any endpoint has negative setup slack. The script and its options are
listed in the tools README.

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

The figures below were measured by ``make synth`` on the RTL of this
landing. Slacks come from the synthesis timer with ideal clocks and wire
loads estimated from fan-out, before any buffering or repair by layout.

========================= =============== ===============
Figure                    full            layout
========================= =============== ===============
Cells                     596,050         459,099
Registers                 124,803         95,947
Cell area (um2)           188,537         119,259
Worst setup slack (ps)    -0.2            -30
Total negative slack (ps) -0.3            -184
Failing endpoints         4               10
========================= =============== ===============

The target is met at neither size, so ``make synth`` fails. The paths that
remain are these:

========== ============================================= ===========================================
Build      Start and end                                 Construct
========== ============================================= ===========================================
full       ``u_assembler/window_q`` to ``closing_q``     Close decision of the open packets from the
           (4 endpoints, -0.2 ps)                        input window (assembler/thr_assembler.sv)
layout     ``u_tx/u_ctrl_gen.out_peer_q`` to             Control header fields chosen by peer and
           ``link_tx_flit_o`` (10 endpoints, -30 ps)     driven to the port without a register, with
                                                         833 ps of output delay (tx/thr_framer.sv)
========== ============================================= ===========================================

Retiming
--------

The first synthesis of the complete RTL failed at 3,459 endpoints at full
size (worst -1,091 ps) and 986 at layout size (worst -411 ps). Two rounds
of changes in the RTL brought it to the figures above:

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

Layout
------

The layout-size netlist is placed and routed by the stock
OpenROAD-flow-scripts with the settings in ``syn/config.mk``: the memory
macros, the slow (WC) and fast (BC) corners, a core utilization of 40% and
a placement density of 0.55. The flow reads the netlist and the SDC of
synthesis and does not synthesize again. ``make pnr`` runs it to global
route. Detailed route, GDS, the equivalence check of the routed netlist and
the gate-level test have not been run.

The figures below are from one run of ``make pnr`` on a layout-size netlist
of 454,573 cells, synthesized from an earlier revision of the RTL than the
table above.

=============================================== ==================
Figure                                          After global route
=============================================== ==================
Design area (um2)                               126,071
Utilization                                     42%
Worst setup slack, slow corner (ps)             +33
Setup violations                                0
Hold violations, fast corner                    1 (-0.01 ps)
Slew, capacitance and fan-out violations        0
Antenna violations                              0
Total wire length (um)                          5,502,577
Run time, floorplan to global route             22 minutes
=============================================== ==================

The hold violation is the input ``ev_data_i[394]`` into
``u_ingress/port_event_q[394]``, where the 50 ps minimum input delay meets
a clock tree of about 330 ps.

Every setup path that synthesis reported as failing in that netlist (worst
-361 ps) passed after placement, where the layout flow buffers and resizes
cells and times wires by their placed length. The slacks of synthesis are
therefore pessimistic, but this has been seen for one layout-size run only.
The full-size build has not been laid out.

Synthesis warnings
------------------

Synthesis warns of one read that can pass the end of an array
(``stack_q`` in reorder/thr_reorder_free.sv, line 58). The read is made
only while the stack count is not zero, so its index stays in range, but
the netlist may return any value where simulation returns x if that
guard were ever broken.
