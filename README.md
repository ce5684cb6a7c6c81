# Arkabutla-BPU

Arkabutla-BPU is the branch prediction unit of a wide out-of-order RV64GC
core. It predicts one 32-byte fetch block per cycle with up to two branch
slots, for one or two harts. The design is Verilog-2005 for one 384 MHz
clock (2.604 ns) on ASAP7. `make synth` meets that clock on the whole design
at the slow corner, and `make pnr` meets it at both corners in the layout of
each of the eleven units on its own. The top level has not been laid out.
The tables hold 365,209 bits (44.6 KiB), and at level LOOP the test suite
runs at 17.42 mispredictions per thousand instructions, 35.4% below level
BASE. Measured results gives every figure with the make target that measured it.
This is release 1.0, tagged `v1.0`.

```
                 +-----------------------------------------------------------+
 redirects ----->|  akb_ftq  <--- commit ---  akb_pipe (P0..P3, park)        |
 retire    ----->|   48 entries           |      |       |        |          |
 fetch req <-----|   fetch, redirect,     |   P0 |    P1 |     P3 |          |
                 |   retire               |   akb_l0  akb_btb   akb_bfn      |
                 |      |     |           |   (32)    (512x4)   (status,     |
                 |      |     +-- repair ->  akb_hist  akb_ras   weights,    |
                 |      |                    (H_spec,  (2x32)    sums)       |
                 |      +---- retire ---->   H_final,  akb_ind   akb_loop    |
                 |                           snapshots, (512)    (16x4)      |
                 |  akb_train <------------  replica)                        |
                 |  (16 jobs) -- writes --> btb, bfn, loop, ind              |
 APB4      <---->|  akb_ctl: registers, modes, drain, sweep, gating, PMU     |
                 +-----------------------------------------------------------+
```

## 1. Features

- Four-stage prediction pipeline: L0 next block in P0 with no bubble, BTB
  check in P1, neural and loop check in P3.
- Bias-free neural direction predictor: 4,096-entry branch status table,
  2D weights for the 11 newest outcomes, 36 one-dimensional banks indexed by
  recency-stack depth with positional and folded path history, 7-bit weights,
  adaptive threshold, 48-term carry-save sum over two stages.
- 2,048-entry 4-way BTB with far-region table, 32-entry L0, 64-entry loop
  predictor, 512-entry indirect predictor, 32-entry return stack per hart.
- 48-entry FTQ, split 24 and 24 for two harts, with snapshot repair and a
  retired-path history replica.
- Commit-time training through a 16-entry update buffer.
- APB4 registers, BASE, NEURAL and LOOP levels, one or two harts, shared or
  keyed isolation, initialization sweep.

## 2. Layout

The table lists the folders of the repository.

| Folder | Contents |
|---|---|
| `rtl/` | Design, include files, file lists (`akb.f`), RAM and clock-gate wrappers, bound checkers, macro simulation models |
| `doc/` | Microarchitecture and interface specifications, design review |
| `dv/` | Reference model, C++ harness, unit testbenches, test programs |
| `sw/include/` | Register header |
| `syn/` | Constraints and layout settings |
| `tools/` | Everything that names the synthesis, layout, simulation and equivalence tools |

## 3. Building and testing

The test command is `make ci`, which runs `make lint elab test coverage
formal mutants` and which `.ci/run` runs target by target after installing
what it needs. `make test` runs the wrapper testbench, the unit testbenches
of akb_bfn, akb_train, akb_hist, akb_ftq and akb_ctl, the reset testbench,
the check of the register header against the interface specification
(`make test-regs`) and the top-level suite
(`make -f dv/dv.mk test`), in which a C++ reference model checks the design
in lockstep on the project's RV64GC programs and synthetic traces. The
simulators are built with coverage, and `make coverage` merges the data of
the last `make test` (running it first when the data is missing or older
than the sources) into the line, branch and cover point figures of
`build/coverage/report.txt`. `make mutants` runs the mutant table and
`make formal` the proofs. `make synth` synthesizes the full design and
prints the storage report, and `make pnr` lays out each unit (Unit
layouts). Outside `make ci`, with the layout flow, `make eqcheck` proves each
unit netlist of the layout equal to its RTL, `make gate-top` runs one
top-level test on the synthesized netlist with a compare at the ports, and
`make gate-reset` runs the reset testbench on that netlist from an unknown
state (`make gate` runs both), as Arkabutla-BPU Verification (Netlists)
describes. The tools behind each step are listed in
Design flow tools in `tools/`, and the verification environment is
described in Arkabutla-BPU Top-Level Verification and Arkabutla-BPU
Verification.

Spike comes from the PyPI package `spike` (0.0.5.dev20), which carries the
simulator binary, because Debian does not serve Spike. The test programs are
built with Debian's `gcc-riscv64-unknown-elf` and
`picolibc-riscv64-unknown-elf`.

