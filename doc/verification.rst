=====================================
Arkabutla-BPU Verification
=====================================

.. sectnum::

Testbench
=========

The top-level testbench is a C++ harness around the Verilated ``akb_top``
with the bound checkers of ``rtl/chk`` and assertions on. It drives the
ports from an I-cache, decode and back-end model that follows one committed
path per hart and fetches the wrong path until each redirect is taken. Its
parts, its stimulus and its two-hart runs are described in Arkabutla-BPU
Top-Level Verification (Structure, Stimulus, Two harts). The units akb_bfn,
akb_train, akb_hist, akb_ftq and akb_ctl have unit testbenches of their own,
and the RAM, clock-gate and reset wrappers have one testbench together.
Every testbench is self-checking and ends with a line ``NAME: N passed, M
failed``.

Reference model
===============

The reference model in ``dv/model`` is a fetch-block model written from the
microarchitecture and interface specifications alone. It runs in lockstep
with the design, predicts every P0 issue, override, commit entry, fetch
request, repair, weight read, training read grant, job commit and PMU event,
and stops the run at the first difference. Its readings of points that the
specifications leave open, and the outputs that it does not compare, are
listed in Arkabutla-BPU Top-Level Verification (Model conventions, What is
not checked). ``make -f dv/dv.mk model-tests`` runs the unit tests of its
hashes, update function, training rules, LFSR and pseudo-LRU, and
``make test`` runs them before the top-level suite.

Test list
=========

``make test`` runs every test of the table. The unit and wrapper tests run in
parallel first, and the top-level suite follows with one run per core, each
under a wall-clock limit of 900 s and a watchdog that fails a run in which no
block retires for 10,000 cycles.

================  ==============================  ==========================================
Target            Testbench                       Checks
================  ==============================  ==========================================
``test-lib``      ``dv/tb/lib``                   RAM, clock-gate and reset wrappers against
                                                  a reference, in the two-state and the
                                                  four-state simulator
``test-bfn``      ``dv/tb/bfn``                   Neural sum, direction, weight reads and
                                                  read grants of akb_bfn
``test-train``    ``dv/tb/train``                 Job creation, read window, commits and
                                                  writes of akb_train
``test-hist``     ``dv/tb/hist``                  Histories, snapshots, replica and repair
                                                  of akb_hist
``test-ftq``      ``dv/tb/ftq``                   Queue, redirects, retire and fetch
                                                  requests of akb_ftq against a queue model
``test-ctl``      ``dv/tb/ctl``                   APB registers, drain, sweep and modes of
                                                  akb_ctl
``test-reset``    ``dv/tb/reset``                 Reset of akb_top from an unknown state in
                                                  the four-state simulator (Reset testbench)
``test-regs``     ``dv/scripts/check_regs.py``    Offsets, field positions, widths and
                                                  reset values of the C header and the
                                                  Verilog include against Arkabutla-BPU
                                                  Interface (Registers)
``test-dv``       Top-level harness and           Model unit tests, every program of the
                  reference model                 suite and every synthetic program at
                                                  levels BASE and LOOP, the directed,
                                                  two-hart, corner-case and reset runs
================  ==============================  ==========================================

The top-level runs and their options are listed in Arkabutla-BPU Top-Level
Verification (Running). A test listed in ``dv/tests/known_issues.txt`` is
shown as failed-known and does not fail the target. The results of the
release run of ``make test`` are given in the README (Measured results).

Reset testbench
---------------

``make test-reset`` runs ``dv/tb/reset`` on akb_top with the macro models in
the four-state simulator, from an unknown state, with one seed. The reset
falls at time zero after every process has reached its first event control,
so every asynchronous reset sees a real falling edge, and the clock runs from
the start. No bound checker is read.

The testbench checks the following, sampling the outputs ten times a cycle
between clock edges.

* ``ready_o``, ``fetch_valid_o``, the two fetch slot valids, ``pready_o``,
  ``pslverr_o`` and ``pmu_event_o`` are known from the assertion of reset
  on. The fetch fields
  are known while ``fetch_valid_o`` is high (a slot's offset and taken bit
  while its valid bit is set), and ``prdata_o`` in a read with ``pready_o``
  high.
* ``ready_o`` is low during reset and at the first two rising edges after
  ``rst_n`` rises, and high from the third on. ``pready_o`` is never high
  while ``ready_o`` is low, and an APB read held across the reset waits.
* A flush-all, a decode redirect and a retire driven in the two cycles before
  ``ready_o`` rises are ignored: no FLUSH event follows them and the first
  fetch request starts at the target of the later flush-all.
* In the first cycle in which ``ready_o`` is high, an APB read of ID
  completes with the identifier and no error, a flush-all is taken (one FLUSH
  event), and a retire is registered at the retire intake. The FTQ is empty
  then, so the retire names no held entry and is ignored by rule, and the
  testbench reads the intake register ``u_ftq.u_retire.ftq_in_valid_q`` by
  hierarchical name to see that it was accepted.
* For 700 cycles after that, through the 256-cycle sweep and beyond, fetch
  requests are accepted with a random stall and retired in order six cycles
  later, and every fetched block retires.

The run with the current RTL found no unknown output. A copy of akb_ctl whose
PMU event register has no reset fails the test from the first sample.

Two-hart operation
------------------

The top-level harness runs both harts at once, each on its own program
trace with its own back-end timing and wrong-path fetch, in lockstep with the
reference model. Every fetch request, repair and table write is compared as
in one-hart runs. The runs and their stimulus are listed in Arkabutla-BPU
Top-Level Verification (Two harts). ``make -f dv/dv.mk test`` prints the instructions and MPKI
of each hart for these runs, the port conflicts over all two-hart cycles
(no target) and ``target_repair_modes``, the worst repair latency in each
hart mode against the limit of 6 cycles.

The hold of every hart while a hart-mode change is pending is given in
Arkabutla-BPU Interface (Registers). The model's readings of the points of
the change that the specification leaves open (its condition and delay, and
the FTQ indices afterwards) are listed in Arkabutla-BPU Top-Level
Verification (Model conventions).

A redirect accepted while a hart-mode change is pending is not held to the
repair limit, because its hart issues nothing until the change applies.

The hart is folded into the BTB, indirect and loop tags as well as into
every index, so two programs linked at the same addresses share no entry.
``same_address.2h`` runs ``interp_switch`` on both harts and fails unless
every compare holds and no predicted taken slot names a place without a
branch (``alias`` in the run line). An entry of another PC that matches in
set and tag would predict such a slot. The harness decodes it as NOT_BRANCH:
at offset 0 for a block that starts in the second half of the previous
block's last instruction, and at the slot's own offset for a slot inside a
4-byte branch, so that the branch stays older than the decode redirect and
its execute redirect is taken. Before the hart entered the tags, the entry of
hart 1 at PC ``X`` was the entry of hart 0 at ``X ^ 0x200``.

Top-level corner cases
----------------------

The program suite reaches some corner cases of the requirements only by
chance. The reference model counts each occurrence, and every run of
``make -f dv/dv.mk test`` prints the counts in a second table after the run
table, the suite programs included. A directed run on a synthetic program of
its own forces each case and fails when its count is zero (``--require``).

Counters
~~~~~~~~

The model counts the cases of the table.

====================  =========================================================
Counter               Occurrence
====================  =========================================================
``nb_turn``           A job's status write turns a biased offset NON_BIASED
``nb_turn_inflight``  The same, while two or more held FTQ entries have a
                      conditional slot at that status row and offset whose
                      recorded status is the old one
``nb_wrong_path``     An accepted redirect at slot 0 of an entry removes a
                      slot 1 that the prediction reached, and both slots are
                      conditional with a recorded status of NON_BIASED
``ind_swept_zero``    A committed block with an IJUMP or ICALL in slot 1, whose
                      indirect tag hash is zero before the replacement by one,
                      read an indirect entry whose tag is zero
``park_wait``         A parked restart block has a free entry at the start of
                      the cycle and waits, because a block of the other hart
                      commits from P3
====================  =========================================================

