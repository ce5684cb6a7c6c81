==================================
Arkabutla-BPU Interface
==================================

.. sectnum::

Overview
========

akb_top has one clock (``clk``, 384 MHz) and one active-low asynchronous
reset (``rst_n``). Every input is sampled on the rising edge of ``clk`` and
every output changes after it. All request ports are valid-only: the back end
and decode drive a transfer for exactly one cycle and the block accepts it
without backpressure. Only the fetch request carries a stall.

Cycle numbers in this specification count clock cycles at the ports. An
input is valid in cycle n when it is sampled at the rising edge that ends
cycle n, and an output of cycle n changed after the rising edge that began
it.

PCs are 48-bit virtual addresses with bit 0 zero. A fetch block lies within
one aligned 32-byte region and halfword offsets within it run from 0 to 15.
Branch types, outcomes and statuses use the encodings of the
microarchitecture specification (Conventions).

Ports
=====

The table lists every port of akb_top.

======================  =====  ====  ==============================================
Port                    Dir    Bits  Description
======================  =====  ====  ==============================================
clk                     in     1     Clock
rst_n                   in     1     Asynchronous reset, active low
ready_o                 out    1     Redirect, retire and APB ports accept
                                     transfers
fetch_valid_o           out    2     Fetch request valid, per lane (lane 1 only
                                     with lane 0)
fetch_hart_o            out    1     Hart of both lanes
fetch_ftq_idx_o         out    12    FTQ entry of the block, lane l at 6l+5:6l
fetch_role_o            out    4     Role of the entry, lane l at 2l+1:2l (0 ALONE,
                                     1 FIRST, 2 SECOND)
fetch_pc_o              out    96    Block PC, lane l at 48l+47:48l
fetch_end_o             out    8     Offset of the last halfword to fetch, lane l
                                     at 4l+3:4l
fetch_cross_o           out    2     Also fetch halfword 0 of the next region,
                                     per lane
fetch_slot_valid_o      out    4     Predicted branch slot reached, lane l slot s
                                     at bit 2l+s
fetch_slot_offset_o     out    16    Slot offsets, lane l slot s at
                                     bits 8l+4s+3:8l+4s
fetch_slot_taken_o      out    4     Slot predicted taken, lane l slot s at bit
                                     2l+s
fetch_next_pc_o         out    96    Predicted PC of the next block of the hart,
                                     lane l at 48l+47:48l
fetch_stall_i           in     2     Fetch cannot take the lane this cycle, per
                                     lane
dec_valid_i             in     1     Decode redirect valid
dec_hart_i              in     1     Hart
dec_ftq_idx_i           in     6     FTQ entry holding the instruction
dec_offset_i            in     4     Halfword offset of the instruction
dec_kind_i              in     1     0 NOT_BRANCH, 1 JUMP
dec_next_pc_i           in     48    Correct next PC
dec_call_i              in     1     JUMP is a call (rd x1 or x5)
dec_compressed_i        in     1     Instruction is 2 bytes long
exe_valid_i             in     1     Execute redirect valid
exe_hart_i              in     1     Hart
exe_ftq_idx_i           in     6     FTQ entry holding the instruction
exe_offset_i            in     4     Halfword offset of the instruction
exe_taken_i             in     1     Resolved direction
exe_next_pc_i           in     48    Correct next PC
exe_type_i              in     3     Branch type, 0 flush, 7 flush-all
exe_compressed_i        in     1     Instruction is 2 bytes long
ret_valid_i             in     2     Retire valid, per lane (lane 1 only with
                                     lane 0)
ret_hart_i              in     1     Hart of both lanes
ret_ftq_idx_i           in     12    Retiring FTQ entry, lane l at 6l+5:6l
ret_outcome_i           in     8     Outcome per slot, lane l slot s at bits
                                     4l+2s+1:4l+2s
psel_i                  in     1     APB select
penable_i               in     1     APB enable
pwrite_i                in     1     APB write
paddr_i                 in     12    APB byte address
pwdata_i                in     32    APB write data
pstrb_i                 in     4     APB write strobes
pprot_i                 in     3     APB protection, bit 0 privileged
prdata_o                out    32    APB read data
pready_o                out    1     APB ready
pslverr_o               out    1     APB error
pmu_event_o             out    26    One pulse per event per cycle
======================  =====  ====  ==============================================

