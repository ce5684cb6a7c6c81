# Arkabutla-BPU

Arkabutla-BPU is the branch prediction unit of a wide out-of-order RV64GC
core. It predicts one 32-byte fetch block per cycle with up to two branch
slots, for one or two harts, at 384 MHz on ASAP7. The design is Verilog-2005.

```
                 +-----------------------------------------------------------+
 redirects ----->|  akb_ftq  <--- commit ---  akb_pipe (P0..P3)              |
 retire    ----->|   48 entries           |      |       |        |          |
 fetch req <-----|   fetch, redirect,     |   P0 |    P1 |     P3 |          |
                 |   retire               |   akb_l0  akb_btb   akb_bfn      |
                 |      |     |           |   (32)    (2048x4)  (status,     |
                 |      |     +-- repair ->  akb_hist  akb_ras   weights,    |
                 |      |                    (H_spec,  (2x32)    sums)       |
                 |      +---- retire ---->   H_final,  akb_ind   akb_loop    |
                 |                           snapshots, (512)    (64x4)      |
                 |  akb_train <------------  replica)                        |
                 |  (16 jobs) -- writes --> btb, bfn, loop, ind              |
 APB4      <---->|  akb_ctl: registers, modes, drain, sweep, clock gates, PMU |
                 +-----------------------------------------------------------+
```

## Features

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

## Layout

| Folder | Contents |
|---|---|
| `rtl/` | Design, include files, file lists (`akb.f`), RAM and clock-gate wrappers, bound checkers, macro simulation models |
| `doc/` | Microarchitecture and interface specifications, design review |
| `dv/` | Reference model, C++ harness, unit testbenches, test programs |
| `sw/include/` | Register header |
| `syn/` | Constraints and layout settings |
| `tools/` | Everything that names the synthesis, layout, simulation and equivalence tools |

## Building and testing

The test command is `make ci`, which runs `make lint elab test coverage
formal mutants` and which `.ci/run` runs target by target after installing
what it needs. `make test` runs the wrapper testbench, the unit testbenches
of akb_bfn, akb_train, akb_hist, akb_ftq and akb_ctl, and the top-level suite
(`make -f dv/dv.mk test`), in which a C++ reference model checks the design
in lockstep on the project's RV64GC programs and synthetic traces. The
simulators are built with coverage, and `make coverage` merges the data of
the last `make test` (running it first when the data is missing or older
than the sources) into the line, branch and cover point figures of
`build/coverage/report.txt`. `make mutants` runs the mutant table and
`make formal` the proofs. `make synth` synthesizes the full design and
prints the storage report. The tools behind each step are listed in
`tools/README.rst`, and the verification environment is described in
`dv/README.rst`.

Spike comes from the PyPI package `spike` (0.0.5.dev20), which carries the
simulator binary, because Debian does not serve Spike. The test programs are
built with Debian's `gcc-riscv64-unknown-elf` and
`picolibc-riscv64-unknown-elf`.

## Measured results

The table gives each measured figure, its target and the make target that
measured it. The suite is 16 programs in one-hart mode.

| Figure | Measured | Target | Make target |
|---|---|---|---|
| Suite MPKI, BASE level | 25.41 | | `make test` |
| Suite MPKI, LOOP level | 17.32 (31.8% below BASE) | at least 20% below BASE | `make test` |
| Worst repair, execute redirect to next prediction | 6 cycles | at most 6 | `make test` |
| Port conflicts, LOOP level (lost slots plus dropped jobs) | 3.6% of cycles | at most 3% | `make test` |
| Table state | 346,567 bits (42.3 KiB) | at most 48 KiB | `make synth` |
| Table state in akb_bfn and akb_loop | 187,962 bits (22.9 KiB) | at most 32 KiB | `make synth` |
| Whole design, all flops and macros | 399,750 bits (48.8 KiB) | | `make synth` |
| Worst setup slack at 2.604 ns, slow corner | -459.6 ps | 0 or more | `make synth` |

The per-program figures are printed by `make test`.

## Known issues

| Item | Reason |
|---|---|
| Setup slack is -459.6 ps (`make synth`) | The repair base select (snapshot or replica, about 1,500 bits) followed by four branch updates in akb_hist, and the training write into the BTB encode (-426 ps), miss the clock. Two attempts (replay moved to the cycle after acceptance, replay records read a cycle ahead) brought it from -1,142 ps. Reading the base a cycle early is the next step |
| Port conflicts are 3.6% against 3% | Every instance of a non-biased branch with a loop hit creates a job, and jobs wait in order behind one that needs a read port |
| Two-hart mode is built but not driven at the top level | The harness drives one hart. The hart-mode change sequence is not tested |
| A redirect and a retire naming one entry in one cycle are not driven at the top level | Covered by the akb_ftq unit testbench only |
| After a flush-all of one hart, a retire held behind the other hart's same-entry redirects can be applied to a new entry at the same index | Counterexample of the proof `akb_train.bmc` (`make -f dv/formal/formal.mk formal`), unit akb_ftq. The held retire must be dropped with its discarded entry |
| Formal proofs are mostly bounded (depths 7 to 20) and not in CI | Three proofs are unbounded. The results are in the verification document |
| Coverage target not built | Line and branch coverage is not yet measured |
| Place and route, equivalence check and gate-level simulation not run | No make target yet |
| Mutants: 17 killed, 1 survived (M10), 1 waived (M07), 11 not yet run (`make -f dv/mutants/mutants.mk mutants`) | The 11 rows belong to units covered only by the top-level suite, which the runner does not drive yet. The target is not in CI because its runs would push CI past its time limit on two cores |
| Five retires held in a row behind same-entry redirects overflow the FTQ's four-entry retire queue, and one retire is lost | Found by the counterexample of surviving mutant M10. The FTQ checker fires on it. The queue must be deepened or the case ruled out in the interface |
| Simulation from random state with `rst_n` low from time zero gives random `ready_o` until the first clock edge | No reset edge occurs in simulation. The harness turns assertions off for that first edge only |
| A wrong-path pop below a checkpoint followed by a push can corrupt a deeper return-stack entry | Accepted limitation of the checkpoint scheme, followed by the model |
| `.ci/run` took 37 minutes on 8 cores on a clean clone, with other work on the machine | Above the ten-minute aim. It was not timed on two cores |
