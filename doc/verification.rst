=====================================
Arkabutla-BPU Verification
=====================================

.. sectnum::

Testbench and model
===================

Arkabutla-BPU predicts a pair of fetch blocks per cycle, A on lane 0 and B on
lane 1, for one or two harts. Its behaviour is checked at the top level
against a reference model that runs in lockstep, and the units with the most
rules of their own also have unit testbenches.

Top-level testbench
-------------------

The top-level testbench is a C++ harness around the simulated ``akb_top``
with the bound checkers of ``rtl/chk`` and assertions on. It drives the ports
from an I-cache, decode and back-end model that follows one committed path
per hart, fetches on both lanes and keeps fetching the wrong path until each
redirect is taken. A fetch-block reference model, written from the
microarchitecture and interface specifications alone, runs in lockstep and
predicts every P0 issue, override, commit entry, fetch request, repair,
weight read, training read grant, job commit and PMU event. The run stops at
the first difference.

The harness, its stimulus and its two-hart and pair runs are described in
Arkabutla-BPU Top-Level Verification (Structure, Stimulus, Two harts, Pairs),
and the model's readings of open points and the outputs that it does not
compare in the same document (Model conventions, What is not checked).
``make -f dv/dv.mk model-tests`` runs the unit tests of the model (hashes,
update function, training rules, LFSR and pseudo-LRU), and ``make test``
runs them before the suite.

The assertions and cover properties of ``rtl/chk`` are bound into every RTL
simulation except that of the reset testbench.

Unit testbenches
----------------

Every unit testbench is self-checking, runs with the bound checkers and ends
with a line ``NAME: N passed, M failed``. The table gives what each target
checks.

================  ==============================================================
Target            Checks
================  ==============================================================
``test-lib``      RAM, clock-gate and reset wrappers against a reference, in the
                  two-state and the four-state simulator
``test-bfn``      Neural sum, direction with the SC row and the low-confidence
                  test, recorded SC bits, weight reads and read grants of akb_bfn
``test-sc``       SC sign and confidence bits, prediction and training reads
                  beside same-row writes, sweep and SC threshold of akb_sc
``test-train``    Job creation, read window, commits and writes of akb_train, at
                  the full sizes and at the proof build's stack and FTQ depth of
                  4, with retires across the end of the FTQ in both hart modes
``test-hist``     Histories, snapshots, replica and repair of akb_hist
``test-ftq``      Queue, redirects, retire and fetch requests of akb_ftq
``test-ctl``      APB registers, drain, sweep and modes of akb_ctl
``test-regs``     The register header and the Verilog include against
                  Arkabutla-BPU Interface (Registers)
================  ==============================================================

The models of akb_bfn and akb_train and their readings of the specification
are described in Arkabutla-BPU Top-Level Verification (Neural predictor and
training testbenches). akb_pipe, akb_l0, akb_btb, akb_ind, akb_ras and
akb_loop have no testbench of their own and are checked at the top level.

Reset testbench
---------------

The design has no reset vector. After ``ready_o`` rises the core starts a
hart with a flush-all, and the first fetch request of the hart is at the
flush-all's target. ``make test-reset`` runs ``akb_top`` with the macro
models in the four-state simulator from an unknown state, with one seed. The
reset falls at time zero after every process has reached its first event
control, so every asynchronous reset sees a falling edge, and the clock runs
from the start. The outputs are sampled ten times a cycle between clock
edges, and no bound checker is read. The testbench checks the following.

* ``ready_o``, both fetch valids and slot valids, ``pready_o``,
  ``pslverr_o`` and ``pmu_event_o`` are known from the assertion of reset
  on, and the fields of a valid fetch lane and ``prdata_o`` of a completed
  read are known. Lane 1 is never valid without lane 0.
* ``ready_o`` is low during reset and at the first two rising edges after
  ``rst_n`` rises, and high from the third on. While it is low, no fetch
  valid, ``pready_o``, ``pslverr_o`` or PMU event is high, and an APB read
  held across the reset waits.
* A flush-all, a decode redirect and a retire driven in the two cycles before
  ``ready_o`` rises are ignored.
* In the first ready cycle an APB read of ID completes, no fetch request is
  offered, a flush-all is taken and a retire is accepted at the intake
  register ``u_ftq.u_retire.ftq_in_valid_q``, read by hierarchical name. The
  FTQ is empty then, so the retire is ignored by rule.
* The first fetch request is of hart 0, with lane 0 at the flush-all target
  and the next PC of a blank block, and lane 1, when valid, at that next PC.
* For 700 cycles after that, through the 256-cycle sweep, fetch requests are
  accepted with a random stall on each lane and retired in order. Every
  block taken, on either lane, is at the next PC of the block taken before
  it, at least one block is taken on lane 1, and every fetched block
  retires.

A copy of akb_ctl whose PMU event register has no reset, planted as a
deliberate test bug, fails the testbench from the first sample.

Test list
=========

``make test`` runs the wrapper and unit testbenches, the register check and
the reset testbench in parallel, then the 228 runs of the top-level suite.
Each top-level run has a wall-clock limit of 900 s and a cycle watchdog that
fails the run when no block retires for 10,000 cycles. Each entry of
``dv/tests/known_issues.txt`` gives a run, text that its failure detail must
contain and the reason. A failure of that run whose detail contains the text
is shown as failed-known and does not fail the target. Any other failure of
the run fails the target, and a pass of it is reported as a pass. The results of the release are given in the README
(Measured results), and the runs that fail are listed in Checks not run.

Targets
-------

``make -f dv/dv.mk test`` measures the targets of the requirements and
reports each as a result of its own. The table lists them.

========================  =============================================  ============
Result                    Figure                                         Target
========================  =============================================  ============
``target_accuracy``       Reduction of the suite MPKI from level BASE    At least 20%
                          to level LOOP
``target_train_slots``    Port conflicts (lost block slots plus dropped  At most 3%
                          jobs) over the LOOP-level suite cycles
``target_repair``         Worst repair latency over the suite runs       At most 6
                                                                         cycles
``target_repair_modes``   Worst repair latency in each hart mode over    At most 6
                          every run, with a two-hart repair at a full    cycles
                          FTQ half of 24 entries
``pair_rate.*``           Blocks per prediction cycle on straight-line   At least 1.9
                          code, on a two-block loop in two halves and
                          on a two-block loop whose first block falls
                          through, at each level
``sc_xor.older.NEURAL``,  Mispredictions of a branch taken on the        At most 0.5
``sc_xor.pair.NEURAL``,   exclusive OR of two random branches, with the
``sc_xor.flat.NEURAL``    SC enabled over the same run with the SC
                          disabled
``sc_noise.NEURAL``       The same for a branch taken with probability   At most 1.05
                          205/256 whatever the history
========================  =============================================  ============

Repair latency runs from an execute redirect valid at the port to the first
P0 issue of its hart. A redirect accepted while a hart-mode change is pending
is not timed, because its hart issues nothing until the change applies.

Top-level runs
--------------

The suite runs every program of the project and every synthetic program at
levels BASE and LOOP in one-hart mode, and adds directed runs. The runs are
described in these places.

* Arkabutla-BPU Top-Level Verification (Running) lists the suite runs
  ``NAME.BASE`` and ``NAME.LOOP``, the directed runs
  ``interp_switch.reset_mid``, ``quicksort.level_change``,
  ``hash_open.keyed``, ``heapsort.reinit``, ``bst.NEURAL`` and
  ``trie.NEURAL``, and the design-review runs ``cross_branch``,
  ``repair_full``, ``repair_full_twice``, ``late_redirect``, ``drain_cross``
  and ``reset_first_cycle``.
* Arkabutla-BPU Top-Level Verification (Two harts) lists ``pair.A+B``,
  ``same_address.2h``, ``mode.*``, ``mode_reinit.2to1to2``, ``keyed.*``,
  ``drain_edge.2h``, ``drain_full.*``, ``repair_full.2h.h*``,
  ``park_wait.2h.h*`` and ``park_wait.2h.h0.at6000``.
* Arkabutla-BPU Top-Level Verification (Pair runs) lists ``pair_rate.*``,
  ``pair_half``, ``pair_redirect_ab``, ``pair_call_return``,
  ``pair_split_flush``, ``pair_split_flush.2h``, ``pair_same_target.*``,
  ``pair_correlated.*``, ``pair_indirect.*`` and ``pair_deep_repair.*``.
* Arkabutla-BPU Top-Level Verification (Meeting requests) lists the
  ``pair_meet.*`` runs and the meetings of the interface that each reaches.
* Arkabutla-BPU Top-Level Verification (Meeting requests) also lists the
  directed meeting runs ``pair_meet.fetch_lane1``, ``pair_meet.tie``,
  ``reinit_busy``, ``apb_counts``, ``flushall_held_first.*``,
  ``held_part_busy_retire.2h`` and ``dr18_*_at_first``.
* Arkabutla-BPU Top-Level Verification (Statistical corrector) lists the
  SC runs ``sc_xor.*``, ``sc_noise.*``, ``sc_row_meet``, ``sc_drain_full.*``,
  ``sc_key_change``, ``sc_mode_change``, ``sc_reinit`` and ``sc_reset``, and
  the runs ``NAME.NEURAL.first30k``, ``NAME.NEURAL.first30k.sc_off`` and
  ``NAME.LOOP.first30k.sc_off`` of every program, which give the suite
  figures of the SC settings over the first 30,000 instructions.
* Directed runs, below, lists the corner-case, checker-cover and reset runs.
* Rule runs, below, lists the runs of discovered branches found not taken,
  of loops that fall through into their closing jump, of the delayed
  flush-all after a hart-mode change and of a restart block parked under a
  P3 override.

The runs of the next table reached their corner case only by timing, which
changed when P0 began to take A's L0 pair for a B off A's L0 path. Their
stimulus now aims at the case, and each keeps its name, level, seed and
other required counts.

=================================  ==============================================
Run                                Stimulus
=================================  ==============================================
``pair_indirect.LOOP``,            ``dir_ind_thread`` in place of
``pair_indirect.BASE.seed54518``   ``interp_goto``. It is a threaded interpreter
                                   of eight handlers, each within one region and
                                   ending in a ``jalr`` through a dispatch table.
                                   The 14 bytecodes of a turn alternate between
                                   handlers in the lower and upper halves of a
                                   line, 2,000 turns and 177,009 instructions
``pair_meet.flush.2h``             In two-hart mode, the directed flush-all with
                                   the SECOND held waits up to 200 cycles for a
                                   retire of the other hart that creates a job