Fetch request
=============

Lanes and acceptance
--------------------

The FTQ offers up to two requests per cycle on two lanes, both of one hart:
the hart's two oldest entries that have not been fetched, in FTQ order, the
older on lane 0. Lane 1 is valid only with lane 0. Lane 0 is accepted in a
cycle in which ``fetch_valid_o[0]`` is high and ``fetch_stall_i[0]`` is low.
Lane 1 is accepted in a cycle in which it is valid, lane 0 is accepted and
``fetch_stall_i[1]`` is low, so fetch takes no lane, lane 0 or both lanes.
``fetch_stall_i[1]`` is ignored in a cycle in which lane 0 is not accepted.

The request of cycle n+1 is loaded in cycle n by the outcome of cycle n:

* Lane 0 not accepted: the request stays with all its fields, roles
  included, and an empty lane 1 is filled with the next entry of the same
  hart.
* Lane 0 accepted and lane 1 valid but not accepted: the entry of lane 1
  moves to lane 0, and lane 1 is filled with the next entry of the same
  hart.
* Otherwise a new request is picked with the two oldest entries of one hart
  that are not yet in a request. In two-hart mode the hart other than that
  of the last new request is picked when both harts have such an entry, else
  the hart that has one. Hart 0 goes first after reset.

An entry that P3 commits in cycle n can be loaded in the same cycle, behind
the entries stored before it, so it can be offered from cycle n+1. The table
gives an example in one-hart mode. A pair (A, B) commits into entries k and
k+1 in cycle c, and the next block into entry k+2 in cycle c+1.

=====  =============  =======================  ===============  ==========
Cycle  fetch_valid_o  Lanes offered            fetch_stall_i    Taken
=====  =============  =======================  ===============  ==========
c      00             none                     any              none
c+1    11             k FIRST, k+1 SECOND      11               none
c+2    11             k FIRST, k+1 SECOND      10               k
c+3    11             k+1 SECOND, k+2 ALONE    00               k+1, k+2
=====  =============  =======================  ===============  ==========

Roles
-----

Each lane gives the role of its entry as it was loaded: ALONE for the only
block of a pair, FIRST and SECOND for the blocks of a pair with two blocks,
which take two consecutive entries. A SECOND is offered either on lane 1
beside its FIRST or on lane 0 of a later cycle, after its FIRST was taken
alone, so fetch always takes a FIRST before its SECOND. A redirect other than
a flush-all that is taken at a FIRST discards its SECOND and makes the FIRST
ALONE at the end of the cycle in which it is taken. A request of that FIRST
loaded before that cycle still shows FIRST. The back end keeps the roles for
retire and applies that change itself.

Redirects and requests
----------------------

A redirect of a hart that is taken in cycle n+1 (valid at the port in cycle
n) discards the entries younger than the one it names, or every entry for a
flush-all. A request of a discarded entry is withdrawn in cycle n+1, so it is
no longer valid at the port in that cycle, and is never offered again. A
take in cycle n, the port cycle of the redirect, stands, and the back end
drops the blocks it took there whose entries the redirect discards. The next
request of the hart is that of the redirect's restart block, which enters P0
in cycle n+2 at the earliest, commits in P3 three cycles after it enters P0
and is offered in the cycle after its commit, so in cycle n+6 at the
earliest. Requests of the other hart are not affected.

The table gives the cycles of a redirect at entry k while the hart's entries
k+1 and k+2 are offered.

=====  =====================================  ===================================
Cycle  Ports                                  FTQ
=====  =====================================  ===================================
n      Redirect at k valid. Lanes k+1, k+2    Request stands. A take stands
       offered
n+1    No request of the hart                 Redirect taken. Entries after k
                                              discarded, k corrected
n+2    No request of the hart                 Restart block in P0 at the earliest
n+5    No request of the hart                 Restart block committed at the
                                              earliest
n+6    Request of the restart block at the    None
       earliest
=====  =====================================  ===================================

Fetched block
-------------

