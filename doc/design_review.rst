==================================
Arkabutla-BPU Design Review
==================================

.. sectnum::

Findings
========

Arkabutla-BPU as built predicts a pair of fetch blocks per cycle. The table
lists every finding of its design review with the fix that the design
carries. The findings on the single-block plan came from the review of the
plan, from a second reading of the plan against the requirements, from
design and verification, and from the known issues of the top-level runs.
The nine findings on the pair design were made before it was written, and
their rows begin with "Two-block prediction", as does the later row on the
job of a held part whose SECOND is discarded.

Each row gives the failing case, its severity, the fix in the specification
or the reason for none, and the runs that cover it. A run is a top-level run
of the test list of Arkabutla-BPU Top-Level Verification, a make target or a
proof of ``make formal``. The status says whether the covering runs are part
of ``make test`` and pass (Runs), run under another make target that the row
names and pass there (Outside), cover the case only in part (Partly), fail
(Fails) or do not exist (Not run).

.. list-table::
   :header-rows: 1
   :widths: 30 8 32 20 10

   * - Failing case
     - Severity
     - Fix
     - Covering test
     - Status
   * - A snapshot is reused after the FTQ index wraps, so a redirect at an
       entry whose group base has retired replays a block of the new lap
     - High
     - The replay base is the snapshot only while its own entry is held,
       otherwise the replica from the head. The interval divides the half
       size
     - ``test-hist``, which fails unless a repair takes the replica base
       after the index wraps and a replay covers a whole snapshot group.
       Every top-level run compares the histories after each repair, in
       two-hart mode the program-pair runs ``pair.*`` and the ``mode.*`` and
       ``keyed.*`` runs
     - Runs
   * - A redirect at the youngest entry of a full FTQ cannot restart until
       the head retires
     - High
     - The first block after a redirect is admitted and waits in a per-hart
       park register for a free entry
     - ``repair_full``, ``repair_full.2h.h0`` and ``repair_full.2h.h1``, and
       ``target_repair_modes`` over every top-level run in each hart mode
     - Runs
   * - A drain deadlocks when the youngest block ends in an instruction that
       crosses into the next region
     - High
     - Blank blocks are predicted during a drain. The drain ends when no
       old-settings block and no job remain
     - ``drain_cross`` key change with the FTQ full, a redirect pending and a
       crossing block. ``drain_full.*`` make the key or hart-mode change
       against a full FTQ half with a redirect pending, in each hart mode and
       for each hart, and ``mode.*`` change the hart mode under traffic
     - Runs
   * - A job dropped part-way leaves training half applied
     - High
     - A job reads first and commits all status, weight, loop and threshold
       writes in one cycle. Only uncommitted jobs are dropped
     - ``test-train`` drop, exactly-once and atomic-commit checks with starved
       read ports
     - Runs
   * - The hart-start flush in the first cycle after reset is lost
     - High
     - ``ready_o`` rises when the ports accept transfers. APB waits until
       then
     - Every one-hart top-level run starts its hart with a flush-all and an APB
       access in the first ready cycle, and two-hart runs write the hart mode
       in that cycle. ``reset_first_cycle`` and ``interp_switch.reset_mid``
       reset in mid-traffic with a pair in flight. ``test-reset`` also drives
       a retire in that cycle and checks that it is registered and ignored,
       because the FTQ is empty
     - Runs
   * - A P3 override leaves the return stack wrong
     - High
     - Each block carries its RAS checkpoint to P3. An override restores it
       and applies the final operation
     - The model compares both return stacks every cycle in every top-level
       run. No directed case forces a P3 override on a call or return
     - Partly
   * - A third branch in a region is never predicted
     - High
     - BTB entries are indexed by block PC, keep the first two branches and
       end the block after slot 1 with the end flag
     - ``syn_region.BASE`` and ``syn_region.LOOP``, on a synthetic program
       with three and four branches per region
     - Runs
   * - Training read ports starve in two-hart mode
     - High
     - At 12 queued jobs every fourth P0 cycle is left to training and
       counted as a lost prediction
     - ``target_train_slots``, the port-conflict figure of the LOOP-level
       suite in one-hart mode. ``make test`` also prints the figure over the
       cycles of the two-hart runs, which has no target, so two-hart
       starvation is not judged
     - Partly
   * - A correct L0 indirect target is overridden in P1
     - High
     - P1 keeps the L0 target of an indirect slot and P3 checks it against
       the indirect predictor. Returns take the RAS top
     - ``interp_switch``, ``interp_call`` and ``interp_goto`` at levels BASE
       and LOOP, in lockstep with the model. The P1 overrides on indirect
       slots are not counted separately
     - Partly
   * - A non-biased branch with a wrong counter pays a P3 override on every
       other instance
     - Medium
     - None. The structure is required. The L0 trains toward the final
       direction and the FTQ hides the bubbles
     - Every top-level run compares each P3 override (``P3_OVERRIDE``) and
       each commit entry with the model, so an override that should not
       happen fails the run. Its cost is part of the MPKI and cycle figures
       of the suite. No run counts the overrides per non-biased branch
     - Partly
   * - The plan undercounted non-table flops
     - Medium
     - Table state is the learned tables. The storage report lists every other
       flop group and the whole-design total
     - ``make synth`` storage report, which lists the flop groups and the
       total and checks the table state. It is not part of ``make test`` or
       of continuous integration. The target itself fails on setup slack,
       not on this check
     - Outside
   * - A taken 4-byte branch at offset 15 loses its second halfword because
       the block stops at the region end
     - High
     - The fetch request carries a cross flag. Slot 0 stores its length in
       the spare BTB bit
     - ``cross_branch`` on ``syn_cross``. The decode model fails an
       instruction whose halfwords were not requested
     - Runs
   * - A late decode redirect from the wrong path replaces the correct
       execute redirect during repair
     - High
     - After an accepted redirect, until the hart's next fetch request, only
       a flush-all or an older redirect is taken
     - ``late_redirect`` and the window cases of ``test-ftq``
     - Runs
   * - After a redirect at the youngest entry of a full FTQ, a second
       redirect at the restart block cannot restart
     - High
     - The first block after a redirect is always admitted and waits in a
       per-hart park register for a free entry
     - ``repair_full_twice``, ``repair_full.2h.h0``, ``repair_full.2h.h1``
       and the park-register goal of ``test-hist``
     - Runs
   * - Five retires held in a row behind same-entry redirects overflow the
       four-entry hold queue, and after a flush-all of one hart a held retire
       of the other hart is applied to a new entry at the same index
     - High
     - The interface rules out a retire in the same cycle as a same-hart
       redirect naming its entry, which is the order in which a branch
       resolves and then retires. The hold queue is removed and the rule is
       asserted at the port
     - ``test-ftq`` retires in the cycle after a same-entry redirect, the
       port check of the harness, and the proof ``akb_train.retire`` with
       the rule as an assumption
     - Runs
   * - Two restart blocks that become ready in the same cycle in two-hart
       mode put one of them past the 6-cycle repair limit
     - High
     - P0 picks a waiting restart block first, the older redirect ahead, and
       a hart may issue in the cycle of its last replay step, so a single
       repair reaches P0 within 5 cycles
     - The proof ``akb_progress.two_hart`` and ``target_repair_modes`` over
       the two-hart runs
     - Runs
   * - Prediction reads the 2D row in P0 and the 1D rows in P1 for every
       block, so training finds few idle read cycles. Port conflicts over
       the LOOP-level suite were 3.08% of cycles against 3%
     - High
     - Weights are read in P1, and only by a block whose status row holds
       NON_BIASED from its start offset on. Status reads use the P0 port and
       weight reads the P1 port, for the oldest two uncommitted jobs. The
       training slot is taken only while the oldest job waits for a read
     - ``target_train_slots`` over the LOOP-level suite. Every top-level run
       compares ``bfn_wread_p1``, both grants and every job commit with the
       model
     - Runs
   * - Two programs linked at the same addresses alias between the harts.
       The hart changes the BTB set but not the tag, so hart 1 can hit an
       entry of hart 0 and predict a slot inside an instruction
     - Medium
     - The hart is folded into the BTB, indirect and loop tags
     - ``same_address.2h``, which fails on any predicted slot without a
       branch, and the hash unit tests of the model
     - Runs
   * - Two-block prediction. A holds two non-biased branches to one target,
       which is B. P3 changes slot 0 from not taken to taken, the next PC
       stays, and the younger blocks keep histories built from the P1
       directions while H_final and the replica hold the final ones
     - High
     - P3 also compares the reach and taken bits of each block with its P1
       values, and a difference overrides at that block with the H_spec and
       return-stack reload
     - ``pair_same_target.NEURAL`` and ``pair_same_target.LOOP``, which fail
       unless the case occurs, and every top-level run compares the histories
       after each repair and P3 override
     - Runs
   * - Two-block prediction. B's weights chosen without B's PC make the
       taken and fall-through blocks of A's last branch share weights, so an
       XNOR of an older branch and A's outcome must be learned
     - High
     - The status, 2D and indirect tables split into halves by pc[5], so
       each block reads its own row. The pair reads one 1D word per bank and
       each block picks its own row in it with bits of its own PC
     - ``pair_correlated.NEURAL`` and ``pair_correlated.LOOP``, which fail
       unless both pairs issue, and the suite MPKI printed beside the release
       1.0 figures. Whether B's branches are predicted better is not
       measured
     - Runs
   * - Two-block prediction. Two interpreter handlers in different halves,
       paired with one path history, pick one indirect RAM, so B loses the
       read and P3 overrides a correct L0 target
     - Medium
     - The indirect RAM is the block's half
     - ``pair_indirect.LOOP`` and ``pair_indirect.BASE.seed54518`` on the
       directed interpreter ``dir_ind_thread``, whose handlers each lie in
       one region and end in an indirect jump through a dispatch table, and
       ``pair_indirect.BASE`` on the directed loop ``dir_ind_pair``, whose
       two blocks lie in different halves and each end in a taken indirect
       jump. Each run requires a committed pair whose
       blocks both end in a taken indirect jump, and all three reach it and
       pass. The P3 overrides on indirect slots whose L0 target was final are
       not counted
     - Partly
   * - Two-block prediction. Redirects of both harts with eight entries to
       replay each wait in cycle 5, a training slot takes that cycle, and
       the second hart predicts in cycle 7
     - Medium
     - A training slot never takes a cycle in which a restart block waits.
       The restart of the earlier redirect goes first, and an execute
       redirect ahead of a decode redirect of the same cycle
     - ``pair_deep_repair.1h`` and ``pair_deep_repair.2h``, flushes at full
       replay depth with 12 or more uncommitted jobs, in two-hart mode for
       both harts in consecutive cycles. The proof ``akb_progress.two_hart``
       and ``target_repair_modes``
     - Runs
   * - Two-block prediction. An after-next PC defined as the next PC of the
       block after the successor is one block too far, so B is discarded in
       P1 on every L0 pair and a two-block loop never issues B
     - Medium
     - The after-next PC is the final next PC of the entry's successor,
       written when that successor leaves P3
     - ``pair_rate.loop.BASE``, ``pair_rate.loop.NEURAL`` and
       ``pair_rate.loop.LOOP``, which require 1.9 blocks or more per
       prediction cycle, with the count of B discarded in P1 printed
     - Runs
   * - Two-block prediction. A FIRST retired alone waits in the FTQ for its
       SECOND with the replica not yet updated. A flush-all at the SECOND
       restores H_spec and H_final from the replica, which lacks the FIRST,
       so the restart predicts from a history that is not the committed path
     - High
     - A retire transfer carries one block or one pair, and the replica is
       updated at every transfer, so a FIRST retired alone is in the replica
       before its SECOND retires
     - ``pair_split_flush``, ``pair_split_flush.2h`` and ``pair_meet.flush``
       send flush-alls while a FIRST's SECOND is held, and every top-level run
       compares the histories after each repair and the replica in every
       cycle. ``flushall_held_first.1h`` and ``flushall_held_first.2h`` aim
       flush-alls at held parts in each hart mode
     - Runs
   * - Two-block prediction. A redirect at FIRST 10 discards SECOND 11, and
       the restart block is written at 11 as an ALONE block. When 10 retires
       it waits for a SECOND that never comes, or is joined with 11 in one job
     - High
     - Every discard of a SECOND, by a redirect or flush at its FIRST or by a
       flush-all, makes the FIRST an ALONE block in that cycle, retired or
       not, and a block whose P1 or P3 check fails at A is written alone
     - ``pair_redirect_ab`` requires redirects at A and at B of a pair, and
       the model checks the roles of every retired pair and every job.
       ``dr18_exe_at_first`` and ``dr18_dec_at_first`` aim execute and decode
       redirects at A before A retires
     - Runs
   * - Two-block prediction. A holds one non-biased branch, not taken, and
       B's branch is predicted with unfiltered terms that include A's
       outcome, but trained from the history before the pair, so the row
       that predicts it never learns
     - Medium
     - B's unfiltered terms at training are the 11 global outcomes shifted by
       A's resolved conditional slots, the history that predicted B. B's
       short and long SC rows at training hash the replica after A's
       committed update, the history that gave B its SC rows in P1
     - The model unit test of pair jobs checks B's 2D terms, and every
       top-level run compares each 2D and SC write with the model.
       ``sc_xor.pair.NEURAL`` measures the mispredictions of a branch in B
       whose outcome is the exclusive OR of two outcomes in A, and misses its
       limit of half the figure without the SC, because the neural sum
       already predicts that branch through the path and position terms
     - Partly
   * - Statistical corrector. Training every reached non-biased slot, as
       the plan gives it, makes every such slot a job that reads the P1
       port, including the many that the SC and the neural sum already
       predict right with confidence, and fills the update buffer
     - Medium
     - A slot trains the SC only when its recorded SC sign bit was wrong or
       its recorded confidence bit clear, decided at the job's creation from
       the bits recorded at prediction, as the weight rule decides from the
       recorded sum. The counters step from the rows read at training
     - The model checks every SC write and the SC threshold in every
       top-level run, and the port-conflict figure of ``make test`` counts
       the SC's reads
     - Runs
   * - Two-block prediction. Two slots of one pair hit loop entry E with trip
       count 6 and count 3. Slot 0 exits and slot 1 continues, so the younger
       pair reads a count that misses one of the two updates
     - Low
     - A slot that hits an entry that an earlier slot of the pair hit, in
       the order A0, A1, B0, B1, reports a miss, so a pair moves an entry at
       most once. The loop set takes the slot offset, so two slots of one
       block never share an entry and only a slot of B can be filtered
     - ``loop_alias.pair`` and ``loop_alias.2h.keyed`` on ``syn_loop_alias``,
       whose loop branches in A and B share sets and tags in all four slot
       orders, fail unless a slot of B ignores an entry of A
       (``meet_loop_ab``). The model unit tests check the filter within one
       block on a block built by hand, which no program can reach
     - Partly
   * - Two-block prediction. A held FIRST whose SECOND is discarded waits
       for a cycle in which no retire forms a job. While the other hart
       retires a job in every cycle it waits without bound, and a later job
       of its own hart can be created ahead of it
     - High
     - The part creates its job in the cycle of the discard, or one cycle
       later when the parts of both harts are discarded together. A retire
       job of that cycle waits one cycle in a skid register, and the retires
       behind it each wait one cycle until a cycle without a retire job
     - ``held_part_busy_retire.2h`` aims the discard at a busy retire port
       of the other hart and fails when a part creates its job later than
       two cycles after the discard. ``pair_meet.flush.2h`` requires a retire
       placed in the skid register by a part (``orphan_wait``). The model,
       which every top-level run compares cycle by cycle, predicts the cycle
       and order of every job, and its unit test of the job builder checks
       the chain through the skid register
     - Runs
   * - Two-block prediction. A loop whose first block A falls through into
       a block B that jumps back to A. A block without a taken slot is never
       written into the L0, so the candidate after a restart at A is the
       sequential pair (B, B+32). B hits in the L0 on lane 0, but the next
       candidate is taken from lane 1, which misses. P1 overrides at B in
       every turn, and the loop yields two blocks every three cycles
     - Medium
     - A pair with B takes the L0 pair of A when A hits and its L0 next PC
       differs from B's PC (Candidate pairs, rule 4). P1 then only discards
       B, and overrides when the last valid block's next PC differs from
       the A PC that P0 took. The L0 compares each entry's next PC with both
       harts' candidate B beside its tag compares, so the flag arrives with
       the hit
     - ``pair_rate.fall.L``, at least 1.9 blocks per prediction cycle and no
       P1 override after warm-up, and ``pair_fall3.L`` to ``pair_fall5.L``,
       loops of three to five regions, no P1 override after warm-up
     - Runs
   * - Two-block prediction. The first wording of that fix still set the P1
       override for check 1, which would kill the pair that rule 4 issued
       and restart at A's next PC alone
     - Medium
     - The P1 override is set by check 2 only, and a discard of B kills
       nothing in P0 (Stage valid and kills, P1 checks)
     - As above. The model compares every P1 override and discard of B
     - Runs
   * - A hart keeps its PC-valid bit across a hart-mode change. After the
       back end has emptied both FTQ halves, hart 0 issues from its old PC
       before software starts it, and on a change back to two harts hart 1
       issues from the PC of the earlier two-hart period
     - High
     - Both PC-valid bits are cleared in the cycle in which the new mode
       applies, unless a redirect of the hart is taken in it, and no hart
       issues in that cycle. Every active hart waits for its flush-all
     - ``mode_wait.2to1to2``, in which software waits 40 cycles before each
       flush-all and the harness fails any fetch request of a hart between
       the mode change and 6 cycles after its flush-all. The pipe checker
       asserts that no pair issues in the apply cycle
       (``ap_mode_apply_idle``)
     - Runs
   * - A redirect taken during a hart-mode hold has no restart block within
       the repair limit, because its restart address is dropped when the
       mode applies
     - Low
     - The Interface (Execute redirect) names it as the exception to the
       limit
     - No run requires it. ``drain_full.1h.mode`` and the other
       ``drain_full`` runs with a hart-mode change take redirects during the
       hold and carry no repair limit
     - Partly
   * - A conditional branch discovered not taken was inserted into the BTB
       with the fall-through as its target and counter 2, and its status
       became BIASED_T. Every later taken instance needed an execute
       redirect, and the target was never corrected
     - Medium
     - The status steps by the recorded direction. A branch found not taken
       is inserted with counter 1, and a taken COND in either slot takes
       the entry's next PC as its target. A slot 1 target is retargeted only
       when it differs from the recorded one
     - ``disc_first_nt.L``, no misprediction of the branch after warm-up,
       and ``disc_never_taken.L``, never predicted taken by its status
     - Runs
   * - A slot 0 COND whose taken next PC does not fit the 12-bit offset
       keeps its old target. A conditional branch always fits, so this
       needs another branch type at the same offset under an aliased tag
       or rewritten code, and the slot then mispredicts until its way is
       replaced
     - Low
     - None. The slot is not removed, to keep the write rule of slot 0
       simple. It costs mispredictions only
     - Not run
     - Not run