``ind_swept_zero`` is also counted after each sweep on its own. The run line
lists the counts (``ind_swept_zero_sweeps``), and ``ind_swept_zero_each`` is
the smallest of them.

The cases are checked by the model's usual comparisons. Held instances keep
their recorded status, which the commit bus, the history probes and the
training writes of their jobs must follow. A wrong-path slot 1 enters H_spec
and H_final with its NON_BIASED status, so it moves to the front of the
recency stack, and the history probes after the repair must show it removed.
A hit on a swept entry would set the ``ihit`` bit of the commit entry and
change the slot 1 target, both compared at every commit.

Runs
~~~~

The table lists the directed runs, all at level LOOP in one-hart mode.

========================  ===================  ==================================
Run                       Program              Stimulus and required count
========================  ===================  ==================================
``status_turn_inflight``  ``syn_status_turn``  96 loops of 100 trips, each with
                                               an inner branch taken in every
                                               trip but the 50th, and entered
                                               at that branch's fall-through.
                                               ``nb_turn_inflight``
``wrong_path_nonbiased``  ``syn_wrong_path``   Two branches on independent random
                                               bits in one region, the first
                                               jumping to another region, 3,000
                                               iterations. ``nb_wrong_path``
``swept_indirect``        ``syn_swept_ind``    An indirect jump over four targets
                                               after two random branches, placed
                                               in the 1 KiB at 1 MiB above the
                                               program base, where every block
                                               PC has an indirect tag hash of
                                               zero in shared mode.
                                               ``ind_swept_zero``
``swept_indirect_reset``  ``syn_swept_ind``    As ``swept_indirect`` with a reset
                                               at cycle 20,000, so a second
                                               sweep precedes the case.
                                               ``ind_swept_zero_each``, so the
                                               case must occur after each of
                                               the two sweeps
========================  ===================  ==================================

The not-taken trip is mispredicted by its bias and restarts at the
fall-through block. Entering each loop there first puts that block in the
BTB, so the trips after the turn are predicted with the old status while
the job that turns it waits.

In the run of ``make -f dv/dv.mk test`` on the corner-case commit,
``status_turn_inflight`` counted 84 turns with held instances among its 96
inner branches, ``wrong_path_nonbiased`` 598 wrong-path slots and
``swept_indirect`` 75 swept reads. Over the LOOP-level suite programs the
first case occurred at most twice per program and the last never, while
wrong-path slots occurred in every program but two.

``interp_switch.LOOP.seed2`` runs ``interp_switch`` at level LOOP with seed 2
for both the harness and the simulator, in place of the seed taken from the
run's name. In that run a discovered branch moves a conditional slot 0 into
slot 1, and the jobs after it repeat the write, so it checks that the model
and the design agree on ``trn_btb_s1_new`` and on which BTB writes are
skipped as repeats.

Reset
~~~~~

The harness starts every run through a reset as Arkabutla-BPU Top-Level
Verification (Stimulus) describes, and checks the outputs from every
assertion of ``rst_n`` until ``ready_o`` rises. The model checks ``ready_o``
as well. A reset in mid-traffic is checked right after ``rst_n`` falls,
before the next clock edge.

The table lists the reset runs, all at level LOOP and all but the last on
``syn_cross``.

============================  =====================================================
Run                           Stimulus
============================  =====================================================
``reset_power_up``            The standard start and the whole program, a further
                              simulator seed for the checks from time zero
``reset_idle``                No APB access and no hart start before cycle 700, and
                              a second reset at cycle 150, during the sweep with no
                              traffic
``reset_first_apb``           The access that waits through the reset is a CTRL
                              write of level NEURAL
``reset_first_cycle``         Reset at cycle 8,000 in mid-traffic, then the whole
                              program again
``interp_switch.reset_mid``   Reset at cycle 30,000 of ``interp_switch``
============================  =====================================================

A retire in the first ready cycle is not driven by the harness. The FTQ is
empty until the block of the first flush-all commits, so such a retire names
no held entry and is ignored (Arkabutla-BPU Interface, Reset). The reset
testbench drives one and checks that it is accepted at the intake.

Coverage
========