Fetch must supply the halfwords from ``pc[4:1]`` to the end offset of the
region, and halfword 0 of the next region when the cross flag is set. The
cross flag is set when the block ends at a 4-byte instruction that starts at
offset 15. The slot fields list the reached predicted branches. A block ends
at its first taken slot, after slot 1 when the BTB entry ends it there, or at
the region end. The first request of a hart after reset follows the hart's
first flush-all.

Redirects
=========

Decode redirect
---------------

Decode raises ``dec_valid_i`` for one cycle in two cases:

* kind NOT_BRANCH: the instruction at the offset was predicted taken but is
  not a branch. The next PC is the following instruction.
* kind JUMP: the instruction at the offset is a direct ``jal`` (a call when
  ``dec_call_i`` is set) that was not predicted taken. The next PC is its
  target.

Execute redirect
----------------

The back end raises ``exe_valid_i`` for one cycle when a resolved branch
differs from the prediction in direction or target, or when a branch was not
predicted at all. ``exe_type_i`` gives the branch type. Type 0 (flush)
restarts the hart at the next PC after a trap, an xRET or a fence.i at the
named instruction. Type 7 (flush-all) discards every in-flight block of the
hart and restarts it at the next PC. The index and offset of a flush-all are
ignored. The back end starts each hart with a flush-all after ``ready_o``
rises.

A redirect is taken in the cycle after it is valid at the port. It is
dropped when the named entry is not held by the hart (except for a
flush-all), and in the window after an accepted redirect of the hart, unless
it is a flush-all or names an instruction older than the accepted one. A
redirect is judged in the cycle in which it would be taken. The window closes
in the cycle of the hart's first fetch take after the cycle in which the
accepted redirect was taken, and a redirect judged in that cycle or later is
outside it. The restart block is predicted at
most 6 cycles after an execute redirect is valid at the port, at any FTQ
occupancy and in either hart mode. A redirect taken during a hart-mode hold is the
exception, because its restart address is dropped when the new mode applies. The value measured by ``make test`` is in
the README (Measured results).

Retire
======

Transfers
---------

The back end retires blocks of each hart in FTQ order. A retire transfer
carries one block on lane 0, or the two blocks of one pair: an entry of role
FIRST on lane 0 and its SECOND, the next entry, on lane 1. A FIRST can
retire alone and its SECOND in a later transfer, on lane 0 (a split retire).
An ALONE or SECOND entry never retires on lane 0 together with a lane 1. A
retire must name the head entry of its hart, and any other retire is
ignored. Lane 1 is taken only with a FIRST at the head on lane 0 and the
next entry on lane 1. Otherwise it is ignored and a bound checker fires. The
outcome of each slot refers to the entry as it stands after its last
redirect:

======  ============  ===================================================
Code    Name          Meaning
======  ============  ===================================================
0       UNREACHED     The slot was not reached or is not in the entry
1       NOT_BRANCH    The slot's instruction is not a branch
2       NOT_TAKEN     The branch was not taken
3       TAKEN         The branch was taken
======  ============  ===================================================

A slot that a NOT_BRANCH decode redirect found to be no branch is retired
as NOT_BRANCH, so that training removes it from the BTB. A ``jalr`` whose rd
is neither x0, x1 nor x5 is reported as IJUMP. When a trap interrupts a
block, the back end retires the block with the slots after the trapping
instruction as UNREACHED, and then sends a flush-all.

Timing
------

A transfer valid at the port in cycle n is applied in cycle n+1, whether it
carries one block or a pair. The table gives the cycles that follow.

=====  ============================================================
Cycle  Action
=====  ============================================================
n      ``ret_valid_i`` is 01 for one block or 11 for a pair
n+1    The head moves past the retired blocks, the retire history is
       updated with lane 0 and then lane 1, and the training job is
       formed, one job for a pair
n+2    RETIRE pulses on ``pmu_event_o``. The freed entries count in
       the FTQ credit of P0
n+3    The job enters the update buffer
n+4    JOB_CREATED pulses on ``pmu_event_o``
=====  ============================================================

The next transfer of the hart can be valid in cycle n+1 already. It is
applied in cycle n+2 and names the head as the transfer of cycle n left it.

Split retire
------------

A FIRST that retires alone is applied as one block, and the part of the job
that it forms is held, one per hart, until its SECOND retires. The SECOND
retires on lane 0 in a transfer of its own, which can be valid from the
cycle after the FIRST's. The job of both blocks is formed when the SECOND's
transfer is applied. The table gives the cycles with the SECOND in cycle m.

