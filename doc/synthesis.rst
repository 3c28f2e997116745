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

The figures below were measured by ``make synth`` on the RTL as it stood
when this chapter was last changed. Slacks come from the synthesis timer with ideal clocks and wire
loads estimated from fan-out, before any buffering or repair by layout.

========================= =============== ===============
Figure                    full            layout
========================= =============== ===============
Cells                     577,206         453,088
Registers                 119,075         92,587
Memory macros             134             70
Cell area (um2)           185,073         117,791
Worst setup slack (ps)    -1,091          -411
Total negative slack (ps) -768,472        -67,322
Failing endpoints         3,459           986
========================= =============== ===============

=============== ========== =========== ======== ========== ======== =========
Unit            Cells      Area (um2)  Macros   Failing    Worst    Build
                                                endpoints  (ps)
=============== ========== =========== ======== ========== ======== =========
thr_rx          138,653    37,206      54       353        -1,091   full
thr_assembler   118,895    17,166      0        2,569      -566     full
thr_send        88,081     40,568      60       8          -388     full
thr_reorder     83,217     40,871      12       0          met      full
thr_tx          67,412     10,189      0        6          -101     full
thr_ingress     47,711     6,867       0        74         -421     full
thr_regs        22,377     3,840       0        0          met      full
thr_mcast       10,767     28,354      8        449        -265     full
thr_assembler   116,320    16,961      0        206        -232     layout
thr_send        95,607     30,238      29       9          -254     layout
thr_reorder     87,319     40,995      12       0          met      layout
thr_rx          64,251     12,752      9        303        -167     layout
thr_tx          43,440     6,366       0        0          met      layout
thr_ingress     26,487     3,843       0        289        -411     layout
thr_regs        11,794     2,046       0        0          met      layout
thr_mcast       7,818      4,583       20       179        -43      layout
=============== ========== =========== ======== ========== ======== =========

A failing path is counted under the unit of its endpoint.

Failing paths
-------------

The failing paths of both builds are grouped below by the construct that
causes them. Start and end registers are given as synthesis names them
(instance path inside ``thr_top``). The arrival time is that of the worst
path of the group, measured from the clock edge, and includes the 833 ps
input delay where the path starts at a port.