``drain_full.*.key``               When the search for a youngest block that
                                   ends in a crossing instruction has retired
                                   every held pair, the hold lets half as many
                                   blocks retire as the half holds, so that pairs
                                   are issued again, and then resumes
``park_wait.2h.h*``,               The hold lasts until the timed retire of the
``park_wait.2h.h0.at6000``         parked restart block has gone out, and not
                                   only to 40 cycles after the last forced
                                   redirect
=================================  ==============================================

Directed runs
-------------

Some cases of the requirements are reached by the suite only by chance. The
model counts them in every run, and ``make -f dv/dv.mk test`` prints the
counts after the run table. A run with a required count fails when that
count stays zero, or below the number that the run names
(``--require COUNTER:N``). The table lists the directed runs that
Arkabutla-BPU Top-Level Verification does not, all at level LOOP in one-hart
mode.

============================  ================================================
Run                           Program, stimulus and condition
============================  ================================================
``status_turn_inflight``      ``syn_status_turn``, 96 loops of 100 trips, each
                              with an inner branch taken in every trip but the
                              50th and entered at its fall-through. Requires
                              ``nb_turn_inflight``, a status write that turns
                              an offset NON_BIASED while two or more held FTQ
                              entries have a conditional slot there with the
                              old recorded status
``wrong_path_nonbiased``      ``syn_wrong_path``, two branches on random bits
                              in one region, the first jumping to another
                              region, 3,000 iterations. Requires
                              ``nb_wrong_path``, a redirect at slot 0 that
                              removes a reached slot 1, both conditional and
                              recorded NON_BIASED
``swept_indirect``            ``syn_swept_ind``, an indirect jump over four
                              targets in the 1 KiB at 1 MiB above the program
                              base, where every block PC has an indirect tag
                              hash of zero in shared mode. Requires
                              ``ind_swept_zero``, a read of an indirect entry
                              with a zero tag by a block whose hash is zero
                              before its replacement by one
``swept_indirect_reset``      As ``swept_indirect`` with a reset at cycle
                              20,000. Requires ``ind_swept_zero_each``, so the
                              case follows each of two sweeps
``btb_set_full``              ``syn_btb_ways``, five blocks in one BTB set, so
                              allocations take the LFSR way and way 3 hits,
                              each iteration leaving through an indirect jump
                              in slot 1 to a block 1.5 MiB away
``btb_set_full.keyed``        As ``btb_set_full`` in keyed mode, where the key
                              moves the shared set
``ras_wrap``                  ``syn_deep_call``, a recursion 40 calls deep, so
                              the return stack pointer wraps
``reset_power_up``            ``syn_cross``, the standard start with another
                              simulator seed for the checks from time zero
``reset_idle``                ``syn_cross``, no APB access and no hart start
                              before cycle 700, and a second reset at cycle
                              150, during the sweep
``reset_first_apb``           ``syn_cross``, the access that waits through the
                              reset is a CTRL write of level NEURAL with the
                              SC enabled
``interp_switch.LOOP.seed2``  ``interp_switch`` with seed 2 for the harness
                              and the simulator, in which a discovered branch
                              moves a conditional slot 0 into slot 1 and later
                              jobs repeat the write, so the model and the
                              design must agree on ``trn_btb_s1_new`` and on
                              the skipped repeat writes
============================  ================================================

The cases are checked by the usual compares. Held instances keep their
recorded status, a wrong-path slot 1 must leave the recency stack at the
repair, and a hit on a swept entry would change the commit entry. The
harness checks the outputs from every assertion of ``rst_n`` until
``ready_o`` rises. It drives no retire in the first ready cycle, because the
FTQ is empty then (Arkabutla-BPU Interface, Reset), and the reset testbench
drives one.

Rule runs
---------

These runs take the directed programs of ``dv/tests/cases/directed``, most
of them placed at ``0x40001000``. Each checks a figure at the ports or a
required corner case besides the compare with the model, so that a fault
of the design that the model repeated would still fail the run. The table
lists them. L stands for each of BASE, NEURAL and LOOP.

==============================  ==============================================
Run                             Program, stimulus and condition
==============================  ==============================================
``disc_first_nt.L``             ``dir_disc_nt``, a 4-byte instruction at X, a
                                conditional branch at X+4 to X+0x20, six
                                instructions, ten at the target and a jump
                                back to X, 640 passes after a loop that
                                outlasts the initialization sweep. The branch
                                is not taken in the first pass and taken
                                after. The back end redirects at its first
                                execution, so it is discovered not taken. The
                                sixth instruction jumps to a delay loop of 200
                                turns in the first pass, so that the BTB write
                                of that discovery lands before the second
                                pass is predicted. No misprediction of the
                                branch is allowed after the first 2,000
                                instructions
``disc_never_taken.L``          ``dir_disc_never``, the same loop with the
                                branch never taken and no delay loop. No
                                fetched block on the committed path may
                                predict it taken
``pair_rate.fall.L``            ``dir_fall_loop2``, region A at ``0x40001000``
                                with no branch and region B at
                                ``0x40001020`` ending in a jump back to A,
                                2,500 passes, under the conditions of the
                                other pair-rate runs (no fetch stall, pairs
                                retired whole). At least 1.9 blocks per
                                prediction cycle over the run and no
                                P1_OVERRIDE at the port after the first 2,000
                                instructions
``pair_fall3.L`` to             ``dir_fall_loop3`` to ``dir_fall_loop5``,
``pair_fall5.L``                loops of three to five regions in which every
                                region but the last falls through. No
                                P1_OVERRIDE after the first 2,000
                                instructions
``mode_wait.2to1to2``           ``syn_region`` and ``syn_correlated`` in two
                                harts, cut at 20,000 instructions. CTRL
                                changes the hart mode at cycles 5,000 and
                                12,000, the back end retires every held block
                                instead of flushing it, and software sends
                                each flush-all 40 cycles after STATUS shows
                                the new mode. It is checked by the request
                                rule below
``park_p3.1h``,                 ``dir_p3_alt``, four regions with a branch
``park_p3.2h.h0``,              taken in every other pass, cut at 30,000
``park_p3.2h.h1``               instructions, LOOP level. Retires of the
                                hart are held from cycle 3,000 and 12
                                execute redirects go to the youngest entry of
                                its full half. Requires ``park_p3``, a restart
                                block that moves to the park register in the
                                cycle in which P3 overrides it
==============================  ==============================================

In every run with a hart-mode change the harness fails a fetch request of
a hart from the STATUS read that first shows the new mode until 6 cycles
after the flush-all that restarts the hart (Arkabutla-BPU Interface,
Hart-mode change). The mode applies before that read, so requests between
the change and the read are compared with the model only.


Coverage
========

