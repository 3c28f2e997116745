Mutation testing
================

A mutant is a deliberate test bug: one line of the RTL is changed on a copy of the repository,
and the unit test named for that line must fail on the copy. The product RTL never carries a
switch for a mutant, and every change is made under ``build/mutants/<id>/``, which is removed by
``make clean``.

The table ``dv/mutants/mutants.csv`` holds every mutant: its id, file and line, its class
(control or data), the operator, the old and new text, the pytest node id of the test that must
catch it, an optional cocotb case filter, the name of its draw, its status, and a waiver reason
or equivalence proof where it has one. Rows are appended by the draw script and never edited
by hand except to add a waiver or a proof. The run script changes only the status column.

Operators
---------

Each drawn line gets one fault from this fixed list. The draw tries the operators that apply to
the line in an order seeded by the draw name and the line, and keeps the first whose result
differs from the old text and still parses (``verible-verilog-syntax``).

======================  =====================================================================
Operator                Change
======================  =====================================================================
invert_condition        An ``if`` condition or a ternary select is negated, or a ``!`` removed
swap_and_or             The first ``&&`` and ``||`` are swapped (``&`` and ``|`` where no
                        logical operator appears)
swap_eq_ne              The first ``==`` and ``!=`` are swapped
off_by_one_compare      ``<`` becomes ``<=``, ``>`` becomes ``>=``, and the reverse
off_by_one_constant     The first constant outside a bit select is raised by one (lowered
                        where it would overflow), or ``'0`` and ``'1`` are swapped
swap_add_sub            The first binary ``+`` and ``-`` are swapped
drop_term               The last operand of the outermost AND, OR or XOR is removed
change_bit_index        The first constant bit index is moved by one
hold_register           A ``_q`` register keeps its value, or a ``_d`` next state takes the
                        ``_q`` value
======================  =====================================================================

Drawing
-------

The eligible lines of a file are its assignments, ``if`` conditions, case items and the
continuation lines of their expressions. Declarations, module headers and port lists, instance
connections, comments, macro calls (the assertions), ``ifndef SYNTHESIS`` blocks, generate case
items, loop headers and blank lines are not eligible. Reset branches are left out as well,
because a changed reset value of a data register is rarely visible at a port and such rows
would mostly end as equivalents.

A line is marked control when it is a condition or case item, when its right side is itself a
condition (a logical, comparison or ternary operator, or a one-bit constant), or when its target
names a valid, ready, enable, state, count, pointer or similar control signal. Every other line
is data. The rule is a name and operator match in ``draw.py``, not an analysis of the netlist.

The eligible lines of all named files are listed in a fixed order and shuffled by GNU ``shuf``
with ``--random-source`` fed from a SHA-256 stream of the draw name, so a draw can be repeated
exactly. Each unit gets a share of the draw in proportion to its eligible lines, at least one.
The draw walks the shuffled list and takes a line while its unit's share and its class's half
are still open, so half of each draw is control logic. Lines already in the table are skipped.

The first draw took 20 mutants from the units whose tests passed:

