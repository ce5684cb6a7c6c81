=====================================
Arkabutla-BPU Microarchitecture
=====================================

.. sectnum::

Design
======

Arkabutla-BPU predicts up to two fetch blocks per cycle for up to two harts.
A fetch block starts at its block PC and ends at its first taken branch,
after the second branch slot when the BTB entry carries the end flag, or at
the end of the aligned 32-byte region that holds the block PC. A block
therefore covers halfword offsets ``pc[4:1]`` to at most 15 of one region.
The blocks predicted in one cycle form a pair of one hart: block A and, when
the pair holds two blocks, block B, the block that follows A. A pair whose A
ends taken carries the target block as B, so two taken branches can be
predicted in one cycle.

Prediction is a four-stage pipeline (P0 to P3) on one clock. The PC register
of each hart holds a candidate pair computed in the previous cycle, so no
table read of a pair waits for a lookup made in the same cycle. The L0
predictor gives the next candidate pair in P0, the BTB confirms or corrects
the next PC of each block in P1, and the neural and loop predictors confirm
or correct the directions in P3. A block that leaves P3 is written into the
fetch target queue (FTQ), which issues fetch requests in order and is the
reference for every redirect and retire. The pipeline never stalls. It
carries bubbles, and overrides and repairs flush the younger blocks of one
hart.

Every table is shared by the harts. The hart and, in keyed mode, the hart's
domain key are folded into every index and tag. Histories, return stacks, PC
registers and FTQ halves are per hart. The BTB, the branch status table, the
2D weights, the three SC tables and the indirect table are split by the half
of the block PC (Conventions). The two blocks of a pair always lie in
different halves, so each half of these tables serves at most one block of a
pair.

The table lists the units.

============  ===============================================================
Unit          Contents
============  ===============================================================
akb_pipe      Hart select, candidate pairs, P0 issue, stage valid bits, P1
              and P3 checks, overrides, park registers, commit bus
akb_l0        32-entry fully associative next-block predictor with
              after-next PCs, two lookup ports
akb_btb       2,048-entry 4-way BTB in two halves, far-region table, target
              decode
akb_bfn       Branch status table, 2D and 1D weights, sums, threshold,
              direction selection
akb_sc        Statistical corrector: bias, short and long counter tables,
              SC sums, SC threshold
akb_loop      64-entry 4-way loop predictor
akb_ind       512-entry tagged indirect target predictor in two halves
akb_ras       32-entry return stack per hart with checkpoint restore
akb_hist      H_spec, H_final, snapshots, replica, replay engines, hashes
akb_ftq       FTQ storage, two-lane fetch requests, redirect and retire
              intake
akb_train     Training jobs, 16-entry update buffer, table writes
akb_ctl       APB4 registers, modes, drain, sweep, clock enables, PMU
============  ===============================================================

Conventions
===========

