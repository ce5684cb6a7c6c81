==================================
Arkabutla-BPU Design Review
==================================

.. sectnum::

Findings
========

The plan was reviewed before design by reviewers who had no part in it. They
worked concrete cases through it and reported only faults they could show.
A second reading of the plan against the requirements added the last three
rows. The table gives each failing case, its severity, the fix now in the
specification or the reason for none, and the test that covers it. The
status column says whether that test runs in ``make test`` today.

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
     - ``repair_wrap`` directed repairs at every group position with the base
       retired, both hart modes. Replay proof at FTQ 4
     - Planned
   * - A redirect at the youngest entry of a full FTQ cannot restart until
       the head retires
     - High
     - One entry per hart is kept in reserve for the first block after a
       redirect
     - ``repair_full`` latency from every occupancy, both sources
     - Planned
   * - A drain deadlocks when the youngest block ends in an instruction that
       crosses into the next region
     - High
     - Blank blocks are predicted during a drain. The drain ends when no
       old-settings block and no job remain
     - ``drain_cross`` key and mode change with the FTQ full and a redirect
       pending
     - Planned
   * - A job dropped part-way leaves training half applied
     - High
     - A job reads first and commits all status, weight, loop and threshold
       writes in one cycle. Only uncommitted jobs are dropped
     - akb_train unit testbench, full buffer with starved read ports.
       Trains-once proof
     - Planned
   * - The hart-start flush in the first cycle after reset is lost
     - High
     - ``ready_o`` rises when the ports accept transfers. APB waits until
       then
     - ``reset_first_cycle`` redirect, retire and APB access in the first
       ready cycle, reset alone and in mid-traffic
     - Planned
   * - A P3 override leaves the return stack wrong
     - High
     - Each block carries its RAS checkpoint to P3. An override restores it
       and applies the final operation
     - ``override_ras`` call and return in each slot with a P3 override
     - Planned
   * - A third branch in a region is never predicted
     - High
     - BTB entries are indexed by block PC, keep the first two branches and
       end the block after slot 1 with the end flag
     - ``three_branch`` synthetic trace with three and four branches per
       region
     - Planned
   * - Training read ports starve in two-hart mode
     - High
     - At 12 queued jobs every fourth P0 cycle is left to training and
       counted as a lost prediction
     - Port-conflict figure of the program suite, both hart modes
     - Planned
   * - A correct L0 indirect target is overridden in P1
     - High
     - P1 keeps the L0 target of an indirect slot and P3 checks it against
       the indirect predictor. Returns take the RAS top
     - Interpreter programs, P1 overrides on indirect slots counted
     - Planned
   * - A non-biased branch with a wrong counter pays a P3 override on every
       other instance
     - Medium
     - None. The structure is required. The L0 trains toward the final
       direction and the FTQ hides the bubbles
     - P3 override rate printed per program
     - Planned
   * - The plan undercounted non-table flops
     - Medium
     - Table state is the learned tables. The storage report lists every other
       flop group and the whole-design total
     - ``make synth`` storage report
     - Planned
   * - A taken 4-byte branch at offset 15 loses its second halfword because
       the block stops at the region end
     - High
     - The fetch request carries a cross flag. Slot 0 stores its length in
       the spare BTB bit
     - ``cross_branch`` synthetic trace. The decode model fails an
       instruction whose halfwords were not requested
     - Planned
   * - A late decode redirect from the wrong path replaces the correct
       execute redirect during repair
     - High
     - After an accepted redirect, until the hart's next fetch request, only
       a flush-all or an older redirect is taken
     - ``late_redirect`` directed case
     - Planned
   * - After a redirect at the youngest entry of a full FTQ, a second
       redirect at the restart block cannot restart
     - High
     - The first block after a redirect is always admitted and waits in a
       per-hart park register for a free entry
     - ``repair_full_twice`` directed case
     - Planned
