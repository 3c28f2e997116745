Synthesis and timing
====================

The design is synthesized at the ASAP7 slow corner (SS, RVT, NLDM) against
one clock of 2,778 ps (360 MHz) on ``clk_i``. The memory macros are taken
from their Liberty files, and the behavioural models in ``rtl/macros`` are
not read. The file lists in ``syn/`` name the same sources as the lists in
``rtl/`` without those models. Every unit under ``thr_top`` is kept as a
module of its own, so that cells, area and failing paths can be given per
unit. Every register stores the value of its source and never the
complement, so that the netlist can be compared with the RTL (see
Equivalence). Two builds are synthesized.

====== ========================================== ================
Build  Size                                       File list
====== ========================================== ================
full   32 core ports, 64 endpoints (2,048         syn/thr_full.f
       contexts per side)
layout 8 core ports, 32 endpoints (256 contexts   syn/thr_layout.f
       per side)
====== ========================================== ================

The full size is the product. It is far past the 40,000 cells above
which the project's requirements allow place and route at a reduced size
(see Results), so the layout is made of the layout build, which holds
``thr_top`` whole with every unit in it. The full size is synthesized and
timed by ``make synth`` and has never been laid out.

The tools that run each step, and their versions, are named in Team
tools, in the ``tools`` folder.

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
clock-to-output delay at the fast corner (34 ps for the smallest ASAP7
register at light load), and the path from an output into such a register
is taken to be longer than its hold time by as much. Both are rounded down
to 30 ps, so the hold repair cannot stop short of that basis.

``rst_ni`` carries the same port delays as the other inputs and is timed
for recovery at every register with an asynchronous reset. The
constraints hold no timing exception. Synthesis times setup and recovery
only. Hold and removal, and the minimum port delays with them, are timed
by the layout flow.

Port registers
~~~~~~~~~~~~~~