A PC is a 48-bit virtual address with bit 0 zero. Internally it is carried as
``pc[47:1]``, a 47-bit value called P below. The region of a PC is
``pc[47:5]`` and its offset is ``pc[4:1]``. The half of a region is ``pc[5]``
(``P[4]``). The sequential successor of a block is the start of the next
region, ``{pc[47:5] + 1, 5'b0}``. The PC of slot s is
``{pc[47:5], off_s, 1'b0}`` and its length is 2 bytes when the slot is
compressed and 4 bytes otherwise.

The effective key of a hart is KEY0 or KEY1 in keyed mode and zero in shared
mode. Keys and modes change only after a drain (Modes, drain and sweep), so
they are constant while any block predicted under them is in flight.

Branch types use the codes of the table. The same codes appear in the BTB,
the FTQ and the execute redirect port. The redirect port also uses code 0 for
flush and code 7 for flush-all.

======  ==========  ==================================================
Code    Name        Meaning
======  ==========  ==================================================
0       NONE        No branch (FLUSH on the execute redirect port)
1       COND        Conditional branch
2       JUMP        ``jal`` with rd other than x1 and x5
3       CALL        ``jal`` with rd x1 or x5
4       RET         ``jalr`` x0 with rs1 x1 or x5, offset 0
5       IJUMP       Other ``jalr`` with rd x0
6       ICALL       ``jalr`` with rd x1 or x5
7       \--         FLUSH_ALL on the execute redirect port
======  ==========  ==================================================

Branch status values are UNSEEN (0), BIASED_NT (1), BIASED_T (2) and
NON_BIASED (3). Retire outcomes are UNREACHED (0), NOT_BRANCH (1),
NOT_TAKEN (2) and TAKEN (3). Predictor levels are BASE (0), NEURAL (1) and
LOOP (2, neural plus loop). The role of an FTQ entry (``AKB_ROLE_*``) is
ALONE (0) for the only block of a pair, FIRST (1) for A of a pair with two
blocks and SECOND (2) for its B. All encodings and field positions are the
localparams of ``rtl/include/akb_defs.vh``.

A signal name begins with the unit that drives it (``pipe_``, ``l0_``,
``btb_``, ``bfn_``, ``loop_``, ``ind_``, ``ras_``, ``hist_``, ``ftq_``,
``trn_`` or ``ctl_``) and ends with its stage (``_p0`` to ``_p3`` for
prediction, ``_rd`` for redirect, ``_rt`` for retire and ``_tr`` for
training).

Block A is lane 0 and block B is lane 1. Every per-block signal between
units carries both lanes in one vector, lane l at bits ``l*W+W-1:l*W`` for a
field of W bits, so ``pipe_pc_p1[93:47]`` is the PC of B. A stage valid has
two bits, one per lane, and lane 1 is never valid without lane 0. The hart
and the blank bit are one bit per pair, because both blocks of a pair belong
to one hart and a blank pair holds only blank blocks.

Prediction pipeline
===================

Hart select and P0
------------------

akb_pipe holds a PC register and a PC-valid bit per hart. Both are reset to
invalid. A hart becomes valid only through a redirect (normally a flush-all
from the back end after ``ready_o`` rises), which loads its PC register.
In the cycle in which a new hart mode applies (Modes, drain and sweep) both
PC-valid bits are cleared, unless a redirect of the hart is taken in that
cycle. A redirect taken during the hold is therefore lost, and every active
hart of the new mode waits for its flush-all.

A hart is eligible in a cycle when all of these hold:

* it is active in the hart mode, its PC is valid, the hart-mode hold (Modes,
  drain and sweep) is not active and a new hart mode does not apply in this
  cycle,
* it has no redirect accepted in this cycle and is not repairing
  (``hist_repairing``),
* its park register is empty, and the other hart's park register is not full
  while that hart has a free FTQ entry,
* it passes the credit check: free FTQ entries of the hart greater than its
  blocks in P1 to P3, both lanes counted, plus one, or, for the first block
  after a redirect, any number of free entries,
* the training slot does not take this cycle.

The credit check is worked out one cycle ahead and registered. The FTQ gives
the free count of the next cycle for no, one and two commits of the hart
(``ftq_free_cmt_n``), and the pipe counts the blocks that its stages will
hold in the next cycle, kills by redirects and P1 overrides included. The
check is made for each of the three free counts, once with these blocks and
once with none, which is the count after a P3 override of the hart. The
commit valids and the P3 override then pick the result. The registered
result equals the check on the current free count and stage valids in every
cycle.

In one-hart mode only hart 0 is used. In two-hart mode P0 alternates between
the harts. It picks the hart that was not picked last when that hart is
eligible, else the other. Hart 0 is picked first after reset. A restart block
(the first block after a redirect) goes ahead of this order: when exactly one
eligible hart has a restart block waiting, that hart is picked. When both
have, the hart whose redirect was accepted in the earlier cycle is picked.
When both redirects were accepted in one cycle, hart 1 is picked only when
its redirect came from the execute port and that of hart 0 from the decode
port (``ftq_rd_exe_rd`` is 2'b10), otherwise hart 0 is picked. Without this
rule two restarts that become eligible in the same cycle could cost the older
one a cycle of the repair limit.

The picked hart issues a pair: A on lane 0 and, when the pair holds two
blocks, B on lane 1 (Candidate pairs). Both blocks travel P0 to P3 in one
stage slot and take two consecutive FTQ entries of the hart, A first and B
at A's index plus one, wrapping within the hart's half. The pair is issued
with ``pipe_valid_p0``, ``pipe_hart_p0``, ``pipe_pc_p0`` and
``pipe_blank_p0``. Its reads of the BTB and the branch status table are
issued in the same cycle. An override or repair in the same cycle may kill
the pair, and its reads are still issued. The pick is worked out for each of
the four values of the two harts' redirect valids, which then select the
result, so that the late redirect valids reach the PC select through one
multiplexer.

Candidate pairs
---------------

The PC register of a hart holds a candidate pair, computed in the previous
cycle: A's PC, B's PC, a B-valid bit and the cause of a missing B. It is
written in priority order:

1. A redirect accepted for the hart in this cycle loads the redirect's next
   PC as A, with no B and cause RESTART.
2. A P3 override of a block of the hart loads that block's final next PC as
   A, with no B and cause RESTART.
3. A P1 override of a block of the hart loads that block's P1 next PC as A,
   with no B and cause RESTART.
4. A pair of the hart issued in P0 with B loads the L0 pair of A when A hits
   in the L0 and A's L0 next PC differs from B's PC. B is then off the
   predicted path, and P1 discards it (P1 checks).
5. Otherwise a pair of the hart issued in P0 loads the L0 pair of its key
   block when the key block hits in the L0.
6. Otherwise a pair of the hart issued in P0 loads the sequential pair.

The key block is B when the pair issued B, otherwise A. The L0 pair of a
block is C, the L0 next PC of the block's entry, and D, the entry's
after-next PC (L0 entry). B is D when the after-next PC is valid and
``D[5]`` differs from ``C[5]``. Without a valid after-next PC there is no B,
cause L0. With one in C's half there is no B, cause HALF. The sequential
pair is the sequential successor S of the key block and the successor of S,
which always lie in different halves.

Rule 4 lets a taken branch in A that the L0 holds cost no bubble when the
candidate had guessed B as A's sequential successor or as an after-next PC.

A is issued as the candidate holds it. B is issued with A when the candidate
has a B, A is not the first block after a redirect, and the hart passes the
credit check for two blocks: free FTQ entries of the hart greater than its
blocks in P1 to P3, both lanes counted, plus two. Otherwise the pair holds A
alone. The first block after a redirect keeps the credit rule of the
eligibility list (it is issued at any number of free entries and parks when
none is free) and always goes alone, also when it is blank. A candidate
loaded by a P1 or P3 override holds no B and needs the normal credit.

A pair that holds A alone is counted by the cause of its missing B: RESTART
when A is the first block after a redirect, otherwise CREDIT when the
candidate had a B, otherwise the cause held with the candidate.

Training slot
-------------

A free-running two-bit counter counts cycles from reset. While
``trn_level_high`` is set (Update buffer), P0 issues no pair in the cycles
in which the counter is 3, unless a hart whose next block is the first after
a redirect is eligible. The restart block is never held back, so the repair
limit holds. The cycle counts as a prediction lost to training (event
TRAIN_SLOT) when a hart was eligible otherwise.

Blank pairs
-----------

During the initialization sweep and during a drain every issued pair is
blank. A blank pair holds A from the PC register and B, the sequential
successor of A, whatever B the candidate held, under the credit check for
two blocks. The first block after a redirect goes alone as in any pair. A
blank block is sequential, carries no slots, issues no table read, makes no
override, no history or RAS update, no L0 update and no training job. It
passes P1 to P3 and is written into the FTQ with its blank bit set. The
candidate after a blank pair is the sequential pair of its key block.

Stage valid and kills
---------------------

``pipe_valid_p1`` to ``pipe_valid_p3`` are the stage valid registers, one
bit per lane. They do not include kills of the current cycle. A unit that
changes state in a stage must give priority to the events that kill that
stage. A repair of the hart kills P0 to P3 and the park register, a P3
override kills P0 to P2 of the same hart, and a P1 override kills P0 of the
same hart. A discard of B in P1 (P1 checks) removes B alone and kills
nothing in P0. The commit bus (Commit bus and park register) already excludes killed blocks.

P1 decision
-----------

Each block gets its P1 slots, directions, targets and next PC from its own
BTB lookup and its own L0 port. With the block start offset
o = ``pc_p1[4:1]``, the BTB slots are usable as
follows. Slot 0 is usable when the BTB hit, slot 0 is valid and its offset is
o or more. Slot 1 is usable when the BTB hit, its type is not NONE and its
offset is o or more. A slot is "the same slot" in the L0 when the L0 hit and
its entry holds a valid slot with the same index and offset.

The P1 direction of a conditional slot is:

* in BASE mode, bit 1 of the BTB counter,
* otherwise, the L0 direction of the same slot when there is one, else bit 1
  of the BTB counter.

Non-conditional slots are taken. Slot 0 is reached when usable, slot 1 when
usable and slot 0 is not taken. The P1 target of slot 0 is its BTB target. The
P1 target of slot 1 is the return-stack top for RET, the L0 target of the
same slot for IJUMP and ICALL when there is one, and the BTB target otherwise.
The return-stack top that A sees is the top of the hart. The top that B sees
is the one that A's P1 operation leaves: A's return address after a push by
A, the entry below the top after a pop by A, and the top of the hart
otherwise.

The P1 next PC is the target of the first taken slot. Without a taken slot it
is the fall-through of slot 1 (slot PC plus length) when slot 1 is reached and
the end flag is set, else the sequential successor.

P1 drives ``pipe_slot_*_p1``, ``pipe_reach_p1`` and ``pipe_taken_p1`` of
both lanes for the RAS and history updates (Histories).

P1 checks
---------

Each valid, non-blank block of a pair is checked in P1. Two checks follow,
in this order:

1. When B is valid and A's P1 next PC differs from B's PC, B is discarded
   (``pipe_p1_disc_b``), and A becomes the pair's last valid block.
2. When the P1 next PC of the pair's last valid block differs from the A PC
   of the candidate that P0 computed after issuing this pair (also when a
   higher-priority write of the same cycle replaced it in the PC register),
   P1 overrides at that block, and the hart restarts at its P1 next PC.

A discard of B by check 1 therefore needs no override when P0 already took
A's L0 pair by rule 4 of Candidate pairs and A's P1 next PC equals it.

A block with an L0 hit and a BTB miss is checked like any other.
``pipe_p1_override`` is set by check 2 only and ``pipe_p1_disc_b`` by check 1,
with or without check 2. A P1 override kills P0 of the hart. Only surviving blocks update H_spec and the return stack in P1, A
before B.

Both checks compare every candidate next PC of a block before the P1
decision picks one. akb_pipe passes the A PC that P0 computed after the pair
to the BTB (``pipe_expect_p1``). The BTB compares the slot 0 and slot 1
targets of every way with it, and those of lane 0 also with B's PC, beside
the tag compare. The way hit then selects the results (``btb_s0_eq_p1``,
``btb_s1_eq_p1``, ``btb_s0_eq_b_p1``, ``btb_s1_eq_b_p1``), and they are zero
for a lane without a hit. The return-stack, L0 and fall-through candidates
are compared in akb_pipe.

P3 decision
-----------

akb_bfn gives the final direction of each conditional slot of each block by
the first matching row of the table.

====================================================  ===============  ======
Condition                                             Direction        Source
====================================================  ===============  ======
BASE mode                                             BTB counter      0
Status UNSEEN                                         BTB counter      0
Status BIASED_NT or BIASED_T                          the bias         1
NON_BIASED, LOOP mode, loop entry hit and confident   loop prediction  2
NON_BIASED, SC enabled, \|sum\| at most the            SC sign bit of   3
threshold, SC confidence bit of d set                 d
NON_BIASED                                            sum >= 0         3
====================================================  ===============  ======

The status is the one read in P1 for the slot offset. It is recorded with the
block and never re-read, so repair and training do not depend on later status
changes. The final target of slot 1 is the return-stack top carried from P1
for RET (for B, the top after A's operation), the indirect target when akb_ind
hit for IJUMP and ICALL, else the P1 target. Reach, taken and next PC are
computed as in P1 with the final directions and targets.

The block's last halfword offset (end) and the crossing flag (cross) are set
from the slot that ends the block, the first taken slot or, with the end flag,
reached slot 1. For a compressed slot at offset e, end is e. For a 4-byte slot
at offset e below 15, end is e + 1. For a 4-byte slot at offset 15, end is 15
and cross is set, so fetch also supplies the first halfword of the next region.
A block that runs to the region end has end 15 and no cross.

P3 checks
---------

A valid, non-blank block fails its P3 check when its final next PC, its
reach bits or its taken bits differ from its P1 values. P3 takes the first
failing block of the pair:

* When A fails, only A commits and B is discarded. P0 to P2 of the hart are
  flushed, H_spec is loaded with H_final updated by A, the return stack is
  restored from A's checkpoint and A's final operation applied, and the hart
  restarts at A's final next PC.
* When B fails, A and B commit. P0 to P2 of the hart are flushed, H_spec is
  loaded with H_final updated by A and then B, the return stack is restored
  from B's checkpoint (the state after A's P1 operation, which equals A's
  final one because A passed) and B's final operation applied, and the hart
  restarts at B's final next PC.

``pipe_p3_override`` is set in either case.

Commit bus and park register
----------------------------

A P3 block that survives its cycle is committed, written into the FTQ at the
tail of its hart. All P3 side effects in other units (FTQ write, H_final
update, snapshot, replay record, loop counts, L0 update, return stack) are
driven by the commit bus ``pipe_cmt_*`` and by nothing else, and each is
applied lane 0 first. The table lists the fields of the bus.

=====================  =====  ================================================
Signal                 Bits   Content
=====================  =====  ================================================
``pipe_cmt_valid``     2      Committed lanes
``pipe_cmt_hart``      1      Hart of both lanes
``pipe_cmt_idx``       12     FTQ entry of each lane, lane 0 at the tail and
                              lane 1 at the tail plus one
``pipe_cmt_role``      4      Role of each lane
``pipe_cmt_entry``     684    Commit entry of each lane
``pipe_cmt_target``    188    Final target of each slot of each lane
=====================  =====  ================================================

Lane 1's index wraps within the hart's half by the hart mode in force. The
roles are FIRST and SECOND for a committed pair and ALONE otherwise, a parked
block included. Lane 1 of the entry and target fields is zero when lane 1
does not commit. The entry follows the commit entry layout of
``akb_defs.vh`` (``AKB_CE_*`` and ``AKB_CS_*``).

In the commit entry, a slot's valid bit means usable as defined for P1, its
taken bit means reached and taken, and every field of an invalid slot is zero,
as is its half of ``pipe_cmt_target``. A non-conditional slot 1 has source
COUNTER and zero loop fields. A blank block's entry is zero except the blank
bit, the PC, the sequential next PC, end 15 and the RAS checkpoint.
``pipe_p1_override`` and ``pipe_p3_override`` do not include same-cycle kills.

The first block after a redirect may reach P3 when the hart has no free
entry. This happens when a redirect names the youngest entry of a full half.
The block then moves into the hart's park register and commits in the first
cycle in which an entry is free. A park register holds one block, because
such a pair holds one block. The credit check for two blocks leaves two free
entries for a pair of two blocks that reaches P3, so only lane 0 can park. A
P3 override whose block moves to the park register commits nothing in that
cycle, and H_spec is still loaded with H_final updated by that block. The
hart issues nothing while its park register is full, and a redirect of the
hart empties it. The commit bus takes the P3 pair first. A park register
commits in a cycle with a free entry and no P3 commit, hart 0 first when
both wait. The park register lets a second redirect at the youngest entry
restart at once.

Tables
======

The table lists every table, its organization and its implementation.

======================  ==============================  ================================
Table                   Organization                    Implementation
======================  ==============================  ================================
BTB                     512 sets, 4 ways, 64 bits       8 single-port 256 x 64 RAMs, one
                                                        per way and half
Far-region table        16 x 31 bits                    flops
L0                      32 entries                      flops
Branch status table     256 rows x 16 x 2 bits          2 masked 1R1W 64 x 64 RAMs, one
                                                        per half
2D weights              256 rows x 168 bits             2 1R1W 128 x 168 RAMs, one per
                                                        half, each three 128 x 64
                                                        register files
1D weights              36 banks x 256 rows x 14 bits   36 masked 1R1W 64 x 64 RAMs
Threshold               8-bit threshold, 6-bit count    flops, reset
SC bias                 256 rows x 24 bits              2 1R1W 128 x 24 RAMs, one per
                                                        half, flops
SC short, SC long       256 rows x 12 bits each         4 1R1W 128 x 12 RAMs, one per
                                                        table and half, flops
SC threshold            8-bit threshold, 6-bit count    flops, reset
Loop                    16 sets x 4 ways                flops, reset
Indirect                512 x 34 bits                   2 single-port 256 x 34 RAMs, one
                                                        per half
Return stacks           2 x 32 x 47 bits                flops
======================  ==============================  ================================

Halves
------

The BTB, the branch status table, the 2D weights, the three SC tables and the
indirect table are read once per half per cycle, by the block of the pair in that half, with
that block's own PC. Every index of these tables keeps the half ``P[4]`` in
bit 0 (Hashes). The two blocks of a pair, and the two rows of a training
job's reads and writes, always lie in different halves, which the checker
of akb_bfn asserts. Prediction wins every RAM it reads, and a training read
or write goes ahead in a cycle in which prediction does not use that RAM
(Update buffer).

BTB entry
---------

A BTB entry holds the first two branches at or after its block PC. Slot 0
holds only a conditional branch. Slot 1 holds any type. When both are valid,
slot 0 has the lower offset. The table gives the fields of an entry.

==========  =====  ============================================================
Bits        Field  Meaning
==========  =====  ============================================================
63:52       tag    ``akb_btb_tag`` of the block PC
51          end    The block ends after slot 1 because a further branch exists
50          s0v    Slot 0 valid
49:46       s0off  Slot 0 offset
45:34       s0tgt  Slot 0 target, signed halfword offset from the slot PC
33:32       s0ctr  Slot 0 two-bit counter
31          s0cmp  Slot 0 compressed
30:28       s1typ  Slot 1 type, NONE when empty
27:24       s1off  Slot 1 offset
23:4        s1tgt  Slot 1 target, near or far
3           s1far  Slot 1 target is far
2           s1cmp  Slot 1 compressed
1:0         s1ctr  Slot 1 two-bit counter
==========  =====  ============================================================

A near slot 1 target is a signed 20-bit halfword offset from the slot PC.
A far target holds a far-region index in bits 19:16 and target bits 16:1 in
bits 15:0. The far-region table entry holds target bits 47:17. The BTB
encodes slot 1 when training writes it: a target within the near range is
stored near, otherwise the far-region table is searched for target bits
47:17, and on a miss the entry at a round-robin pointer is replaced and the
pointer advances. Training computes the near range check and the
displacement when it builds the job and passes them with the write
(``trn_btb_s1_near``, ``trn_btb_s1_disp``), to keep the subtract out of the
cycle of the write. Overwriting a far-region entry retargets its stale users,
which costs only mispredictions.

The BTB set and tag are ``akb_btb_set`` and ``akb_btb_tag`` of the block PC
(Hashes). Way w of set s is row ``s[8:1]`` of the RAM of way w in half
``s[0]``. Each block of a pair looks up the RAMs of its own half in P0. A
lookup hits on the lowest valid way whose tag matches. A way is valid when
slot 0 is valid or slot 1 is not NONE. On a BTB miss every P1 slot output of
the block is zero.

A training write names a way, or asks for allocation. Allocation takes the
lowest invalid way among the valid-way bits recorded at prediction, else the
way given by bits 1:0 of a 16-bit LFSR. The LFSR is reset to ``16'hACE1``
and advances once per performed allocation, also one that takes an invalid
way: it shifts right and the new bit 15 is ``bit0^bit2^bit3^bit5`` of the old
value. The way is taken from the value before the advance. The far-region
table and its pointer are reset to zero and are not swept. Several entries
can then match, and the search takes the lowest matching index.

L0 entry
--------

An L0 entry holds a tag (hart, ``akb_key_fold8`` of the key, P), the end
flag, two slots, an after-next PC and its valid bit. Slot 0 holds valid,
offset, compressed, a two-bit counter and a 47-bit target. Slot 1 holds
type, offset, compressed, a two-bit counter and a 47-bit target. The L0 has
two match ports: P0 looks up A on port 0 and B on port 1, each against all
32 entries. Only valid lanes of a non-blank pair are looked up. The P1
outputs give each lane's hit and slots. Each port compares the candidate
pairs of both harts (``pipe_hart_pc_p0``), and the hart pick of P0 selects
the matches, so the compare does not wait for the pick. Port 0 also compares
the L0 next PC of every entry with B's PC of both harts' candidates, and
``l0_a_leave_p0`` is set when A hits and its L0 next PC differs from the B
PC of the picked hart's candidate (rule 4 of Candidate pairs).

The L0 next PC of a hit is the target of slot 0 when slot 0 is valid and its
counter bit 1 is set, else the target of slot 1 when slot 1 is not NONE and
is non-conditional or has counter bit 1 set, else the fall-through of slot 1
when the end flag is set and slot 1 is not NONE, else the sequential
successor. The after-next PC is the next PC of the block that followed the
entry's block when the entry was last used (L0 update).

The pseudo-LRU is a 31-bit tree over the 32 entries. Node n has children
2n+1 and 2n+2, and the leaves 31 to 62 are entries 0 to 31. The victim walk
starts at node 0 and goes to the lower-numbered child when the node bit is
0. A touch sets every node on the path to point away from the touched entry.
Every commit hit or write touches the entry. Reset and every sweep cycle
clear the valid bits and the tree, so the first victim is entry 0.

L0 update
---------

The L0 registers the commit bus and applies a commit one cycle later, so a
P0 lookup in the cycle after a commit does not see it. It applies the
committed lanes in order, lane 0 then lane 1. For each lane it searches for
the block's tag again.

* On a hit whose L0 next PC equals the final next PC, the counter of L0 slot
  s moves one step toward the final direction for each block slot s that is
  valid, reached and conditional. Offsets are not compared.
* On a hit whose L0 next PC differs, the entry is rewritten from the block.
* On a miss, and only when the block has a final taken slot, the
  pseudo-LRU victim is written from the block.

Writing an entry from a block copies the BTB slots (valid or present slots,
offsets, types, compressed bits) and the end flag (BTB hit and bit 51 of the
recorded entry) from the commit bus, the
slot targets from ``pipe_cmt_target``, and sets each counter to 2 for a slot
that is reached and taken, else to 1. The L0 P1 outputs give bit 1 of each
slot counter as its direction, for slot 1 of any type.

For each hart the L0 keeps a record: valid and the L0 entry of the hart's
last committed non-blank block, set when that block hit or was written, and
cleared otherwise. Before a committed non-blank block X of hart h is
applied, a valid record of h writes X's final next PC into its entry's
after-next PC and sets its valid bit. An entry write (rewrite or allocation)
clears the after-next valid bit, and so does a counter step that changes the
entry's L0 next PC. A committed blank block clears the record, and so does
an accepted redirect of the hart, after the commit applied in the same
cycle. The sweep clears all records and every after-next valid bit.

When two lanes commit in one cycle, the L0 takes these steps in order: the
record's after-next write with lane 0's final next PC, lane 0's search and
entry update, the record update for lane 0, and the same three steps for
lane 1, which see the state that lane 0 left. Lane 1's search and victim
therefore see lane 0's write. When two steps name one entry, the later one
wins. A record keeps its entry index even when the other hart rewrites that
entry, so an after-next PC can land in an unrelated entry, which costs only
a wrong prediction.

An after-next clear waits for the counter step of its lane, so the L0
writes the clears of an update one cycle after the rest of it. The P0
lookup and the next update read the valid bits with those clears applied,
so a lookup from the second cycle after the commit on sees the whole update.

Branch status table
-------------------

Row r (``akb_bst_row`` of the block PC) holds 16 two-bit statuses, offset o
at bits ``2o+1:2o``. Each half is one RAM of 64 words with two rows per
word. Row r is in the RAM of half ``r[0]``, word ``r[7:2]``, at bits 31:0 of
the word when ``r[1]`` is 0 and bits 63:32 otherwise. Each block of a pair
reads its row in P0 from the RAM of its own half. Every offset of a block
has its status in P1 because the whole row is read in P0.

Weights
-------

A weight is a 7-bit two's-complement value saturating at -64 and +63. The
2D row (``akb_w2d_row``) holds slot s at bits ``84s+83:84s``, with term i at
bits ``84s+7i+6:84s+7i``. Term 0 is the bias and term i (1 to 11) belongs to
global outcome i-1, where outcome 0 is the newest. Row r of the 2D weights is
word ``r[7:1]`` of the RAM of half ``r[0]``, one row per word.

Bank j (1 to 36) of the 1D weights holds 256 rows of 14 bits, slot s at bits
``7s+6:7s`` of the row. Each bank is one 64 x 64 register file with four
bank rows in a word, row l of a word at bits ``14l+13:14l``. Bits 63:56 are
never written. A pair reads one word per bank, ``akb_w1d_word`` of A's 1D
row of depth j, and each block takes its own row of that word,
``akb_w1d_lane`` of its own PC (Hashes). When A and B pick the same row of a
word they share its weights. A training write is masked to the rows it
writes, and a sweep write clears the whole word. Read-during-write of one
row returns the new data through a bypass in the RAM wrapper, as in every
other RAM but for the SC prediction reads, which read the array after the
write.

A bank of 3,584 bits is small enough for the flop mapping of the RAM
wrapper, which asks for the register file through its ``PACKED`` parameter.
The banks are mapped to register files for area. Built from flops, with a
256-to-1 read multiplexer each, the 36 banks made up about three quarters of
the gates of the design, an area that every core carries. The storage report
counts each register file at its full 4,096 bits.

Sums
----

The sum of slot s of a block is

  sum = bias + sum over i of w2d_i * x_i + sum over valid depths j of w1d_j * y_j

with x_i = +1 when global outcome i-1 is taken and -1 otherwise, and y_j = +1
when the outcome stored at recency-stack depth j is taken and -1 otherwise.
An empty depth contributes zero. Every index and the 36 1D terms of both
blocks use the history before the pair, so one word read per bank serves
the pair. The 11 2D terms of A use the global history before the pair. The
11 2D terms of B use that history shifted by A's reached conditional slots
with their P1 directions, slot 0 first, so with both slots shifted A's slot
1 is the newest outcome. If P3 changes a direction of A, B is discarded by
the P3 check.

A block uses the weights when it is valid, not blank, at NEURAL or LOOP
level, and its own status row, read in P0, holds NON_BIASED at one or more
offsets from its start offset ``pc_p1[4:1]`` to 15. A pair reads its 2D rows
and its 36 1D words together in P1 (``bfn_wread_p1``) when A or B uses the
weights. Every sum of a block that does not use them is zero, even when the
pair reads, so BASE level, a blank block and a block with no NON_BIASED
status from its start offset on all have sum zero. A pair that
reads no weights leaves both read ports free for training.

The decision looks at the whole rest of the row rather than at the BTB
slots, because the row arrives from the RAM early in P1 while the BTB slots
follow the tag match late in the cycle. A NON_BIASED status at an offset that
holds no slot of the block costs only a read that was not needed. The 2D and
1D rows reach P2 straight from their RAMs. The indirect read is not gated in
this way, because an indirect write already goes ahead while prediction
reads the other half of the table, and gating would need the BTB slot type,
which is known only after the late tag match.

A sum is a 13-bit signed value. akb_bfn forms the four sums of a pair, each
as a carry-save tree of its 48 terms split across P2 and P3. The threshold
starts at 105 and its training count at 0.

Statistical corrector
---------------------

The statistical corrector (SC, akb_sc) learns, per branch and short context,
where a neural direction of low confidence is wrong, and reverts it there.
It holds three tables of 6-bit signed counters that saturate at -32 and +31.
Each table is split into halves by ``P[4]`` like the 2D weights, and a row
holds the counters of both slots of a block. Row r of a table is word
``r[7:1]`` of the RAM of half ``r[0]``. The table gives the rows.

=====  ================  ======  ====================================================
Table  Row               Bits    Layout
=====  ================  ======  ====================================================
Bias   w2d_row           24      slot s, neural direction d at bits ``12s+6d+5:12s+6d``
Short  sc_short_row      12      slot s at bits ``6s+5:6s``
Long   sc_long_row       12      slot s at bits ``6s+5:6s``
=====  ================  ======  ====================================================

The rows of A hash the global history and path before the pair, the history
of A's other indices. The short and long rows of B hash the global history
and path after A's P1 update, that is shifted by A's reached slots with their
P1 directions (Update function, steps 1 and 2), which is also the history of
B's 2D terms. akb_hist forms both blocks' short and long rows in P1
(``hist_sc_short_p1``, ``hist_sc_long_p1``), and akb_sc forms the bias rows
from the block PCs. A pair reads its SC rows in P1 when it reads its weights
(``bfn_wread_p1``), each block from the RAM of its own half, and the data
arrives in P2. If P3 changes a direction of A, B is discarded by the P3
check, so B's rows never outlive the history they came from.

Because A's reach bits, slot types, offsets and P1 directions arrive late,
akb_hist forms B's rows as the XOR of B's 2D row, a global part, a path part
and the bits that A shifts in. The global part is formed from the registered
history for each pattern of A's slots that shift an outcome and the path part
for each pattern of A's reached slots, with zeros shifted in, and the late
bits only pick the parts and give the at most two new outcomes and two new
path bit pairs. This holds because the rows are linear in the history. Every row that akb_hist hashes, the 1D rows and the SC rows in P1
and at retire, takes registered copies of KEY0 and KEY1, so that no path
runs from a key input to an output. The copies equal the keys for every
non-blank block and every retire of one, because a key changes only at the
end of a drain, and the checker of akb_hist asserts it.

For slot s and neural direction d the SC sum is

  S_d = (2 bias[s][d] + 1) + (2 short[s] + 1) + (2 long[s] + 1)

a 9-bit signed value that is odd, so never zero. In P2 akb_sc forms, for
each block, slot and d, the sign bit (S_d > 0) and the confidence bit
(\|S_d\| at least the SC threshold held at the start of the P2 cycle), and
registers these 16 bits of the pair into P3 (``sc_sign_p3``,
``sc_conf_p3``, block l, slot s and direction d at bit ``4l+2s+d``). No part
of the SC sum lies in P3. The bits of a block that did not read are not
used.

In P3 akb_bfn takes d as the sign of the neural sum (d = 1 when sum >= 0)
and marks the sum as of low confidence when \|sum\| is at most the threshold
held at the start of the P3 cycle, using adds beside the final add of the
sum. The SC row of the P3 decision then applies to a NON_BIASED slot when
the SC is enabled (CTRL, applied as ``ctl_sc_en``), the sum is of low
confidence and the confidence bit of d is set: the slot takes the sign bit
of d. The SC changes the direction when that sign differs from d. A
confident loop entry decides ahead of the SC.

Every valid conditional slot with a NON_BIASED status, in a non-blank block
at NEURAL or LOOP level, records three bits in its FTQ entry: the sign and
confidence bits of its d (``AKB_CS_SCS_BIT``, ``AKB_CS_SCC_BIT``), also when
the SC is disabled or the loop decided, and whether the SC changed its
direction (``AKB_CS_SCF_BIT``). The three bits are zero in every other slot.
The SC threshold starts at 32 and its training count at 0. Training is given
in SC rule.

The table gives the signals between akb_sc and the other units. Per-block
fields carry lane l at bits ``l*W+W-1:l*W``, and a row is 8 bits with the
half in bit 0.

=====================  ====  ============  ==============================================
Signal                 Bits  From, to      Meaning
=====================  ====  ============  ==============================================
hist_sc_short_p1       16    hist, sc      Short rows of A and B in P1
hist_sc_long_p1        16    hist, sc      Long rows of A and B in P1
sc_sign_p3             8     sc, bfn       S_d > 0, bit ``4l+2s+d``
sc_conf_p3             8     sc, bfn       \|S_d\| at least the SC threshold, bit
                                           ``4l+2s+d``
ctl_sc_en              1     ctl, bfn      Applied SC enable
bfn_scs_p3             4     bfn, pipe     Recorded sign bit of d, bit ``2l+s``
bfn_scc_p3             4     bfn, pipe     Recorded confidence bit of d, bit ``2l+s``
bfn_scf_p3             4     bfn, pipe     The SC changed the direction, bit ``2l+s``
hist_sc_short_rt       16    hist, train   Short rows of the retiring lanes
hist_sc_long_rt        16    hist, train   Long rows of the retiring lanes
trn_sc_rvalid          2     train, sc     Lanes of the training read, with
                                           ``trn_bfn_rd1_valid`` and granted by
                                           ``bfn_rd1_grant``
trn_sc_bias_row        16    train, sc     Bias rows of the training read
trn_sc_short_row       16    train, sc     Short rows of the training read
trn_sc_long_row        16    train, sc     Long rows of the training read
sc_bias_rdata_tr       48    sc, train     Bias rows read, the cycle after the grant
sc_short_rdata_tr      24    sc, train     Short rows read
sc_long_rdata_tr       24    sc, train     Long rows read
trn_sc_we              2     train, sc     Lanes that write their SC rows at the commit
trn_sc_wbias_row       16    train, sc     Bias rows written
trn_sc_wshort_row      16    train, sc     Short rows written
trn_sc_wlong_row       16    train, sc     Long rows written
trn_sc_bias_wdata      48    train, sc     Bias row data
trn_sc_short_wdata     24    train, sc     Short row data
trn_sc_long_wdata      24    train, sc     Long row data
trn_sc_theta_we        1     train, sc     SC threshold and count written
trn_sc_theta           8     train, sc     New SC threshold
trn_sc_tc              6     train, sc     New SC count
sc_theta               8     sc, train     SC threshold
sc_tc                  6     sc, train     SC count
=====================  ====  ============  ==============================================

akb_sc also takes the P1 pair (``pipe_valid_p1``, ``pipe_hart_p1``,
``pipe_pc_p1``, ``pipe_blank_p1``), ``bfn_wread_p1``, ``bfn_rd1_grant``, the
level, keys and sweep of akb_ctl, ``clk`` for its threshold and the gated
neural table clock for its RAMs. The SC events leave akb_pipe (SC_CHANGE)
and akb_train (SC_RIGHT, SC_WRONG) with their other events.

Each SC half is an akb_ram_1r1w of 128 words that maps to flops. In P1
akb_sc hashes the bias rows from ``pipe_pc_p1`` and picks, for each half, the
rows of the block in that half. These rows arrive late in P1, and the
prediction read uses the late read of the wrapper (``LATE_READ``), which
registers the row and the read enable at the end of P1 and reads the array
in P2, after the write of the P1 cycle has landed. A training read goes
through the read multiplexer ahead of the data register, with a write of the
read row bypassed into it. The data register takes the data of a prediction
read one cycle later and holds the data of the last read over cycles without
a read. The P2 sums see the data of the last read of either kind.
The grant of a training read excludes a prediction read in the same cycle.
A training read takes the half of each lane from bit 0 of that lane's rows.
akb_train takes its rows from the data register (``sc_*_rdata_tr``), which
keeps the array read out of the training cycle, and the data is valid in the
cycle after the grant only.

The low-confidence test of akb_bfn adds the threshold, and its complement,
to the carry-save pair of the sum with one more full-adder level, so the two
sign bits of sum + threshold and sum - threshold - 1 come one full-adder
level after the sign of the sum. Every row of the decision but the neural
rows is settled from early inputs, as are the SC changes for either sign, and
the direction is formed for each of the four values of the sign and the
low-confidence bit. These two bits then select it (``bfn_dir_p3``).

Loop entry
----------

A loop entry holds valid, a 10-bit tag, the loop direction (dir), a 10-bit
trip count and a two-bit confidence. Entry id = 4 x set + way. Set and tag are
``akb_loop_set`` and ``akb_loop_tag`` of the slot PC. A lookup hits on the
lowest valid way with a matching tag. The table is read in P1 for the usable
conditional slots of both blocks of the pair, after that cycle's training
write. Lookups happen only in LOOP level, and a miss gives zero entry,
direction and prediction. The lookups of a pair are taken in the slot order
A0, A1, B0, B1. A slot whose lookup hits an entry that the lookup of an
earlier slot of the same pair also hit reports a miss: no loop override, no
recorded hit and no count update. This holds for two slots of one block as
well as for a slot of B after a slot of A, and the earlier slot filters the
later one whether or not it is reached. The first slot of the pair that hits
an entry keeps its hit, so a pair moves the count of an entry at most once.

The entry is confident when the confidence is 3 and the trip count is not
zero. The prediction uses the hart's speculative count c of the entry in
H_final as it stands in P3, before the commit of the same cycle: the loop
exits (direction not dir) when c equals the trip count, and continues (dir)
otherwise.

The trip compare is made in P2, one cycle ahead of the prediction. akb_hist
reads for each slot the count of the entry that its lookup selected from
H_final of the pair's hart as it stands in the P2 cycle. akb_loop compares
the trip count with that count, with the count plus one (saturating at
1,023) and with zero, and registers the three results. In the same cycle it
registers the change that the commit bus makes to that entry when the
commit belongs to the pair's hart: one more when the committed slot that hit
the entry continued the loop, zero when it left it. In P3 the prediction
takes the result that matches the change, or the compare with the count
itself when the commit belongs to the other hart, nothing commits, or the
commit does not touch the entry. Because a pair moves an entry at most once,
one change covers a whole commit. The table lists the signals between the
units.

======================  =====  ===============================================
Signal                  Bits   Content
======================  =====  ===============================================
``loop_id_p2``          24     Entry selected by the lookup of each slot, way 0
                               of the set on a miss, before earlier hits of
                               the pair are dropped
``hist_loop_cnt_p2``    40     Count of that entry in H_final of the hart of
                               the P2 pair, per slot
``loop_pred_p3``        4      Prediction of each slot, zero without a hit
======================  =====  ===============================================

Only the commit of the older pair can change H_final of a pair's hart
between the pair's P2 and P3 cycles. A redirect kills every stage of its
hart, and the first pair after it reaches P2 only after the flush-all load
or the last replay step. A parked block has no block of its hart behind it.
A P3 override kills the P2 pair of its hart, and the H_spec that it loads
holds no counts. A commit of the other hart changes only that hart's
counts.

Indirect entry
--------------

An indirect entry holds an 11-bit tag (bits 33:23), target bits 21:1
(bits 22:2) and a two-bit counter (bits 1:0). Entry i is row ``i[8:1]`` of
the RAM of half ``i[0]``. The index is ``akb_ind_idx`` of the block PC and
the path history before the pair, formed in P1. The table is read in P2,
only for a block whose P1 slot 1 is a usable IJUMP or ICALL, and its tag,
``akb_ind_tag`` of the block PC, is compared in P3. Lane l reads in P2 when
it was valid in a non-blank P1 pair with such a slot 1 in the previous cycle
and ``pipe_valid_p2[l]`` is set, so kills of the read cycle itself do not
stop the read. A lane that did not read gives no hit and a zero entry. The
predicted target is ``{pc[47:22], target}``.

An entry has no valid bit. A tag of zero marks an empty entry instead:
``akb_ind_tag`` replaces a hash value of zero by one, so the zero tag that
the sweep writes never hits.

Return stack
------------

Each hart has 32 entries of 47 bits and a 5-bit pointer to the top entry.
A push increments the pointer and writes the return address. A pop decrements
the pointer. Both wrap silently. The return address of a call in slot s is
the slot PC plus its length.

In P1 the return stack applies A's operation, then B's. A return in B after
a call in A therefore takes A's pushed address, and a pop of A followed by a
push of B writes B's address at the entry that A popped.

Each block carries its checkpoint: the pointer and the top entry before its
own operation. A's checkpoint is the stack before the pair. B's checkpoint
is the stack after A's P1 operation, taken whenever lane 0 is valid and not
blank: the pointer plus one and A's return address after a push, the pointer
minus one and the entry below the top after a pop, else the pointer and the
top. A restore writes the checkpoint entry back at the checkpoint pointer
and sets the pointer.

The P1 discard of B and the P3 override arrive late in the cycle. Each entry
therefore forms its next value from the redirect, A's push and the P3
restore first, and the late outcomes act at the last two levels of its
select. The override picks the P3 restore, and the discard clears the select
of B's entry, which then keeps its value. The entry selects decode the
pointer and checkpoint registers, and the P3 return address of each slot is
formed before its taken bit picks it.

Hashes
======

Every index and tag is a function of ``rtl/include/akb_hash.vh``. The table
defines them, with P the block PC bits 47:1, K the effective key and h the
hart.

==============  ==================================================================
Function        Definition
==============  ==================================================================
key_fold8       ``K[7:0]^K[15:8]^K[23:16]^K[31:24]``
key_fold9       ``K[8:0]^K[17:9]^K[26:18]^K[31:27]``
key_fold11      ``K[10:0]^K[21:11]^K[31:22]``
key_fold12      ``K[11:0]^K[23:12]^K[31:24]``
pc_fold8        ``P[7:0]^P[15:8]^P[23:16]^P[31:24]^P[39:32]^P[46:40]``
pc_fold9        ``P[8:0]^P[17:9]^P[26:18]^P[35:27]^P[44:36]^P[46:45]``
path_fold8      ``H[7:0]^H[15:8]^H[23:16]^H[31:24]`` of the path H
path_fold9      ``H[8:0]^H[17:9]^H[26:18]^H[31:27]``
half9 (x)       ``{x[8:5], x[3:1], x[0]^x[4]^P[4], P[4]}`` of a 9-bit fold x
half8 (x)       ``{x[7:5], x[3:1], x[0]^x[4]^P[4], P[4]}`` of an 8-bit fold x
btb_set         half9 of ``P[8:0]^P[17:9]^key_fold9^{h,8'b0}``
btb_tag         ``P[20:9]^P[32:21]^P[44:33]^P[46:45]^key_fold12^{h,11'b0}``
bst_row         half8 of the fold of R = P[46:4] in 8-bit chunks
                ``^key_fold8^{h,7'b0}``
w2d_row         half8 of ``pc_fold8^key_fold8^{h,7'b0}``
w1d_row (j)     ``w2d_row^tag[7:0]^{tag[11:8],4'b0}^pos^(37j mod 256)^path_fold8``
w1d_word (j)    ``w[7:2]^{4'b0,w[1:0]}`` with w the w1d_row (j) of A
w1d_lane        ``P[1:0]^P[3:2]^P[5:4]^P[7:6]^P[9:8]`` of the block's own PC
ind_idx         half9 of ``pc_fold9^path_fold9^key_fold9^{h,8'b0}``
ind_tag         ``P[19:9]^P[30:20]^P[41:31]^P[46:42]^key_fold11^{h,10'b0}``, zero replaced by one
loop_set        ``Q[3:0]^Q[7:4]^key_fold8[3:0]^{h,3'b0}`` of the slot PC Q
loop_tag        ``Q[17:8]^Q[27:18]^key_fold8^{h,9'b0}``
sc_mix (x)      ``{x[7:5], x[3:1], x[0]^x[4], 1'b0}`` of an 8-bit fold x
sc_short_row    ``w2d_row^sc_mix({1'b0, G[3:0], 3'b0})`` of the global history G
sc_long_row     ``w2d_row^sc_mix(G[7:0]^G[15:8]^{F[3:0], F[7:4]})`` with F the
                path_fold8 of the path
rs_tag          ``Q[11:0]^Q[23:12]`` of the slot PC Q
path_bits       ``Q[1:0]^Q[3:2]``
==============  ==================================================================

Narrower chunks are zero-extended on the left. half9 and half8 keep the
half ``P[4]`` in bit 0 and fold bit 4 of the fold, which the index drops,
into the bit above, with ``P[4]`` taken out, so that blocks that start at
different offsets of one region keep different BTB sets and 2D rows. In
w1d_row, tag and pos are the tag and position count at depth j, and the path
is the path history before the pair. The 1D row of a block within its bank is
``{w1d_word(j), w1d_lane}``, a 14-bit row of the pair's word.

Histories
=========

History state
-------------

Each hart has the state of the table. H_spec, H_final, each snapshot and the
retired-path replica hold all of it, except that H_spec holds no loop counts.

================  ==========================================================
Part              Content
================  ==========================================================
Global            16 newest conditional outcomes, bit 0 newest
Path              32 bits, two bits per reached slot, bits 1:0 newest
Recency stack     36 entries of valid, 12-bit tag, outcome, 8-bit position
Loop counts       10-bit speculative iteration count of each of 64 entries
================  ==========================================================

The state vector layout (``AKB_HST_*``) puts the global history at bits 15:0,
the path at bits 47:16, and depth d (1 to 36) of the stack at bits
``48+22(d-1)+21:48+22(d-1)``, with valid at bit 21, tag at bits 20:9, outcome
at bit 8 and position at bits 7:0 of the entry.

Update function
---------------

A block updates a history with its reached slots in slot order, and a pair
updates it with A's slots and then B's. For each reached slot with direction
t, status st and slot PC Q:

1. When the slot is conditional, t is shifted into the global history, every
   valid stack entry's position increases by one and saturates at 255, and,
   when st is NON_BIASED, the branch moves to the front of the stack: the
   shallowest valid entry with tag ``rs_tag(Q)`` is removed, every entry above
   it moves one depth deeper (all of them, and depth 36 falls out, when there
   is no match), and depth 1 becomes valid with tag ``rs_tag(Q)``, outcome t
   and position 0.
2. ``path_bits(Q)`` is shifted into the path, for every slot type.
3. In H_final and the replica only, when the slot recorded a loop hit on
   entry e with direction dir, the count of e becomes count + 1 (saturating at
   1,023) when t equals dir, and 0 otherwise.

Only slots known to the prediction enter a history. A branch that a redirect
reports at an offset without a slot never does.

Copies
------

H_spec is read in P1 and updated in P1 with the P1 directions and the
statuses read in P1 (UNSEEN in BASE mode), A's slots then B's, up to four
branch updates per cycle. H_final is updated by the commit bus with the final
directions, lane 0 then lane 1. Which source drives lane 0 of the bus is known
late in the cycle, from the FTQ room and the redirects, so akb_hist does not
read the history fields of the bus for this update. It takes lane 1 from the
P3 block, and lane 0 from the P3 block or from its own copy of the hart's
parked block, loaded with ``pipe_park_load``. The registered park valid of the
hart (``pipe_park_valid``) picks the copy, because a full park register holds
the only block of its hart in flight. The lane 1 commit valid then picks the
result of the pair or of lane 0 alone. In the loop counts of this update no
two slots hit one entry (first-hit filter of P2), so each entry only adds one,
clears or keeps its count. A P3 override loads H_spec with H_final
updated by the blocks that the override commits or parks, in the same cycle
(P3 checks). The replica is updated at retire, one retired block after the
other in lane order, so it equals the history before the hart's oldest held
entry. Priority on H_spec is repair, then P3 override, then the P1 update.

Snapshots
---------

A snapshot of H_final, loop counts included, is taken when the commit bus
writes an entry whose index is a multiple of the snapshot interval (8), before
that block's update. A snapshot at lane 1's entry holds H_final after lane
0's update. Snapshot n belongs to entries ``8n`` to ``8n+7``, so in two-hart
mode hart 0 uses snapshots 0 to 2 and hart 1 snapshots 3 to 5. The interval
is a parameter that divides the half size.

Replay record
-------------

akb_hist keeps, for every FTQ entry, the inputs of the update function: per
slot the reach bit, type class (conditional or not), direction, status,
rs_tag, path_bits and the loop hit, entry and direction. It is written by
both lanes of the commit bus and corrected by redirects (Correction of entry
k).

Fetch target queue
==================

Entries and roles
-----------------

The FTQ has 48 entries. In two-hart mode hart 0 holds entries 0 to 23 and
hart 1 entries 24 to 47. In one-hart mode hart 0 holds all 48, and these are
its half in the rules of this specification. The FTQ takes the two writes
of the commit bus in one cycle, lane 0 at the tail of the hart and lane 1 at
the next entry. Each entry
records its role from ``pipe_cmt_role``. When a SECOND is discarded while its
FIRST is held, the FIRST becomes ALONE (Discard).

Fetch requests
--------------

The fetch port offers up to two consecutive unfetched entries of one hart
per cycle, the older on lane 0, each with its role. In two-hart mode one
hart is offered per cycle, alternating among the harts with unfetched
entries.

The request is loaded one cycle ahead. A hart's unloaded entries are its
stored entries not yet loaded followed by the lanes it commits in the same
cycle, so an entry committed in one cycle can be offered in the next. When
lane 0 is not accepted, the request stays, and an empty lane 1 is filled from
the same hart. When lane 0 is accepted and lane 1 is not, lane 1 moves to
lane 0 and lane 1 is refilled from the same hart. Otherwise a new request is
picked: the hart other than that of the last new request when both harts
have an entry (hart 0 first after reset), else the hart that has one, with
its two oldest unloaded entries. A hart whose redirect port register is
valid loads nothing in that cycle. A held request keeps its fields, role
included.

Redirects and repair
====================

Intake
------

Decode and execute redirects are registered at the port (cycle 0) and
processed in cycle 1. A redirect names a hart, an FTQ entry k and a halfword
offset. It is accepted when all of these hold:

* ``ready_o`` was high in cycle 0,
* it is a flush-all, or entry k is held by the hart,
* the hart has no accepted redirect whose window is open, or this one is a
  flush-all, or it is older than the accepted one.

The window of an accepted redirect stays open until the first fetch request of
the hart that is accepted (valid and not stalled) in a later cycle. The
acceptance rules are applied to each port before the same-hart arbitration, so
a dropped redirect never blocks the other one. This drops a late redirect from
the wrong path. When decode and execute name the same hart in one cycle, a
flush-all wins, otherwise the older instruction wins by FTQ order from the
head and then by offset, and execute wins a tie. Redirects of different harts
are independent. A redirect accepted during a repair restarts the repair.

The port valids are registered per hart. The hold, window and order checks
are evaluated for both harts at once by comparing entry k with the head, the
tail and the window entry of each hart, rather than by subtracting positions
from the head. The two forms agree for every index inside the hart's half,
and an index outside it is never held. A hart's redirect valid is the OR of
the checks of its two ports, so it does not wait for the arbitration.

A decode redirect of kind NOT_BRANCH reports that a predicted-taken slot is no
branch. Its next PC is the following instruction. A decode redirect of kind
JUMP reports a direct jump (a call when the call flag is set) that was not
predicted taken. An execute redirect reports a direction or target that
differs from the prediction, a branch with no slot, or a flush (type 0) or
flush-all (type 7).

Discard
-------

An accepted redirect of hart h discards every entry of h younger than k, every
block of h in P0 to P3 and the park register of h. A flush-all discards every
entry of h. Discarded entries are never fetched, retired or trained.

A redirect accepted at a FIRST, other than a flush-all, discards its SECOND
and makes the FIRST ALONE at the end of the accepting cycle. A flush-all
whose hart, after the retire of the same cycle, holds a SECOND as its oldest
entry raises ``ftq_bdisc_rd`` for the training unit, because the FIRST has
retired and its SECOND is discarded (Held parts).

Correction of entry k
---------------------

Entry k is corrected so that it ends at the redirected instruction at offset
o. Its next PC becomes the redirect's next PC. Its slots change by these
rules, in the FTQ and in the replay record alike:

* a slot with an offset above o is removed (unreached),
* a slot at offset o is removed when the redirect marks no branch
  (NOT_BRANCH or FLUSH), else its direction becomes the redirect direction
  (taken for a decode JUMP),
* a slot below o is unchanged.

A branch at offset o with no slot (execute redirect of a branch type, or a
decode JUMP) is stored as the entry's discovered branch (offset, type,
compressed, taken) for training. It enters no history. An entry holds at
most one discovered branch. A correction at offset o removes one at o or
above, and a branch at o with no slot replaces it.

Repair
------

Repair restores H_spec, H_final and the loop counts of hart h from a base and
replays held entries up to and including k. Let b be ``k`` rounded down to a
multiple of the snapshot interval. The base is snapshot ``b / 8`` when entry b
is held, that is unless b < head <= k in index order. Replay then covers
entries b to k. Otherwise the base is the replica and replay covers head to k.
Either way at most 8 entries are replayed. The table gives the steps of a
repair by cycle.

==========  ==================================================================
Cycle       Action
==========  ==================================================================
0           Redirect valid at the port
1           Redirect accepted. Stages, park register and younger entries of
            the hart discarded. Entry k corrected. RAS restored from entry k's
            checkpoint and the corrected operation applied. The base is
            chosen with the head after this cycle's retire and loaded into
            H_final with its loop counts, the replica being taken after that
            retire
2 to 5      Two entries (at most four branch updates) replayed per cycle
            into H_final, loop counts included. The last step also loads
            H_spec, and the redirect target can be selected in P0 in the same
            cycle
==========  ==================================================================

``hist_repairing[h]`` is high from cycle 2 until the cycle before the last
replay step, and never for a replay of one or two entries or for a flush-all.
The target enters P0 in the first cycle after the accepting cycle in which the
hart is not repairing, so at most 5 cycles after cycle 0 with 8 entries and 2
cycles with one or two. A block that enters P0 in the cycle of the last step
reaches P1 after H_spec is loaded, and P0 reads no history. When both harts
finish a repair in the same cycle, the second one to be picked still enters P0
within 6 cycles, which is the specification's limit at any FTQ occupancy.
Replay starts in cycle 2 rather than in the accepting cycle because redirect
arbitration, base selection and four branch updates do not fit in one
2.604 ns cycle. For the same reason a replay step computes its four branch
updates at once rather than one after another: every branch is matched
against the stack held in H_final, the first branch of each tag removes the
shallowest matching old entry, a branch whose tag a later branch repeats
leaves no entry, and the kept old entries are compacted below the new ones.
The result equals the update function applied slot by slot.

A flush-all loads H_spec, H_final and the loop counts from the replica in
cycle 2, after any retire of cycle 1, and replays nothing. The hart can issue
in cycle 2.

After a flush-all the tail of the hart equals its head.

Return stack repair
-------------------

The FTQ gives the RAS operation of an entry as 0 (none), 1 (push) or 2
(pop). The corrected RAS operation of entry k, which a redirect other than a
flush-all applies after restoring entry k's checkpoint, is a push of the
instruction PC plus its length for a taken CALL or ICALL (or a decode JUMP
with the call flag), a pop for a taken RET, and none otherwise. A P3
override restores the stack as given in P3 checks.

A flush-all restores the checkpoint of the oldest discarded block. This is
the head entry when the hart holds entries after the retire of the same
cycle, that is the entry after the retired blocks. Otherwise it is A of the
hart's pair in P3, else A of its pair in P2. A pair in P1 checkpoints the
current stack, so otherwise the stack is left unchanged. A wrong-path pop
below the checkpoint followed by a push can corrupt a deeper entry that no
checkpoint restores. The model follows the same rule.

Retire and training
===================

Retire
------

Retire is registered at the port and processed in the next cycle. A retire
transfer carries one block on lane 0, or the two blocks of one pair, the
FIRST on lane 0 and its SECOND on lane 1. A pair's A may retire alone and
its B in a later transfer, on lane 0. Each lane gives the outcome of each
slot of its entry as it stands after its last redirect.

Lane 0 must name the head entry of its hart. Lane 1 is taken only with lane
0, naming the entry after the head, with a FIRST at the head. A lane that
breaks these rules is ignored and fires the bound checker. When only lane 1
is ignored, lane 0 retires alone. On the FTQ's retire outputs (``ftq_rt_*``)
every field of a lane that does not retire is zero.

A retire of a blank entry frees it and does nothing else. For other entries
the replica is updated with the recorded slots, lane 0 first, using the
retire outcomes as directions and skipping UNREACHED and NOT_BRANCH slots. A
flush-all and a retire of the same hart in one cycle are applied retire
first, so the flush-all's checkpoint is that of the entry after the retired
blocks, if any (Return stack repair). The interface rules out a retire in
the same cycle as a redirect of the same hart that names the same entry
(other than a flush-all), so the retire of a corrected entry is processed at
least one cycle after its correction and there is no hold queue.

Training job
------------

A training job holds one block or the two blocks of a pair, A on lane 0 and
B on lane 1. A block retired with role ALONE forms a job alone. When a FIRST
retires with its SECOND, the job holds both. When a FIRST retires alone, its
part is held until its SECOND retires. A job is created in the cycle in
which its retire is processed, or one cycle later when that retire waits in
the skid register (Held parts).

A slot takes part in training when its valid bit is set and its outcome is
NOT_TAKEN or TAKEN (a resolved slot). The reach bit is not used. Outside the
sweep, a job is created when a lane with a non-blank entry has work of at
least one of these kinds:

* status work, when the level is not BASE and a resolved conditional slot has
  a recorded status of UNSEEN, or a biased status opposite to its outcome, or
  the entry has a conditional discovered branch,
* weight work, when the level is not BASE and a resolved conditional slot
  trains by the weight rule below, with the threshold as it is at creation,
* loop work, in LOOP level, for a resolved conditional slot with a
  NON_BIASED recorded status that has a recorded loop hit, or no hit and a
  wrong final direction,
* SC work, when the level is not BASE and a resolved conditional slot with a
  NON_BIASED recorded status trains by the SC rule below,
* a BTB write, when the BTB entry built by the rules below differs from the
  recorded one,
* an indirect write, when the indirect entry built by the rules below differs
  from the recorded one.

Every work decision of the job, the threshold included, is made in the cycle
in which the job is created. Each lane uses the level captured at its own
retire and the key in force when the job is created. The job enters the
buffer two cycles after it is created, and JOB_CREATED is counted once per
job, in the cycle in which it enters the buffer.

A resolved slot whose recorded status is NON_BIASED, whose sign was right and
whose magnitude was above the threshold, or whose recorded status was biased
in the direction of its outcome, changes nothing and creates no work. This
keeps the read ports free for the few jobs that change a row.

The job captures the entries, the outcomes, the discovered branches, each
lane's short and long SC rows as akb_hist gives them at that lane's own
retire, and
from the replica before A's update: the 36 1D rows, the stack valid and
outcome bits, the 11 newest global outcomes, the indirect index and the loop
counts of the recorded loop entries. B's stack bits, 1D word, path and every
index use this history before A. B's 2D terms use the 11 global outcomes
shifted by each valid conditional slot of A whose outcome is NOT_TAKEN or
TAKEN, slot 0 first.

The job applies the rules below slot by slot in the order A slot 0, A slot
1, B slot 0, B slot 1, threshold steps included, and commits every table
write of akb_bfn and akb_loop in one cycle. Each lane with status work reads
and writes its own status row, and each lane with a training slot its own
2D row. The job reads one word per 1D bank, the word of the pair
(``akb_w1d_word`` of A's row). A 1D bank is written when any slot trains and
its depth is valid, with a mask that holds the row of each lane with a
training slot. When A and B share the row both updates land in it, A's
first. A job carries up to two BTB writes, two indirect writes and the loop
updates of all four slots.

Held parts
----------

A FIRST retired alone is captured with the replica before it (1D rows,
stack bits, global history, path and loop counts) and held, one part per
hart. The job of the pair is created when its SECOND retires. A SECOND
retired with no held part is ignored, and the checker of akb_train fires.

When the SECOND is discarded by an accepted flush-all, the FTQ raises
``ftq_bdisc_rd`` for the hart and the held part forms a job of A alone.
Cycles are counted from the discard, cycle 0 being the cycle in which
``ftq_bdisc_rd`` is raised. The part creates its job in cycle 0. A part
enters the job build in cycle 0, and a retire that forms a job by its role
enters the build or the skid register, in both cases with or without work.
The job exists only when a lane has work. When the
parts of both harts are discarded in the same cycle, the part of hart 0
creates its job in cycle 0 and the part of hart 1 in cycle 1. A part's job
goes ahead of the skid register and of the retire of the same cycle, so it
comes before every later job of its hart. A FIRST retired alone in the cycle
in which ``ftq_bdisc_rd`` of its hart is raised forms a job of A alone, as
an ALONE block does.

The job builder creates at most one job per cycle. A retire that forms a job
in a cycle in which a held part creates its job, or in which the skid
register is full, is placed in the skid register. The register holds one
retire transfer with everything its job needs: its blocks, a held part that
its SECOND joins, the level captured at the retire and the replica as it
stood before the transfer. The replica itself is updated at the retire as
usual, and the retire port has no ready, so the back end is never stalled.
In a cycle in which no held part creates a job, the skid register creates
its job and the retire of that cycle, if it forms a job, takes its place.
The skid register is never full in a cycle in which a held part creates its
job, which the checker of akb_train asserts, so a retire in the skid
register creates its job exactly one cycle after its retire is processed.
Each later retire that forms a job is also delayed by one cycle, until a
cycle in which no retire forms a job empties the register. The cycle in
which a job leaves the skid register is its creation cycle for every rule of
Training job.

The sweep and a reset clear the held parts and the skid register.
``trn_empty`` stays low while a part is held or the skid register is full,
so a drain waits for their jobs.

Update buffer
-------------

Jobs wait in a 16-entry buffer and complete in creation order. The read window
is the oldest uncommitted job and the next uncommitted job. A job with status
work reads its status rows on the P0 read port, granted (``bfn_rd0_grant``) in
a cycle with no sweep in which no half that the job reads is read by a P0
block of the pair (valid, not blank, at NEURAL or LOOP level). A P0 read of
the other half does not hold the grant back. A job with weight work or SC work
reads its 2D rows, its 1D words and its SC rows on the P1 read port, granted
(``bfn_rd1_grant``) in a cycle with no sweep in which the P1 pair reads no
weights, because every weight read uses all 36 1D banks and the SC tables.

Each port serves the oldest job when it still needs the port and the next
job otherwise, so the two reads of one job can be granted in either order or
in the same cycle, and the next job can read ahead of the oldest job's
commit. Data arrives in the cycle after the grant. The read data of a job
lane that was not requested is undefined, and the 1D read data is the whole
word of each bank. A read of a word written in the same cycle returns the
new data under the write mask and the old data elsewhere.

A job commits in the first cycle in which it is the oldest uncommitted job
and holds every read it needs: in that cycle it writes the status rows, the
2D rows, the 1D words, the SC rows, its loop updates, the threshold and the
SC threshold. A job's read data
reflects every earlier job's writes, including a commit of the oldest job
after the next job's read. A job without status, weight or SC work
commits without reads. A job leaves the buffer when its last write is done.

Each lane with status work writes its status row, with the mask set at the
offsets of its status work. Each lane with a training slot writes its 2D
row, and 1D bank j is written as given in Training job. The threshold and
its count are written by every job in which a slot trains. Each lane with a
slot that trains the SC writes its three SC rows whole, and the SC threshold
and its count are written by every job with SC work.

The BTB and indirect writes of committed jobs follow in commit order, the
first of them in the cycle after the commit at the earliest. The BTB port
takes a job's lane 0 write before its lane 1 write, and so does the indirect
port. The writes of the next committed job start after every write of the
job before it is done. A BTB write goes to the RAM of its way in half
``set[0]``, and it is done in a cycle in which no valid lane of a non-blank
P0 pair, killed or not, lies in that half and there is no sweep
(``btb_wr_ready``). An indirect write goes to the RAM of half ``index[0]``,
and it is done in a cycle in which P2 does not read that RAM
(``ind_wr_ready``). A write therefore goes ahead while prediction reads the
other half of its table. The writes leave from registers that hold the
oldest committed job's BTB and indirect fields. These registers load the
next job one cycle ahead, so they add no cycle to the write. The commit
fields of the oldest uncommitted job are read through a one-hot copy of its
buffer index, which is registered with the order queue's read pointer, so
that the queue read does not precede the loop training rule. The fields that
the loop table trains on (block PC, slot offsets, directions,
mispredictions, loop hits, ids, trip counts and the hart) are held in a
register of their own. In every cycle it is loaded with the job that will be
oldest in the next cycle, chosen among A, B, the job behind B and the new
job by the commit, the drop and the push, so that the loop training rule
starts from a register and not from the job mux. Each slot's recorded loop
id is loaded beside it in one-hot form as well (``trn_loop_hot``). The same
choice leaves the unit as ``trn_loop_next``, and akb_loop loads its own copy
of these fields from it in the same cycle. Beside that copy akb_loop
registers what depends on the job alone: each slot's loop set and tag, the
set in one-hot form, and the compares between the slots of the job (ids,
sets, tags and counts). The hashes take the key of the cycle before the
commit, which is the key of the commit, because a key changes only at the
end of a drain, after a cycle in which no job is held or built. The loop
table selects the recorded entry of a slot and the ways of its allocation
set from the one-hot copies instead of decoding them, and the commit
(``trn_loop_valid``) gates only the table write at the end of the rule.

A BTB write is skipped at the commit of its job when it repeats the last BTB
write committed before it, that is when set, way, allocation flag, valid
ways, entry, block PC, ``trn_btb_s1_new`` and slot 1 target, as the write
port would carry them, are all equal. A's BTB write is compared with the
last committed BTB write. B's is compared with A's write when A has one,
skipped or not, and otherwise with the last committed BTB write. The record
of the last write then becomes B's write when B has one, otherwise A's. BTB
writes are done in commit order, so the RAM already holds the data of a
repeat. An allocation with all four valid-way bits set is never skipped,
because the LFSR picks its way anew. The sweep clears the record of the last
write. A skipped write never appears on the write port, and its job leaves
the buffer at the commit unless it has another BTB or indirect write.
Repeats are common because a job is built from the entry recorded at
prediction, which does not yet hold the writes of jobs still queued.

The buffer is full when it holds 16 jobs at the start of the cycle. When a
job arrives at a full buffer, the oldest job that is still uncommitted after
that cycle's commit is dropped, or the new job when every held job has
committed. A drop raises ``trn_drop`` and the JOB_DROPPED event, once per
job.

``trn_level_high`` is set in a cycle in which, at its start, the buffer holds
12 or more jobs and the oldest uncommitted job has a read that it needs and
that was not granted in an earlier cycle. It is also set in a cycle whose
wait count at its start is 8 on either write port. Each write port counts
the cycles in which it offered a write and its ready was low, from reset or
the last write it took, and stops at 8. A full buffer of jobs that wait only
for their commit therefore takes no block slot, and writes that wait take
one only through the port counts.

Status rule
-----------

For each slot with status work, and for a conditional discovered branch
with its recorded direction, the status at its offset changes:
UNSEEN becomes BIASED_T or BIASED_NT by the outcome, a biased status with the
opposite outcome becomes NON_BIASED, and NON_BIASED stays. This uses the
status read at training, not the recorded one.

Weight and threshold rules
--------------------------

A conditional slot trains when its recorded status is NON_BIASED, its outcome
is TAKEN or NOT_TAKEN, and either the sign of its recorded sum (taken when sum
>= 0) differs from the outcome or the magnitude of the sum is at most the
threshold. The decision is made when the job is created, with the threshold as
a commit in that same cycle leaves it. Training adds t = +1 for TAKEN and -1
for NOT_TAKEN to the bias, t * x_i to each 2D weight and t * y_j to each 1D
weight of a valid depth, all saturating. At commit, for each training slot in
the slot order of the job, starting from the threshold and count of that
cycle: a wrong sign adds one to the count, and at +31 the threshold rises by
one (at most 255) and the count clears. A right sign (so the slot trained for
its small magnitude) subtracts one, and at -32 the threshold falls by one (at
least 0) and the count clears.

SC rule
-------

A resolved conditional slot with a NON_BIASED recorded status trains the SC
when its recorded SC sign bit (``AKB_CS_SCS_BIT``) differs from its outcome
(taken for TAKEN) or its recorded SC confidence bit (``AKB_CS_SCC_BIT``) is
clear. This holds whichever row of the P3 decision gave its direction and
whether or not the SC is enabled. The decision is made from the recorded bits
when the job is created, as the weight rule is made from the recorded sum,
so a slot that the SC predicted right and with confidence creates no work.

Each lane with a slot that trains the SC reads its three SC rows: its bias
row (its 2D row), and its short and long rows hashed from the replica as it
stands before the block's own update. For A that is the replica before A.
For B it is the replica after A's committed update, which is the history of
B's 2D terms, whether A retired with B or alone before it. akb_hist gives
these rows for the lanes of each retire (``hist_sc_short_rt``,
``hist_sc_long_rt``), lane 1 from the replica after lane 0. The job reads
its SC rows on the P1 read port together with its 2D rows and 1D words
(Update buffer), so a job with SC work and no weight work also asks for that
port. Such a lane leaves its bit of ``trn_bfn_w2d_rvalid`` clear, so that
only its SC rows and the 1D words are read. akb_train keeps the SC rows read
beside the 2D rows of its two read data sets and forwards the SC writes of a
commit into the next job's rows as it does the 2D writes. The counter steps
are formed both on the rows a job holds in its set and on the rows arriving
in the commit cycle, and the one the job uses is picked last. No step waits
for the commit, which only enables the writes.

At the commit, for each slot that trains the SC in the slot order of the
job, with d the recorded neural direction (recorded sum >= 0) and t = +1 for
TAKEN and -1 for NOT_TAKEN, the counters bias[s][d], short[s] and long[s] of
the lane's rows each add t and saturate at -32 and +31. Starting from the SC
threshold and count of that cycle, a recorded sign bit that differs from the
outcome adds one to the count, and at +31 the threshold rises by one (at
most 255) and the count clears. A recorded sign bit equal to the outcome
(the slot trained for its missing confidence) subtracts one, and at -32 the
threshold falls by one (at least 0) and the count clears. The two blocks of
a job lie in different halves, and no two slots of a job share a counter.

Loop rule
---------

In LOOP mode, for each slot with a NON_BIASED recorded status and a TAKEN or
NOT_TAKEN outcome, with c the replica count of its recorded entry:

* With a recorded hit on entry e whose tag still matches: an outcome other
  than dir with c equal to the trip count raises the confidence by one
  (at most 3), an outcome other than dir with another count sets the trip
  count to c and clears the confidence, and an outcome equal to dir with c
  at or above the trip count clears the confidence.
* Without a hit, when the final direction (the sign of the recorded sum) was
  wrong: the first invalid way of the set that no earlier slot of the job
  allocated, else the first way with confidence 0 that no earlier slot of
  the job allocated, is written with valid, the tag, dir set to the opposite
  of the outcome, trip count 0 and confidence 0. With no such way nothing is
  written.

The slots are applied in the slot order of the job, each on the table that
the slots before it left. When several slots write one entry the last one
wins. Each slot compares c with the trip count of its recorded entry as the
table holds it, and with the counts of the earlier slots of the job, so a
slot's view carries only which of these trip counts it holds. Every slot
after the first is worked out on the table as the slots ahead of the
previous slot left it, once for each effect that the previous slot can have
on its entry and its allocation set: no write, an update whose written
confidence is zero or is not zero, and an allocation in each of the four
ways. The outcome of the previous slot then selects one result, so only one
rule lies between the outcomes of neighbouring slots.

BTB rule
--------

The new BTB entry of each block of a job starts from the block's recorded
entry on a BTB hit, or from an empty entry with the block's tag on a miss.
Then:

1. The counter of each reached conditional slot moves one step toward its
   outcome.
2. A taken COND in either slot, and a taken IJUMP or ICALL in slot 1,
   stores the entry's next PC as its target. A slot 0 target that does not
   fit the 12-bit offset is left as it was.
3. A slot with outcome NOT_BRANCH is removed. Removing slot 1 clears the end
   flag.
4. A discovered branch is inserted. The valid slots and the discovered branch
   are ordered by offset (the discovered branch replaces a slot at its
   offset). When the first is conditional it goes to slot 0 and the second,
   if any, to slot 1, and the end flag is set when a third exists. When the
   first is not conditional it goes to slot 1, slot 0 is emptied and the end
   flag cleared. The target of the new slot is the entry's next PC, which
   is the fall-through for a discovered COND that was not taken, so its
   counter is 1 and rule 2 sets its target when it is first taken. The
   counter of every other new slot is 2. A slot 0 target must fit the
   12-bit offset, otherwise the discovered branch is not inserted.

A discovered branch of type 0 or 7 is not inserted. A slot 1 that moves
into slot 0 must fit the 12-bit offset, otherwise the discovered branch is not
inserted. After an insertion the end flag is set exactly when a third branch
exists. Empty slots are written as zeros. A recorded far target of a taken
COND, IJUMP or ICALL in slot 1 counts as changed, because training cannot
read the far-region table.

The BTB and indirect writes of one job are independent and may happen in
either order. The BTB write port carries the new entry and, when
``trn_btb_s1_new`` is set, slot 1's full target for the BTB to encode, with
the entry's slot 1 target field empty. ``trn_btb_s1_new`` is set when slot 1
holds a discovered branch or a retargeted COND, IJUMP or ICALL, one whose
new target differs from its recorded one. A slot 0 branch
that moves into slot 1 keeps its displacement, sign-extended into the near
target field, and leaves ``trn_btb_s1_new`` clear. ``trn_loop_alloc`` marks a
slot whose final direction was wrong, and the loop unit allocates only when
the slot also had no recorded hit.

The entry is written when it differs from the recorded entry, or when the
lookup missed and the new entry holds a branch, unless the write repeats the
last one (Update buffer). A miss allocates a way by the
allocation rule of the BTB entry.

Indirect rule
-------------

The rule applies to a taken IJUMP or ICALL in slot 1 of the recorded entry
with target T (the entry's next PC) when ``T[47:22]`` equals bits 47:22 of
the block PC. A discovered branch does not train the indirect table. On a
recorded hit, a matching target raises the counter (at most 3), and a
different target replaces the target when the counter is 0 and otherwise
lowers the counter. On a recorded miss, the entry is replaced with the tag, T
and counter 0 when its counter is 0, and otherwise its counter is lowered.

Modes, drain and sweep
======================

CTRL selects the level, the hart mode, the isolation mode and the SC enable.
KEY0 and KEY1 hold the domain keys. A write that changes the level, the
isolation mode, the SC enable or a key starts a drain. During the drain P0 issues blank pairs, redirects and
retires are handled normally, and the drain ends when neither the FTQ, the
pipeline nor the park registers hold a non-blank block and the update buffer
is empty. The new settings are then applied. A hart-mode change also waits for
both FTQ halves to empty. While it is pending (``ctl_hart_hold``) no hart
issues, and a redirect is repaired as usual. The PC-valid bits are cleared
when the new mode applies (Hart select and P0), so software starts each
active hart with a flush-all once STATUS bit 4 reads the new mode.

After reset and after a re-initialize command (which starts with a drain),
akb_ctl sweeps the unreset tables, all in parallel, for 256 cycles with
``ctl_sweep_row`` counting 0 to 255. Every unit writes zero to its RAM rows
at that row. Sweep row n clears row n of every BTB RAM and of both indirect
RAMs, status word ``n[5:0]``, 2D word ``n[6:0]`` and the SC words
``n[6:0]`` of both halves, and 1D word ``n[5:0]`` of every bank. Flop tables
that are reset (L0, loop, threshold, SC threshold) are cleared at the start
of the sweep. No training job is created
during the sweep.

The 1D, 2D, SC and status RAMs run on a clock gated on in NEURAL and LOOP
modes and during the sweep. The loop table runs on a clock gated on in LOOP mode
and during the sweep. In BASE mode the status outputs read UNSEEN.

PMU events
==========

akb_ctl drives ``pmu_event_o`` from the events of the units. The bits and
their meaning are those of Arkabutla-BPU Interface, PMU events. The table
gives the rule by which each event below is counted.

=====  ===============  =====================================================
Bit    Event            Counted
=====  ===============  =====================================================
0      P1_OVERRIDE      Once per P1 override (P1 checks) of a pair that
                        survives its cycle
1      P3_OVERRIDE      Once per P3 override (P3 checks) of a pair that
                        survives its cycle
7      JOB_CREATED      Once per job, in the cycle in which it enters the
                        buffer (Training job)
8      JOB_DROPPED      Once per dropped job (Update buffer)
9      TRAIN_SLOT       In a cycle in which the training slot holds P0 back
                        while a hart was eligible otherwise (Training slot)
10     LOOP_OVERRIDE    Once in a cycle in which either committed lane holds
                        a valid, reached conditional slot with direction
                        source 2 (P3 decision)
11     IND_HIT          Once in a cycle in which either committed lane hit in
                        the indirect predictor
14     BLANK            Once per issued blank pair
15     L0_HIT           Once per issued non-blank pair in which either L0
                        port hit
16     PAIR             Once per issued pair with two blocks
17     B_OUT_HALF       Once per issued pair that holds A alone, cause HALF
18     B_OUT_L0         Once per issued pair that holds A alone, cause L0
19     B_OUT_CREDIT     Once per issued pair that holds A alone, cause CREDIT
20     B_OUT_RESTART    Once per issued pair that holds A alone, cause
                        RESTART
21     B_DISC_P1        Once per discard of a valid B by check 1 of P1
                        checks, with or without an override, of a pair that
                        survives its cycle
22     B_DISC_P3        Once per P3 override at A that discards a valid B, of
                        a pair that survives its cycle
23     SC_CHANGE        Once in a cycle in which either committed lane holds
                        a valid conditional slot, reached or not, whose
                        direction the SC changed (``AKB_CS_SCF_BIT``)
24     SC_RIGHT         Once in a cycle in which a lane of the FTQ's retire
                        outputs (``ftq_rt_valid``) holds a valid slot whose
                        direction the SC changed and whose outcome equals
                        its final direction, the direction of its recorded
                        SC sign bit (``AKB_CS_SCS_BIT``)
25     SC_WRONG         As SC_RIGHT, with the outcome opposite to the final
                        direction
=====  ===============  =====================================================

Exactly one of PAIR and the four B_OUT events pulses for every issued pair,
also for one that a kill of the same cycle removes. The cause of a missing B
is given in Candidate pairs.

Probe points
============

The testbench reads these signals by hierarchical name to order model events
by cycle. They are part of the specification and keep their names.

==========================================  ==================================
Signal                                      Meaning
==========================================  ==================================
u_pipe.pipe_valid_p0, _hart_p0, _pc_p0,     P0 issue of a pair and its table
_blank_p0                                   reads, both lanes
u_pipe.pipe_p1_override, pipe_p1_disc_b,    Overrides in this cycle, and a
pipe_p3_override                            discard of B in P1
u_pipe.pipe_cmt_valid, _hart, _idx, _role,  Commit bus, both lanes
_entry, _target
u_hist.hist_spec_q, hist_final_q,           History state vectors of both
hist_rep_q                                  harts, hart h at ``h*HST_W``
u_hist.hist_final_cnt_q, hist_rep_cnt_q     Loop counts of both harts
u_ras.ras_ptr_q, ras_stack_q                Return stack pointers and entries
u_bfn.bfn_wread_p1                          The P1 pair reads its weights
u_bfn.bfn_rd0_grant, bfn_rd1_grant          Training reads granted in this
                                            cycle (Update buffer)
u_train.trn_commit_valid                    A job commits in this cycle
u_train.trn_bfn_*, trn_loop_*               Table writes of the commit
u_train.trn_btb_valid with btb_wr_ready     BTB write in this cycle
u_train.trn_ind_valid with ind_wr_ready     Indirect write in this cycle
u_train.trn_drop                            A job is dropped
u_train.ftq_bdisc_rd                        A held part's SECOND is discarded,
                                            per hart, as akb_train sees it
u_train.u_build.trn_valid_rt, trn_hart_rt   Creation cycle of a job and its
                                            hart: a retire, the skid register
                                            or a held part enters the job
                                            build, and the job exists when a
                                            lane has work
u_train.trn_sc_*                            SC writes of the commit: rows,
                                            data and the SC threshold
==========================================  ==================================

From the accepting cycle of a redirect until the last replay step (or the
flush-all's load) has been registered, the hart's H_spec, H_final and H_final
loop counts are intermediate values. They are compared from the cycle after
that step, one cycle after the hart may issue again, and the replica in every
cycle.
