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

The table gives the rows per unit and class and their status, measured by
``make -f dv/mutants/mutants.mk mutants``. The run took its copies from a
fixed commit (``MUTANT_COMMIT``) because other work was landing at the same
time. The akb_hist rows were run again with ``MUTANT_UNITS=hist`` after a
later change to its RTL, and the table holds that second run, which had the
same outcome. The akb_train rows were run again with ``MUTANT_UNITS=train``
after the split-reads phase was added to the training testbench, and the
table holds that run.

=======  =======  ====  ======  ========  ======  =======
Unit     Control  Data  Killed  Survived  Waived  Pending
=======  =======  ====  ======  ========  ======  =======
lib      1        0     1       0         0       0
bfn      1        1     2       0         0       0
train    3        3     6       0         0       0
hist     2        2     4       0         0       0
ctl      1        0     1       0         0       0
ftq      2        3     3       1         1       0
pipe     2        2     0       0         0       4
l0       0        1     0       0         0       1
btb      1        1     0       0         0       2
ind      1        0     0       0         0       1
ras      0        1     0       0         0       1
loop     1        1     0       0         0       2
Total    15       15    17      1         1       11
=======  =======  ====  ======  ========  ======  =======

Of the 19 rows that ran, 10 are control lines (8 killed, 1 survived, 1
waived) and 9 are data lines (all killed). No row failed to build, none timed
out and no line is gone. One row is waived.

Survivors
---------

The three rows below survived the first run. One has since been killed by a
new test, one is waived and one still survives, so the target fails on it.

=====  ===========================  ======================================  ===========
Row    Line                         Fault                                   Status
=====  ===========================  ======================================  ===========
M07    ``rtl/akb_ftq_fetch.v`` 109  Reset value of ``ftq_req_idx_q`` is     Waived
                                    all ones instead of zero
M10    ``rtl/akb_ftq_retire.v``     ``ftq_push && (...)`` becomes           Survived
       131                          ``ftq_push || (...)`` on the write of
                                    the retire hold queue
M30    ``rtl/akb_train_rmw.v`` 378  ``(trn_has0_q | trn_arr0)`` becomes     Killed
                                    ``(trn_has0_q & trn_arr0)``, so the
                                    held row 0 flag never sets
=====  ===========================  ======================================  ===========

M30 lets a job see its status and 2D rows only in the cycle their read
returns. A job whose 1D read is granted later reads those rows again. In the
testbench the data of the second read equals the held copy, because only the
training unit writes these rows and its commits are forwarded, so the commit
checks alone could not see the fault. The training testbench now checks that every status
read and every 1D read is requested by a job that has not read yet, and that
no job commits before its reads are granted. Its split-reads phase grants
every status read and one 1D read in ten, so 1D reads often come several
cycles after the status read of their job. The mutant fails the new checks in
every seed and depth of ``make -f dv/tb/train/train.mk test-train``. A
separate run of the mutant with every other phase cut to zero cycles also
failed, in the split-reads phase.

M07 changes ``fetch_ftq_idx_o`` only while ``fetch_valid_o`` is low after
reset. The register also selects the discard bit of the request, but only
while ``ftq_req_valid_q`` is set, and it is loaded with every request. The
row is waived because ``fetch_ftq_idx_o`` has no meaning while
``fetch_valid_o`` is low.

M10 writes the hold queue at the write pointer when no retire is pushed. That
entry is free or popped in the same cycle, except when a retire is pushed into
a full queue. The original then drops the retire and the mutant overwrites the
oldest held retire. ``make -f dv/mutants/mutants.mk mutants-eqy`` runs eqy
on akb_ftq_retire alone, with the original as gold and the mutant as gate.
It proves 50 of 54 partitions and fails on the four queue entries, because
the mutant writes free entries that the original leaves alone. A bounded
check of a miter of the two modules with free inputs, run once and not kept
in the project, found a counterexample in seven cycles: five retires held in
a row by redirects overflow the queue, and the released retire then differs.
The same miter with queue overflow assumed away passed its bounded base case
to depth 10, but its induction step failed, so the proof is undecided. The
overflow is ruled out only by the ``ap_rq_overflow`` assertion of the FTQ
checker, which no formal proof covers. The row stays a survivor.

Not run
-------

The 11 rows of akb_pipe, akb_l0, akb_btb, akb_ind, akb_ras and akb_loop wait
for the top-level test and have not been run. The mutants target is not yet
part of CI. The eqy run of M10 fails as described above, and no mcy run has
been made.