Every input enters a register before any logic beyond a short decode, and
every output leaves from a register, so that the 30% port budgets hold
after routing as well as in synthesis. The table gives the first or last
register of each port. Where a register adds a cycle, the interface
specification gives the resulting port behaviour (Event ports, APB4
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
                                    through logic
``irq_o``, ``link_down_o``          interrupt register, init-done register
``rst_ni``                          asynchronous reset of every register, timed
                                    for recovery
=================================== ===============================================

Synthesis
---------

``make synth`` synthesizes both builds and writes the netlist and reports
of each to ``build/syn/full`` and ``build/syn/layout``. Beside the
synthesis reports, ``summary.txt`` groups the failing endpoints by unit and
by start and end register, ``near.rpt`` lists every endpoint within 500 ps
of failing, and ``units.txt`` gives the cells, registers, macros and area
of each kept unit. The target fails when synthesis fails, when a
constraint cannot be applied, when a report cannot be read, or when any
endpoint has negative setup slack.

Slacks come from the synthesis timer with ideal clocks and wire loads
estimated from fan-out, before any buffering or repair by layout.
Synthesis sizes the logic against its own estimate of the layout, which
can show a margin where the timing report fails. The target follows the
timing report.

Results
~~~~~~~

``make synth`` (four threads) on 27096bb meets the clock at both sizes:

========================= ========= =========
Figure                    Full      Layout
========================= ========= =========
Cells                     942,066   632,809
Registers                 183,907   121,657
Cell area (um2)           239,115   143,741
Worst setup slack (ps)    +6.0      +93.4
Failing endpoints         0         0
========================= ========= =========

The worst path at full size runs from the RNR scan of the receive contexts
(``u_rx/u_ctx.u_ctrl.u_rnr_scan.group_q``) into the piggyback offer memory
(``u_rx/u_data.u_pb.mem_q``). At layout size it lies within the offer
logic of the receive contexts (``u_ctx.u_offer.event_ctx_q`` to
``first_q``). At full size the write data of the receive contexts' RAM has
+463 ps, its worst path starting at the room register of the admission
unit (``u_reorder/u_admit.room_later_q``).

Note that a change in one unit moves the slacks of others. Paths in units
that were not changed have moved by more than 200 ps between runs, so a
path close to the period can fail after any merge, and the figures hold
only for the RTL measured.

Units
~~~~~

The tables give each kept module from the ``make synth`` run of 27096bb.
Registers are the flip-flop cells of the module, and its area includes its
memory macros, whose share is given beside it. The row of the top level
holds the cells outside the units.

Full size:

=============== ========= ========= ====== =========== ============
Unit            Cells     Registers Macros Area (um2)  Macros (um2)
=============== ========= ========= ====== =========== ============
ingress         62,261    12,642    0      9,162       0
mcast           13,023    2,531     8      28,641      26,831
assembler       123,698   23,268    0      18,445      0
send            290,147   45,707    60     70,027      27,639
tx              82,392    18,239    0      12,402      0
rx              215,890   46,490    54     48,642      14,860
reorder         114,135   24,227    12     45,107      27,932
regs            23,638    6,183     0      4,059       0
resync          12,209    2,400     0      1,851       0
top level       4,673     2,220     0      780         0
total           942,066   183,907   134    239,115     97,262
=============== ========= ========= ====== =========== ============

Layout size:

=============== ========= ========= ====== =========== ============
Unit            Cells     Registers Macros Area (um2)  Macros (um2)
=============== ========= ========= ====== =========== ============
ingress         30,800    7,102     0      4,473       0
mcast           8,866     2,023     20     4,738       3,440
assembler       121,177   23,004    0      18,110      0
send            199,557   29,353    29     44,546      16,236
tx              47,918    10,764    0      7,089       0
rx              86,778    19,773    9      16,131      2,477
reorder         117,262   24,227    12     45,206      27,932
regs            12,936    3,533     0      2,255       0
resync          6,089     1,242     0      954         0
top level       1,426     636       0      238         0
total           632,809   121,657   70     143,741     50,084
=============== ========= ========= ====== =========== ============

Arrays and memory macros
~~~~~~~~~~~~~~~~~~~~~~~~

Arrays above 4,096 bits are placed on the ASAP7 macros through the RAM
wrappers, and smaller ones are kept in flops. The macros are single-port
(``fakeram``) or have one read and one write port (``fakeregfile``), so an
array can move to a macro only when every cycle needs at most one access,
or one read and one write. The flop arrays above 4,096 bits are listed
below. None of them has an access pattern that a macro can serve, and each
keeps its reason in the RTL.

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

The first buffer of the receive parser is 32 x 128 bits, exactly at the
rule, and stays in flops.

Layout
------

The layout-size netlist is placed and routed whole by the stock
OpenROAD-flow-scripts with the settings in ``syn/config.mk``. The flow
reads the netlist and the SDC of synthesis and does not synthesize again.
It reads its own copy of the netlist in ``build/pnr/netlist``, so that a
later synthesis run cannot change the netlist under a running layout.

=============================== ===============================================
Setting                         Value
=============================== ===============================================
Platform                        ASAP7, RVT cells, the platform's memory macros
                                (70 in the layout build)
Corners                         slow (WC) for setup, fast (BC) for hold
Hold repair margin              10 ps after the clock tree and after global
                                route (``HOLD_SLACK_MARGIN``)
Core utilization                40%
Core margin                     12 um on each side
Placement density               0.55
Macro halo                      12 um (``MACRO_PLACE_HALO``)
Room in front of a pin edge     at least 11.5 um, 23 um between two pin
                                edges (``MACRO_PIN_ROOM``)
Macro move against M5 tracks    nearest track 4 nm beyond the inner end of
                                the pins (``MACRO_PIN_TRACK_INSET``, 0.004 um)
Macro placement                 ``syn/macro_place.tcl``, written by
                                ``make pnr-macros``
Via blockage over macros        V4 over every macro before detailed route
                                (``syn/macro_vias.tcl``)
Routing layers                  M2 to M7, clock nets from M4 (platform values)
Detailed-route iterations       at most 64 (flow default)
Router threads                  3 (``PNR_CORES``)
=============================== ===============================================

Hold repair aims 10 ps past zero because the fast-corner hold slack on
extracted wires can differ from the estimate of global route by a few
picoseconds. The input delays refer to the ideal clock, while the clock tree
delays the clock at the registers by several hundred picoseconds at the
BC corner, so every input path carries hold buffers.

The core margin keeps the macros off the die edge, along which the ports
are placed. The platform has no GDS of its memory macros, so they are
left as empty cells (``GDS_ALLOW_EMPTY``) when KLayout merges the GDS.

Macro placement
~~~~~~~~~~~~~~~

Every pin of the ASAP7 macros sits on M4 along one vertical edge, at a
pitch of 0.144 um. A macro blocks M1 to M4 over its whole area (the
register files leave a strip of M4 open, see below), so each
pin is reached on M4 from the channel beside that edge and taken up to M5
there. The channels in front of the pin edges carry all of that access,
and a crowded channel leaves design-rule violations after detailed route
that global route does not show, because its grid does not see the access
to pins.

The macro placer keeps the halo in front of pin edges, so two pin edges
that face each other stand twice the halo apart, and it stacks edges
without pins as close as 0.27 um. It also sets every macro so that its
pins lie on the M4 tracks, but leaves the M5 tracks anywhere across them.
``syn/macro_align.tcl`` then moves each macro across by at most 24 nm, so
that the nearest M5 track over the macro lies ``MACRO_PIN_TRACK_INSET``
beyond the inner end of its pins, the place of the tracks found at most
of the macros that routed clean without the move.

The flow places the macros from the committed file ``syn/macro_place.tcl``
(``MACRO_PLACEMENT_TCL``), one ``place_macro -exact`` command per macro,
so the macro placer finds no macro left to place and nothing is moved
after it. The file is generated. ``make pnr-macros`` writes it again: it
synthesizes the layout build, runs the flow to macro placement with the
macro placer, the move above, the room check and ``syn/macro_export.tcl``
(all from ``syn/macro_post.tcl``), and copies the result into ``syn/``.
The committed file was written by ``make pnr-macros`` on the layout-size
netlist of 2570ff5. In that run the macro placer put the 70 macros in
47 s, the move shifted 69 of them, and the room check found no edge short
of room (least room 12.09 um). The placement names the macro instances,
so a change of the memories or of their wrappers needs ``make
pnr-macros`` again. The flow stops on a macro name that it cannot find.

``syn/macro_room.tcl`` runs right after macro placement in every run
(``POST_MACRO_PLACE_TCL``). It fails the build where a pin edge has less
room in front of it than ``MACRO_PIN_ROOM``, or less than twice
that where the macro in front has pins on the facing edge. Only the span
of the pins counts, and the room is measured to the die edge or to the
nearest macro in that span. Each edge, its room and what stands in front
of it are written to ``2_2_macro_room.rpt`` among the reports of the run.
The script can also read a saved design named by ``MACRO_ROOM_DB``.

Pin access of the register-file macros
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The M4 obstruction of the ``fakeregfile_128x64`` macros starts 100 nm
inside the pin edge, while that of every other macro of the platform
covers M4 up to the edge and over the pins. The M4 supply stripes of the
macro, 96 nm wide, end 48 nm inside the pin edge, level with every third
pin. Over the open strip the router can drop a via from M5 onto a pin, and
the M4 landing of that via (46 nm across) then ends 1 to 25 nm from a
stripe end, against 72 nm of spacing to a wide stripe and 40 nm at a
corner. Pin access does not see the stripes, and where the channel is
crowded the later rounds of the router do not remove all such vias.
Neither the room check nor the track inset clears these edges on every
netlist.

``syn/macro_vias.tcl`` (``PRE_DETAIL_ROUTE_TCL``) therefore places a
blockage on V4, the cut layer above the pins, over the whole area of every
macro before detailed route. The router then reaches every pin on M4 from
the channel and takes it up to M5 there. That is already the only way into
the pins of the other macros, where a via onto a pin would land on the M4
obstruction, so the blockage changes nothing for them. M5 and the layers
above stay open over every macro.

The cause and the remedy were shown on a small test block outside the
repository, with four ``fakeregfile_128x64`` macros laid out by the same
flow. Without the blockage the router stopped with 1,036 violations, 1,031
of them within 0.2 um of a pin edge, and with it the block routed clean.
The same block with ``fakeram_256x64`` macros routed clean either way.

Release check
~~~~~~~~~~~~~

``make pnr`` is the release check of the layout build and runs outside CI.
It clears the earlier results of the variant and of its checks, then
synthesizes the layout build once with the stages of the equivalence
check kept. The netlist is copied to ``build/pnr/netlist``, and its
commit, from ``git describe`` (with ``-dirty`` for uncommitted sources),
is written to ``build/pnr/netlist/commit``. Negative setup slack in this synthesis does
not stop the target, because the layout flow repairs timing and the
figures on extracted wires decide.

Three parts then run side by side, each with its own log in
``build/pnr/check``, and ``make equiv-route`` runs after them. ``make
pnr`` fails when any part fails and prints the commit of the netlist when
every check has passed.

=================================== =================================================
Target                              Action
=================================== =================================================
``make pnr-layout``                 The stock flow from floorplan to GDS in one call
                                    (``layout.log``), then ``syn/layout_report.py``
                                    (see Figures of a run)
``make pnr-equiv``                  The layout-size netlist against the RTL, each of
                                    the nine units and the top with its units as black
                                    boxes (``equiv.log``), where only a proof passes
``make pnr-gate``                   ``make gate`` on the netlist that layout was
                                    given (``gate.log``)
``make equiv-route``                The routed netlist against the netlist that layout
                                    was given, as one flat check
``make pnr-macros``                 Writes ``syn/macro_place.tcl`` from the macro
                                    placer's result (see Macro placement)
``make equiv``                      Synthesizes the layout build with its stages and
                                    runs the unit checks of ``make pnr-equiv``
``make gate``, ``make gate-route``  Gate-level test on the synthesized or on the
                                    routed netlist (see Gate-level test)
``PNR_VARIANT=NAME``                Keeps the results, logs and reports of a run apart
                                    under ``build/pnr/*/asap7/thr_top/NAME`` (default
                                    ``base``)
=================================== =================================================

The layout flow runs its stages one at a time, outside the job slots of
``make pnr``. The three parts run at once, so their memory adds up. In the
latest run detailed route took 9.5 GB at most, and the machine as a whole
used at most 15.1 GB.

The gate-level test reads the same copy of the netlist as the layout, but
the equivalence check reads the netlist in ``build/syn/layout``. A
synthesis of the layout build started during ``make pnr`` (by ``make
synth``, ``make equiv`` or ``make pnr-macros``) would change the netlist
under that check, so none should be started until ``make pnr`` has ended.

Figures of a run
~~~~~~~~~~~~~~~~

After the final report of the flow, ``syn/layout_report.tcl``
(``POST_FINAL_REPORT_TCL``) writes ``6_layout.rpt`` among the reports of
the run, with the worst setup and hold slack at each corner of
``CORNERS`` and the number of signal nets with two or more pins and no
wire. ``syn/layout_report.py`` then reads that report, the detailed
router's ``5_route_drc.rpt`` and the metrics of the final report
(``6_report.json``, cell area and utilization), checks that the GDS exists
and is not empty, and prints the rows of the README's results table. It
fails on a negative setup or hold slack at either corner, on any
design-rule violation left by detailed route, on any unrouted net, and on
any report, line of a report or metric that it cannot find or read. The
rows name the netlist by the commit in ``build/pnr/netlist/commit``.

Equivalence
-----------

The equivalence check proves the layout-size netlist equal to the RTL. The
whole block is too large for one check, so the check runs unit by unit.
Each kept unit of the netlist is compared with a reference written from its
own sources at the size of the build. The top level is compared with a
reference in which the units are black boxes, so that its glue logic and
the wiring of every unit pin are checked. Units are kept with the ports of
the source, so their pins are the same in both. Memory macros are compared
at their pins.

Each check proves that every power-up state of the netlist behaves, on
``clk_i``, as some power-up state of the RTL, with registers free to be
merged or moved by synthesis. Where the RTL holds an unknown value, the
netlist has to agree whatever that value is. The stages of synthesis
describe the whole block as one flattened module, so they guide none of
the unit checks.

A check passes only with a proof. A difference, a check that ends without
an answer within its wall-clock budget (3,600 s each, ``EQUIV_WALL``) or an
input that the checker refuses fails the target. The checks run one after
another with four threads each (``EQUIV_THREADS``), the send unit first
because it takes longest. Reports and a summary of each check's result,
exit code and time are written to ``build/syn/layout/eq``.

``make equiv-route`` compares the final netlist of the layout run
(``6_final.v``, written by the router without its physical-only cells)
with the netlist in ``build/pnr/netlist``, as one flat check with the 70
macros compared at their pins and no hints. The synthesized netlist is the
golden, so this proof and the unit proofs together tie the routed netlist
to the RTL. The check runs in ``build/pnr/eq/VARIANT``.

Gate-level test
---------------

``make gate`` runs layout-size pair tests with the synthesized layout
netlist (``build/syn/layout/thr_top.v``) in instance a of the pair
testbench and the RTL in instance b, on the team simulator. ``make
gate-route`` has the router write the netlist of the routed design of the
last layout run (``5_route.odb.v``) and runs the same tests on it. The
netlist starts from X and runs on the platform's cell models without their
timing, and the memory macros run on the behavioural models of the RTL
runs. A missing netlist or cell model fails either target.

The test copies the netlist into ``build/gate`` with its modules renamed
(``gate_thr_top`` and the units below it), so that the RTL of the same
names can run beside it in the pair testbench. ``THR_GATE_PAIR=both`` puts
the netlist in both instances. By default both targets run the two short
cases of ``dv/gate/cocotb_gate_short.py``, in this order:

``test_reset_known``
    Holds every input low, asserts the reset before the first clock edge
    for 10 cycles, then watches 40 cycles after its release.
    Every control output of both instances (``ev_ready_o``,
    ``m_axis_tvalid_o``, ``pready_o``, ``pslverr_o``, ``irq_o``,
    ``link_down_o``, ``link_tx_valid_o`` and ``link_rx_credit_o``) must be
    0 or 1 in the last reset cycle and in each of those 40 cycles. Outputs
    qualified by these are not checked.

``test_events_one_tick``
    Resets the pair again, configures one multicast group that reaches
    both endpoints and waits for both pairs to come up and for tick 1000.
    It then offers one event on each of the 8 core ports of each instance,
    all due in tick 1001, with ticks every 100 cycles. It passes when all
    16 events are delivered at each endpoint in tick 1001 and the
    scoreboard's final checks pass. The counter check of the basic tests
    is left out, because its idle wait alone takes 1,500 cycles.

The event case sends every event to both endpoints, so the copies for the
other instance cross the link between the netlist and the RTL. On the RTL
(``THR_SIM=team THR_GATE_NETLIST=rtl python3 -m pytest dv/gate``) both
cases pass in 7.0 us of simulated time. The memories are cleared after
each reset, one word a cycle, which takes 5.7 us at layout size
(``link_down_o`` falls at 5.87 us), so a case with a reset cannot be much
shorter. The events are delivered at 6.98 us. ``GATE_MODULE`` and ``GATE_CASES``
select other tests, for example ``GATE_MODULE=cocotb_gate_basic
GATE_CASES=test_tick_wrap`` for a basic test (18.8 us simulated), which
``dv/gate/cocotb_gate_basic.py`` runs unchanged with its counter checks.

Latest run
----------

The figures below are of one ``make pnr`` run on a clean checkout of
bd51c32 (the RTL of 27096bb; later commits change the flow's make targets,
the report script and documents), after ``make synth``, with no step by
hand and no ECO, on 8 cores with no other work on the machine. It took
29 minutes: synthesis 102 s, then the layout 26 minutes from the netlist to
the GDS, with the equivalence check and the gate-level test beside it,
then ``make equiv-route`` 58 s. The machine used at most 15.1 GB in all,
and detailed route at most 9.5 GB. The layout-size figures under Results
are those of the same netlist.

================================= ================ ==================== ===================
Figure                            Target           bd51c32              Measured by
================================= ================ ==================== ===================
Setup slack, WC / BC corner       0 ps or more     +574.0 / +1,305.9 ps ``make pnr``
Hold slack, WC / BC corner        0 ps or more     +40.0 / +17.9 ps     ``make pnr``
Design-rule violations after      0                0                    ``make pnr``
detailed route
Unrouted nets                     0                0                    ``make pnr``
Cell and macro area               reported         153,653 um2          ``make pnr``
Utilization                       reported         42.6%                ``make pnr``
Hold buffers, after the clock     reported         15,092 / 7,807       ``make pnr``
tree / after global route                                               (flow logs)
Layout-size netlist against the   every check      all ten proved,      ``make pnr``
RTL, nine units and the top       proved           782 s in turn
Routed netlist against the        proved           proved, 58 s         ``make pnr``
netlist layout was given
Gate-level test, the netlist      both cases pass  both pass, 1,014 s   ``make pnr``
given to layout
================================= ================ ==================== ===================

The unit checks ran in this order, beside the layout:

========== ======== ========
Module     Result   Wall (s)
========== ======== ========
send       proved   372
assembler  proved   160
rx         proved   84
reorder    proved   76
tx         proved   37
ingress    proved   23
regs       proved   15
mcast      proved   8
resync     proved   4
top level  proved   3
========== ======== ========

Stage times of the layout, as the flow logged them: floorplan 0.5 minutes,
global placement 4.0, resizing 0.9, detailed placement 1.2, clock tree
4.6, global route 3.8, detailed route 5.0, GDS merge 2.1, final report
1.7. An earlier ``make pnr`` run of the same RTL, on 1ea50f1
with a two-core test run beside it, gave the same layout figures in
32 minutes.

Not run
-------

The following checks have not been run, and no figure above covers them:

* ``make gate-route`` on the routed netlist of the latest run. On the
  routed netlist of an earlier layout of the same RTL it passed, the reset
  case in 18 s and the event case in 763 s.
* A design-rule check of the GDS beyond that of the router.
* Layout of the full size.
* An equivalence check of the full-size netlist. Its units are up to twice
  the size of the layout-size ones, and the check did not fit in the time
  available.