.. list-table::
   :header-rows: 1
   :widths: 14 36 30 10 10

   * - Unit (file)
     - Construct
     - Start and end
     - full: slack, arrival (ps)
     - layout: slack, arrival (ps)
   * - thr_rx (rx/thr_rx_ctx.sv, rx/thr_rx_scan.sv)
     - Candidate select of the due scan (``group_q`` picks 32 of 2,048
       pending bits, then a lowest-bit encode), the issue arbiter and the
       ``r1_stall`` mux, driving ``ram_rd_addr`` without a register onto
       the read address of the 48 ``fakeregfile_128x64`` macros of
       ``u_ram``. The unbuffered address net (51 loads, 264 fF) alone
       takes 1,743 ps.
     - ``u_rx/u_ctx.u_due_scan.group_q`` to ``u_rx/u_ctx.u_ram.read_addr_q``,
       ``u_rx/u_ctx.r1_op_q`` and the macro pins ``raddr_in``
       (350 endpoints)
     - -1,091, 3,817
     - met
   * - thr_rx (rx/thr_rx_ctx.sv)
     - Reorder occupancy into the count of admitted packets not yet
       streamed (``unstreamed_q``), across the unit border
     - ``u_reorder/u_admit.occupancy_q`` to ``u_rx/u_ctx.unstreamed_q``
     - -89, 2,828
     - met
   * - thr_rx (rx/thr_rx_data.sv)
     - Header read at ``hdr_ptr_q`` and the payload buffer write
       (``u_pb``) that it steers in the same cycle
     - ``u_rx/u_data.hdr_ptr_q`` to ``u_rx/u_data.u_pb.mem_q``,
       ``u_pb.write_ptr_q`` (97 endpoints)
     - met
     - -167, 2,934
   * - thr_rx (rx/thr_rx_parser.sv, rx/thr_tick_tracker.sv)
     - Read of the VC1 buffer at ``vc1_rd_ptr_q``, decode of the tick-close
       header and the per-peer record write (``hdr_peer``, ``hdr_keep``)
     - ``u_rx/u_parser.vc1_rd_ptr_q`` to ``u_rx/u_tracker.pend_valid_q``,
       ``pend_tick_q``, ``pend_mask_q`` (182 endpoints)
     - met
     - -55, 2,790
   * - thr_rx (rx/thr_tick_tracker.sv)
     - Group pick of the tracker work list into the work mask
     - ``u_rx/u_tracker.u_pick.group_q`` to ``u_rx/u_tracker.work_mask_q``
     - met
     - -52, 2,782
   * - thr_assembler (assembler/thr_assembler.sv)
     - Open-assembler search and append decision. ``in_copy_i`` comes
       straight from the read mux of the multicast output FIFO
       (``u_out_queue``, mcast/thr_lane_fifo.sv), is compared with the
       stream of all 64 entries (``match``, ``match_count``), and decides
       append, open or close for both lanes in one cycle.
     - ``u_mcast/u_out_queue.read_bank_q`` and
       ``u_out_queue.g_bank[].u_bank.read_ptr_q`` to
       ``u_assembler/y_port_index_q``, ``y_port_fill_q``, ``y_port_row_q``,
       ``y_push_item_q``, ``y_pair_q``, ``y_port_entry_q``, ``y_entry_q``,
       ``count_q``, ``crc_q``, ``open_q``, ``closing_q``, ``age_q``
       (2,560 endpoints in full)
     - -566, 3,314
     - -109, 2,850
   * - thr_assembler (assembler/thr_assembler.sv)
     - The same search and decision started from the entry flags
       (``open_q`` into ``match`` and ``free_pick``)
     - ``u_assembler/open_q`` to the ``y_*`` registers, ``count_q``,
       ``closing_q``, ``open_q`` (124 endpoints)
     - met
     - -232, 2,980
   * - thr_assembler (assembler/thr_assembler.sv)
     - Oldest-entry search over the 64 ages for the age close
     - ``u_assembler/age_q`` to ``u_assembler/oldest_q``
     - -209, 2,949
     - -46, 2,786
   * - thr_ingress (ingress/thr_ingress.sv, ingress/thr_knockout.sv)
     - Knockout concentrator in one cycle. The request mask (``eligible``,
       which depends on the head of the marker FIFO ``u_pending``) is
       rotated by ``offset_q`` and passes four chained sections of 2x2
       contention trees. Their winners set ``grant_count``, ``offset_d``,
       ``occupied_d`` and ``credits_d``.
     - ``u_ingress/u_knockout.offset_q`` and ``u_ingress/u_pending.read_ptr_q``
       to ``u_ingress/credits_q``, ``occupied_q``, ``u_knockout.offset_q``,
       ``u_knockout.win_index_o``, ``u_knockout.win_valid_o``
     - -421, 3,164
     - -411, 3,142
   * - thr_ingress (ingress/thr_ingress.sv, ingress/thr_policer.sv)
     - Tick range check of ``ev_data_i`` (``ahead``, ``in_range``) and the
       token bucket update from the input port in the same cycle
     - ``ev_data_i`` to ``u_ingress/gen_port[].u_policer.sustained_level_q``,
       ``peak_level_q``, ``u_ingress/accepted_q``
     - -19, 2,761
     - -284, 3,022
   * - thr_send (send/thr_send_dir.sv)
     - Free-slot offer. ``slot_id_q`` is decoded to mask the offered slot
       out of ``is_free``, and a find-first over the 256 slots gives the
       next ``slot_id_q``.
     - ``u_send/u_dir.slot_id_q`` to itself
     - -388, 3,124
     - -254, 2,992
   * - thr_send (send/thr_send_dir.sv)
     - Directory update from the multicast output FIFO read, across the
       assembler
     - ``u_mcast/u_out_queue.read_bank_q`` to ``u_send/u_dir.dir_q``,
       ``u_send/u_dir.slot_id_q``
     - -72, 2,812
     - met
   * - thr_send (send/thr_send_ctx.sv)
     - Forwarding mux of the context read-modify-write pipeline
       (``s2_fwd_q`` selects the stage 2 operand) into ``s2_result``
     - ``u_send/u_ctx.s2_fwd_q`` to ``u_send/u_ctx.s3_q``
     - met
     - -122, 2,885
   * - thr_mcast (mcast/thr_mcast.sv, mcast/thr_lane_fifo.sv)
     - Read of the lookup FIFO (``u_lookup_queue``) into the output FIFO
       write, the copy counters and its own pointers
     - ``u_mcast/u_lookup_queue.read_bank_q``, ``g_bank[].u_bank.read_ptr_q``
       to ``u_mcast/u_out_queue.g_bank[].u_bank.mem_q``, ``count_q``,
       ``write_ptr_q``, ``u_mcast/sent_q``, ``u_lookup_queue.g_bank[].u_bank.count_q``
     - -265, 3,004
     - -43, 2,810
   * - thr_mcast (mcast/thr_lane_fifo.sv)
     - Pop of the output FIFO back into its own counters and pointers, through
       the ready of the assembler
     - ``u_mcast/u_out_queue.read_bank_q`` to
       ``u_out_queue.g_bank[].u_bank.count_q``, ``read_ptr_q``
     - -121, 2,885
     - met
   * - thr_tx (tx/thr_tclose_build.sv)
     - Flit count update of the tick-close buffer
     - ``u_tx/u_tclose_build.new_due_q`` to ``buf_nflits_q``
     - -101, 2,833
     - met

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
The full-size build has not been laid out, so it is not known whether
buffering alone closes its paths through the unbuffered read address of the
``thr_rx`` context RAM.

Synthesis warnings
------------------

Synthesis warns of two reads that can pass the end of an array. The
netlist may then return any value, where simulation returns x.

========================================= ===================
Source                                    Array
========================================= ===================
assembler/thr_assembler.sv, line 164      ``age_reached``
reorder/thr_reorder_free.sv, line 58      ``stack_q``
========================================= ===================