=====  ============================================================
Cycle  Action
=====  ============================================================
n      FIRST on lane 0 alone, ``ret_valid_i`` 01
n+1    FIRST applied. The head is the SECOND, and the FIRST's part of
       the job is held with the retire history before the FIRST
m      SECOND on lane 0 alone, ``ret_valid_i`` 01, m > n
m+1    SECOND applied. The job of both blocks is formed
m+3    The job enters the update buffer
=====  ============================================================

A flush-all of the hart also ends the wait. The table gives the job that
is formed, with the flush-all valid in cycle f.

==========================  ==================================================
Flush-all valid in cycle f  Job
==========================  ==================================================
f = n, with the FIRST       FIRST alone, formed in cycle n+1
n < f < m                   FIRST alone, formed in the cycle in which the
                            flush-all is taken, ahead of a retire of that
                            cycle, which then waits one cycle in the skid
                            register. The job of hart 0 goes first when
                            both wait
f = m, with the SECOND      Both blocks, formed in cycle m+1. The flush-all
                            then discards the other entries
==========================  ==================================================

A held part keeps a drain waiting until its job is formed.

Retire and redirect
-------------------

A retire must not be valid in the same cycle as a decode or execute redirect
of the same hart that names the same entry on either lane, other than a
flush-all. The back end sends such a retire one cycle or more after the
redirect, which is the order in which a branch resolves and then retires. A
bound checker asserts the rule at the port. A retire in the cycle after the
redirect reports the corrected entry. A flush-all discards every entry of
its hart, so the back end sends no retire of that hart in the cycle after
the flush-all is valid.

APB4 port
=========

The APB port runs on ``clk``. Every access completes with no wait state once
``ready_o`` is high. ``pslverr_o`` is set, with no effect on any register,
for an unmapped address, a write of a reserved field value, a write to a
read-only register and a write with ``pprot_i[0]`` low. Byte lanes with their
strobe low keep their value. Reads ignore ``pprot_i``.

Registers
=========

The table gives the register map with the value of each register while the
block is in reset. The C header ``sw/include/akb_regs.h`` and the Verilog
include ``rtl/include/akb_regs.vh`` define the same offsets, fields and reset
values, and ``make test-regs`` fails on any difference between them and this
table.

======  ==========  ====  ==========  ==========================================================
Offset  Name        Type  Reset       Fields
======  ==========  ====  ==========  ==========================================================
0x000   ID          RO    0x414B4201  31:0 identifier 0x414B4201
0x004   CTRL        RW    0x00001002  1:0 level (0 BASE, 1 NEURAL, 2 LOOP, 3 reserved),
                                      4 two-hart mode, 8 keyed isolation,
                                      12 statistical corrector enable,
                                      16 re-initialize (write 1, reads 0)
0x008   STATUS      RO    0x0000004A  0 drain active, 1 sweep active, 3:2 applied level,
                                      4 applied two-hart mode, 5 applied keyed,
                                      6 applied corrector enable, 8 ready
0x00C   KEY0        WO    0x00000000  31:0 domain key of hart 0, reads zero
0x010   KEY1        WO    0x00000000  31:0 domain key of hart 1, reads zero
0x014   THRESHOLD   RO    0x00000069  7:0 adaptive training threshold
0x018   DROPPED     RO    0x00000000  31:0 dropped training jobs, saturating
0x01C   SC_THRESH   RO    0x00000020  7:0 adaptive threshold of the statistical corrector
======  ==========  ====  ==========  ==========================================================

An access can complete only once ``ready_o`` is high, so a STATUS read during
the sweep after reset returns 0x0000014A. CTRL reads return the requested
settings, and STATUS gives the applied ones.
A write that changes the level, the isolation mode, the corrector enable or
a key, or that sets re-initialize, starts a drain. A change is judged against the requested
values that CTRL reads, so a key write in shared mode starts a drain as
well. During the drain every predicted block is
blank, and the drain ends when no block predicted under the old settings is
held or in flight and no training work remains. The new settings then apply,
and a re-initialize runs the 256-cycle sweep. Tables are not cleared by a
key change. A write that changes the hart mode holds prediction until the new
mode applies (Hart-mode change).

