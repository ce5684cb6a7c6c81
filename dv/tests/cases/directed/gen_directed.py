#!/usr/bin/env python3
# ==============================================================================
# gen_directed.py
# Directed programs of single meetings, with their paths
# ==============================================================================

import argparse
import os
import sys

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "synthetic"))
import gen_synthetic as syn  # noqa: E402


# -----------------------------------------------------------------------------
# Programs
# -----------------------------------------------------------------------------
def indirect_pair(iterations):
    # Blocks X and Y each end in a taken jalr, X to Y and Y back to X, so
    # every committed pair (X, Y) has a taken indirect jump in both blocks.
    # X lies in the lower half of its 64-byte line and Y in the upper half.
    # The exit is chosen without a branch: X sets Y's target to X, or to
    # the exit 256 bytes past X once the count reaches zero.
    a = syn.Asm()
    a.la("t1", "ind_x")
    a.la("t2", "ind_y")
    a.li("s2", iterations)
    a("jalr", "zero", 0, "t1")
    a.org(syn.BASE + 0x100)
    a.label("ind_x")
    a("addi", "s2", "s2", -1)
    a("sltiu", "t5", "s2", 1)
    a("slli", "t5", "t5", 8)
    a("add", "t4", "t1", "t5")
    a("jalr", "zero", 0, "t2")
    a.org(syn.BASE + 0x120)
    a.label("ind_y")
    a("addi", "a1", "a1", 1)
    a("jalr", "zero", 0, "t4")
    a.org(syn.BASE + 0x200)
    a.label("ind_exit")
    syn.finish(a)
    return a


def threaded(turns):
    # A threaded interpreter in miniature. Eight handlers, one per 32-byte
    # region from 0x1000 above the base, each end in a jalr through the
    # dispatch table to the handler of the next bytecode. Even handlers lie
    # in the lower half of their 64-byte line and odd ones in the upper
    # half, and the bytecode alternates between the two, so that any two
    # handlers in a row can form a pair. Handlers 1, 6 and 7 always go to
    # the same successor and the others to one of two. Handler 4 holds a
    # branch taken in six of eight turns, so that the levels predict apart,
    # and handler 7 closes the turn. The bytecode holds table offsets, so
    # dispatch needs no shift.
    sequence = [0, 1, 2, 3, 4, 5, 6, 1, 2, 5, 4, 3, 0, 7]
    a = syn.Asm()
    a.la("s4", "thr_table")
    a.la("s5", "thr_code")
    a.li("s2", turns)
    a("addi", "s6", "s5", 0)

    def dispatch():
        a("lbu", "t1", 0, "s6")
        a("addi", "s6", "s6", 1)
        a("add", "t1", "s4", "t1")
        a("ld", "t2", 0, "t1")
        a("jalr", "zero", 0, "t2")

    dispatch()
    for n in range(8):
        a.org(syn.BASE + 0x1000 + 32 * n)
        a.label(f"thr_h{n}")
        if n == 7:
            a("addi", "s2", "s2", -1)
            a("beq", "s2", "zero", "thr_exit")
            a("addi", "s6", "s5", 0)
        elif n == 4:
            a("andi", "t0", "s2", 5)
            a("bne", "t0", "zero", "thr_skip")
            a("addi", "a4", "a4", 1)
            a.label("thr_skip")
        else:
            a("addi", f"a{n % 6}", f"a{n % 6}", n + 1)
        dispatch()
    a.org(syn.BASE + 0x1200)
    a.label("thr_exit")
    syn.finish(a)
    a.align(64)
    a.label("thr_table")
    for n in range(8):
        a.dword(f"thr_h{n}")
    a.label("thr_code")
    code = [8 * n for n in sequence] + [0, 0]
    for i in range(0, len(code), 4):
        a.word(code[i] | (code[i + 1] << 8) | (code[i + 2] << 16) | (code[i + 3] << 24))
    return a


