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


PROGRAMS = {
    "dir_ind_pair": lambda: indirect_pair(2000),
}


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("-o", "--out", required=True, help="output folder")
    parser.add_argument("names", nargs="*", help="programs (default: all)")
    args = parser.parse_args()
    os.makedirs(args.out, exist_ok=True)
    syn.PROGRAMS.update(PROGRAMS)
    for name in args.names or sorted(PROGRAMS):
        if name not in PROGRAMS:
            sys.exit(f"unknown program {name}")
        n = syn.write(name, args.out)
        print(f"{name}: {n} instructions")


if __name__ == "__main__":
    main()