Hart-mode change
================

A CTRL write that changes bit 4 starts the hart-mode hold. From the cycle
after the write until the new mode applies, neither hart issues a block,
blank or not. Blocks that were in the pipeline at the write still commit,
entries already held are still offered for fetch, and redirects, retires and
APB accesses are handled as usual. A redirect taken during the hold is
repaired as usual, and its hart still issues nothing. The back end ends the
hold by retiring or flushing every block of both harts. The hold needs no
drain of its own. When the same write also changes the level or the
isolation mode, the drain runs first and the mode applies after it.

The new mode applies once both FTQ halves, the pipeline and the park
registers hold no block, the update buffer is empty and no drain is active.
The FTQ halves then restart at their base entries (0, and 24 for hart 1 in
two-hart mode), and STATUS bit 4 gives the new mode. Both harts are left
without a restart address when the mode applies, whatever redirects were
taken during the hold, so neither issues a block or offers a request until
its flush-all. Software starts every active hart of the new mode with a
flush-all, as after reset. A redirect taken in the cycle in which the mode
applies still counts as that hart's restart. The table gives the cycles of a
change with the write completing in cycle w.

=============  ================================================================
Cycle          Action
=============  ================================================================
w              CTRL write with the other hart mode completes
w+1 on         Hold active. P0 issues no block of either hart
c              First cycle with both FTQ halves, the pipeline, the park
               registers and the update buffer empty and no drain active
c+1 to c+4     The new mode applies, at the latest in cycle c+4
f              Flush-all of an active hart valid at the port, after the
               mode has applied
f+6            First request of that hart at the earliest
=============  ================================================================

PMU events
==========

Each bit of ``pmu_event_o`` pulses for one cycle per occurrence, one cycle
after the event.

====  ==============  ==========================================================
Bit   Event           Occurrence
====  ==============  ==========================================================
0     P1_OVERRIDE     P1 corrected the L0 next PC
1     P3_OVERRIDE     P3 corrected the P1 next PC
2     DEC_REDIRECT    Decode redirect taken
3     EXE_REDIRECT    Execute redirect taken (not a flush)
4     FLUSH           Flush or flush-all taken
5     REPAIR_CYCLE    A hart is repairing its histories
6     FTQ_FULL        The FTQ half of a hart is full
7     JOB_CREATED     A training job was created
8     JOB_DROPPED     A training job was dropped
9     TRAIN_SLOT      A P0 cycle was given to training
10    LOOP_OVERRIDE   A committed slot took its direction from the loop
                      predictor
11    IND_HIT         A committed block hit in the indirect predictor
12    FETCH           A fetch transfer (one or two lanes) was accepted
13    RETIRE          A retire transfer (one block or a pair) was taken
14    BLANK           A blank pair was predicted
15    L0_HIT          A block of a predicted pair hit in the L0
16    PAIR            P0 issued a pair with two blocks
17    B_OUT_HALF      P0 issued a block alone because the candidate's
                      second block lay in the first block's half
18    B_OUT_L0        P0 issued a block alone because the L0 entry of the
                      key block held no after-next PC
19    B_OUT_CREDIT    P0 issued a block alone because the FTQ credit of the
                      hart left room for one block
20    B_OUT_RESTART   P0 issued a block alone because it follows a
                      redirect or an override
21    B_DISC_P1       P1 discarded a pair's second block because the
                      first block's next PC differs from it
22    B_DISC_P3       A P3 override at a pair's first block discarded its
                      second block
23    SC_CHANGE       A committed slot took its direction from the
                      statistical corrector against the neural sum
24    SC_RIGHT        A retired slot whose direction the corrector changed
                      had the changed direction as its outcome
25    SC_WRONG        A retired slot whose direction the corrector changed
                      had the neural direction as its outcome
====  ==============  ==========================================================

Reset
=====

``rst_n`` resets the whole block, which is one clock domain. The reset is
synchronized inside akb_top, so it takes effect at once, with no clock edge,
and ends two cycles after ``rst_n`` rises. A reset clears every control
register, the FTQ, the histories, the L0, the loop table, the far-region
table of the BTB, the threshold, the return-stack pointers, the update buffer
and every register of the APB block. Settings return to their reset values
(LOOP level, one hart, shared isolation, keys zero). The RAMs keep their
contents and are cleared by the 256-cycle initialization sweep that starts
when the internal reset ends.