## 4. Unit layouts

At 360,874 cells the design is too large for one layout run, so `make pnr`
lays it out unit by unit. Each of the eleven units under `akb_top` is
synthesized on its own into a flat netlist and then placed and routed on
ASAP7 by the stock OpenROAD-flow-scripts flow with the router, at 2.604 ns
and at both corners (WC and BC). Every unit goes at its
full size with its own macros, because the largest (akb_hist, about 140,000
cells before layout) fits the machine: its layout steps took 12 minutes on one
core and 2.6 GB, and `make -j5 pnr` took 14 minutes for all units. `akb_top`
itself is not laid out.

All units share `syn/config.mk` and `syn/akb_unit.sdc`. The constraints give
every port a share of the cycle that matches the path it belongs to in
`akb_top`, so that the two ends of each net between units add up to one
cycle. The macros of akb_bfn are placed in columns with routing channels by
`syn/pnr_macro_columns.tcl`, because the macro placer set them side by side
and their pins could not be reached. `syn/pnr_report.py` prints one table of
nets, routing faults, slacks per corner, cells, area and utilization. It
fails on a missing report or corner, an unparsed line, a layout made with
other budgets than those in the constraints, and a unit that misses.
`make pnr` is not part of `make ci`.

## 5. Measured results

The table gives each measured figure, its target and the make target that
measured it. The suite is 16 programs in one-hart mode. The figures of
`make test`, `make coverage`, `make formal` and `make mutants` come from one
`.ci/run` on a clean clone on 8 cores, at the commit before the last
documentation change. Those of `make synth`, `make pnr` and `make eqcheck`
come from one run of each on the final tree. `make gate-top` and
`make gate-reset` ran on the netlist of `make synth` from RTL that differs
from the final tree only in comments. The layout cells are counted after
layout, with tap cells and the buffers of timing repair but without
fillers. The CI timings, and those of earlier runs, are broken down in
Arkabutla-BPU Top-Level Verification (Continuous integration).