Line and branch coverage is measured on the shipped RTL, ``rtl/*.v`` and
``rtl/lib/*.v``. Checkers, macro models and testbench code are left out.
Every simulator of ``make test`` is built with line and user coverage and
writes one data file per run. ``make coverage`` merges the data of the last
finished ``make test``, or runs it first when the data is missing or older
than a source, and writes and prints ``build/coverage/report.txt``.

A line is covered when a block that holds it ran. A branch is one arm of an
``if``, a ``case`` or a conditional operator, and is covered when the arm
ran. Counts of the instances of a module are summed. The target fails below
90% of lines or 90% of branches, when a cover property of the checkers was
never hit, when a cover point of Cover points is missing from the data, when
the data of a test target is missing, and on any unparsed data line.

Each exclusion is a line of ``dv/coverage/exclusions.txt`` with its source
range, the text its first line must still hold and its reason. An exclusion
whose text no longer matches, or that matches no point, fails the target.
One exclusion applies, to the sizing functions of akb_bfn_csa, which are
evaluated only at elaboration. akb_hist_entry, akb_hist_hash and akb_top hold
no procedural code and have no line or branch points.

Results
-------

The table gives the figures of ``make coverage`` on the data of the
``make test`` of one ``.ci/run`` on a clean clone of b5fc3cc, with 172 data
files from the wrapper testbench, the unit testbenches and the 143 top-level
runs, none of which failed.

=========================  ========================  ========
Figure                     Measured                  Target
=========================  ========================  ========
Lines                      2,630 of 2,630            90%
Branches                   1,046 of 1,046            90%
Cover properties hit       171 of 171                all
=========================  ========================  ========

Cover points
------------

The test plan asks for the cover properties of the table, which lie in the
bound checkers. ``make coverage`` reads their names from this section, and
the report gives the hits of each, summed over instances and harts.

.. list-table::
   :header-rows: 1
   :widths: 45 55

   * - Cover properties
     - Event
   * - ``cp_level_change``, ``cp_hart_change``
     - Applied level change, applied hart-mode change
   * - ``cp_key_change``, ``cp_reinit_sweep``
     - An effective key changes in keyed mode, a re-initialize starts the
       sweep
   * - ``cp_repair_empty``, ``cp_repair_half``, ``cp_repair_full``
     - Repair with only the named entry held, with at least half of the
       hart's entries held and one free, with every entry held
   * - ``cp_repair_snapshot``, ``cp_repair_replica``
     - Replay from a snapshot, replay from the replica
   * - ``cp_rs_evict``, ``cp_rs_return``
     - A P1 update pushes the deepest valid entry out of H_spec, a repair
       load brings the last evicted tag back
   * - ``cp_both_non_biased``
     - A P1 block that uses its weights with both slots NON_BIASED
   * - ``cp_train_row_conflict``
     - A training write and a prediction read of one row of a weight or
       status bank in one cycle
   * - ``cp_drop``
     - A job is dropped from the update buffer
   * - ``cp_event_p1_override``, ``cp_event_p3_override``,
       ``cp_event_dec_redirect``, ``cp_event_exe_redirect``,
       ``cp_event_flush``, ``cp_event_repair_cycle``, ``cp_event_ftq_full``,
       ``cp_event_job_created``, ``cp_event_job_dropped``,
       ``cp_event_train_slot``, ``cp_event_loop_override``,
       ``cp_event_ind_hit``, ``cp_event_fetch``, ``cp_event_retire``,
       ``cp_event_blank``, ``cp_event_l0_hit``, ``cp_event_pair``,
       ``cp_event_b_out_half``, ``cp_event_b_out_l0``,
       ``cp_event_b_out_credit``, ``cp_event_b_out_restart``,
       ``cp_event_b_disc_p1``, ``cp_event_b_disc_p3``,
       ``cp_event_sc_change``, ``cp_event_sc_right``, ``cp_event_sc_wrong``
     - Each PMU event of Arkabutla-BPU Interface (PMU events)
   * - ``cp_sc_en_change``
     - Applied change of the SC enable
   * - ``cp_sc_row_conflict``
     - A training write and a P1 prediction read of one SC row in one cycle
   * - ``cp_sc_theta_up``, ``cp_sc_theta_down``
     - A training write that raises or lowers the SC threshold
   * - ``cp_sc_only_job``
     - A committed job with SC work and no status, weight or loop work
   * - ``cp_sc_ctr_saturate``
     - An SC counter at +31 trained taken or at -32 trained not taken
   * - ``cp_error_unmapped``, ``cp_error_reserved``, ``cp_error_read_only``,
       ``cp_error_unprivileged``
     - Error response to an unmapped address, to the reserved level in CTRL,
       to a privileged write of a read-only register and to an
       unprivileged write of a writable register

The repair classes count the entries that the hart holds in the cycle of
acceptance against its half (48 in one-hart mode, 24 in two-hart mode). A
flush-all is no repair in these classes. The other cover properties of the
checkers are reported too and must be hit as well.

Checker covers
--------------

Some checker covers outside the plan are hit only by directed runs. On the
single-block design of release 1.0, ``cp_hit_way3``, ``cp_alloc_lfsr`` and
``cp_s1_far`` were hit only by ``btb_set_full``, ``cp_wrap`` only by
``ras_wrap``, and ``cp_both_eligible`` and ``cp_redirect_both`` by the
two-hart runs. On the pair design the park wait of ``cp_park_wait`` is
reached by ``park_wait.2h.h0``, ``park_wait.2h.h1`` and
``park_wait.2h.h0.at6000``, which require its count. Every cover property
must be hit for ``make coverage`` to pass.

Formal proofs
=============

The proofs run on the pair ports of the units at the proof size
(``FTQ_DEPTH`` 4, ``RS_DEPTH`` 4, ``SNAP_INTERVAL`` 2, ``RAS_DEPTH`` 4), in
which each hart of two-hart mode holds a half of two entries. Each proof
takes the smallest part of the design that holds its property. An
environment restricts the unit inputs to the transfer rules of Arkabutla-BPU
Interface (Reset, Retire) and to the pipeline, commit and pair rules of
Arkabutla-BPU Microarchitecture (Prediction pipeline, Fetch target queue),
and assumes nothing else. A property module reads the unit ports and the
probe registers (Arkabutla-BPU Microarchitecture, Probe points) and compares
them with shadow models written from the same document: the update function
(Histories), the correction of entry k and the repair base (Redirects and
repair), the return stack rule (Tables, Return stack) and the pair rules (P1
checks, P3 checks, Commit bus and park register, Held parts).

``make formal`` runs every proof, the longest first, prints the outcome, the
depth of a bounded proof, the wall time and the CPU time of each, and then
runs the simulation of the properties. It fails on a failed, undecided or
timed-out proof, on a missing result and on a failed simulation. No proof is
listed as a known failure. A port connection that truncates or widens its
signal is an elaboration error in every proof, so that a port left at an old
entry width cannot drop fields unseen.

Proofs
------

The table lists the proofs. The ``akb_rs`` proofs hold invariant 3 (recency
stack order) on akb_hist, and ``akb_rs.update`` on the update function alone.
The ``akb_repair`` proofs hold invariant 1 (repair to the committed path) on
akb_hist and akb_ras with pipeline and FTQ stand-ins. The ``akb_train``
proofs hold invariant 2 (train once and in order, or discard) on akb_ftq and
akb_train, and the ``akb_progress`` proofs the repair limit on the P0 select
and akb_hist. The results and CPU times come from one ``make formal JOBS=3``
on b9aacad.

============================  ============================================  ==========
Proof                         States                                        Result,
                                                                            CPU time
============================  ============================================  ==========
``akb_rs.prefix``             Valid entries of H_spec, H_final and the      Unbounded,
                              replica fill the stack from depth 1           54 s
``akb_rs.order_rep``          Positions of valid replica entries grow with  Unbounded,
                              depth, equal only when both saturate at 255   172 s
``akb_rs.order_final_spec``   The same order in H_final and H_spec          Depth 10,
                                                                            350 s
``akb_rs.unique_rep``         No tag twice among valid replica entries      Depth 20,
                                                                            31 s
``akb_rs.unique_final``       No tag twice in H_final                       Depth 7,
                                                                            100 s
``akb_rs.unique_spec``        No tag twice in H_spec                        Depth 5,
                                                                            25 s
``akb_rs.update``             The four-slot update function (A0, A1, B0,    Unbounded,
                              B1) equals the specification's for any input  71 s
                              and keeps prefix, unique tags and order
``akb_repair.hist``           When a repair ends, H_spec and H_final equal  Depth 10,
                              the history of the committed path             72 s
``akb_repair.hist_count``     When a repair ends, the count of watched      Depth 14,
                              loop entry 37 in H_final equals its           192 s
                              committed value
``akb_repair.ras``            When a repair ends, the return stack and its  Depth 12,
                              pointer equal the committed ones              245 s
``akb_repair.replica``        The replica equals the retired path in every  Depth 12,
                              cycle                                         107 s
``akb_repair.cover``          A repair of each hart reaches the check, and  Covered at
                              each hart commits a pair                      depth 10,
                                                                            27 s
``akb_train.retire``          A retire reaches training once, in the cycle  Unbounded,
                              after the port, lane 0 at the head and lane   613 s
                              1 at the next entry, with the entry's own
                              PC, blank bit and role. Head, tail,
                              occupancy and free count of each hart follow
                              the model within its half, a redirect names
                              a held entry, and ``ftq_bdisc_rd`` rises
                              exactly when a flush-all discards a SECOND
                              whose FIRST has retired
``akb_train.jobs``            One job per pair, committed once and in       Depth 18,
                              creation order or dropped, writing the        452 s
                              status row of each block. A FIRST retired
                              alone waits for its SECOND, or forms a job
                              alone once its SECOND is discarded, and a
                              retire job that finds the cycle taken waits
                              one cycle in the skid register. The waiting
                              jobs are exactly those created and neither
                              committed nor dropped
``akb_train.cover``           A job and a pair job commit, a SECOND joins   Covered at
                              its held FIRST, a retire follows a redirect   depth 14,
                              of its entry and meets a flush-all of its     159 s
                              hart
``akb_progress.one_hart``     After an accepted redirect the restart block  Unbounded,
                              issues in P0 within 6 cycles of the port,     12 s
                              unless a newer redirect of the hart is
                              accepted
``akb_progress.two_hart``     The same in two-hart mode, and of two         Unbounded,
                              eligible restart blocks the older redirect    10 s
                              issues first (the execute one in a tie, else
                              hart 0)
============================  ============================================  ==========

A bounded proof covers every run of the proof size up to its depth. The
H_final and H_spec depths hold reset (3 cycles) and enough updates to fill
the four-entry stack, but no cover checks that it fills. The replica depth
holds more than twice the stack depth of retires. ``akb_repair.cover``
reaches a finished repair of each hart in step 4 and a pair commit in step
6, and ``akb_train.cover`` the first pair job commit in step 13, so the
bounded proofs hold at least three and four cycles beyond them. The drop of
a full update buffer needs 16 waiting jobs and is not reached.

Four depths are set by the run time of the target. In single runs of the
same proofs at a greater depth, bmc3 took 9 s for steps 0 to 4 of
``akb_rs.unique_spec`` and had not finished step 5 after 15 minutes, 42 s
for steps 0 to 9 of ``akb_repair.hist`` and 2,363 s for step 10 alone (with
the loop count check still in that task), 32 s for steps 0 to 12 of
``akb_repair.hist_count`` and 112 s for step 13 alone, and 370 s for steps
0 to 16 of ``akb_train.jobs`` and 753 s for step 17 alone.

The restart-limit proofs run at the real ``SNAP_INTERVAL`` of 8 and FTQ of 48
entries, because the replay length depends on the snapshot interval. They
read only ``hist_repairing``, so the history data path drops out. akb_hist
and the P0 select of akb_pipe are RTL, and every other input is free within
the input rules.

Readings of the specification
-----------------------------

The shadow models take the readings of the table where the specification
leaves a choice open. The reference model takes the same readings of the
read window and the commit timing (Arkabutla-BPU Top-Level Verification,
Model conventions).

.. list-table::
   :header-rows: 1
   :widths: 42 58

   * - Case
     - Reading
   * - A redirect with a branch at the offset of a slot that an earlier
       redirect removed
     - The slot is reached again with the redirect direction
   * - The cycle in which a retire reaches training
     - The cycle after the port. The job enters the update buffer two cycles
       later, for a held FIRST two cycles after the job is created
   * - The checkpoint that B carries
     - The stack after A's P1 operation, taken whenever A is valid and not
       blank, also when a kill of the same cycle stops that operation
   * - The checkpoint a flush-all restores when the hart holds no entry after
       the retire
     - That of A of the hart's pair in P3, else in P2, else none
   * - A held FIRST whose SECOND is discarded in a cycle in which a retire
       forms a job
     - Its job waits for the first cycle without a retire job, hart 0 first
   * - A redirect (not a flush-all) at a FIRST
     - The entry becomes ALONE at the end of the accepting cycle
   * - The first cycle in which a job is in the read window
     - The cycle after it enters the buffer, because the window and the full
       test are taken at the start of the cycle
   * - The weight read of a P1 block killed in the same cycle
     - The read is made and the P1 port gives no grant, because
       ``pipe_valid_p1`` does not include kills of the current cycle
   * - A job dropped after a grant
     - The grant is spent, and the next job is served from the next cycle
   * - SC_CHANGE for a slot that is not reached, behind a taken slot 0
     - Counted, as the event names a valid conditional slot with its SC bit
       set and the bit is recorded for unreached slots too. LOOP_OVERRIDE,
       worded alike, has always been counted for reached slots only
   * - The final direction that SC_RIGHT and SC_WRONG compare with the
       outcome
     - The direction that P3 gave, the SC sign bit, which is the opposite of
       the recorded neural direction. A redirect that rewrites the slot's
       taken bit in the FTQ does not change it. Outcomes other than TAKEN and
       NOT_TAKEN count for neither event

Simulation of the properties
----------------------------

``make -f dv/formal/formal.mk formal-sva``, which ``make formal`` also runs,
checks the same properties as concurrent assertions in the four-state
simulator, with every input rule as an assertion. A random legal stimulus at
the proof size runs each stand-in for 4,000 cycles with a reset halfway, in
each hart mode, and the progress stand-in at the real snapshot interval. The
stimulus issues, commits and retires pairs and single blocks and retires
FIRST blocks alone. Only seed 1 was run on the pair design. The table gives
what it reached, the same at the landing of two-block prediction and on
b9aacad.

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Stand-in
     - Reached
   * - Repair, one hart
     - 517 repairs after 157 partial redirects and 112 flush-alls, 426 P3
       overrides, 271 pair commits, 258 pair retires, 48 NOT_BRANCH outcomes,
       recency stack full in 3,721 cycles
   * - Repair, two harts
     - 1,123 repairs after 283 partial redirects and 296 flush-alls, 406 P3
       overrides, 184 pair commits, 195 pair retires, 38 NOT_BRANCH outcomes,
       recency stack full in 3,436 cycles
   * - Train, one hart
     - 1,043 retires (140 pairs), 105 SECONDs joining a held FIRST, 1 held
       part forming its job alone, 649 job commits (176 pair jobs), 172 drops,
       34 retires after a redirect of their entry, 11 beside a flush-all
   * - Train, two harts
     - 1,103 retires (128 pairs), 69 SECONDs joining a held FIRST, 2 held
       parts forming their job alone, 651 job commits (131 pair jobs), 256
       drops, 37 retires after a redirect of their entry, 6 beside a flush-all
   * - Progress, one hart
     - 457 accepted redirects, no restart at the limit of 6 cycles
   * - Progress, two harts
     - 1,000 accepted redirects, 135 restarts while both harts waited, no
       restart at the limit of 6 cycles

A directed case replays a repair of hart 0 at a block whose slot 1 hits
watched loop entry 37, one line of ``dv/tests/cases/formal/repair_loop_id.txt``
per cycle. It fails when a line cannot be parsed or no repair of the case
reaches its check. Seed 1 of the random stimulus also passed with the repair
proof's ports truncated to 336 bits, on which the directed case fails. That
stimulus gives slot 1 a conditional branch, the only type with a loop hit,
in one block of six.

Run time
--------

The ``make formal JOBS=3`` run of Proofs took 21 min 3 s of wall time on
eight cores shared at a load average of 9 to 14, and its proofs 2,692 s of
CPU time. The simulation of the properties passed in the same run. The
target is given about 12 minutes of wall time on eight cores and about 90
CPU minutes. The run used three jobs, so it does not show whether the wall
time is met on eight cores. The longest proofs were ``akb_train.retire``
(613 s), ``akb_train.jobs`` (452 s) and ``akb_rs.order_final_spec`` (350 s).
On the release commit, ``make formal`` in the run of ``.ci/run`` passed the
simulation of the properties, and its proofs took 4,066 s of CPU time.
``akb_repair.hist`` failed there on the loop count check, which then shared
its task with the history checks. On 01f98ae the same failure was traced to
three ports of the proof that kept the 336-bit commit entry and dropped the
upper bits of slot 1's loop entry id.

In the run of ``.ci/run`` on two cores of 4137faf (Arkabutla-BPU Top-Level
Verification, Continuous integration), ``make formal`` took 27 min 24 s of wall
time and its proofs 3,137 s of CPU time. The longest were
``akb_rs.order_rep`` (630 s), ``akb_train.retire`` (589 s) and
``akb_rs.order_final_spec`` (412 s).

Since that run, ``akb_rs.order_final_spec``, ``akb_rs.unique_rep`` and
``akb_rs.unique_final`` reduce the circuit by signal correspondence
(``abc scorr; dc2; bmc3``) before the bounded check, at the same depths. Run
side by side with plain ``bmc3`` on the shared cores, this took their CPU
time from 382 s to 328 s, from 64 s to 49 s and from 237 s to 163 s. The
same step gave ``akb_rs.unique_spec`` 41 s against 33 s, so it keeps plain
``bmc3``. The step was not run on the other bounded proofs. Other engines
did not finish sooner on the shared cores: smtbmc with yices had not
finished step 6 of ``akb_rs.unique_final`` after 15 minutes, nor the
induction step of ``akb_rs.update`` after 5 minutes, nor step 9 of
``akb_train.cover`` after 6 minutes, and btormc had not finished step 5 of
``akb_rs.unique_final`` after 10 minutes. ``abc scorr; dc2; pdr`` on
``akb_train.retire`` and ``akb_rs.order_rep`` reached no result within
40 minutes of wall time on the shared cores and was not judged.

Mutants
=======

One-line faults are planted in the unit RTL, each in its own copy under the
build folder, and each copy runs the test that should catch it. The faults
are deliberate test bugs and are never applied to the design. The rows,
their tests and their status are held in ``dv/mutants/mutants.tsv``, whose
header notes give the choice of tests, the rows placed by hand and the rows
that are gone.

Drawing
-------

``dv/mutants/draw.py`` draws the rows from the unit and wrapper RTL, without
``akb_top.v``. A candidate is an assignment, an ``if`` condition, a case
select or a case label to which a fault operator applies. A line is control
logic when it holds a condition, a comparison or a logical operator, or
assigns an enable, valid, ready, request, state, count, pointer, clock or
reset, and data path otherwise. One shuffle with a fixed seed orders all
candidates, so the draw is the same on every machine. The units share the 30
rows in proportion to their line counts, with 15 control and 15 data rows.
The fault of a line is the first operator that applies, in this order:
``==`` and ``!=`` exchanged, comparison operands exchanged, ``?:`` branches
exchanged, ``&&`` and ``||`` or ``&`` and ``|`` exchanged, a term of a sum or
XOR chain dropped, a constant moved by one, an ``if`` condition inverted, and
the first signal stuck at zeros (data) or ones (control). Widths never
change. A row leaves the count only when its copy does not build or its line
is gone, and a new row of the same unit and class is then drawn.

Rows on new work are drawn with ``--since COMMIT``, which keeps only the
candidate lines that ``git diff`` gives as added or changed since that
commit, and ``--add UNIT:CLASS:COUNT`` for each unit and class. Rows M47 to
M54 were drawn this way on the statistical corrector, since 7756312. Its 281
candidate lines (akb_sc 65, akb_train 126, akb_hist 27, akb_bfn 38, akb_ctl
15, akb_pipe 10) share the eight rows by largest remainder, half of them
control, which gives akb_train four rows, akb_sc two, and akb_bfn and
akb_hist one each. akb_ctl and akb_pipe drew no row.


Running
-------

``make mutants`` runs each catching test on an unmutated copy first, because
a test that fails there cannot tell a kill. For every row it copies the RTL,
the testbenches and the make files, finds the old text on the row's line,
writes the new text and runs the test. Runs of blanks are compared
collapsed, so a realigned line stays in place. When the row's line no
longer holds the text, the row follows it only to the one line of the file
that holds it. Text found on several other lines leaves the row not run,
which fails the target until the table gives its line. A unit row names its
unit testbench with the make variables of its first seed and smallest size.
A row of a unit without a testbench names one or two top-level runs, on
programs, synthetic traces or directed programs, cut to the first
instructions of the trace as the number after ``@`` gives (40,000 when
none). The row is judged only when every run it names passed unmutated
at the same length. Each row ends in one of the outcomes of the table.

===========  ==================================================================
Status       Meaning
===========  ==================================================================
killed       The test failed, the testbench cycle watchdog included
survived     The test passed
no-build     The copy did not build, and the row leaves the count
gone         The old text stands on no line of the file, and the row leaves
             the count
timeout      No result within four times the unmutated run and at least 20
             minutes. A time-out is no kill
waived       A survivor accepted with its reason, at most two in the table
===========  ==================================================================

The target fails on a survivor that is not waived, on a time-out and on a row
or test that could not run, and ends with ``N passed, M failed``. A row
marked no-build is listed and not run again. A row marked gone is run again
when its old text stands in its file, because it leaves the count only while
its line is gone. ``MUTANT_IDS`` and ``MUTANT_UNITS`` choose the rows of a
run by id or by unit.

Each copy compiles with one job and without coverage, through a compiler
cache that all copies share when ccache is installed. The simulator keeps
every split file as a compile unit of its own and runs without its DFG
optimization, so a mutant recompiles only the few files that its line
changes. The top-level copies compile without optimization, because a cold
optimized build costs more than the cut runs that it would shorten. The
mutants run as many at once as there are cores, and the rows of a test start
as soon as its unmutated run is done, so that the unit rows fill the cores
while the unmutated top-level copy builds.

Results
-------

The table holds 54 rows. Forty are in the count, and fourteen are gone
(M02, M04, M06, M07, M09, M10, M14, M15, M25, M26, M28, M29, M34 and M48)
because their lines stand nowhere in their files. No row fails to build or
times out. Thirty-nine rows are killed, and M16 survives and is waived. The
table gives the rows of the count by unit and class.

=======  =======  ====  ======  ======
Unit     Control  Data  Killed  Waived
=======  =======  ====  ======  ======
lib      1        0     1       0
bfn      2        1     3       0
sc       1        1     2       0
train    5        5     10      0
hist     2        2     4       0
ctl      1        0     1       0
ftq      2        3     5       0
pipe     2        2     4       0
l0       0        2     1       1
btb      1        1     2       0
ind      1        0     1       0
ras      0        2     2       0
loop     2        1     3       0
Total    20       20    39      1
=======  =======  ====  ======  ======

M16 resets the L0 replacement state to ones instead of zeros. The
initialization sweep starts with every reset and has priority over L0
writes, so it clears that state before its first use, and no test can see
the fault. It is the only waived row, within the limit of two. No proof of
its equivalence was made.

``make mutants JOBS=3`` on ad690f1 killed the 37 rows of the count other
than M16, M18 and M24, in 874 s of wall time with three rows at once on six
cores. The three rows were run by ``make -f dv/mutants/mutants.mk mutants
JOBS=3 MUTANT_IDS="M16 M18 M24"`` on a tree with the RTL of ad690f1, after
their unmutated runs passed. ``bst.LOOP`` kills M24 at cycle 1,133 on a
return stack entry, and ``quicksort.LOOP`` kills M18 at cycle 5,988 on the
loop hit of a committed slot. M16 passes ``quicksort.LOOP`` and
``interp_call.LOOP``, each cut at 40,000 instructions.

Synthesis timing
================

``make synth`` synthesizes the whole design at the slow corner and times the
netlist with ideal clocks at 2.604 ns. Synthesis sizes the logic until its
own estimate of the layout just meets the clock, and the timing report of
the netlist differs from that estimate. Nets to many register pins whose
buffers synthesis left to layout were timed unbuffered in the report, and
the failing group moved with every build, by up to some 100 ps. From f0bbc3c
the synthesis script builds those buffer trees itself, so the report times
what layout receives.

The table gives every ``make synth`` of the timing repair that followed the
L0 compares, the P1 discard of B and the training of discovered branches by
direction, each on the commit named, with its worst setup slack and failing
endpoints. The script is that of the commit, unless the row names the
buffer trees. The rows of the four first branches were each measured on the
branch alone, before the merge.

=========================  ========  =========  =======================================
Commit                     Slack     Failing    Failing groups
                           (ps)      endpoints
=========================  ========  =========  =======================================
ad690f1                    -18.9     5          ``ftq_pend_q``, four return-stack
                                                entries
b54156d                    -127.3    71         SC rows into akb_sc (-127.3), loop
                                                training ids (-88.4), BTB into the
                                                candidate registers (-81.3)
6a26331, buffer trees      -79.8     207        loop training from akb_train's job
                                                registers (-79.8), 195 return-stack
                                                entries (-42.8)
654cdce (SC late read)     -230.1    3,837      return stack 2,792, akb_hist 837,
                                                akb_ftq 110, akb_pipe 80, akb_loop 18
c50c1b1 (FTQ counts)       -227.1    173        return stack 55, akb_pipe 50, akb_sc
                                                40, akb_loop 21, akb_hist 7
8737a9a (loop outcomes)    -130.3    51         ``ftq_pend_q`` (-130.3), ``ftq_req_q``,
                                                one SC entry
c5834b5 (P1 compares)      -120.2    63         return stack 41, loop table 16, SC 6
88f4b0a (the four merged)  -129.3    1,451      return stack 1,436, loop 11, akb_pipe 4
f0bbc3c (buffer trees)     -89.7     7          loop training chain (-89.7), credit
                                                of hart 0 behind the P3 override
                                                (-59.5)
f170d33 (loop way pick)    -38.8     36         credit of hart 0 (-38.8), loop
                                                fields of the next job from akb_train
                                                (-35.7), level flag of akb_train
                                                (-35.3), loop training chain (-34.4)
51322fc (credit by P3      -17.9     7          loop training chain (-17.9), one
outcome), branch alone                          check of akb_train (-6.8)
4628903 (credit merged)    -42.8     76         FTQ redirect read from ``ftq_head_q``
                                                into the return-stack entries (-42.8,
                                                71), loop fields of the next job from
                                                akb_train (-26.5, 5)
14d3d5a (loop slots by     -59.7     56         credit of hart 0 (-59.7), 54
outcome), branch alone                          return-stack entries from the neural
                                                sum of P3
304801b (loop slots        -99.1     69         loop fields of the next job from
merged)                                         akb_train (-99.1, 31), return-stack
                                                entries from the neural sum of P3
                                                (-89.2, 38)
961c34e (next job of       -84.8     384        akb_loop, akb_pipe, akb_hist and the
akb_train), not merged                          return stack, none from akb_train
416dca3 (return-stack      -158.3    76         akb_loop alone
group selects), not
merged
26061d4 (return-stack      +12.5     0          none. The worst path runs inside the
entries, merged)                                loop training commit
=========================  ========  =========  =======================================

Every repair removed its own group from the report, while the build drew
other high-fanout nets slow (the return-stack entries above all). Of the
runs with the buffer trees, the failing paths are deep logic: the four-slot
chain of the loop training commit, the loop fields of the next job that
akb_train delivers late, and the credit check of P0 behind the neural sum of
P3. The return-stack entries failed from a different late source in most
builds: the FTQ redirect read, the neural sum of P3 or the P1 discard of B.
26061d4 forms the P3 return address of each slot apart and removes the read
of B's old entry, so the discard only clears B's select, and it meets the
clock with 12.5 ps to spare, with akb_loop's training commit as the latest
path. Two further repairs were made on branches and measured in the whole
design, without a failing path of their own unit: the next job of akb_train
picked at the last level (961c34e) and the return-stack entries reached
through one select gate per group of four (416dca3). Their builds missed
the clock in other units, and they were not merged, so the figure of
26061d4 stands for a build of its own RTL only.

Layout
======

``make pnr`` lays out each of the twelve units under ``akb_top`` on its own
(README, Unit layouts), from a flat netlist of its own synthesis, on ASAP7 at
2.604 ns. A unit passes when every net is routed, the router leaves no
design-rule fault, and neither setup nor hold slack is negative at the WC or
the BC corner. The unit constraints ``syn/akb_unit.sdc`` give every port a
minimum and a maximum delay, split so that the two ends of each net between
units add up to one cycle. ``make pnr-report`` reads the reports of the flow
and of its final check step, which counts nets with a driver and a reader
but no wires and takes the worst and total negative slack of each corner
after extraction. It checks that the port budgets of each layout match the
constraints and that every port bit but the clock has a minimum and a
maximum delay in the constraints that the flow wrote, and it counts the hold
buffers of each unit. It also fails a unit whose final constraints give a
clock other than 2.604 ns on ``clk`` (and on ``clk_tables`` for akb_bfn,
akb_sc and akb_loop) or keep a timing exception, gives no result for a
corner that timed no path or a figure that is not a finite number, and fails
when a unit of ``akb_top`` is missing from the units laid out.

Hold budgets
------------

A port delay applies at both corners, while the clock tree of every unit
reaches its registers some 1.6 to 1.8 times as late at WC as at BC. The
minimum delays of the nets between units therefore count from the clock
arrival at one flip-flop of the unit's own tree (the reference pin), which
the tree sets in each corner. The constraints hold one row per unit with the
earliest register arrival and the reference arrival in each corner, taken
from the final check step of the unit's own layout. From the rows of its
driver, every net between units gets one figure after the driver's reference
pin, which the driver must keep and which its readers count on after their
own reference pins, corrected by the difference of the two reference
arrivals. Each figure is the smaller over the two corners and allows 10 ps
for a reference arrival off its row at each end, so every hold between two
units is checked at one end in both corners. Outputs that follow inputs of
their unit through logic keep the earliest figure of those inputs, and
outputs whose layout showed a later earliest change, such as the read data
of the table macros, keep that change less 15 ps. Inputs of ``akb_top`` keep
the 50 ps of its constraints and ``rst_n`` keeps 20 ps, from the port clock.

The paths from the keys (``ctl_key0``, ``ctl_key1``) straight to the 1D
rows of akb_hist (``hist_w1d_row_p1``, ``hist_w1d_row_rt``) failed hold at
BC by 3.6 ps on cf76fe2, because the budgets of the keys and of the rows,
set apart by the clock trees of akb_ctl and akb_hist, asked some 266 ps of
them. On 0f577fe their hold was left unchecked, since a key changes only at
the end of a drain. akb_hist now hashes these rows from registered copies of
the keys, so no path runs from a key input to an output, and the constraints
hold no timing exception but the cut of ``rst_n`` before the clock tree.

``make pnr-report`` fails a unit whose reference arrival in either corner
lies more than 10 ps from its row, because the figures of its neighbours
would then no longer hold, and it prints the arrivals of every layout. The
figures stay pessimistic where the driver's tree and the reader's tree
differ more in one corner than in the other, and for outputs of
flip-flops at WC, whose clock-to-output there is about twice that at BC.
The clock gate ahead of ``clk_tables`` in ``akb_top`` is not modelled, so the
registers of akb_bfn and akb_loop on that clock capture later at the top
level than in their own layouts by the delay of that gate, which only the
tolerances cover.

Repeatability
-------------

Synthesis and layout give the same result for the same sources, constraints,
settings and thread count. Synthesis does not time hold, so the arrival rows
and hold figures of the constraints do not change the unit netlists, and two
runs gave the same netlists byte for byte. The seeds of global placement and
detailed routing are set in ``syn/config.mk`` at the values that the router
takes by default, and ``make pnr`` runs every layout with two threads. The
layouts of akb_train, akb_ftq, akb_bfn and akb_l0 in ``make pnr`` on
7756312 gave the slacks and clock arrivals of their earlier layouts on
bdcd41e to the tenth of a picosecond that their earlier table gave, and
akb_ftq and akb_l0, whose constraints the next run left unchanged, gave the
same routed netlists byte for byte in both runs.

A clock arrival therefore moves only when the constraints or the netlist of
its unit move. The hold budgets of a unit depend on its own arrival row and
on those of its neighbours. A row taken from a layout is therefore checked
by a further layout that uses it, and a change of any row or hold figure
calls for a new ``make pnr``.

The min delays acted on the layout well before its clock tree. A changed
row changed the netlist that the setup repair of the floorplan step left to
placement, and with it the placement and the tree. Laid out with the rows
313 and 337 ps (WC), the same netlist of akb_hist lost 201 and 183 buffers
in that repair, and its clock tree reached the registers at
352.5 to 357.1 and 384.8 to 388.6 ps by the estimate of the tree step. Its
reference arrival at WC had moved from 334 to 319.5, 309.9, 290.7, 312.5 and
336.6 ps over earlier layouts in which its own row or those of its
neighbours had changed, so no row could be taken from one layout for the
next.

akb_hist therefore takes its port min delays at the start of clock tree
synthesis. Its hook (``syn/pnr_hold_from_cts.tcl``) reads the unit
constraints a second time in hold mode, which sets the min delays alone, and
the first reading, which the steps before the tree see, leaves them out. No
hold is repaired before the tree, and the constraints of every later step
and of the final check hold all min delays. Its die is laid out at 55 % in
place of 40 %. With the row 337 and the min delays still read from the
floorplan on, a trial at 55 % gave a tree of 312.0 to 316.1 ps by the
estimate, against 384.8 to 388.6 ps at 40 %, and missed WC setup by 20.9 ps
with a reference arrival of 279.8 ps. The table gives four layouts of the
netlist of akb_hist with four rows, made by ``make pnr-layout-akb_hist`` on
860c45b with the rows set by hand, and the hold buffers that their repair
steps inserted (RSZ-0032). The tree was the same in all four, 326.2 to
331.9 ps by the estimate of the tree step, and the reference arrivals in ps
lay within 4.2 ps (WC) and 3.3 ps (BC) of each other, while the hold buffers
grew with the row.

=========  =========  ========  ========  =======  ============  ======
Row WC/BC  WC setup   BC hold   WC ref    BC ref   Inserted      Row met
=========  =========  ========  ========  =======  ============  ======
270/160    36.1       4.2       285.8     171.6    5,579         no
290/172    12.4       14.8      285.6     171.5    8,877         yes
310/184    9.4        12.0      289.8     174.8    11,714        no
330/196    1.7        8.4       289.4     174.8    17,368        no
=========  =========  ========  ========  =======  ============  ======

Every one of the four met all slacks, and the row 290/172 was kept. Its
early arrivals stay at 292 and 169 ps, up to 15 ps after those of the new
tree, so the layout of akb_hist pads its outputs to the figures that its
readers count on. The other units read their min delays from the floorplan
on as before, because their layouts met their rows.

Results
-------

The table gives the figures of plain ``make synth`` and then plain
``make pnr`` on a clean clone of 19ef124, with three units at a time
(``PNR_JOBS``) on eight cores while ``.ci/run`` ran beside it. The layouts
took 38.5 min of wall time. In all twelve units every net is routed, the
router left no fault, every port bit has a minimum and a maximum delay, and
every clock is 2.604 ns. Slacks are in ps, and each arrival is the WC and BC
reference arrival in ps, with the row of the constraints in parentheses.
Later commits change comments and documents only.

=========  ========  =======  ========  =======  =============  ===========  ======
Unit       WC setup  WC hold  BC setup  BC hold  WC arrival     BC arrival   Result
=========  ========  =======  ========  =======  =============  ===========  ======
akb_hist   12.4      35.2     341.3     14.8     285.6 (290)    171.5 (172)  Pass
akb_ftq    42.5      78.4     331.5     13.2     272.4 (272)    165.7 (166)  Pass
akb_train  25.4      16.2     364.0     2.0      273.7 (277)    172.0 (171)  Pass
akb_bfn    70.5      22.6     207.8     8.0      180.6 (176)    115.8 (112)  Pass
akb_l0     24.6      63.1     190.3     15.2     211.6 (215)    124.5 (127)  Pass
akb_ras    153.7     47.3     415.9     14.7     133.8 (142)    80.8 (87)    Pass
akb_sc     51.5      72.7     192.2     16.6     48.3 (48)      36.0 (36)    Pass
akb_loop   28.3      32.6     135.1     11.8     89.2 (93)      55.6 (60)    Pass
akb_pipe   6.1       24.6     132.2     4.1      125.4 (132)    72.7 (78)    Pass
akb_btb    77.2      22.8     244.4     11.4     128.2 (132)    81.0 (79)    Pass
akb_ind    142.0     27.6     341.0     15.0     91.7 (92)      46.7 (47)    Pass
akb_ctl    140.5     17.9     270.1     18.7     66.9 (68)      37.0 (37)    Pass
=========  ========  =======  ========  =======  =============  ===========  ======

akb_hist gave the layout of its trial with the row 290/172, with 8,050 hold
buffers left in the routed netlist. The new row of akb_hist moved the hold
budgets of two inputs of akb_sc (``hist_sc_short_p1``, ``hist_sc_long_p1``)
and one of akb_loop (``hist_loop_cnt_p2``), whose figures take the
difference of its WC and BC rows, and both units were laid out anew with
them. The other nine units gave
the slacks and arrivals of the run on e242a2f below. The twelve routed
netlists of this run were proved equal to their RTL by
``make -k -j4 eqcheck-<unit>``, all twelve EQUIVALENT, in 11 min of wall
time with four proofs at a time, akb_train last.

The table gives the figures of ``make pnr`` on 0e74aba, the merged tree with
the statistical corrector, run as one command (``make -j3 pnr PNR_CORES=2``)
with three units laid out at a time on eight cores at a load average of
about 25 from other work. It took 32 min of wall time. In all twelve units
every net is routed, the router left no fault and every port bit has a
minimum and a maximum delay. Slacks are in ps, and each arrival is the WC and
BC reference arrival in ps, with the row of the constraints in parentheses.

=========  ========  =======  ========  =======  =============  ===========  ======
Unit       WC setup  WC hold  BC setup  BC hold  WC arrival     BC arrival   Result
=========  ========  =======  ========  =======  =============  ===========  ======
akb_hist   -213.1    28.7     11.4      -85.4    279.4 (306)    171.3 (177)  Fail
akb_ftq    -14.7     84.7     163.3     18.5     228.4 (245)    136.0 (153)  Fail
akb_train  15.2      24.6     356.7     5.5      276.6 (269)    170.7 (158)  Fail
akb_bfn    84.2      15.2     215.3     5.9      175.9 (162)    111.9 (105)  Fail
akb_l0     39.3      61.0     197.0     16.4     192.8 (202)    114.6 (120)  Pass
akb_ras    174.1     56.8     448.0     22.4     148.2 (142)    90.4 (87)    Pass
akb_sc     252.6     63.1     390.4     25.9     72.5 (67)      42.8 (39)    Pass
akb_loop   46.3      29.1     146.4     13.3     76.8 (93)      47.8 (59)    Fail
akb_pipe   1.7       23.2     113.7     -37.8    129.4 (132)    75.3 (78)    Fail
akb_btb    146.6     27.8     266.8     12.2     132.0 (132)    79.4 (79)    Pass
akb_ind    142.0     27.6     341.0     15.0     91.7 (92)      46.7 (47)    Pass
akb_ctl    140.1     17.9     269.9     20.4     66.9 (68)      37.0 (37)    Pass
=========  ========  =======  ========  =======  =============  ===========  ======

Six units pass. akb_hist misses setup at WC by 213 ps and hold at BC by
85 ps on the paths from the P1 slot inputs of akb_pipe (``pipe_slot_*_p1``,
``pipe_reach_p1``, ``pipe_taken_p1``) to the SC rows ``hist_sc_short_p1``
and ``hist_sc_long_p1``, which synthesis had already missed by 129 ps.
akb_ftq misses setup at WC by 14.7 ps from ``pipe_cmt_valid[1]`` to
``ftq_free_n``. akb_pipe misses hold at BC by 37.8 ps from ``bfn_scf_p3``,
whose figure follows the early corrector inputs of akb_bfn, to
``pipe_blk_p3`` and ``pipe_cmt_entry``, on paths with 10 to 16 ps of setup
slack at WC. akb_train, akb_bfn and akb_loop meet every slack, but their
arrivals lie 11 to 17 ps from their rows, as do those of akb_hist and
akb_ftq. With the hold repair aimed 5 ps past zero, akb_train and akb_bfn
met hold, which they had missed by 0.2 and 3.7 ps on 0f577fe.

76b3afb takes the rows of those five units from this run, and gives the SC
rows of akb_hist a share of 0.775 in place of 0.68 with a ``hold_through``
entry over the P1 slot inputs, and ``ftq_free_n`` a share of 0.82 in place of
0.80. akb_sc kept over 300 ps of setup slack and 170 ps of hold slack on the
SC rows, and akb_pipe over 200 ps of setup slack on ``ftq_free_n``. No
complete ``make pnr`` of 76b3afb was made, and the hold of akb_pipe on
``bfn_scf_p3`` is left open. Because a row feeds the hold budgets of its own
unit and its neighbours, the new rows must be checked by a further run, and
no two runs of one commit were made after the merge.

The hold of akb_pipe on the SC bits was later closed by budget. The twelve SC
bits of ``pipe_blk_p3`` and of ``pipe_cmt_entry`` take a ``hold_through``
entry over ``bfn_scs_p3``, ``bfn_scc_p3`` and ``bfn_scf_p3`` with a least
path of 30 ps. Laid out alone (``make pnr-synth-akb_pipe pnr-layout-akb_pipe
PNR_CORES=2``), akb_pipe met every slack, with 8.9 ps of setup slack at WC,
2.1 ps of hold slack at BC and its reference arrivals 3.5 ps (WC) and 0.8 ps
(BC) from its row. akb_ftq, which stores the bits, kept at least 31 ps of
hold slack and 205 ps of setup slack on them in its own layout
(``make pnr-synth-akb_ftq pnr-layout-akb_ftq PNR_CORES=2``), and still
missed WC setup by 7.4 ps from ``pipe_cmt_valid[1]`` to ``ftq_free_n``, with
its WC reference arrival 14.1 ps from its row. No complete ``make pnr`` was
made with these budgets, so the other readers of the two buses (akb_l0,
akb_loop, akb_hist and akb_ras) were not laid out again. None of them loads
the SC bits, as the layout of akb_l0 and a synthesis run of each of the other
three show.

The next table gives the figures of ``make -j3 pnr PNR_CORES=2`` on
e242a2f, after the timing repair, with three units laid out at a time on
eight cores. It took some 20 minutes of wall time. In all twelve units every
net is routed and the router left no fault. Slacks are in ps, and each
arrival is the WC and BC reference arrival in ps, with the row of the
constraints in parentheses.

=========  ========  =======  ========  =======  =============  ===========  ======
Unit       WC setup  WC hold  BC setup  BC hold  WC arrival     BC arrival   Result
=========  ========  =======  ========  =======  =============  ===========  ======
akb_hist   6.8       42.4     327.8     12.7     336.6 (313)    191.9 (176)  Fail
akb_ftq    42.5      78.4     331.5     13.2     272.4 (272)    165.7 (166)  Pass
akb_train  25.4      16.2     364.0     2.0      273.7 (277)    172.0 (171)  Pass
akb_bfn    70.5      22.6     207.8     8.0      180.6 (176)    115.8 (112)  Pass
akb_l0     24.6      63.1     190.3     15.2     211.6 (215)    124.5 (127)  Pass
akb_ras    153.7     47.3     415.9     14.7     133.8 (142)    80.8 (87)    Pass
akb_sc     10.1      72.7     175.4     16.4     48.4 (48)      36.1 (36)    Pass
akb_loop   29.0      25.3     135.3     13.3     89.7 (93)      55.9 (60)    Pass
akb_pipe   6.1       24.6     132.2     4.1      125.4 (132)    72.7 (78)    Pass
akb_btb    77.2      22.8     244.4     11.4     128.2 (132)    81.0 (79)    Pass
akb_ind    142.0     27.6     341.0     15.0     91.7 (92)      46.7 (47)    Pass
akb_ctl    140.5     17.9     270.1     18.7     66.9 (68)      37.0 (37)    Pass
=========  ========  =======  ========  =======  =============  ===========  ======

akb_hist fails on its arrival alone. Its row had been taken from its layout
on the repaired RTL (312.5 ps at WC), and the rows of akb_ftq and akb_loop
moved its hold budgets, so the arrival moved on to 336.6 ps. A layout of
akb_hist alone with the row 337 and 192 (146c610) moved the arrival to
338.5 and 202.6 ps, took 12,977 hold buffers against 8,192 and missed WC
setup by 64.4 ps and BC hold by 0.3 ps, so e242a2f returns to the row of the
passing slacks. The routed netlists of this run were proved equal to their
RTL by ``make eqcheck-<unit>``, all twelve, in 1 s (akb_ctl, akb_ind) to
452 s (akb_train): akb_pipe 7 s, akb_btb 9 s, akb_loop 14 s, akb_bfn 19 s,
akb_sc 26 s, akb_ras 32 s, akb_l0 112 s, akb_ftq 177 s and akb_hist 221 s.
``make gate-top`` (``nqueens.LOOP``, 276,901 cycles, 1.913 blocks per
prediction cycle, 326 s for the netlist run) and ``make gate-reset`` (first
request in cycle 15) passed on the netlist of ``make synth`` on 26061d4,
whose RTL e242a2f keeps.

The L0 compares of the candidate B PCs, the P1 discard of B and the
training of discovered branches by their direction changed akb_l0, akb_pipe
and akb_train, which were laid out again one by one, each with the RTL and
constraints of its unit that the merged tree holds. The table gives those
layouts. akb_l0 needed a second run
after its first missed its WC arrival row by 12.9 ps, and its row was taken
from that run. akb_train needed a third run, after its second missed BC hold
by 0.37 ps on an input, with its hold repair aimed 8 ps past zero. Every net
is routed and the router left no fault in each.

=========  ========  =======  ========  =======  =============  =============  ======
Unit       WC setup  WC hold  BC setup  BC hold  WC ref (row)   BC ref (row)   Result
=========  ========  =======  ========  =======  =============  =============  ======
akb_l0     24.6      63.1     190.3     15.2     211.6 (215)    124.5 (127)    Pass
akb_pipe   8.9       24.0     143.6     2.1      135.5 (132)    78.8 (78)      Pass
akb_train  27.5      15.8     362.5     2.2      270.3 (277)    169.6 (171)    Pass
=========  ========  =======  ========  =======  =============  =============  ======

The next table gives the figures of ``make pnr`` on 0f577fe, before the
merge, run as one command (``make -j3 pnr PNR_CORES=2``), with three units laid out at a time on eight
cores at a load average of 21 to 34 from other work. It took 81 min of wall
time. In every unit every net is routed, the router left no fault and every
port bit has a minimum and a maximum delay. Slacks are in ps.

=========  ========  =======  ========  =======  ======  ============  ======
Unit       WC setup  WC hold  BC setup  BC hold  Cells   Hold buffers  Result
=========  ========  =======  ========  =======  ======  ============  ======
akb_hist   -5.9      44.9     327.7     0.1      258287  7912          Fail
akb_ftq    14.6      82.0     177.7     12.3     130209  10801         Pass
akb_train  40.6      12.8     391.0     -0.2     154620  9797          Fail
akb_bfn    38.2      -1.3     215.5     -3.7     60271   9981          Fail
akb_l0     32.9      61.2     195.4     12.6     69932   3005          Pass
akb_ras    137.1     57.9     454.6     29.2     24839   18            Pass
akb_loop   41.9      28.2     141.6     16.4     27178   146           Pass
akb_pipe   16.0      19.9     149.8     3.8      18956   1229          Pass
akb_btb    147.4     20.2     266.7     9.4      12732   78            Pass
akb_ind    142.0     27.6     341.0     15.0     1681    9             Pass
akb_ctl    153.2     5.4      276.2     22.0     1400    19            Pass
=========  ========  =======  ========  =======  ======  ============  ======

akb_hist now meets hold at BC, but it misses setup at WC by 5.9 ps on one
path from ``pipe_cmt_entry[12]`` to the snapshot register
``hist_snap_q[1533]``, and its reference arrival at WC is 305.7 ps against
its row of 319 ps. akb_bfn misses hold at one input in each corner
(``trn_bfn_w1d_wdata[341]`` by 1.3 ps at WC, ``pipe_taken_p1[1]`` by 3.7 ps
at BC). akb_train misses hold by 0.18 ps at BC at ``bfn_w1d_rdata_tr[1892]``,
whose budget the new row of akb_bfn lowered by 10 ps. The hold repair had
met these ends after global routing, and the detailed routes put them below
zero. ae99e56 therefore aims the hold repair 5 ps past zero and takes the
row of akb_hist from this run.

The table gives the reference arrivals of the same run in ps, with the row
of each unit in the constraints. Every arrival but that of akb_hist at WC
lies within 10 ps of its row.

=========  ======  ======  ======  ======
Unit       WC      Row     BC      Row
=========  ======  ======  ======  ======
akb_hist   305.7   319     176.6   183
akb_ftq    244.0   245     152.6   153
akb_train  264.6   269     166.5   158
akb_bfn    159.7   162     103.5   105
akb_l0     201.8   202     119.5   120
akb_ras    149.4   142     92.2    87
akb_loop   83.9    93      52.9    59
akb_pipe   125.7   132     71.4    78
akb_btb    132.0   132     79.3    79
akb_ind    91.7    92      46.7    47
akb_ctl    67.9    68      37.2    37
=========  ======  ======  ======  ======

An earlier ``make pnr`` of 7756312 with the same settings was stopped after
akb_train, akb_ftq, akb_bfn and akb_l0 had been laid out, to make room for
the run above. Their figures equal those of their layouts on bdcd41e
(Repeatability). In the run above akb_ftq, akb_l0, akb_ras, akb_loop,
akb_btb, akb_ind and akb_ctl, whose constraints the new rows and the key
exception left unchanged, gave the figures of cf76fe2 again, and akb_ftq and
akb_l0 the same routed netlists byte for byte.

After akb_loop was split into its table, lookup and training files, its
layout was made again on 7bde75d with ``make pnr-synth-akb_loop
pnr-layout-akb_loop PNR_CORES=2`` and read with ``make pnr-report``. The
table gives its figures. Synthesis gave the same cell, register and area
counts as before the split. The reference pin is now
``u_look.loop_dir_p3_q[0]``, and its arrival lies 6.9 ps (WC) and 3.2 ps
(BC) from the row of the constraints, inside the tolerance, so the row was
left as it is.

=========  ========  =======  ========  =======  ======  ============  ======
Unit       WC setup  WC hold  BC setup  BC hold  Cells   Hold buffers  Result
=========  ========  =======  ========  =======  ======  ============  ======
akb_loop   36.4      25.1     137.5     14.6     27109   88            Pass
=========  ========  =======  ========  =======  ======  ============  ======

The next table gives the clock arrivals of that layout in ps, beside the
row of the constraints.

======  =====  =========  =========  =========  =====
Corner  Early  Early row  Reference  Ref. row   Late
======  =====  =========  =========  =========  =====
WC      81.7   92         86.1       93         153.3
BC      53.4   58         55.8       59         95.3
======  =====  =========  =========  =========  =====

Netlists
========

The netlists are checked outside ``make ci``. The equivalence check proves
each routed unit netlist of ``make pnr`` against the RTL of its unit, and two
gate-level runs take the netlist of the whole design from ``make synth``, in
which the units stay modules. The settings of each run are given in Design
flow tools (Equivalence check, Gate-level runs).

Equivalence check
-----------------

``make eqcheck`` proves every unit netlist equal to the RTL of its unit, with
the macros compared at their pins, and passes only on a proof. No answer
within 1,800 s per unit is a failure. Registers may be merged or copied, and
the netlist must agree with any value that an unknown of the RTL may hold.
In akb_bfn and akb_loop, which also take the gated table clock, pulses and
crossings between the two clocks are not checked. A proof holds only for the
netlist that was read, which ``make eqcheck-report`` names by its hash.

The table gives the result and wall time of each unit from
``make eqcheck-<unit>`` on the routed netlists of Layout, with the report of
``make eqcheck-report`` on cf76fe2. Every unit was proved within the default
limit of 1,800 s. The units ran beside the layouts, at a load average of 11
to 26 on eight cores, so the times are only a guide. The row of akb_l0 gives
its proof of the layout of 67b3f5a (Layout), at a load average of about 31,
and its proof on cf76fe2 took 469 s.

=========  ======================
Unit       Result, wall time
=========  ======================
akb_ctl    Proved, 2 s
akb_pipe   Proved, 8 s
akb_l0     Proved, 761 s
akb_btb    Proved, 28 s
akb_bfn    Proved, 16 s
akb_loop   Proved, 16 s
akb_ind    Proved, 2 s
akb_ras    Proved, 75 s
akb_hist   Proved, 216 s
akb_ftq    Proved, 1,586 s
akb_train  Proved, 546 s
=========  ======================

The routed akb_loop netlist of the layout made after the split of akb_loop
(Layout) was proved equal to the RTL of 7bde75d by ``make eqcheck-akb_loop``
in 40 s.

On the routed netlists of ``make pnr`` on 0e74aba, the merged tree,
``make eqcheck EQ_UNITS="akb_ctl akb_pipe akb_bfn akb_loop akb_sc"`` proved
akb_ctl in 5 s, akb_pipe in 20 s, akb_bfn in 52 s, akb_loop in 44 s and
akb_sc in 37 s, and ``make eqcheck-<unit>`` proved akb_l0 in 420 s and
akb_hist in 546 s. The proof of akb_train had not ended when the session
stopped, and those of akb_ftq, akb_ras and akb_btb, whose RTL or netlists the
merge also changed, were not started, so these four are not proved on the
merged tree.

akb_ftq took 88% of the limit, so on a more loaded machine it may run out
of it. A fault planted as a deliberate test bug in
a copy of the synthesized akb_ftq netlist of 4559be7, with the lane 1 taken
bits of ``fetch_slot_taken_o`` crossed at its output ports, failed the check
on ``fetch_slot_taken_o[2]``.

Top-level test at the ports
---------------------------

``make gate-top`` runs one top-level test on the synthesized netlist with the
ASAP7 cell models and compares it at the ports (Arkabutla-BPU Top-Level
Verification, Port-only runs). Every fetch request on both lanes, every APB
response and the compared PMU events are checked against the model, and
every input of the netlist run against the RTL run of the same test. The
test must issue, fetch and retire pairs. The model takes the unreset
return-stack entries from the RTL run, so both runs power up alike.

On b5fc3cc, ``make gate-top`` passed on ``nqueens.LOOP`` with seed 9814 at
level LOOP. The netlist run took 277,995 cycles, with 1.905 blocks per issue
cycle, 202,796 issued pairs with two blocks, 148,194 fetch takes of both
lanes and 24,326 retire transfers of a pair. It took 300 s of wall time, and
the whole target 605 s, on eight cores shared with other work.

Two faults were planted as deliberate test bugs, each in a copy of the
synthesized netlist of an earlier commit of the pair design (4559be7). With
the two lane 1 taken bits of ``fetch_slot_taken_o`` crossed at the akb_ftq
instance, ``make gate-top`` failed at cycle 363 on that field of lane 1. With
bits 53 and 54 of the fetch PC crossed, which are bits 5 and 6 of the lane 1
PC, ``make gate-reset`` failed at cycle 19 on a block taken on lane 1. The
reset testbench before its lane checks passed on the second copy.

Reset from unknown state
------------------------

``make gate-reset`` runs the reset testbench on the synthesized netlist with
the cell models in the four-state simulator without timing, so every
register and macro word starts unknown. The netlist keeps no name for the
intake register ``u_ftq.u_retire.ftq_in_valid_q``, so that check is left
out. Every other check of the testbench runs, the first fetch request at the
flush-all target included.

On b5fc3cc, ``make gate-reset`` passed with no unknown control output. The
first request came in cycle 15 on lane 0 at the flush-all target.

Replay against a reference commit
=================================

A change that must keep the behaviour of akb_top at its ports, such as a
timing repair, is signed off by ``make -f dv/dv.mk replay``. It replays runs
recorded on the commit before the change on the RTL after it and compares
every output bit and every input with the record in every cycle
(Arkabutla-BPU Top-Level Verification, Replay at the ports). The model
leaves some outputs free, so the replay is stricter than the suite on the
runs that it takes. It compares two commits, so it is not part of
``make ci`` or ``.ci/run``.

The set holds 51 runs of the suite, most of them cut, which reach the
corrector at NEURAL and LOOP, the loop predictor, the pairs and P1 checks,
the park, hart-mode change, drain and repair cases, the return stacks and
both harts. The table gives the checks of the target itself, each made with
``make -f dv/dv.mk`` and the target of its row on d46154f, whose RTL is that
of b54156d. The machine was shared with other work, so the times are only a
guide.

====================  ==============================  ===============================
Make target           Input                           Result
====================  ==============================  ===============================
``replay-record``     RTL of b54156d                  51 of 51 runs recorded,
                                                      3,127,240 cycles, 212 s at
                                                      ``JOBS=2``
``replay``            RTL of b54156d, its own         51 of 51 passed, 210 s at
                      records                         ``JOBS=2``
``replay-selftest``   Copy of the record of           Failed at cycle 2,000 on
                      ``pair_rate.loop.LOOP`` with    ``pmu_event_o``, as required
                      bit 16 of ``pmu_event_o``
                      flipped in cycle 2,000, a
                      deliberate test bug
====================  ==============================  ===============================

Checks not run
==============

The list gives every check that failed, was not run or leaves a point open.

* ``sc_xor.pair.NEURAL`` misses its limit of 0.5 and is a known issue. The
  direction of its random branch changes the path history that the 1D rows
  hash and the position count of X's stack entry, so the neural sum alone
  predicts much of the exclusive OR there. ``sc_xor.older.NEURAL`` meets
  the limit at 0.481 (233 against 484 mispredictions), close to it, and is
  no longer a known issue. ``sc_xor.flat.NEURAL`` keeps the branches out
  of the path and misses the limit as well, a known issue whose cause was
  not traced.
* The SC figures of the suite at NEURAL, and at LOOP with the SC disabled,
  cover the first 30,000 instructions of each program only (Arkabutla-BPU
  Top-Level Verification, Statistical corrector).
* The hits of the SC cover points were not read, because ``make coverage``
  was not run on the design with the SC.
* The model reads SC_CHANGE as counted also for a slot that is not reached,
  as the event's rule names no reach, while LOOP_OVERRIDE, worded alike, is
  counted for reached slots only. The design agrees with the model, and the
  specification does not settle it.
* The 22 rule runs fail on the design of 01f98ae and are known issues. The
  ``disc_*`` runs stop at the training of the block that found the branch
  not taken (counter 2 at BASE, BIASED_T at NEURAL and LOOP), and the others
  at their first P1 override of a pair whose A took its own L0 pair (cycle
  290 to 422). With the model of 01f98ae in lockstep, every one of them
  failed its own condition: ``disc_first_nt`` mispredicted the branch
  in every pass, ``disc_never_taken`` predicted it taken, the fall-through
  loops ran at 1.669 blocks per cycle or were overridden in P1 475 to 1,187
  times after the warm-up, ``mode_wait.2to1to2`` offered a request of hart 0
  before its flush-all, and the ``park_p3`` runs stopped on
  ``ap_ckpt_blk`` of the return-stack checker in the corner's cycle.
* The hart-mode port check starts at the STATUS read that shows the new
  mode, not at the change itself, which no port shows.
* The ``park_p3`` runs reach their corner only when P3 happens to change
  the direction of a parked restart block, with one seed each.
* The blocks per prediction cycle of ``pair_rate.fall.*`` are taken over
  the whole run, warm-up included, as in the other pair-rate runs.
* No run requires an indirect pair (``ind_pairs``) on ``interp_goto``, which
  reached none at seed 54518 once P0 took A's L0 pair for a B off A's L0
  path. The ``pair_indirect`` runs reach the case on directed programs.
* One meeting of requests of the interface is reached by no run that was
  read (``orphan_both``, both A-alone jobs waiting in one cycle), three are
  never driven by the stimulus, and a STATUS read at the start or end of a
  drain, a sweep or a hart-mode change is not compared (Arkabutla-BPU
  Top-Level Verification, Meeting requests).
* The model does not compare six PMU events cycle by cycle, does not time a
  repair accepted during a hart-mode change, and holds the cycle of that
  change only to a window (Arkabutla-BPU Top-Level Verification, What is
  not checked). A drain during a hart-mode hold is taken to end at its
  condition, which no port shows.
* ``--orphan-bound`` times each held part from ``u_train.ftq_bdisc_rd`` to
  the first job candidate of its hart (``u_train.u_build.trn_valid_rt``,
  ``trn_hart_rt``). The creation probe does not say whether the part, the
  skid register or a retire entered the build, so a late part would pass
  behind a candidate of the same hart in its place. Two discards each in
  ``flushall_held_first.1h`` and ``pair_meet.flush`` were followed by no
  candidate of their hart within 16 cycles (``orphan_unbuilt``) and were not
  traced, so only ``held_part_busy_retire.2h`` takes the option.
* The corner-case counts of Directed runs and the hits of Checker covers
  were last read one by one on the single-block design of release 1.0. There
  ``make -f dv/dv.mk test`` counted 84 turns with held instances in
  ``status_turn_inflight`` (of 96 inner branches), 598 wrong-path slots in
  ``wrong_path_nonbiased`` and 75 swept reads in ``swept_indirect``. On the
  pair design each of these runs fails when its count stays zero.
* Five findings of Arkabutla-BPU Design Review are covered only in part.
  No directed case forces a P3 override on a call or return, the P1
  overrides of indirect slots and the P3 overrides of non-biased branches
  and of indirect slots with a final L0 target are not counted, and the
  port conflicts of the two-hart runs have no target.
* The loop checker has no cover of two allocations of one job in one set,
  because the suite did not reach that case. Its assertion is never
  exercised at the top level.
* Order and unique tags of H_final and H_spec are bounded. An unbounded
  proof needs an invariant on the snapshot store, which is not a probe
  point, and that the history copies load only from one another and from
  the update function is not proved.
* Invariant 1 and the job properties of invariant 2 are bounded to the
  depths of Proofs. The drop of a full update buffer is not reached within
  depth 18 and is checked only by the simulation of the properties. The
  DROPPED register lies in akb_ctl, outside the proof.
* The repair proof does not model entry roles, the P1 check against the
  next pair or B following A's target, and its block PCs are free. The park
  register, a trap that retires reached slots as UNREACHED, keyed mode, the
  sweep, level BASE and loop entries other than the watched one are not
  covered by any proof.
* The train proof checks only the status rows of a job. Its BTB, indirect,
  2D and 1D writes, their lane order, the skip of a repeated BTB write, the
  read window, the commit timing and ``trn_level_high`` are left to the
  akb_train testbench.
* The restart limit is proved for P0 and the repair control of akb_hist.
  That the FTQ accepts a redirect in the cycle after the port is taken from
  the specification (Arkabutla-BPU Microarchitecture, Intake). The order of
  two restarts is checked only when both are eligible in one cycle. In
  two-hart mode the limit holds with no cycle to spare: a copy of the proof
  tightened to 5 cycles fails in two-hart mode and passes in one-hart mode.
* The repair proof gives P0 credit for the FTQ entries of its pair and does
  not compare return stack entries that were not written since reset. The
  train proof runs at level NEURAL or LOOP in shared mode without a sweep,
  and every block that is not blank has a reached conditional slot 0 with
  status work. The restart-limit proofs keep the drain hold off and the
  other hart's park register from committing while a hart waits, and the
  top-level runs measure the limit with both.
* At the proof size a replay holds one step, so a multi-step replay is
  checked only by the top-level runs.
* That every entry is eventually retired or discarded depends on the back
  end and is not proved.
* The simulation of the properties ran one seed. In it only three held parts
  formed their job alone, and the run does not count whether a retire waited
  in the skid register. No restart reached the limit of 6 cycles, so the
  limit property is not shown to be non-vacuous there.
* The proof times of Proofs were measured before the timing changes of this
  release. On b5fc3cc the run of ``.ci/run`` gave the same proof results and
  depths.
* Unit mutant rows run one seed at one size, and cut top-level rows stop
  close to their kill. The rows drawn before the pair design ran only at the
  subsets that their test column names. M16 survives and is waived without
  a proof of equivalence (Mutants, Results), and no mcy run was made.
* ``make pnr`` ran once as one command on 0e74aba, the merged tree, where
  akb_hist, akb_ftq, akb_train, akb_bfn, akb_loop and akb_pipe fail their
  layout checks, and no complete run was made of 76b3afb, whose rows and
  shares follow from it (Layout). The units were proved one by one
  (``make eqcheck-<unit>``) on the netlists of cf76fe2, and ``make eqcheck``
  was not run on the netlists of the merged tree. The hold figure of
  ``hist_loop_cnt_p2`` is taken over from akb_loop, which drives
  ``loop_id_p2``, without a measurement of its own.
* The bound checkers have no cover of two slots of one block that hit one
  loop entry, because no top-level run reaches that case and
  ``make coverage`` requires every cover to be hit. The assertions of the
  first-hit filter are checked in every run with the bound checkers.
* The replay powers both runs up at zero, because the model takes the
  unreset return-stack entries from the record, so a difference that only
  random power-up values reveal is not found by it. It checks only the runs
  of its set, most of them cut, and is not run in ``make ci``.
* ``akb_top`` is not laid out. Its paths between units are covered only by
  the port budgets, which split each net between its two ends.
* The only design-rule check is the router's own. No sign-off DRC or LVS was
  run, and IR drop, crosstalk and antenna figures beyond the flow's own
  repair were not checked.
* No gate-level run takes a routed netlist or timing, and no SDF file is
  read. The whole synthesized netlist is not proved against the RTL, so the
  glue of ``akb_top`` (reset synchronizer, clock gates, wiring between the
  units) is checked by the gate-level runs alone. The port-only run checks
  no internal state and runs one test with one seed.