``ready_o`` rises at the third rising edge of ``clk`` after ``rst_n`` rises,
which is the cycle after the internal reset ends, and stays high until the
next reset. From the assertion of ``rst_n`` on, ``ready_o``,
``fetch_valid_o``, ``pready_o``, ``pslverr_o`` and ``pmu_event_o`` are never
unknown, and neither are the fetch fields while ``fetch_valid_o`` is high nor
``prdata_o`` in a read completed with ``pready_o`` high. No port accepts a
transfer while ``ready_o`` is low. The back end must not drive a redirect or
retire before ``ready_o`` rises. During the sweep every predicted block is
blank (sequential, with no slots), and redirects, retires and APB accesses
work.

akb_top has no reset vector. After reset no hart holds a valid PC, so P0
issues nothing and no fetch request is offered until the back end starts the
hart with a flush-all whose next PC is the start address of the hart. Let r
be the first cycle in which ``ready_o`` is high. A flush-all valid in cycle r
is taken in cycle r+1, its restart block enters P0 in cycle r+2 and commits
in cycle r+5, and the first request of the hart is offered in cycle r+6 at
the earliest. Blocks predicted during the sweep are blank. Two-hart mode is
started by a CTRL write, and each hart then by its own flush-all once the
mode has applied (Hart-mode change).

The table gives every port while ``rst_n`` is low and in cycle r.

==========================  =============================  ==============================================
Port                        While ``rst_n`` is low         Cycle r
==========================  =============================  ==============================================
``clk``                     Can stop. The reset takes      Running. ``ready_o`` rose at its third rising
                            effect without an edge         edge after ``rst_n`` rose
``rst_n``                   Low                            High
``ready_o``                 Low at once                    High, and high until the next reset
``fetch_valid_o``           00 at once                     00. Low until the first flush-all of a hart,
                                                           and at least until cycle r+6
``fetch_hart_o``,           Known only while               No meaning while ``fetch_valid_o`` is low
``fetch_ftq_idx_o``,        ``fetch_valid_o`` is high,
``fetch_role_o``,           so no meaning
``fetch_pc_o``,
``fetch_end_o``,
``fetch_cross_o``,
``fetch_slot_valid_o``,
``fetch_slot_offset_o``,
``fetch_slot_taken_o``,
``fetch_next_pc_o``
``fetch_stall_i``           Ignored                        Ignored, because ``fetch_valid_o[0]`` is low
``dec_valid_i``,            Ignored. The back end keeps    Registered. A decode redirect is dropped,
``dec_hart_i``,             ``dec_valid_i`` low            because no entry is held
``dec_ftq_idx_i``,
``dec_offset_i``,
``dec_kind_i``,
``dec_next_pc_i``,
``dec_call_i``,
``dec_compressed_i``
``exe_valid_i``,            Ignored. The back end keeps    Registered. A flush-all is taken in cycle r+1
``exe_hart_i``,             ``exe_valid_i`` low            and starts its hart. Any other type is dropped,
``exe_ftq_idx_i``,                                         because no entry is held
``exe_offset_i``,
``exe_taken_i``,
``exe_next_pc_i``,
``exe_type_i``,
``exe_compressed_i``
``ret_valid_i``,            Ignored. The back end keeps    Registered, then ignored because the FTQ is
``ret_hart_i``,             ``ret_valid_i`` low            empty. The back end sends no retire before
``ret_ftq_idx_i``,                                         its first fetch take
``ret_outcome_i``
``psel_i``, ``penable_i``,  An access waits                An access in its access phase completes,
``pwrite_i``, ``paddr_i``,                                 also one whose setup phase came in cycle r-1
``pwdata_i``, ``pstrb_i``,                                 or one held on the bus across the reset
``pprot_i``
``prdata_o``                No meaning, because            Read data of an access that completes
                            ``pready_o`` is low
``pready_o``                Low at once                    High for an access in its access phase
``pslverr_o``               Low at once                    High only with ``pready_o``, for an access in
                                                           error