| Figure | Measured | Target | Make target |
|---|---|---|---|
| Suite MPKI, BASE level | 26.97 | | `make test` |
| Suite MPKI, LOOP level | 17.42 (35.4% below BASE) | at least 20% below BASE | `make test` |
| Worst repair, execute redirect to next prediction, one hart | 5 cycles | at most 6 | `make test` |
| Worst repair, two harts, full FTQ half reached | 5 cycles | at most 6 | `make test` |
| Port conflicts, LOOP level (lost slots plus dropped jobs) | 2.21% of cycles (0.64% lost slots, 1.58% dropped jobs) | at most 3% | `make test` |
| Port conflicts over the two-hart runs | 1.26% of cycles | none | `make test` |
| Line and branch coverage of the shipped RTL | 100% and 100% | at least 90% each | `make coverage` |
| Proofs at FTQ 4, stack 4 | 16 proofs: 6 unbounded, 8 bounded (depth 7 to 20), 2 covers; none fails | every proof passes | `make formal` |
| Mutants | 30 rows in the count: 28 killed, 2 waived, 4 gone rows replaced | at most 2 waived | `make mutants` |
| Table state | 365,209 bits (44.6 KiB) | at most 48 KiB | `make synth` |
| Table state in akb_bfn and akb_loop | 206,394 bits (25.2 KiB) | at most 32 KiB | `make synth` |
| Whole design, all flops and macros | 419,434 bits (51.2 KiB) | | `make synth` |
| Cells, registers, area | 360,874, 66,154, 67,720 um2 | | `make synth` |
| Worst setup slack at 2.604 ns, slow corner | +7.9 ps | 0 or more | `make synth` |
| Layout of akb_ctl: cells, macros, area, worst setup slack WC / BC, worst hold slack WC / BC, router faults | 1,496, 0, 194.7 um2, +159.5 / +278.0 ps, +26.0 / +14.6 ps, 0 | every net routed, no fault, no negative slack at 2.604 ns | `make pnr` |
| Layout of akb_pipe: cells, macros, area, worst setup slack WC / BC, worst hold slack WC / BC, router faults | 11,715, 0, 1,421.3 um2, +12.9 / +129.8 ps, +46.6 / +14.8 ps, 0 | every net routed, no fault, no negative slack at 2.604 ns | `make pnr` |
| Layout of akb_l0: cells, macros, area, worst setup slack WC / BC, worst hold slack WC / BC, router faults | 39,331, 0, 5,130.2 um2, +82.4 / +226.3 ps, +66.4 / +30.6 ps, 0 | every net routed, no fault, no negative slack at 2.604 ns | `make pnr` |
| Layout of akb_btb: cells, macros, area, worst setup slack WC / BC, worst hold slack WC / BC, router faults | 9,503, 8, 6,611.8 um2, +68.6 / +273.4 ps, +59.7 / +11.7 ps, 0 | every net routed, no fault, no negative slack at 2.604 ns | `make pnr` |
| Layout of akb_bfn: cells, macros, area, worst setup slack WC / BC, worst hold slack WC / BC, router faults | 49,305, 43, 14,571.1 um2, +17.4 / +110.6 ps, +41.6 / +9.1 ps, 0 | every net routed, no fault, no negative slack at 2.604 ns | `make pnr` |
| Layout of akb_loop: cells, macros, area, worst setup slack WC / BC, worst hold slack WC / BC, router faults | 11,900, 0, 1,677.6 um2, +17.8 / +149.1 ps, +58.4 / +23.6 ps, 0 | every net routed, no fault, no negative slack at 2.604 ns | `make pnr` |
| Layout of akb_ind: cells, macros, area, worst setup slack WC / BC, worst hold slack WC / BC, router faults | 1,583, 2, 868.9 um2, +139.2 / +270.4 ps, +31.8 / +14.4 ps, 0 | every net routed, no fault, no negative slack at 2.604 ns | `make pnr` |
| Layout of akb_ras: cells, macros, area, worst setup slack WC / BC, worst hold slack WC / BC, router faults | 14,361, 0, 1,930.9 um2, +71.8 / +491.8 ps, +38.8 / +17.6 ps, 0 | every net routed, no fault, no negative slack at 2.604 ns | `make pnr` |
| Layout of akb_hist: cells, macros, area, worst setup slack WC / BC, worst hold slack WC / BC, router faults | 166,722, 0, 20,927.1 um2, +21.9 / +296.3 ps, +78.8 / +36.4 ps, 0 | every net routed, no fault, no negative slack at 2.604 ns | `make pnr` |
| Layout of akb_ftq: cells, macros, area, worst setup slack WC / BC, worst hold slack WC / BC, router faults | 98,572, 0, 13,201.0 um2, +40.0 / +352.4 ps, +83.4 / +38.6 ps, 0 | every net routed, no fault, no negative slack at 2.604 ns | `make pnr` |
| Layout of akb_train: cells, macros, area, worst setup slack WC / BC, worst hold slack WC / BC, router faults | 87,473, 0, 11,185.9 um2, +50.9 / +384.7 ps, +71.4 / +20.3 ps, 0 | every net routed, no fault, no negative slack at 2.604 ns | `make pnr` |
| Unit netlists of the layout flow proved equal to the RTL | 11 of 11 routed (final tree); 11 of 11 synthesized before the weights moved to P1 | every routed unit | `make eqcheck`, `make eqcheck EQ_NETLIST=synth` |
| Top-level test on the synthesized netlist, compared at the ports | `nqueens.LOOP` passed (306,905 cycles) | one test passes | `make gate-top` |
| Synthesized netlist from unknown state through reset | passed, control outputs known, first fetch at the flush-all target | passes | `make gate-reset` |
| `.ci/run` on a clean clone, 8 cores | 15 min 48 s, every target passed | half an hour (aim) | `.ci/run` (`make ci`) |
| `.ci/run` on a clean clone, 2 cores | 40 min 37 s, every target passed, at an earlier commit (not run at the final one) | at most 120 minutes | `.ci/run` (`make ci`) |

The per-program and per-hart figures are printed by `make test`. The 36
one-dimensional weight banks are 36 register-file macros, so the design
holds 43 register-file and 10 SRAM macros.

## 6. Known issues

The table lists every missed target, open weakness and check not run, each
with its reason.

