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
revision. Slacks come from the synthesis timer with ideal clocks and wire
loads estimated from fan-out, before any buffering or repair by layout.

========================= =============== ===============
Figure                    full            layout
========================= =============== ===============
Cells                     570,047         450,490
Registers                 117,803         91,935
Memory macros             134             70
Cell area (um2)           183,980         117,375
Worst setup slack (ps)    -1,228          -410
Total negative slack (ps) -564,428        -110,745
Failing endpoints         2,973           1,717
========================= =============== ===============

=============== ========== =========== ======== ========== ======== =========
Unit            Cells      Area (um2)  Macros   Failing    Worst    Build
                                                endpoints  (ps)
=============== ========== =========== ======== ========== ======== =========
thr_rx          132,126    36,173      54       358        -1,228   full
thr_assembler   118,895    17,166      0        2,282      -453     full
thr_send        87,985     40,560      60       1          -293     full
thr_reorder     83,213     40,836      12       72         -211     full
thr_tx          66,977     10,177      0        2          -15      full
thr_ingress     47,794     6,873       0        62         -370     full
thr_regs        22,372     3,840       0        1          -5       full
thr_mcast       10,592     28,343      8        195        -73      full
thr_assembler   116,320    16,961      0        206        -231     layout
thr_send        95,334     30,215      29       1          -186     layout
thr_reorder     87,333     40,996      12       0          met      layout
thr_rx          61,910     12,355      9        960        -185     layout
thr_tx          43,444     6,367       0        82         -57      layout
thr_ingress     26,487     3,843       0        289        -410     layout
thr_regs        11,792     2,048       0        0          met      layout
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
     - Candidate select of the recheck and due scans (``group_q`` picks 32
       of 2,048 pending bits, then a lowest-bit encode), the issue arbiter
       and the ``r1_stall`` mux, driving ``ram_rd_addr`` without a register
       onto the read address of the 48 ``fakeregfile_128x64`` macros of
       ``u_ram``. The logic takes 1,785 ps, and the unbuffered address net
       (50 loads, 263 fF) adds 1,722 ps.
     - ``u_rx/u_ctx.u_recheck_scan.group_q``, ``u_rx/u_ctx.u_due_scan.group_q``
       to ``u_rx/u_ctx.u_ram.read_addr_q``, ``u_rx/u_ctx.r1_op_q`` and the
       macro pins ``raddr_in`` (350 endpoints)
     - -1,228, 3,953
     - met
   * - thr_rx (rx/thr_rx_scan.sv)
     - Rotating group search of the recheck scan (shift by ``last_q + 1``
       over 64 group flags, then a priority encode)
     - ``u_rx/u_ctx.u_recheck_scan.last_q`` to ``group_q``
     - -103, 2,833
     - met
   * - thr_rx (rx/thr_rx_parser.sv, rx/thr_tick_tracker.sv)
     - Read of the VC1 buffer at ``vc1_rd_ptr_q``, decode of the tick-close
       header and the per-peer record write (``hdr_peer``, ``hdr_keep``)
     - ``u_rx/u_parser.vc1_rd_ptr_q`` to ``u_rx/u_tracker.pend_valid_q``,
       ``pend_mask_q``, ``pend_tick_q`` (936 endpoints in layout)
     - -90, 2,826
     - -185, 2,926
   * - thr_rx (rx/thr_tick_tracker.sv)
     - Group pick of the tracker work list into the work mask
     - ``u_rx/u_tracker.u_pick.group_q`` to ``u_rx/u_tracker.work_mask_q``
     - met
     - -47, 2,779
   * - thr_assembler (assembler/thr_assembler.sv)
     - Open-assembler search and append decision. ``in_copy_i`` comes
       straight from the read mux of the multicast output FIFO
       (``u_out_queue``, mcast/thr_lane_fifo.sv), is compared with the
       stream of all 64 entries (``match``, ``match_count``), and decides
       append, open or close for both lanes in one cycle.
     - ``u_mcast/u_out_queue.g_bank[].u_bank.read_ptr_q`` to
       ``u_assembler/y_port_index_q``, ``y_port_fill_q``, ``y_port_row_q``,
       ``y_push_item_q``, ``y_pair_q``, ``y_port_entry_q``, ``count_q``,
       ``crc_q``, ``open_q``, ``closing_q`` (2,273 endpoints in full)
     - -453, 3,201
     - -109, 2,849
   * - thr_assembler (assembler/thr_assembler.sv)
     - The same search and decision started from the entry flags
       (``open_q`` into ``match`` and ``free_pick``)
     - ``u_assembler/open_q`` to the ``y_*`` registers, ``count_q``,
       ``closing_q``, ``open_q``
     - met
     - -231, 2,980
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
     - -370, 3,110
     - -410, 3,142
   * - thr_ingress (ingress/thr_ingress.sv, ingress/thr_policer.sv)
     - Tick range check of ``ev_data_i`` (``ahead``, ``in_range``) and the
       token bucket update from the input port in the same cycle
     - ``ev_data_i`` to ``u_ingress/gen_port[].u_policer.sustained_level_q``,
       ``peak_level_q``
     - -7, 2,746
     - -283, 3,021
   * - thr_send (send/thr_send_dir.sv)
     - Free-slot offer. ``slot_id_q`` is decoded to mask the offered slot
       out of ``is_free``, and a find-first over the 256 slots gives the
       next ``slot_id_q``.
     - ``u_send/u_dir.slot_id_q`` to itself
     - -293, 3,057
     - -186, 2,925
   * - thr_reorder (reorder/thr_reorder_stage.sv, reorder/thr_reorder_store.sv)
     - Row queue head read (``u_rowq``) into the data RAM address, driven
       without a register onto ``addr_in`` of the ``fakeram7_2048x39``
       macros of ``u_data_ram``
     - ``u_reorder/u_stage.u_rowq.read_ptr_q`` to the macro pins
       ``addr_in`` (72 endpoints)
     - -211, 2,939
     - met
   * - thr_mcast (mcast/thr_mcast.sv, mcast/thr_lane_fifo.sv)
     - Read of the lookup FIFO (``u_lookup_queue``) into the output FIFO
       write data and the copy counters
     - ``u_mcast/u_lookup_queue.read_bank_q``, ``g_bank[].u_bank.read_ptr_q``
       to ``u_mcast/u_out_queue.g_bank[].u_bank.mem_q``, ``count_q``,
       ``write_ptr_q``, ``u_mcast/sent_q``
     - -73, 2,813
     - -43, 2,810
   * - thr_tx (tx/thr_tclose_build.sv, tx/thr_framer.sv)
     - Tick-close flit read at ``send_ptr_q`` through the framer output mux
       to the link port
     - ``u_tx/u_tclose_build.send_ptr_q`` to ``link_tx_flit_o``
     - met
     - -57, 2,806
   * - thr_tx (tx/thr_tclose_build.sv)
     - Flit count update of the tick-close buffer
     - ``u_tx/u_tclose_build.new_due_q`` to ``buf_nflits_q``
     - -15, 2,752
     - met
   * - thr_regs (regs/thr_regs.sv)
     - APB read mux from ``paddr_i`` into ``read_data_q``
     - ``paddr_i`` to ``u_regs/read_data_q``
     - -5, 2,767
     - met

Layout
------

The layout-size netlist is placed and routed by the stock
OpenROAD-flow-scripts with the settings in ``syn/config.mk``: the memory
macros, the slow and fast corners, a core utilization of 40% and a
placement density of 0.55. The flow reads the netlist and the SDC of
synthesis and does not synthesize again.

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