``pmu_event_o``             Zero at once                   Zero
==========================  =============================  ==============================================

A reset in mid-traffic ends every transfer at once. The blocks that were
fetched, the redirects and retires in flight and the training jobs not yet
written are lost, and a training write that meets the falling edge of
``rst_n`` may or may not reach its RAM, which the sweep clears in any case.
The back end must drop every block it fetched before the reset and start each
hart again with a flush-all once ``ready_o`` is high. A retire or redirect
that names an entry of the old traffic can name a new entry with the same
index, so it must not be sent. An APB access that was in its access phase
when ``rst_n`` fell does not complete and has no effect. A requester that
keeps it on the bus completes it once ``ready_o`` is high.

Meeting requests
================

Requests reach the FTQ one cycle after they are valid at the ports, and
redirects and retires that were valid in one cycle are applied in one cycle.
The table gives the outcome wherever two requests meet on one entry, pair,
row, register or hart. Each case names the port cycle in which both are
valid, a fetch take being valid in the cycle in which its lane is accepted.
A and B are the FIRST and the SECOND of one pair.

=======================================  ===========================================
Case                                     Outcome
=======================================  ===========================================
Fetch take of both lanes and a redirect  The take stands. The redirect is taken in
at the entry of lane 0, one hart         the next cycle, corrects lane 0's entry
                                         and discards lane 1's, so the back end
                                         drops the block it took on lane 1. When
                                         lane 0 holds A and lane 1 its B, A
                                         becomes ALONE and B is discarded
Fetch take of both lanes and a redirect  The take stands. The redirect corrects lane
at the entry of lane 1, one hart         1's entry and discards the entries after
                                         it. A SECOND stays SECOND, and a FIRST
                                         becomes ALONE (Roles)
Fetch take and a flush-all of its hart   The take stands. The back end drops every
                                         block that it took in that cycle, because
                                         the flush-all discards every entry of the
                                         hart
Fetch request of entries that a          The request is withdrawn in the cycle in
redirect of its hart discards, in the    which the redirect is taken, and the next
cycle after the redirect                 request of the hart is that of the
                                         redirect's restart block
Fetch request of one hart and a          The request is not affected
redirect of the other
Decode and execute redirect of one       Flush-all wins, otherwise the older
hart                                     instruction by FTQ order and offset,
                                         execute on a tie. The other is dropped.
                                         A redirect that fails its own checks
                                         leaves the other one to be taken
Redirects at A and at B, one from        The redirect at A wins as the older
decode and one from execute              instruction, whichever port sends it, and
                                         the one at B is dropped. B is discarded
                                         and A becomes ALONE
Redirects of both harts (decode for one  Both taken, each repaired by its own
hart, execute for the other)             engine within the same limit. When both
                                         restart blocks can enter P0 in one
                                         cycle, the one whose redirect was taken
                                         first goes first. Of two taken in one
                                         cycle, hart 1's goes first only when its
                                         redirect came from the execute port and
                                         hart 0's from the decode port
Redirect during the window of an         Dropped unless it is a flush-all or
accepted redirect of its hart            names an older instruction. After a
                                         flush-all only a flush-all passes. The
                                         window closes in the cycle of the
                                         hart's first fetch take after the
                                         cycle in which the redirect is taken
                                         (Redirects)
Redirect during a repair                 Taken under the window rule, and the
                                         repair restarts from its base
Redirect and retire of one hart naming   Not allowed on either lane (Retire), so a
one entry                                pair does not retire in the cycle of a
                                         redirect at its B. A bound checker asserts
                                         it. A retire one cycle or more after the
                                         redirect reports the corrected entry
Redirect and retire of one hart naming   The order is free. The retire removes
other entries                            the head, one block or a pair, and the
                                         redirect discards the entries after its
                                         own. A redirect at A makes A ALONE, so A
                                         then retires alone
Retire of A alone and a redirect at B    The order is free. A retires and its
                                         part of the job is held. B is corrected,
                                         stays SECOND and retires alone later, and
                                         the job of both blocks is formed then
Retire of a pair and a redirect of the   The order is free
other hart
Redirect and retire of different harts   The order is free
Flush-all and retire of one hart, one    The retire is applied first, then the
block or a pair                          flush-all, which restores the return
                                         stack from the entry after the retired
                                         blocks