| Item | Reason |
|---|---|
| Setup slack is +7.9 ps, a thin margin (`make synth`) | Synthesis trades spare time for area, and its worst path moved between -214 ps and +26 ps over runs that differed by small RTL changes. A logically identical restructure of the loop hash gave -14.4 ps on a path it did not touch. Its own layout estimate meets the clock by 1 ps. The worst path runs from the P3 sum into the loop counts of akb_hist |
| Dropped jobs are most of the port conflicts (1.58% of LOOP-level cycles, `make test`), and two programs carry most of them (matrix_check 22.6% and edit_distance 15.4% of their cycles) | The training slot is taken only while the oldest job waits for a read. Over 92% of the drops in those two programs happen with the buffer full of committed jobs whose BTB write waits, because P0 keeps reading the same BTB RAM half, and 58% to 68% of those writes repeat a write still queued. Counting a waiting BTB write in the training-slot rule, or skipping a BTB write that repeats any queued one, would cut them. Neither was made. Run length can move the figure, since two programs carry most of it |
| A wrong-path pop below a checkpoint followed by a push can corrupt a deeper return-stack entry | Accepted limitation of the checkpoint scheme, followed by the model |
| The per-hart redirect checks of akb_ftq_redirect compare indices with the head, tail and window entry | They agree with the earlier position subtracts only on reachable states (tail equal to head plus count within the half, window entry held until cleared). No equivalence proof was run; the FTQ testbench, the top-level suite and the proofs at FTQ 4 pass on them |
| Register-file macro models write whole words under Verilator and bit by bit in other simulators | The two forms differ only under an unknown mask bit, which Verilator cannot hold |
| The repair-limit property of the simulated proofs is not shown to be non-vacuous | In the simulation run no restart reached the 6-cycle limit (0 of 503), because restarts take at most 5 cycles now |
| The top level is not laid out (`make pnr`) | Each unit is laid out alone, so the paths between units are held only by the port budgets of `syn/akb_unit.sdc`. The budgets were moved net by net on the results of earlier unit layouts until both ends of each net met. The P3 loop prediction crosses akb_loop, akb_hist, akb_loop again, akb_bfn and akb_pipe before its registers in akb_ftq, akb_hist and akb_ras, and keeps only some 10 to 30 ps in each of them (the worst setup paths of akb_pipe and akb_loop are on it), so a top-level layout with real wires between the units may miss there |
| akb_bfn needs some 22,000 hold buffers (`make pnr`) | Its macro clocks arrive some 250 ps after the port clock at the slow corner, while the budgets let input data arrive 20 ps after it, so nearly every macro input is padded. Clock trees balanced across the top level would need few of them. The hold budget of the ports was not refined |
| The gate-level runs take the synthesized netlist of the whole design, not the routed unit netlists, and run without timing | The routed unit netlists are proved equal to the RTL by the equivalence check instead. No run uses SDF |
| The gate-level top-level test compares at the ports only, on one test with one seed | The netlist has no probes. The model takes the internal events from a recorded RTL run of the same test, and both runs power up at zero, because the model takes the unreset return-stack entries from that run. With random power-up values in the RTL run, `nqueens.LOOP` failed three cycles before its end, on a next PC that the model took from a power-up value of the RTL return stack |
| The netlist of the whole design is not proved equal to the RTL as a whole | The equivalence check runs unit by unit. The glue of akb_top (reset synchronizer, clock gates, wiring between the units) is covered only by the gate-level runs |
| In akb_bfn and akb_loop the equivalence check does not judge pulses or crossings between `clk` and `clk_tables` | The checker needs its control rule off with two clock inputs |
| Unit mutant rows run one seed at one size of their testbench, and cut top-level rows stop close to their kill | Each row names the cheapest test that kills it, to keep `make mutants` within the CI time. Every unit row failed every seed and size of its full target in a full run. A later fault on those lines could pass the subset and fail the full target. Some cut runs end close to the kill (M18 is cut at 30,000 instructions and killed after 20,540) |
| Two input ports are connected but never read: `hist_repairing` of akb_ftq and `ctl_two_hart` of akb_hist | Removing them changes the ports of laid-out units, so their constraints, layouts and equivalence proofs would have to be run again |
| No mcy run (`make mutants`) | Only the drawn table of 30 rows was run |
| Jobs are dropped in BASE-level runs too, for example `nqueens.BASE` and `syn_positional.BASE` (`make test`) | Not investigated. BASE-level jobs carry only BTB and indirect writes, so the same BTB write waits are the likely cause |
| The training proof leaves the read window, the commit timing and the training-slot rule unproved (`make formal`) | Every job of the proof has status work, so jobs without reads never occur there. The akb_train unit testbench checks these rules instead |
| Six PMU events (BLANK, L0_HIT, TRAIN_SLOT, FTQ_FULL, LOOP_OVERRIDE, IND_HIT) are counted but not compared cycle by cycle (`make test`) | The reference model has no cycle-exact rule for them |
| The repair latency of a redirect accepted during a hart-mode change is not measured, and the cycle in which the change applies is held only to a window (`make test`) | Neither hart issues a block until the change applies, and the specification leaves the cycle of the change open |
| No directed case forces a P3 override on a call or return, and P1 overrides of indirect slots and P3 overrides of non-biased branches are not counted (`make test`) | These design-review findings are covered only by the model's compares over the program suite |
| Proofs of invariant 1, the job properties of invariant 2 and the recency stack order are bounded (`make formal`) | An unbounded proof needs an invariant on the snapshot store, which is not a probe point |
| No sign-off design-rule check, LVS, IR drop, crosstalk or antenna review (`make pnr`) | The router's own check is the only design-rule check in the flow, and ASAP7 has no sign-off deck in it |
| The file lists (`*.f`) carry no banner | Several make files read them with `cat` as lists of sources, so a comment line would be read as a file name |