Line and branch coverage is measured on the shipped RTL, the files
``rtl/*.v`` and ``rtl/lib/*.v``. Checkers, macro models and testbench code
are left out. Every simulator of ``make test`` is built with Verilator's
``--coverage-line`` and ``--coverage-user`` and writes one data file per run
under ``build/coverage/data``: the two-state wrapper testbench, the unit
testbenches and every top-level run. ``make coverage`` merges the files with
``verilator_coverage``, writes the annotated sources and the report
``build/coverage/report.txt``, and prints the report. It reuses the data of a
finished ``make test`` that is newer than every source and runs the tests
first otherwise.

A line is covered when a block that holds it ran. A branch is one arm of an
``if``, a ``case`` or a conditional operator as Verilator counts it, and is
covered when the arm ran. Counts of the instances of one module are summed. The target
fails below 90% of lines or 90% of branches, when a cover property was never
hit, when a cover point of the table below is missing from the data, when a
data set of a test target is missing and on any unparsed data line.

Exclusions
----------

Every exclusion is a line of ``dv/coverage/exclusions.txt`` with the source
line range, the text the first line must still hold and the reason. The
script applies them and lists them in the report. An exclusion whose text no
longer matches the source, or that matches no point, fails the target.

Cover points
------------

The test plan asks for these cover properties, in the bound checkers of
``rtl/chk``. The report gives the hits of each, summed over the instances and
over both harts. Every other cover property of the checkers is reported and
must be hit as well.

============================  ============================================
Property                      Event
============================  ============================================
``cp_level_change``           Applied level changes
``cp_hart_change``            Applied hart mode changes
``cp_key_change``             An effective key changes in keyed mode
``cp_reinit_sweep``           A re-initialize starts the table sweep
``cp_repair_empty``           Repair with only the named entry held
``cp_repair_half``            Repair with at least half of the hart's
                              entries held and one free
``cp_repair_full``            Repair with every entry of the hart held
``cp_repair_snapshot``        Replay from a snapshot
``cp_repair_replica``         Replay from the replica
``cp_rs_evict``               A P1 update pushes the deepest valid entry
                              out of H_spec
``cp_rs_return``              A repair load brings the last evicted tag
                              back into H_spec
``cp_both_non_biased``        A P1 block that uses its weights with both
                              slots NON_BIASED
``cp_train_row_conflict``     A training write and a prediction read of
                              the same RAM row of one weight or status
                              bank in one cycle
``cp_drop``                   A job is dropped from the update buffer
``cp_event_p1_override``      PMU event P1_OVERRIDE
``cp_event_p3_override``      PMU event P3_OVERRIDE
``cp_event_dec_redirect``     PMU event DEC_REDIRECT
``cp_event_exe_redirect``     PMU event EXE_REDIRECT
``cp_event_flush``            PMU event FLUSH
``cp_event_repair_cycle``     PMU event REPAIR_CYCLE
``cp_event_ftq_full``         PMU event FTQ_FULL
``cp_event_job_created``      PMU event JOB_CREATED
``cp_event_job_dropped``      PMU event JOB_DROPPED
``cp_event_train_slot``       PMU event TRAIN_SLOT
``cp_event_loop_override``    PMU event LOOP_OVERRIDE
``cp_event_ind_hit``          PMU event IND_HIT
``cp_event_fetch``            PMU event FETCH
``cp_event_retire``           PMU event RETIRE
``cp_event_blank``            PMU event BLANK
``cp_event_l0_hit``           PMU event L0_HIT
``cp_event_pair``             PMU event PAIR
``cp_event_b_out_half``       PMU event B_OUT_HALF
``cp_event_b_out_l0``         PMU event B_OUT_L0
``cp_event_b_out_credit``     PMU event B_OUT_CREDIT
``cp_event_b_out_restart``    PMU event B_OUT_RESTART
``cp_event_b_disc_p1``        PMU event B_DISC_P1
``cp_event_b_disc_p3``        PMU event B_DISC_P3
``cp_error_unmapped``         Error response to an unmapped address
``cp_error_reserved``         Error response to the reserved level in CTRL
``cp_error_read_only``        Error response to a privileged write of a
                              read-only register
``cp_error_unprivileged``     Error response to an unprivileged write of a
                              writable register
============================  ============================================

The repair classes count the entries the hart holds in the cycle in which
the redirect is accepted, against the size of its half (48 in one-hart mode,
24 in two-hart mode). A flush-all is no repair in these classes.

Directed runs for checker covers
--------------------------------

Some cover properties of the checkers outside the plan need stimulus that
the program suite does not give. The runs of the table are part of
``make test`` and provide it. ``syn_btb_ways`` and ``syn_deep_call`` also run
at levels BASE and LOOP with the other synthetic programs.

=========================  ==================  ===================================
Run                        Program             Stimulus
=========================  ==================  ===================================
``btb_set_full``           ``syn_btb_ways``    Five blocks share one BTB set
                                               (0x100 with a zero key). Four
                                               run every iteration and the
                                               fifth every fourth one, so the set
                                               stays full, allocations take the
                                               LFSR way and way 3 hits. Each
                                               iteration also leaves through an
                                               indirect jump in slot 1 to a block
                                               1.5 MiB away and returns through
                                               another, beyond the near range
``btb_set_full.keyed``     ``syn_btb_ways``    As ``btb_set_full`` in keyed mode,
                                               where the key moves the shared set
``ras_wrap``               ``syn_deep_call``   A recursion 40 calls deep, so the
                                               return stack pointer wraps
``park_wait.2h.hH``        ``syn_cross``       As ``repair_full.2h.hH`` with the
                                               hold at cycle 5,000. The retire
                                               that frees an entry for the
                                               parked restart block of hart H
                                               goes out while a block of the
                                               other hart is in P1, so the entry
                                               is free as that block commits at
                                               P3. ``park_wait``
=========================  ==================  ===================================

The table gives the hits of the runs, each read from its own data file of
``make -f dv/dv.mk test`` on the coverage build after the weight reads moved
to P1 (the ``pair.*`` runs from ``make -f dv/dv.mk test ONLY=...`` with the
final pairing of redirects). The counts of
``btb_set_full.keyed`` and of the BASE and LOOP runs of the two programs
are of the same order. ``cp_both_eligible`` was hit in every two-hart run
that was run, and ``cp_redirect_both`` also in ``pair.bst+huffman`` (42) and
``repair_full.2h.h0`` (2).

======================  ========================  =======
Property                Run                       Hits
======================  ========================  =======
``cp_hit_way3``         ``btb_set_full``          2,652
``cp_alloc_lfsr``       ``btb_set_full``          3,577
``cp_s1_far``           ``btb_set_full``          5,996
``cp_wrap``             ``ras_wrap``              473
``cp_park_wait``        ``park_wait.2h.h0``       3
``cp_park_wait``        ``park_wait.2h.h1``       3
``cp_both_eligible``    ``pair.trie+heapsort``    272,346
``cp_redirect_both``    ``pair.trie+heapsort``    8
======================  ========================  =======

``cp_park_wait`` no longer rests on the seed. With ``--park-wait`` the
harness sends the one retire for the parked block only in a cycle in which
the model holds a live block of the other hart in P1, and sends it again
later when the retire port refuses it. The run fails when the model's
``park_wait`` count stays zero, and in both runs that count equalled the
cover's hits. A kill of that P1 block before P3 would still lose the case,
which the required count then reports.

Most redirects of both harts in one cycle came from decode redirects of
predictions that one hart made from the other hart's entries. With the hart
in the tags these are gone, and ``pair.trie+heapsort`` met the condition in
no cycle. The program pairs therefore run with ``--pair-redirects``, which
holds a decode redirect for up to four cycles, once, until an execute
redirect of the other hart is due. ``repair_full.2h.h0`` does not hit the
cover, and runs with a single forced redirect at cycle 3,000 parked a block
that never committed.

Results
-------

The figures come from ``make coverage`` on the data of one ``make test`` of
the pair design on a clean clone on the shared 8-core machine: the two-state
wrapper testbench, every unit testbench (akb_bfn, akb_train, akb_hist,
akb_ftq and akb_ctl) and the 123 top-level runs, in 152 data files. The two
runs of the known issues failed on their required corner and wrote their
data.

=========================  ==============  ========
Figure                     Measured        Target
=========================  ==============  ========
Lines                      2,287 of 2,289  90%
                           (99.9%)
Branches                   904 of 912      90%
                           (99.1%)
Cover properties hit       163 of 163      all
=========================  ==============  ========

An earlier run, on the RTL before the last timing changes, hit 162 of 164
cover properties.
The two covers never hit in the earlier run were ``cp_bypass`` of the L0 checker,
a lane 1 commit of the same PC as lane 0, which a legal pair cannot have,
and ``cp_two_allocs_one_set`` of the loop checker, two allocations of one job
in one set, which the suite did not reach. Both were removed from the
checkers. ``cp_both_non_biased`` of the plan was missing from the checker of
akb_bfn and was put back in its pair form. The report lists the files
without procedural code (akb_hist_entry, akb_hist_hash and akb_top), which
have no line or branch points. One exclusion applies, to the sizing
functions of akb_bfn_csa that run only at elaboration.

Formal proofs
=============

SymbiYosys proves the three invariants of the requirements on the pair ports
of the units, at the proof size: ``FTQ_DEPTH`` 4, ``RS_DEPTH`` 4 and
``SNAP_INTERVAL`` 2, with a return stack of four entries (``RAS_DEPTH`` 4).
In two-hart mode each hart holds a half of two entries, so lane 1 of a pair
wraps within the half. It also proves the ordering, nothing-lost and progress
properties of the block: the occupancy of each FTQ half, the fate of every
training job and the repair limit. Each proof runs on the smallest part of
the design that holds its property. A wrapper in ``dv/formal`` drives the
unit inputs freely, an environment restricts them to the input rules (Input
rules), and a property module observes the unit ports and the probe registers
that Arkabutla-BPU Microarchitecture lists under Probe points. The expected
values come from shadow models written from that specification: the update
function (Histories, Update function), the correction of entry k and the
repair base (Redirects and repair), the return stack rule (Tables, Return
stack) and the pair rules (Pairs).

The shadow models follow the pair rules. The committed path takes up to two
blocks per cycle, lane 0 first, and a snapshot at lane 1's entry holds the
path after lane 0. The replica takes one retired block or a pair, lane 0
first. The return stack model applies A's P1 operation before B's, and gives
B the checkpoint after A's operation. The training model makes one job per
pair and holds a FIRST retired alone until its SECOND retires or is
discarded.

Yosys reads the sources through read_slang, which takes immediate assertions
and a clocked assertion of one expression, so the proof properties have that
form. Simulation of the properties gives the same properties as concurrent
assertions.

``make -f dv/formal/formal.mk formal`` runs every proof in parallel, ``JOBS``
at a time and the longest first, and prints one line per proof with its
outcome, the depth of a bounded proof, the wall time and the CPU time (user
and system time of the proof and every process it started). It then prints
the CPU time of all proofs and runs the simulation of the properties. It
fails on a failed proof, on an undecided or timed-out proof, on a missing
result and on a failed simulation. A failure of a check listed in Known
issues is reported and does not fail the target.

Proofs
------

The table lists the proofs. Invariant 1 is repair to the committed path,
invariant 2 is train once and in order or discard, and invariant 3 is the
recency stack order. A proof by abc pdr or by induction is unbounded. The
last column gives the outcome and CPU time of the proof in the run of Run
time.

.. list-table::
   :header-rows: 1
   :widths: 18 5 37 16 10 14

   * - Proof
     - Inv.
     - Property
     - Scope
     - Engine
     - Result, CPU time
   * - ``akb_rs.prefix``
     - 3
     - Valid entries of H_spec, H_final and the replica of both harts fill
       the stack from depth 1
     - akb_hist
     - abc pdr
     - Proved, 135 s
   * - ``akb_rs.order_rep``
     - 3
     - Positions of valid replica entries grow with depth and are equal only
       when both saturate at 255, which implies that they never fall
     - akb_hist
     - abc pdr after dc2
     - Proved, 859 s
   * - ``akb_rs.order_final_spec``
     - 3
     - The same order in H_final and H_spec
     - akb_hist
     - abc bmc3
     - Bounded to depth 10, 711 s
   * - ``akb_rs.unique_rep``
     - 3
     - No tag twice among valid replica entries
     - akb_hist
     - abc bmc3
     - Bounded to depth 20, 103 s
   * - ``akb_rs.unique_final``
     - 3
     - No tag twice in H_final
     - akb_hist
     - abc bmc3
     - Bounded to depth 7, 380 s
   * - ``akb_rs.unique_spec``
     - 3
     - No tag twice in H_spec
     - akb_hist
     - abc bmc3
     - Bounded to depth 5, 47 s. Release 1.0 depth 7, lowered because bmc3 took
       9 s for steps 0 to 4 and had not finished step 5 after 15 min
   * - ``akb_rs.update``
     - 3
     - The update function of four slots (A slot 0, A slot 1, B slot 0,
       B slot 1) equals the specification's for any input, and keeps
       prefix, unique tags and order
     - akb_hist_update
     - abc pdr
     - Proved, 142 s
   * - ``akb_repair.hist``
     - 1
     - When a repair ends, H_spec and H_final equal the history of the
       committed path and the count of a watched loop entry (37) equals its
       committed value
     - akb_hist, akb_ras, pipeline and FTQ stand-ins
     - abc bmc3 after dc2
     - Bounded to depth 10, 315 s. Release 1.0 depth 12, lowered because bmc3
       took 42 s for steps 0 to 9 and, in an earlier run, 2,363 s for step 10
       alone
   * - ``akb_repair.ras``
     - 1
     - When a repair ends, the return stack pointer equals the committed
       pointer, and the return stack equals the stack rule of the
       specification
     - as above
     - abc bmc3 after dc2
     - Bounded to depth 12, 537 s
   * - ``akb_repair.replica``
     - 1
     - The replica equals the retired path in every cycle
     - as above
     - abc bmc3 after dc2
     - Bounded to depth 12, 182 s
   * - ``akb_repair.cover``
     - 1
     - A repair of each hart reaches the check, and each hart commits a
       pair of two blocks
     - as above
     - btor btormc
     - Covered to depth 10, 64 s
   * - ``akb_train.retire``
     - 2
     - A retire transfer reaches training once, in the cycle after the port,
       lane 0 at the head of its hart and lane 1 at the entry after it, each
       with the entry's own PC, blank bit and role. The head and tail of each
       hart follow the model, an accepted redirect names a held entry,
       ``ftq_bdisc_rd`` rises exactly when a flush-all discards a SECOND whose
       FIRST has retired, and the occupancy of each hart stays within its
       half (the whole FTQ for hart 0 in one-hart mode, none for hart 1), with
       the free count equal to the half size less the occupancy
     - akb_ftq, akb_train
     - abc pdr
     - Proved, 900 s
   * - ``akb_train.jobs``
     - 2
     - One job per pair. Jobs commit once and in creation order or are
       dropped, and each commit writes the status row of each block of its
       job. A FIRST retired alone is held until its SECOND retires, or forms
       a job alone after its SECOND is discarded, in the first cycle without
       a retire job, hart 0 first. An arriving job is in the buffer in the
       next cycle, and a held part keeps ``trn_empty`` low. The jobs waiting
       in the buffer are exactly those created and neither committed nor
       dropped, so every job leaves by a commit or by a drop, which the
       DROPPED register counts
     - akb_ftq, akb_train
     - abc bmc3 after dc2
     - Bounded to depth 18, 551 s. Release 1.0 depth 20, lowered because bmc3
       took 370 s for steps 0 to 16 and 753 s for step 17 alone, and each step
       took two to three times as long as the one before
   * - ``akb_train.cover``
     - 2
     - A job commits, a pair job commits, a SECOND joins its held FIRST, a
       retire arrives in the cycle after a redirect of its entry, and a
       retire reaches training beside a flush-all of its hart
     - akb_ftq, akb_train
     - btor btormc
     - Covered to depth 14, 232 s
   * - ``akb_progress.one_hart``
     - \-
     - After an accepted redirect the restart block of the hart issues in P0
       alone within 6 cycles of the port, unless a newer redirect of the
       hart is accepted first
     - akb_pipe_select, akb_hist at ``SNAP_INTERVAL`` 8
     - abc pdr
     - Proved, 15 s
   * - ``akb_progress.two_hart``
     - \-
     - The same in two-hart mode, and of two eligible restart blocks the
       one whose redirect was accepted first issues first (the execute one
       when both were accepted in one cycle, else hart 0)
     - as above
     - abc pdr
     - Proved, 16 s

A bounded proof covers every run of the proof size up to its depth, and no
run that is longer. The table gives what each depth holds. Runs that need
more cycles are listed in Limits.

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Proof
     - What the depth holds
   * - ``akb_rs.order_final_spec``, ``akb_rs.unique_final``
     - Reset (3 cycles) and at least four cycles of updates, at up to four
       updates a cycle, which is enough to fill the four-entry stack. No
       cover checks that the stack fills within the depth. The simulation of
       the properties fills it
   * - ``akb_rs.unique_spec``
     - Reset and two cycles of updates, up to eight, which is enough to fill
       the stack. Longer runs are left to the simulation of the properties
   * - ``akb_rs.unique_rep``
     - The replica changes only at retire, at most two blocks a cycle.
       Twenty cycles hold reset and more than twice the stack depth of
       retires
   * - ``akb_repair.hist``, ``akb_repair.ras``, ``akb_repair.replica``
     - ``akb_repair.cover`` reaches a finished repair of each hart in step 4
       and a pair commit of each hart in step 6 (the seventh cycle), so
       depth 12 holds them and five more cycles, and depth 10 three more
   * - ``akb_train.jobs``
     - ``akb_train.cover`` reaches the first job commit and the first pair
       job commit in step 13 (the 14th cycle), so depth 18 holds them and
       four more cycles. The drop of a full buffer needs 16 waiting jobs and
       is not reached
   * - Covers
     - A cover passes at the first depth that reaches every cover statement

The proofs of the restart limit run at the real ``SNAP_INTERVAL`` of 8 and
the real FTQ of 48 entries, because the replay length depends on the
snapshot interval and not on the proof size. Only ``hist_repairing`` of
akb_hist is observed, so the proof keeps its replay control and drops the
history data path, and the history inputs of P1, P3 and the commit bus are
tied off. akb_hist and the P0 select of akb_pipe are real RTL, and every
other input is free within the input rules.

Run time
~~~~~~~~

The times in the table come from one run of ``make formal`` with ``JOBS=6`` on
eight cores that other jobs shared at a load of about 19. That run took 32 min
11 s of wall time, and its proofs took 5,189 s (86 min) of CPU time. The
formal target is given about 12 minutes of wall time on eight cores and about
90 CPU minutes, so that the CI fits its limits on two and on eight cores. The
run here was not on an idle machine, so it does not show whether the wall time
is met. A proof runs on one core, and ``akb_train.retire`` and
``akb_rs.order_rep`` each took about 15 minutes of CPU time in this run, more
than the wall time given to the target. In earlier single runs they took 728 s
and 441 s. The simulation of the properties ran in the same target and passed.

Against the single-block design three scripts changed:

* ``akb_rs.update`` runs abc pdr in place of smtbmc with yices. With four
  slots, yices did not decide the proof within its limit of 900 s.
* ``akb_train.retire`` maps memories, runs opt -full and techmap ahead of
  setundef -zero, as ``akb_train.jobs`` does. The pair model reads its entry
  arrays at an index one past the head, and without the mapping that read
  left x bits that the AIGER step rejected.
* ``akb_rs.unique_spec``, ``akb_repair.hist`` and ``akb_train.jobs`` run to a
  lower depth, for the reasons that Proofs gives. The step times there come
  from single runs on the same shared machine and are wall times.

Other engines and splits were tried on the three and left out. On
``akb_rs.unique_spec`` and ``akb_rs.unique_rep``, abc pdr was still in frame 3
after about 9 minutes, and smtbmc with yices had not finished step 5 of
``akb_rs.unique_spec`` after 7 minutes. For ``akb_repair.hist``, a task with
only the H_spec check and one with only the H_final checks had step 10 still
open after 9 and 5 minutes, and btormc took 3 minutes to reach step 5.

The repair check is split into three tasks by the ``CHECK_MASK`` parameter of
the property module: the histories and the watched loop count (``hist``),
the return stack (``ras``) and the replica (``replica``). ``akb_repair`` and
``akb_train.jobs`` run peepopt after prep, which turns a part select at a
multiple of the entry width into a word select. The covers run on btormc.
``akb_repair.hist``, ``akb_repair.ras``, ``akb_repair.replica``,
``akb_train.jobs`` and ``akb_rs.order_rep`` rewrite the AIG with dc2 of ABC
before bmc3 or pdr. The bit-level models keep memory_map, opt -full, techmap
and opt -fast ahead of setundef -zero, other than ``akb_rs.update`` and the
covers. ``multiclock`` is off, the default, so async2sync turns the
asynchronous resets into synchronous ones.

Input rules
-----------

The environments assume only the rules of the table, each from the named
section of Arkabutla-BPU Microarchitecture or Arkabutla-BPU Interface. The
stand-ins in the repair proof produce the pipeline and FTQ behaviour by
construction and assume the same rules.

.. list-table::
   :header-rows: 1
   :widths: 60 40

   * - Rule
     - Section
   * - The run starts in reset, and a unit in reset drives no transfer
     - Interface, Ready and reset
   * - The hart mode is fixed in a run, because a change waits for both FTQ
       halves to empty
     - Microarchitecture, Modes, drain and sweep
   * - A hart issues blocks only after a redirect has started it
     - Microarchitecture, Hart select and P0
   * - Lane 1 of a stage, of the commit bus and of a retire transfer is
       never valid without lane 0, and both blocks of a pair belong to one
       hart and are both blank or both not blank
     - Microarchitecture, Pairs, Lanes and roles
   * - A block of a hart is in P1 no earlier than one cycle, and is
       committed no earlier than three cycles, after a cycle in which a
       redirect of the hart was accepted or the hart was repairing
     - Microarchitecture, Hart select and P0, Repair
   * - The commit bus writes lane 0 at the tail of a hart and lane 1 at the
       entry after it, within the hart's half, with a free entry for each
       lane, and never in the cycle of an accepted redirect of that hart. A
       pair is committed as FIRST and SECOND, a single block as ALONE
     - Microarchitecture, Commit bus and park register, Discard, Pairs,
       Commit bus
   * - A P3 override kills P1 and P2 of its hart, a redirect kills every
       stage of its hart and empties its park register, and B of a P1
       override at A makes no P1 update and does not go on to P2
     - Microarchitecture, Stage valid and kills, Pairs, P1 checks
   * - A P3 override at A commits A alone, and one at B commits both blocks
     - Microarchitecture, Pairs, P3 checks
   * - A redirect names an entry the hart holds. A non-conditional branch is
       taken, a redirect without a branch is not, and the offset lies inside
       the block as corrected so far
     - Microarchitecture, Intake, Correction of entry k
   * - A retire transfer names the head of a hart that holds entries on
       lane 0, and on lane 1 only the entry after it, when the head is a
       FIRST. A hart has one transfer in flight at a time, and the outcomes
       describe each entry as corrected (UNREACHED when not reached, TAKEN
       when taken, NOT_TAKEN or NOT_BRANCH otherwise)
     - Interface, Retire
   * - A retire is never valid in the same cycle as a decode or execute
       redirect of its hart that names one of its entries, other than a
       flush-all
     - Interface, Retire
   * - Slot 0 holds a conditional branch, slot 1 any type, and valid slots
       lie at or after the block start in offset order
     - Microarchitecture, BTB entry, P1 decision

The repair environment does not model roles, because akb_hist and akb_ras
do not read them, so its lane 1 retire may follow any head. The proofs also
narrow the scope where the table says so.

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Proof
     - Narrowed scope
   * - ``akb_repair``
     - P0 issues with credit for the FTQ entries of its pair, so every
       surviving P3 block commits and the park register path is not taken.
       One loop entry is watched. Return stack entries not written since
       reset are not compared, because reset leaves their value open
   * - ``akb_train``
     - NEURAL or LOOP level, shared mode and no sweep. Slot 0 of every block
       that is not blank is a reached conditional slot with status work
       (UNSEEN, or biased against its predicted outcome), and redirects fall
       behind it, so every lane of a job has status work and writes the
       status row that names it
   * - ``akb_progress``
     - While a hart waits for its restart block, the mode hold of a drain is
       off and the park register of the other hart is not ready to commit.
       Both delay P0 by design (Modes, drain and sweep, and Commit bus and
       park register), and the top-level test measures the limit with them
   * - ``akb_rs``
     - None beyond the input rules. The unit inputs are otherwise free

Readings of the specification
-----------------------------

The shadow models take the readings of the table where the specification
leaves a choice open.

.. list-table::
   :header-rows: 1
   :widths: 45 55

   * - Case
     - Reading
   * - A redirect with a branch at the offset of a slot that an earlier
       redirect removed
     - The slot is reached again with the redirect direction, because the
       entry ends at the redirected instruction
   * - The cycle in which a retire transfer reaches training
     - The cycle after the port. The job enters the update buffer two cycles
       later, for a held FIRST two cycles after the job is created
   * - The checkpoint that B carries
     - The stack after A's P1 operation, taken from A's P1 slots whenever A
       is valid and not blank, also when a kill of the same cycle stops
       that operation
   * - The checkpoint a flush-all restores when the hart holds no entry
       after the retire
     - That of A of the hart's pair in P3, else of its pair in P2, else none
   * - A held FIRST whose SECOND is discarded in a cycle in which a retire
       forms a job
     - Its job waits for the first cycle without a retire job. When parts of
       both harts wait, hart 0's goes first
   * - A redirect (not a flush-all) at a FIRST
     - The entry becomes ALONE at the end of the accepting cycle, so a retire
       transfer from the next cycle on carries it alone
   * - The first cycle in which a job is in the read window
     - The cycle after the one in which it enters the buffer, because the
       window and the full test are taken from the buffer at the start of
       the cycle
   * - The weight read of a P1 block killed in the same cycle
     - The read is made and the P1 port gives no grant, because
       ``pipe_valid_p1`` does not include kills of the current cycle
   * - A job dropped after a grant
     - The grant is spent. The job after it in the window is served from the
       next cycle

Known issues
------------

No proof fails on the design, and every proof reaches its result. Three
proofs are bounded to a lower depth than in release 1.0, as Proofs gives.

The restart limit in two-hart mode holds with no cycle to spare: a copy of
the proof tightened to 5 cycles from the port fails in two-hart mode and
passes in one-hart mode.

At the proof size a replay holds at most two entries, one step, so
``hist_repairing`` never rises there and the cover of a repair with a
multi-step replay cannot be reached. Multi-step replays are checked by the
top-level runs, which compare every repaired history.

Limits
------

The proofs leave these points open:

* Order and unique tags of H_final and H_spec are bounded. An unbounded
  proof needs an invariant on the snapshot store, which is not a probe
  point. The update function of four slots is proved for any input
  (``akb_rs.update``), but that the history copies are loaded only from one
  another and from that function is not proved.
* Invariant 1 and the job properties of invariant 2 are bounded to the
  depths of Proofs. The retire properties of invariant 2 and the FTQ
  occupancy are unbounded.
* The drop rule of a full update buffer is not reached within depth 18. It
  is checked only in the simulation of the properties. The DROPPED register
  itself lies in akb_ctl, outside the proof, which shows only that every job
  that leaves without a commit raises ``trn_drop``.
* The repair proof does not model entry roles, the P1 override at the last
  block (check 2), nor the B that the pipeline forms from A's target. Its
  blocks have free PCs, which the histories and the return stack accept.
* Not covered: the park register, a trap that retires reached slots as
  UNREACHED before its flush-all, keyed mode, the sweep (which clears held
  FIRST parts), BASE level and loop entries other than the watched one.
* The train proof checks only the status rows of a job. Its BTB, indirect,
  2D and 1D writes, their lane order and the skip of a repeated BTB write
  are left to the training unit testbench.
* The restart limit is proved for P0 and the repair control of akb_hist.
  That the FTQ accepts a redirect in the cycle after the port is taken from
  the specification (Redirects and repair, Intake), and the drain hold and
  the other hart's park register are left out as Input rules says. The order
  of two restarts is checked only when both are eligible in the same cycle.
* That every entry is eventually retired or discarded depends on the back
  end and is not proved.
* The train proof drives both read grants as free inputs and gives every
  job status work, so the read window, the commit timing and the level rule
  of ``trn_level_high`` are not proved. The training unit testbench checks
  them in every cycle.

Simulation of the properties
----------------------------

``akb_formal_sva.sv`` holds the same properties as concurrent assertions in
four checkers, bound into akb_hist and into the property modules and the
progress top. ``make -f dv/formal/formal.mk formal-sva`` runs them in the
simulator with a random legal stimulus of its own at the proof size, in
which every input rule is an assertion. Each stand-in runs 4,000 cycles with
a reset halfway: the repair and train stand-ins in one- and two-hart mode,
and the progress top in both modes at the real snapshot interval. The
stimulus issues pairs and single blocks, commits and retires pairs, and
retires FIRST blocks alone. The properties use implication, cycle delays,
delay ranges and consecutive repetition only. Only seed 1 was run on the
pair design.

The table gives what the run of ``make -f dv/formal/formal.mk formal-sva``
with seed 1 reached. Only three held parts formed their job alone, and the
run does not count whether any of them waited behind a retire job.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Stand-in
     - Reached
   * - Repair, one hart
     - 517 repairs checked after 157 partial redirects and 112 flush-alls,
       426 P3 overrides, 271 pair commits, 258 pair retires, 48 NOT_BRANCH
       outcomes, recency stack full in 3,721 cycles
   * - Repair, two harts
     - 1,123 repairs checked after 283 partial redirects and 296
       flush-alls, 406 P3 overrides, 184 pair commits, 195 pair retires, 38
       NOT_BRANCH outcomes, recency stack full in 3,436 cycles
   * - Train, one hart
     - 1,043 retires of which 140 pairs, 105 SECONDs joining a held FIRST,
       1 held part forming its job alone, 649 job commits of which 176 pair
       jobs, 172 drops, 34 retires in the cycle after a redirect of their
       entry, 11 retires beside a flush-all
   * - Train, two harts
     - 1,103 retires of which 128 pairs, 69 SECONDs joining a held FIRST,
       2 held parts forming their job alone, 651 job commits of which 131
       pair jobs, 256 drops, 37 retires in the cycle after a redirect of
       their entry, 6 retires beside a flush-all
   * - Progress, one hart
     - 457 accepted redirects. No restart block issued at the limit of 6
       cycles
   * - Progress, two harts
     - 1,000 accepted redirects, 135 restarts while both harts waited. No
       restart block issued at the limit of 6 cycles, although the proof
       shows that one can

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
evenly into 15 control and 15 data lines. A row that leaves the count is
replaced by ``draw.py --add UNIT:CLASS:COUNT`` with the unit and class of the
row it replaces, so the shares and the split hold.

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
unit testbenches and the make files to ``<build>/mutants/<id>``, checks that
the old text is on its line, writes the new text and runs the unit's own make
target from the copy. A line that has moved is followed only where its text
is unique in the file. ``MUTANT_COMMIT`` takes the copies from a commit
instead of the work tree, and ``MUTANT_UNITS`` limits the run to some units.

``MUTANT_JOBS`` mutants run at once, by default ``JOBS``, and each copy
compiles with one job. The copies are built without coverage, which the
mutant runs do not record. Every compile of a copy goes through ccache with
one cache in ``<build>/mutants/ccache``. Paths under the work tree are hashed
relative to the build folder, so a copy reuses the object of every file that
the mutant leaves unchanged. Verilator is run with ``--output-groups 0`` and
``--output-split 4000``, so that each split file is a compile unit of its own
instead of one concatenated unit per build job. Its DFG optimization is
off (``-fno-dfg``), because it numbers its temporaries across the whole
model, so that one changed line renamed signals in most split files. Without
it, the circular-logic warning that the adder trees of akb_bfn raise is
turned off as in the coverage builds. A mutant then changes only a few of
the generated files, and the rest are cache hits. With DFG, 101 of the 141
C++ files of M18 differed from those of the unmutated build. Without it,
four of the 169 generated files differed. A mutant that removes a signal of the model still
changes the model header, which every split file includes, and so compiles
in full (M21, M22 and M23). The unmutated copy of each test is built first and fills the cache for
the mutants of its testbench. The target still runs when ccache is missing,
and then says so and compiles every copy in full.

A row of a unit without a testbench of its own names one or two top-level
tests in its test column (``top:park_wait.2h.h0@10000``). These rows
copy the RTL with the harness, the reference model and the test runner, build
the simulator with ``make -f dv/dv.mk sim`` in the copy and run each named
test with ``dv/scripts/run_tests.py``. The run is cut to the first
instructions of its program or synthetic trace, as many as the number after
``@`` or 40,000 where the row gives none. The target writes the cut traces to
``<build>/mutants/short/<count>`` from the full traces of ``make -f dv/dv.mk
programs synthetic``. The unmutated copy runs every named test at the length
of each row, so a cut run that fails there cannot count as a kill. The
unmutated copy goes on past a failed run, and a row is judged when every run
that it names passed there. A row with a run that failed unmutated is not
run. Every
model check of the full test applies to the cut run. The first failing test
kills the row. A failure with the reason "wall-clock time-out" is a time-out,
while the testbench's cycle watchdog is a kill. The harness's cycle limit is
not used to cut a run, because reaching it fails the unmutated run as well.

The top-level copies, the harness and the model included, are compiled
without optimization. A cold optimized build of the split files costs
several times the CPU time of all the cut runs it would shorten.

The runner adds up the CPU time (user and system) of the build and of the
run of every copy and writes both to ``<build>/mutants/results.tsv``. Its
last lines give the hit count of the compiler cache and the CPU time of the
whole run.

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
waived                   Survivor accepted with the reason given in the
                         status column, at most two in the table
=======================  ====================================================

The target fails on a survivor that is not waived, on a time-out, and on a
row or catching test that could not run. Its last line reads ``N passed, M
failed``, where N counts killed rows and M counts survivors that are not
waived, time-outs and rows that could not run. The line before it names the
waived survivors.

A row whose status in the table is already gone or no-build has left the
count. The runner lists it and does not run it again, so it neither passes
nor fails the target. Before this rule the gone rows M16 and M24, whose old
text now stands on several lines, were reported as rows that could not run
and failed the target.

The wrapper test runs as two make steps. A failure of the 2-state step with
no binary built counts as no-build. The 4-state step compiles and runs in one
command, so its failure counts as a kill only when the testbench has printed
a result line after the step started, and otherwise as no-build.

The drawn test of each unit is listed below.

=====================  ========================================
Unit                   Drawn test
=====================  ========================================
lib (``rtl/lib``)      ``make test-lib``
akb_bfn                ``make -f dv/tb/bfn/bfn.mk test-bfn``
akb_train              ``make -f dv/tb/train/train.mk test-train``
akb_hist               ``make -f dv/tb/hist/hist.mk test-hist``
akb_ctl                ``make -f dv/tb/ctl/ctl.mk test-ctl``
akb_ftq                ``make -f dv/tb/ftq/ftq.mk test-ftq``
Other units            Top-level tests named in the row, cut short
=====================  ========================================

The other units are akb_pipe, akb_l0, akb_btb, akb_ind, akb_ras and
akb_loop, which have no testbench of their own.

A row's test may be changed only to another test that kills it, and the
table's header gives the reason for each change. A killed unit row runs the
first seed at the smallest size of its testbench, which the make variables
after the target choose (``test-ftq FTQ_DEPTHS=4 FTQ_SEEDS=1``). Every seed
and size of the full target failed for each of these rows, M33 and M34
included, which were run at their full targets and then at the subset they
name. A killed
top-level row names the one test that kills it, cut to the shortest of the
steps 500, 1,000, 2,000, 5,000, 10,000, 20,000, 30,000 and 40,000
instructions that still kills it. A killed run stops at its first failure,
so the cut mainly shortens the unmutated runs. The rows drawn for the pair
conversion (M35 to M46) keep their drawn tests, except M40, whose drawn
one-hart run can't reach its fault and which names two-hart runs. M22 names
``repair_full_twice`` in place of ``park_wait.2h.h0``, which fails unmutated.

Results
-------

The pair conversion rewrote most of the unit RTL. Before the run on the pair
design each row was checked against its line, and rows whose text had moved
were given the line that now holds it. Twelve rows left the count as gone.
The lines of M02, M04, M06, M07, M15, M25, M28, M29 and M34 no longer exist,
M18's line now has other spacing, and the old text of M16 and M24 stands on
several lines, which the runner can't tell apart. The waivers of M07 and M16
went with them. ``draw.py --add`` then drew M35 to M46 for the same units and
classes, and the table was committed before the run.

The table below gives the 30 rows of the count per unit and class and their
status, measured by ``make -f dv/mutants/mutants.mk mutants
BUILD=build-mutants JOBS=4 MUTANT_COMMIT=HEAD`` and, for the top-level rows,
by ``run.py --units btb ind l0 loop pipe ras`` after the runner's unmutated
top-level copy was changed to go on past a failed run. M22, M40 and M41 were
then run on the committed RTL as described below.

=======  =======  ====  ======  ========  =======
Unit     Control  Data  Killed  Survived  Pending
=======  =======  ====  ======  ========  =======
lib      1        0     1       0         0
bfn      1        1     2       0         0
train    3        3     6       0         0
hist     2        2     4       0         0
ctl      1        0     1       0         0
ftq      2        3     5       0         0
pipe     2        2     4       0         0
l0       0        1     1       0         0
btb      1        1     2       0         0
ind      1        0     1       0         0
ras      0        1     1       0         0
loop     1        1     2       0         0
Total    15       15    30      0         0
=======  =======  ====  ======  ========  =======

All 30 rows are killed. No row is waived, no row failed to build and none
timed out. All 19 unit rows are killed by their unit testbenches, and all 11
top-level rows by their cut runs.

The timing changes after that run moved the lines of M03, M19, M36, M37, M40
and M41, and each row was given the line that now holds its text. The old
text of M41 stands on two lines of ``rtl/akb_loop.v``, 507 in the reset
branch and 513 in the sweep branch. The row was drawn on the sweep branch
and keeps it at line 513, so the runner no longer has to place it by text.
M22, M40 and M41 were run with ``run.py --build build-mutants2 --jobs 3 --ids
M22 M40 M41``. The first unmutated copy also ran the cut run
``pair.interp_switch+quicksort``, which fails at 10,000 instructions because
its interrupts are set for later cycles, so M40 was run again with only the
two ``repair_full`` runs. The outcomes are listed below.

=====  ===============================  ======  =================================
Row    Test                             Status  First failure
=====  ===============================  ======  =================================
M22    ``repair_full_twice@10000``      killed  Cycle 3,189, commit target of
                                                hart 0 is 0
M40    ``repair_full.2h.h1@10000``      killed  Cycle 356, P0 valid of hart 0
                                                is 1, not 3
M41    ``quicksort.LOOP``               killed  Assertion after cycle 7
=====  ===============================  ======  =================================

``repair_full.2h.h0`` passed with M22, so the row names only
``repair_full_twice``. Shorter cuts than 10,000 instructions were not tried
for M22 and M40.

The rows drawn before the pair conversion ran only at the subsets that their
test column names, not at their full targets.

Run time
--------

``make -f dv/mutants/mutants.mk mutants BUILD=build-mutants JOBS=4`` took
998 s of wall time and 2,300 s of CPU time with four mutants at once, on
eight cores that other jobs loaded to a load average above 20. ccache was
not installed, so every copy compiled in full. The unit rows took 17 s to
129 s each. The unmutated top-level copy took 510 s, and stopped at its
first failed run. The later top-level run (``run.py --units``) took 1,384 s
of wall time, with 544 s for the unmutated copy and about 300 s per row,
nearly all of it the build of the simulator.

With ccache installed, the run of M22, M40 and M41 took 873 s of wall time.
Its unmutated copy took 519 s, M22 349 s and M41 42 s, most of whose build
came from the cache. The second run of M40, in a scratch build folder with a
cache of its own, took 675 s, of which 275 s for the row.

Survivors and rows out of the count
-----------------------------------

M40 holds ``l0_cmt_hart_q`` at zero, so every L0 commit is taken as one of
hart 0. Its drawn test, the cut ``quicksort.LOOP`` run, has one hart and
passes. The two-hart run ``repair_full.2h.h1`` cut to 10,000 instructions
kills it at cycle 356, so the row names that run.

M22 was drawn with ``park_wait.2h.h0``, which fails on the unmutated pair
design because the park wait that it requires never occurs, even at 40,000
instructions. The failure is open in the harness or model. M22 now names
``repair_full_twice``, which kills it.

The first top-level run of the changed runner took a failed unmutated run
as the outcome of every mutant whose own runs passed. That run reported M40
as killed, and its status was corrected to survived from the row's log,
where ``quicksort.LOOP`` passes. The runner no longer does this.

The rows that left the count since the table was drawn are M02, M04, M06,
M07, M09, M10, M14, M15, M16, M18, M24, M25, M26, M28, M29 and M34. Every
one of them is gone, and none failed to build.

Not run
-------

The gone rows M16 and M24 were not run, because their old text is on more
than one line. The other rows whose lines moved, M03, M19, M36 and M37, were
run again with ``run.py --build build-mutants2 --jobs 2 --ids M03 M19 M36
M37`` and are still killed, M03 and M19 at the same cycles as before. The
remaining rows were not run again on the committed RTL, but each was checked
to hold its old text at its line. No row survives, so no mcy or eqy run was
needed.

The whole target, ``make -f dv/mutants/mutants.mk mutants BUILD=build-mutants2
JOBS=3 MUTANT_JOBS=3``, then ran on the committed RTL with the runner as it
stood before rows out of the count were left out. It killed all 30 rows in
781 s of wall time, and failed only on the gone rows M16 and M24, which could
not run. The target has not been run again since that change. A run of only
the gone rows M02, M16 and M24 with the changed runner passed.

Layout
======

``make pnr`` lays out each of the eleven units under ``akb_top`` on its own
(README, Unit layouts). A unit passes when every net is routed, the router
leaves no design-rule fault, and neither setup nor hold slack is negative at
the WC or the BC corner at 2.604 ns. ``syn/pnr_report.py`` checks this from
the reports of the flow and of the final check step
(``syn/pnr_final_checks.tcl``), which counts the nets that have a driver and
a reader but no wires and takes the worst and total negative slack of each
corner after extraction.

What was run
------------

The figures of each unit in the README (Measured results) come from one
``make -j5 pnr PNR_CORES=1`` on the final tree, in a build folder of its own,
which took 17 minutes while a CI run shared the machine. The layout steps of
akb_hist took most of it (12 minutes on one core and 2.6 GB in an earlier
run of the same netlist). The table also checks that the budgets each layout
was made with match the constraints file for every port of the unit.

After the weights moved to P1, akb_bfn missed setup by 22 ps on the training
1D row (an input from akb_train padded by hold buffers) and then akb_train
by 5 ps on the 2D read data into the 2D write data. Both were closed by
moving the split of those nets (the training rows, the 2D read data and the
2D write data) toward akb_bfn, whose routed layout had 150 ps to 270 ps to
spare on them. No RTL was changed for layout.

Earlier runs of the same flow set the port budgets. The budgets went
through five versions, each laid out on the units whose ports it changed.
After each, the slack at every border was read from the layouts (the worst
slack of the paths from each input and to each output), and the share of
each net was moved so that its driver and its readers kept about the same
slack. Synthesis of a unit meets tighter budgets with faster
logic, so a reader that looked short of time in one round could meet a
tighter budget in the next.

akb_bfn took four layouts. With the stock macro placer, which set the
register files side by side, the router left 1,471 faults at their pins.
With the macros in columns and 7 um channels it left 3, and then 22 once
the hold repair had added its buffers, all spacing faults at the pins of one
column. With 9 um channels and a core utilization of 35% it left none.

What was not run
----------------

- ``akb_top`` was not laid out. Its paths between units are covered only by
  the port budgets of ``syn/akb_unit.sdc``, which split each net between its
  two ends. A layout of the top level with the units as blocks was not run.
- The only design-rule check is the router's own. ASAP7 has no sign-off
  deck in the flow beyond it, and KLayout's DRC and LVS were not run.
- The equivalence check of the routed netlists and the gate-level runs
  are targets of their own (Netlists), not part of ``make pnr``.
- IR drop, crosstalk and antenna figures beyond the flow's own repair were
  not reviewed.

Netlists
========

The netlists are checked with the layout flow and outside ``make ci``. The
equivalence check proves the unit netlists of the layout flow against the
RTL, and two gate-level runs take the netlist of the whole design from
``make synth``, in which the units stay modules. The settings of each run are
given in Design flow tools (Equivalence check, Gate-level runs).

Equivalence check
-----------------

``make eqcheck`` proves every unit netlist equal to the RTL of its unit, with
the macros compared at their pins, and passes only on a proof. No answer
within the wall-clock budget of 1,800 s per unit is a failure. The proof
lets registers be merged or copied and lets the netlist agree with any value
that an unknown of the RTL may hold. In akb_bfn and akb_loop, which also take
the gated table clock, pulses and crossings between the two clocks are not
checked.

The table gives the result and the run time of each unit. The first column
comes from one run of ``make eqcheck`` on the routed netlists of the final
tree, one unit at a time beside a CI run on the 8-core machine. The other
two come from one run of ``make eqcheck EQ_NETLIST=synth`` and one of
``make eqcheck``, each with two units at a time, on the netlists of the
layout before the weights moved to P1. Every unit of every run was proved.
The proof holds for the netlist that was read, so a unit whose layout is run
again needs a new proof.

=========  =============  =============  =============
Unit       Routed, final  Synthesized,   Routed,
                          earlier        earlier
=========  =============  =============  =============
akb_ctl    Proved, 1 s    Proved, 1 s    Proved, 2 s
akb_pipe   Proved, 3 s    Proved, 4 s    Proved, 5 s
akb_l0     Proved, 88 s   Proved, 22 s   Proved, 104 s
akb_btb    Proved, 9 s    Proved, 9 s    Proved, 11 s
akb_bfn    Proved, 6 s    Proved, 6 s    Proved, 8 s
akb_loop   Proved, 16 s   Proved, 10 s   Proved, 14 s
akb_ind    Proved, 3 s    Proved, 1 s    Proved, 2 s
akb_ras    Proved, 17 s   Proved, 16 s   Proved, 16 s
akb_hist   Proved, 145 s  Proved, 128 s  Proved, 160 s
akb_ftq    Proved, 346 s  Proved, 321 s  Proved, 318 s
akb_train  Proved, 170 s  Proved, 102 s  Proved, 111 s
=========  =============  =============  =============

The reference of akb_l0 holds one unknown value, at the variable index of
the pseudo-LRU tree walk, which the reference writer cannot bound. The
netlist was proved to agree with the RTL whatever that value holds.

A copy of the routed akb_ctl netlist in which one NAND2 cell was replaced by
an AND2 cell failed the check (``prdata_o[0]`` differs), as it should. This
planted fault was applied to the copy only.

Top-level test at the ports
---------------------------

``make gate-top`` runs one test of the suite, ``nqueens.LOOP`` with the
suite's seed, on the synthesized netlist with the ASAP7 cell models, and
compares it at the ports (Arkabutla-BPU Top-Level Verification, Port-only
runs). Every fetch request with its slots, directions and next PC, every APB
response and the compared PMU events are checked against the model, and
every input of the netlist run against the RTL run of the same test.

The table gives the runs of ``make gate-top``. The last was made on the
netlist of ``make synth`` after the weights moved to P1, from RTL that differs
from the final tree only in comments. The two earlier runs were made on the
netlist before that change. The run times are wall-clock times on the 8-core
machine under load from other work.

=========================  =====================================================
Run                        Result
=========================  =====================================================
``nqueens.LOOP``, seed     Passed on the final RTL. 305,589 instructions in
9814                       306,905 cycles, the same count as the RTL run, in
                           363 s
``nqueens.LOOP``, seed     Passed before the weights moved to P1. 305,589
9814                       instructions in 308,079 cycles, in 260 s and 288 s
                           in two runs
``syn_status_turn.LOOP``,  Passed before the weights moved to P1. 29,286
seed 26509                 instructions in 36,627 cycles, in 33 s
=========================  =====================================================

The first run of ``nqueens.LOOP`` gave the RTL run random power-up values and
failed at cycle 308,035, three cycles before the end, on ``fetch_next_pc_o``.
The model expected 0x6e16cff4a1e2, a power-up value of a return-stack entry
in the RTL run, and the netlist gave 0. With both runs powered up at zero the
test passed, and ``make gate-top`` now runs it so. The ``syn_status_turn``
run above was made with random power-up values in the RTL run.

Two faults were planted, each in a copy of the netlist, to see that the run
fails. They are deliberate test bugs and were not applied to the design.

=====================================================  ==============================
Fault                                                  Result
=====================================================  ==============================
The two taken bits of ``fetch_slot_taken_o`` crossed   Failed at cycle 359 on
at the akb_ftq instance                                ``fetch_slot_taken_o``
The two lowest bits of the BTB write entry crossed at  Failed at cycle 1,179 on
the akb_btb instance only                              ``pmu_event_o``
=====================================================  ==============================

Reset from unknown state
------------------------

``make gate-reset`` runs the reset testbench (Reset testbench) on the
synthesized netlist with the cell models, in the four-state simulator without
timing, so that every register starts unknown. The netlist keeps no name for
the intake register ``u_ftq.u_retire.ftq_in_valid_q``, so that one check is
left out. Every other check of the testbench runs, among them the known
control outputs, the low ``ready_o`` through reset and synchronizer, the
ignored transfers before ``ready_o`` and the first fetch request at the
target of the flush-all of the first ready cycle, followed by 700 cycles of
fetch and retire through the sweep.

The run passed: 720 cycles after reset, 7,196 samples, 563 fetch requests
and as many retires, with no unknown control output, in 8 s of wall-clock
time. An unreset return-stack register of the netlist was read once in a
separate run of the same testbench. It held an unknown value at the first
sample and still did 700 cycles after reset, as it should in a four-state
run.

Not run
-------

* No gate-level run takes a routed netlist or timing. The gate-level runs
  use the synthesized netlist of the whole design with ``-nospecify`` or
  with the two-state build, and no SDF file.
* The netlist of the whole design from ``make synth`` is not proved against
  the RTL as a whole. The equivalence check covers the unit netlists of the
  layout flow, and the glue of ``akb_top`` (reset synchronizer, clock gates
  and the wiring between the units) is checked by the gate-level runs alone.
* The port-only run checks no internal state of the netlist, and it runs one
  test with one seed.

Checks not run
==============

The list gathers the checks that were not run or that leave a point open,
each with the section that gives its reason.

* Proofs beyond their bounds and the points that no proof covers (Formal
  proofs, Limits).
* The PMU events that the reference model counts but does not compare cycle
  by cycle, the repair latency of a redirect accepted while a hart-mode
  change is pending and the cycle in which such a change applies
  (Arkabutla-BPU Top-Level Verification, What is not checked).
* No mcy run (Mutants, Not run).
* No layout of ``akb_top``, no sign-off design-rule check or LVS, and no
  IR drop, crosstalk or antenna review (Layout, What was not run).
* No gate-level run of a routed netlist or with timing, no equivalence proof
  of the whole synthesized netlist against the RTL, and one seed of one test
  in the port-only run (Netlists, Not run).
