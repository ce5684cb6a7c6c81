=====================================
Arkabutla-BPU Verification
=====================================

.. sectnum::

Mutants
=======

Mutant runs measure whether the unit tests notice a wrong design. Thirty
one-line faults are planted in the RTL of the units, each in a copy of the
RTL under ``build/mutants``, and each copy is run against the test that
should catch it. The faults are deliberate test bugs and are never applied to
the design itself.

Drawing the lines
-----------------

``dv/mutants/draw.py`` reads ``rtl/akb_*.v`` (without ``akb_top.v``) and
``rtl/lib/*.v``. A candidate line belongs to an assignment, an ``if``
condition, a case select or a case label, and at least one fault operator
applies to it. Declarations, port lists, instances, loop headers, constant
functions, reset conditions and text under an ```ifdef`` are not candidates.

A line is control logic when it holds a condition, a case select or label, a
comparison or a logical operator, or when it assigns a signal whose name marks
an enable, valid, ready, request, state, count, pointer, clock or reset. Every
other line is data path.

One ``shuf`` call orders all candidate lines, with a random source made from
a fixed seed by SHA-256 in counter mode, so the draw is the same on every
machine. The first lines that fit each unit's quota are taken. The units
share the 30 rows in proportion to their line counts, and the rows are split
evenly into 15 control and 15 data lines.

The fault of a line is the first operator in this list that applies to it.

=============  ============================================================
Operator       Fault
=============  ============================================================
eq-ne          ``==`` and ``!=`` exchanged
cmp-swap       Operands of ``<``, ``>``, ``<=`` or ``>=`` exchanged
ternary-swap   Branches of ``?:`` exchanged
and-or         ``&&`` and ``||``, or binary ``&`` and ``|``, exchanged
drop-term      One term of a ``+``, ``-`` or ``^`` chain dropped
const-off      Constant moved by one (``1'b0`` becomes ``1'b1``)
invert-cond    ``if`` condition inverted
stuck          First signal replaced by zeros (data) or ones (control)
=============  ============================================================

Indices, part selects and replication counts are never changed, so that every
mutant keeps the widths of the original line.

The table ``dv/mutants/mutants.tsv`` holds the id, unit, file, line, class,
operator, old text, new text, catching test and status of every row. It was
committed before the first run. A row leaves the count only when its mutant
does not build or its line is gone, and later draws (``draw.py --add``) only
add rows.

Running
-------

``make -f dv/mutants/mutants.mk mutants`` runs ``dv/mutants/run.py``. Each
catching test is first run on an unmutated copy, because a test that fails
there cannot tell a kill. For every row the runner then copies the RTL, the
unit testbenches and the make files to ``build/mutants/<id>``, checks that
the old text is on its line, writes the new text and runs the unit's own make
target from the copy. A line that has moved is followed only where its text
is unique in the file. ``MUTANT_COMMIT`` takes the copies from a commit
instead of the work tree, and ``MUTANT_UNITS`` limits the run to some units.

Each row ends in one of these outcomes.

=======================  ====================================================
Status                   Meaning
=======================  ====================================================
killed                   The test failed, including a testbench watchdog
survived                 The test passed
no-build                 The copy did not build. The row leaves the count.
gone                     The old text is no longer in the file. The row
                         leaves the count.
timeout                  No result within four times the unmutated run, and
                         at least 20 minutes. A time-out is not a kill.
pending top-level test   The unit has no test of its own, so the row waits
                         for the top-level test and is not run
waived                   Survivor accepted with the reason given in the
                         status column, at most two in the table
=======================  ====================================================

The target fails on a survivor that is not waived, on a time-out, and on a
row or catching test that could not run. Its last line reads ``N passed, M
failed``, where N counts killed rows and M counts survivors, time-outs and
rows that could not run.

The wrapper test runs as two make steps. A failure of the 2-state step with
no binary built counts as no-build. The 4-state step compiles and runs in one
command, so a compile error there would be counted as a kill, and its note
names the step.

The catching test of each unit is listed below.

=====================  ========================================
Unit                   Catching test
=====================  ========================================
lib (``rtl/lib``)      ``make test-lib``
akb_bfn                ``make -f dv/tb/bfn/bfn.mk test-bfn``
akb_train              ``make -f dv/tb/train/train.mk test-train``
akb_hist               ``make -f dv/tb/hist/hist.mk test-hist``
akb_ctl                ``make -f dv/tb/ctl/ctl.mk test-ctl``
akb_ftq                ``make -f dv/tb/ftq/ftq.mk test-ftq``
Other units            Top-level test, rows pending
=====================  ========================================

The other units are akb_pipe, akb_l0, akb_btb, akb_ind, akb_ras and
akb_loop, which have no testbench of their own.

Results
-------

The full ``make test`` was not run to its end on the coverage build while
the target was set up, because the machine was shared with other work.
``make coverage`` was run on the data of the runs that did finish: the
two-state wrapper testbench, every unit testbench (akb_bfn, akb_train,
akb_hist, akb_ftq and akb_ctl) and seven top-level runs
(``interp_switch.LOOP``, ``quicksort.level_change``, ``hash_open.keyed``,
``heapsort.reinit``, ``bst.NEURAL``, ``repair_full`` and ``drain_cross``).
All of these runs passed. The other 45 top-level runs are not in these
figures.

=========================  ==============  ========
Figure                     Measured        Target
=========================  ==============  ========
Lines                      1,648 of 1,672  90%
                           (98.6%)
Branches                   649 of 664      90%
                           (97.7%)
Cover properties hit       87 of 97        all
=========================  ==============  ========

The report lists the files without procedural code (akb_hist_hash, akb_top
and akb_train_post), which have no line or branch points. One exclusion
applies, to the sizing functions of akb_bfn_csa that run only at
elaboration.

Every cover property of the test plan was hit. Two were hit by a unit
testbench only: ``cp_hart_change`` (akb_ctl) and ``cp_repair_full``
(akb_ftq). The top-level run ``repair_full`` fills the FTQ but sends its
redirect with 47 of the 48 entries held, and no top-level run of
``make test`` uses two-hart mode. These cover properties of the checkers
outside the plan were never hit:

* ``cp_both_eligible`` and ``cp_redirect_both`` (akb_pipe), which need
  two-hart mode at the top level,
* ``cp_first_no_free``, ``cp_park_load``, ``cp_park_commit`` and
  ``cp_park_wait`` (akb_pipe), ``cp_hit_way3``, ``cp_alloc_lfsr`` and
  ``cp_s1_far`` (akb_btb) and ``cp_wrap`` (akb_ras). The 45 runs not in
  these figures may hit some of them.

``make coverage`` therefore fails today on its cover properties, while the
line and branch figures measured so far are above their targets.