def first_not_taken(iterations, later_taken):
    # A 4-byte instruction at X, a branch at X+4 to X+0x20, six instructions
    # and ten at the target, then a jump back to X. The branch is not taken
    # in the first pass and taken in every later one, or never taken. The
    # loop exit is the tenth instruction at the target.
    #
    # When the branch is taken later, the sixth instruction jumps to a delay
    # loop of 200 turns that returns to the target. It runs in the first
    # pass only and lets the BTB write of the not-taken discovery land
    # before the second pass is predicted, which would otherwise discover
    # the branch taken and overwrite it.
    a = syn.Asm()

    # The first pass must follow the initialization sweep, whose blank
    # blocks create no training job
    a.li("t5", 80)
    a.label("disc_sweep")
    a("addi", "t5", "t5", -1)
    a("bne", "t5", "zero", "disc_sweep")
    a.li("s2", iterations)
    a.li("s4", iterations - 1)
    a("jal", "zero", "disc_x")
    a.org(syn.BASE + 0x1000)
    a.label("disc_x")
    a("addi", "s2", "s2", -1)
    a.label("disc_br")
    if later_taken:
        a("bne", "s2", "s4", "disc_t")
    else:
        a("blt", "s2", "zero", "disc_t")
    for i in range(5):
        a("addi", f"a{i}", f"a{i}", 1)
    if later_taken:
        a("jal", "zero", "disc_delay")
    else:
        a("addi", "a5", "a5", 1)
    a.label("disc_t")
    for i in range(9):
        a("addi", f"t{i % 4}", f"t{i % 4}", 1)
    a("beq", "s2", "zero", "disc_done")
    a("jal", "zero", "disc_x")
    a.label("disc_delay")
    a.li("t5", 200)
    a.label("disc_wait")
    a("addi", "t5", "t5", -1)
    a("bne", "t5", "zero", "disc_wait")
    a("jal", "zero", "disc_t")
    a.label("disc_done")
    syn.finish(a)
    return a


def fall_loop(regions, iterations):
    # Regions of eight instructions from 0x1000 above the base. Each falls
    # through into the next, and the last decrements the count, leaves the
    # loop at zero and jumps back to the first.
    a = syn.Asm()
    a.li("s2", iterations)
    a("jal", "zero", "loop_a")
    a.org(syn.BASE + 0x1000)
    a.label("loop_a")
    for r in range(regions - 1):
        for i in range(8):
            a("addi", f"a{i % 6}", f"a{i % 6}", 1)
    for i in range(5):
        a("addi", f"t{i % 4}", f"t{i % 4}", 1)
    a("addi", "s2", "s2", -1)
    a("beq", "s2", "zero", "loop_end")
    a("jal", "zero", "loop_a")
    a.label("loop_end")
    syn.finish(a)
    return a


def p3_alternate(iterations):
    # Four regions, each with a branch taken in every other pass, so that
    # the last committed direction that P1 sees is wrong and P3 overrides
    # it. A taken branch skips two instructions of its own region.
    a = syn.Asm()
    a.li("s2", iterations)
    a.li("t0", 0)
    a("jal", "zero", "alt_loop")
    a.org(syn.BASE + 0x1000)
    a.label("alt_loop")
    for r in range(4):
        a("xori" if r == 0 else "addi", "t0" if r == 0 else "a5", "t0" if r == 0 else "a5", 1)
        a("beq", "t0", "zero", f"alt_skip{r}")
        a("addi", "a1", "a1", 1)
        a("addi", "a2", "a2", 1)
        a.label(f"alt_skip{r}")
        a("addi", "a3", "a3", 1)
        if r < 3:
            for _ in range(3):
                a("addi", "a4", "a4", 1)
    a("addi", "s2", "s2", -1)
    a("bne", "s2", "zero", "alt_loop")
    syn.finish(a)
    return a


# Name, builder and program base
PROGRAMS = {
    "dir_ind_pair": (lambda: indirect_pair(2000), syn.BASE),
    "dir_ind_thread": (lambda: threaded(2000), syn.BASE),
    "dir_disc_nt": (lambda: first_not_taken(640, True), 0x40000000),
    "dir_disc_never": (lambda: first_not_taken(640, False), 0x40000000),
    "dir_fall_loop2": (lambda: fall_loop(2, 2500), 0x40000000),
    "dir_fall_loop3": (lambda: fall_loop(3, 1700), 0x40000000),
    "dir_fall_loop4": (lambda: fall_loop(4, 1250), 0x40000000),
    "dir_fall_loop5": (lambda: fall_loop(5, 1000), 0x40000000),
    "dir_p3_alt": (lambda: p3_alternate(3000), 0x40000000),
}


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("-o", "--out", required=True, help="output folder")
    parser.add_argument("names", nargs="*", help="programs (default: all)")
    args = parser.parse_args()
    os.makedirs(args.out, exist_ok=True)
    for name in args.names or sorted(PROGRAMS):
        if name not in PROGRAMS:
            sys.exit(f"unknown program {name}")
        build, base = PROGRAMS[name]
        syn.BASE = base
        syn.PROGRAMS[name] = build
        n = syn.write(name, args.out)
        print(f"{name}: {n} instructions")


if __name__ == "__main__":
    main()