Flush-all and the retire of A alone      A retires first. The flush-all discards
                                         B, and the job of A alone is formed in
                                         the same cycle
Flush-all while A's part of the job is   The flush-all discards B. The job of A
held (A retired, B not)                  alone is formed in the cycle in which the
                                         flush-all is taken, ahead of a retire of
                                         that cycle, which then waits one cycle in
                                         the skid register. The job of hart 0 goes
                                         first when both wait
Flush-all and the retire of B after A    B retires first, and the job of both
retired alone                            blocks is formed. The flush-all then
                                         discards the other entries
Retire in the cycle after a flush-all    Ignored, because the flush-all has
of its hart                              emptied the hart's FTQ half
Redirect at the youngest entry of a      The restart block is admitted and waits
full FTQ half                            in a park register for a free entry, so
                                         the restart limit holds
Training write and prediction read of    The read returns the new data in the
one row of the status or weight RAMs     written bits and the old data in the
                                         others. Each block of a pair reads the
                                         status and 2D rows of its own half, and
                                         a pair's job writes one row of each
                                         half, so either block can meet the
                                         write of its half
A and B on one row of a 1D word          Both blocks read the same weights, and
                                         their job's updates both land in the row,
                                         A's first
Training write and prediction read of    The write waits for a cycle in which no
one BTB RAM                              lane of a non-blank P0 pair, killed or
                                         not, lies in the write's half. A pair of
                                         two blocks holds back the writes of both
                                         halves. Writes also wait during the
                                         sweep
Training write and prediction read of    The write waits for a cycle in which no
one indirect RAM                         P2 lane reads that RAM
Training write and prediction read of    The lookup in P1 returns the entry as the
one loop entry                           write leaves it
Loop lookups of a slot of A and a slot   The slot of A takes the hit. The slot of
of B that hit one entry                  B reports a miss, with no loop override,
                                         recorded hit or count update
Training read and prediction read of     Prediction wins. A status read waits
one status or weight RAM port            while a block of the P0 pair reads a half
                                         that the job reads, and a P0 read of the
                                         other half does not hold it back. A
                                         weight read waits while the P1 pair reads
                                         weights. At 12 queued jobs, while the
                                         oldest uncommitted job still waits for a
                                         read, every fourth P0 cycle is left to
                                         training
Job arrival with the update buffer       The oldest job that has not committed
full                                     is dropped and counted in DROPPED
APB write during a drain                 Accepted without a wait state. CTRL
                                         reads the new value at once. The drain
                                         goes on, and the requested values
                                         apply at its end. A write in the cycle
                                         in which the drain ends starts a new
                                         drain, which applies it
APB read of THRESHOLD or DROPPED in a    The read returns the value from before the
cycle in which training changes it       change
APB read of STATUS while a drain, the    The bits that change take their new value
sweep or a hart-mode change starts or    within four cycles, and a read in those
ends                                     cycles can return either value. Software
                                         polls STATUS until it reads the value it
                                         waits for
CTRL write that changes the hart mode    The drain runs first, and the hart mode
and the level or the isolation mode      applies after it (Hart-mode change)
APB write during a sweep                 Accepted. A drain that it starts waits
                                         for the end of the sweep, so the sweep
                                         runs under one set of settings
Re-initialize during a drain or sweep    The sweep that it requests runs after
                                         the drain in progress ends
Level, isolation or key change with a    The redirect is taken and repaired as
redirect pending                         usual, and its restart blocks are
                                         blank. The drain ends once the
                                         discarded blocks are gone and the
                                         blocks predicted under the old
                                         settings have retired
Hart-mode change with a redirect         From the cycle after the write, neither
pending                                  hart issues a block until the change
                                         applies. The redirect is taken and
                                         repaired, and the back end empties both
                                         FTQ halves by retiring or flushing
                                         their blocks
Settings change with the FTQ full and    The drain waits for the redirect's
a redirect pending                       repair and the retires that empty the
                                         old entries. Blank blocks keep fetch
                                         fed, so a block ending in an
                                         instruction that crosses into the next
                                         region still retires
Reset during traffic                     Every transfer ends at once (Reset)
=======================================  ===========================================