.. code-block:: sh

   python3 dv/mutants/draw.py -n 20 --seed thrips-aer-1 rtl/common/*.sv rtl/mcast/*.sv \
       rtl/assembler/*.sv rtl/send/*.sv rtl/tx/*.sv rtl/reorder/*.sv

The remaining 10 are drawn from the ingress, receive and register units in the landing where
their own tests first pass:

.. code-block:: sh

   python3 dv/mutants/draw.py -n 10 --seed thrips-aer-2 rtl/ingress/*.sv rtl/rx/*.sv \
       rtl/regs/*.sv

A new draw is committed on its own, with every status ``not run``, before any of its rows is
run. A row leaves the table only if it does not build or its line is gone. Row m30 of the second
draw (a swap of ``-`` and ``+`` on a bank index in ``thr_ingress_fifo``) did not build and left
the table, and m31 was drawn in its place from the receive unit:

.. code-block:: sh

   python3 dv/mutants/draw.py -n 1 --seed thrips-aer-3 rtl/rx/*.sv

Later edits removed the old text of three rows: m07 and m09 (timer wheel) and m27 (knockout
concentrator). They left the table, and three rows were drawn in their place from the send and
ingress units, whose own tests pass:

.. code-block:: sh

   python3 dv/mutants/draw.py -n 3 --seed thrips-aer-4 rtl/send/*.sv rtl/ingress/*.sv

The script checks that the old text is still on the drawn line. When later edits have moved the
line, the row applies where the old text stands exactly once in its file. When the text is no
longer in that file, or the file is gone, the row applies where it stands exactly once among
the files of the unit's folder, so a row follows its line when a module is split into several
files. When a rename changes the text of the line itself, ``dv/mutants/moved.csv`` gives the
row's id with the renamed old and new text of the same fault, and the script looks for that
text in the same way once the row's own text is not found. The row itself is left as drawn.
Text that stands in two places, or nowhere, counts as a line gone.
``python3 dv/mutants/run.py --where`` prints the place of every row without running it, and
fails when a line is gone.

Running
-------

.. code-block:: sh

   python3 dv/mutants/run.py -j 4            # every row
   python3 dv/mutants/run.py m03 m17         # chosen rows

For each row the script copies the repository without ``build/`` and ``.git`` to
``build/mutants/<id>/``, finds the old text as above, writes the new text, and
runs the row's pytest node id in the copy with ``THR_BUILD`` pointing into the copy's own build
folder. The unmutated RTL is kept under the copy's ``build/gold/rtl`` for the equivalence proofs.
Four mutants run at once by default. One line is printed per mutant and the run closes with
``N passed, N failed``. The exit code is non-zero when any row failed.

===========  ============================================================  ======
Status       Meaning                                                       Counts
===========  ============================================================  ======
killed       The test failed (a check, an assertion or the cycle           passed
             watchdog of the testbench)
equivalent   The test passed and the row's proof showed the mutated unit   passed
             equal to the original
survived     The test passed. With a waiver reason the row counts as       failed
             passed
no-build     The copy did not compile, which is no kill                    failed
time-out     The wall-clock limit (``--timeout``, 1,200 s) ran out, which  failed
             is no kill
line gone    The old text is no longer on its line                         failed
error        The test did not run (for example an import error)            failed
===========  ============================================================  ======

A survivor gets a new test case in its unit's test module, or a proof in
``dv/mutants/proofs/`` named after the row that shows it equivalent. At most two rows may carry
a waiver, and each gives its reason.

A proof is a yosys script (``.ys``) that reads the unit from the gold and the mutated RTL at the
layout size and again at the full size, with ``SYNTHESIS`` defined, so logic that only feeds
assertions drops out of both sides. It maps memories to registers, matches the two sides by
signal name (``equiv_make``), proves the matched signals equal structurally and then by
induction (``equiv_simple`` and ``equiv_induct``, five cycles deep) and passes only when
``equiv_status -assert`` finds no unproven signal at both sizes. Matching by name is
conservative: an internal signal that differs on both sides without reaching a port leaves
the proof unfinished, which counts as survived, never as equivalent. An eqy script (``.eqy``)
is still run by ``eqy`` and passes on ``PASS``; no row uses one now.

The method was checked against deliberately non-equivalent changes on a copy, at one size
each. ``sack_sent_o`` of the framer without its packet type term failed a framer proof of this
form with ``sack_sent_o`` unproven, and a statistics offset moved by one word
(``addr - AddrStatBase - 4``) failed the register proof at the layout size with 24 unproven
signals.

The send mutants run every case of the send testbench except ``sequence_wrap`` (the ``cases``
column, shown as "filtered" in the results), which alone takes about three minutes of
simulation.

The whole table of 20 rows ran in 8.8 minutes with ``python3 dv/mutants/run.py -j 4`` on an
eight-core machine shared with other jobs. The tests were done after four minutes, and the
eqy proof of m04 (804 partitions), since replaced, took the rest. Its last eqy run took 1,906 s
on the loaded machine, above the 1,200 s limit. The yosys proof of m04 at both sizes took 17 s
of wall time (10 s of CPU) under a load average of about 25, and the whole judge of m04 (the tx
test on the mutated copy and the proof) 53 s with ``python3 dv/mutants/run.py m04`` at a load
of about 20. Run again on six of the eight cores (``taskset -c 0-5``) under a load average of 30
to 36, the judge took 196 s, a sixth of the 1,200 s limit.

Known issues
------------

* The draw recognises assertion logic by its macros and by ``ifndef SYNTHESIS`` blocks only. A
  register that feeds only assertions outside such a block (``in_packet_q`` in the framer) is
  drawn like design logic. Mutant m04 lies on that register. It weakens the framer's
  ``packet_contiguous`` and ``grant_outside_packet`` assertions and changes no port, so it is
  closed by an equivalence proof rather than a test.
* The eqy ``sat`` strategy passed a deliberately non-equivalent change of the framer
  (``sack_sent_o`` without its packet type term) when tried on the former eqy scripts, so eqy
  is no longer used for the rows.
* A proof covers the two shipped parameter sets (layout and full size), not every size.
* Mutant m17 is waived on a reading of the assembler, not on a proof. The eqy run of the
  whole assembler (``dv/mutants/eqy/m17.eqy``) was stopped after 72 of its 6,069 partitions. A
  yosys proof of the form above, at the layout size only, stopped at its 1,200 s limit twice:
  with ``equiv_simple -seq 5`` still in the structural pass, and with ``equiv_struct`` first
  (30,724 signals matched) still proving one by one. By the reading of the waiver the mutated
  default reaches registers whose contents differ while their qualifier is clear, so an
  induction over matched names would leave those registers unproven and more time alone may
  not close it (not tried). A test cannot see it either, because every read is qualified.
  Since the assembler was split into modules the mutated line stands in ``thr_asm_decide``, and
  the unqualified default reaches ``append_entry`` between the modules, ``y_entry_q`` of the
  store and the flit CRC inputs derived from it. A proof of the whole assembler at the layout
  size that left exactly those signals unmatched (``equiv_make -blacklist``), merged the rest
  with ``equiv_struct`` (30,714 cells left unproven) and went straight to ``equiv_induct -seq
  3`` ran out of memory under a 6 GB cap after 15 minutes of wall time (94 s of CPU, load
  average 30 to 36); the SAT problem holds two copies of the 16,845 store registers per step.
  With ``-seq 4`` it passed 5 GB before it was stopped. The full size was not tried. A proof of
  the store alone would still carry those registers, so the waiver stays.
  At the size of the assembler packet proof (two cores, two endpoints, two open assemblers, four
  slots, packets of six events), a proof of the same form with the default's signals hidden on
  both sides (``rename -hide`` of ``append_entry``, ``entry_sel``, ``y_entry_q`` and the
  staging and CRC selects built from it) left 15,561 signals to prove. With ``equiv_simple``
  first it proved 13,769 of them, and ``equiv_induct -seq 3`` then ran for about 25 minutes
  before it was stopped. With ``equiv_struct`` first (7,230 merges) ``equiv_induct -seq 3`` ran
  for 47 minutes without an answer (load average about 60). A blacklist of bare names
  does not match the flattened names (``u_store.y_entry_q``), while the wildcards of
  ``rename -hide`` do. Three steps are the fewest
  that constrain the hidden ``y_entry_q`` on both sides. The flit CRC step lies between it and
  the CRC registers, so the solver has to show two copies of the CRC's XOR tree equal under the
  append qualifier, which is the likely cost. A SymbiYosys miter of two copies of the store
  alone at that size, one fed the lane entries with zeros and the other with ones where a lane
  does not append, asserting every output and register equal (the lane entries only where they
  append), gave no answer to its induction step in 10 minutes with bitwuzla, which points to
  the CRC as well. ABC's ``dsec`` on AIGER files of both whole assemblers at that size (about
  4,000 latches and 51,000 AND nodes each) gave no answer in 400 s. The scripts are not kept, because a row whose proof runs out of time counts
  as failed. The run of the row itself (``python3 dv/mutants/run.py --no-record m17``) gave
  survived in 166 s, passed under the waiver.
* The control and data marking is a name and operator rule, so a few lines are marked by their
  signal names rather than by their role (``dir_q``, the send directory, is marked data).
* The send mutants leave out the ``sequence_wrap`` case, so a fault that only that case would
  see survives there.
* The second draw names the whole test files of the ingress, receive and register units. Their
  run time as mutant tests has not been measured.

Results
-------

Every row below is a deliberate test bug, applied only to a copy of the repository. The table
is written from ``dv/mutants/mutants.csv`` by ``python3 dv/mutants/run.py --doc``, so the CSV
is edited and the table regenerated, never the reverse.

The statuses are those of ``make mutants`` in the two-core CI run of 2570ff5, which took 19.1
minutes with two at a time: 30 passed, 27 killed, m04 and m29 shown equivalent by their
proofs (61 s and 316 s for the whole judge) and m17 survived under its waiver. It was the
first run of m29 with its proof through ``make mutants``. After the merges of the RAM tiling
and the assembler candidates, m06 (now at line 306 of ``thr_ram_1p``) was killed again and m17
survived again, with ``python3 dv/mutants/run.py m06 m17``.

.. results table, written by dv/mutants/run.py --doc

===  ===========  =======  ===================  =========================================  ==========
Id   Unit         Class    Operator             Test                                       Result
===  ===========  =======  ===================  =========================================  ==========
m01  reorder      control  swap_and_or          ``test_reorder.py::test_reorder``          killed
m02  send         data     hold_register        ``test_send.py::test_send`` (filtered)     killed
m03  common       data     drop_term            ``test_common.py::test_secded``            killed
m04  tx           control  hold_register        ``test_tx.py::test_tx``                    equivalent
m05  tx           control  swap_eq_ne           ``test_tx.py::test_tx``                    killed
m06  common       control  hold_register        ``test_common.py::test_ram_1p``            killed
m08  reorder      control  off_by_one_compare   ``test_reorder.py::test_reorder``          killed
m10  mcast        control  drop_term            ``test_mcast.py::test_mcast``              killed
m11  mcast        control  change_bit_index     ``test_mcast.py::test_mcast``              killed
m12  reorder      control  swap_add_sub         ``test_reorder.py::test_reorder``          killed
m13  send         data     off_by_one_constant  ``test_send.py::test_send`` (filtered)     killed
m14  send         data     hold_register        ``test_send.py::test_send`` (filtered)     killed
m15  assembler    data     hold_register        ``test_assembler.py::test_assembler``      killed
m16  tx           data     off_by_one_constant  ``test_tx.py::test_tx``                    killed
m17  assembler    data     off_by_one_constant  ``test_assembler.py::test_assembler``      waived
m18  send         data     hold_register        ``test_send.py::test_send`` (filtered)     killed
m19  tx           data     hold_register        ``test_tx.py::test_tx``                    killed
m20  assembler    data     off_by_one_constant  ``test_assembler.py::test_assembler``      killed
m21  rx           control  off_by_one_constant  ``test_rx.py::test_rx_parser``             killed
m22  regs         data     hold_register        ``test_regs.py``                           killed
m23  rx           control  swap_and_or          ``test_rx.py::test_rx_contexts``           killed
m24  rx           control  off_by_one_constant  ``test_rx.py::test_rx_contexts``           killed
m25  rx           control  off_by_one_constant  ``test_rx.py``                             killed
m26  rx           control  invert_condition     ``test_rx.py::test_rx_contexts``           killed
m28  regs         data     hold_register        ``test_regs.py``                           killed
m29  regs         data     swap_add_sub         ``test_regs.py``                           equivalent
m31  rx           control  invert_condition     ``test_rx.py::test_rx_parser``             killed
m32  ingress      control  invert_condition     ``test_ingress.py``                        killed
m33  send         control  drop_term            ``test_send.py::test_send`` (filtered)     killed
m34  timer_wheel  data     off_by_one_constant  ``test_timer_wheel.py::test_timer_wheel``  killed
===  ===========  =======  ===================  =========================================  ==========

* m17 is waived. Equivalent at the ports. Every read of append_entry[lane] is qualified by append[lane], so the all-ones default reaches only registers that are read under the same qualifier. The eqy run of the assembler (6069 partitions) was stopped as too long for the run.
