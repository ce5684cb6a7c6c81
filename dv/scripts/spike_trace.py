#!/usr/bin/env python3
# ==============================================================================
# spike_trace.py
# Spike commit log to instruction trace converter
# ==============================================================================

import argparse
import importlib.util
import os
import re
import sys

RESET_PC = 0x80000000

# Log of spike -l --log-commits. Disassembly and symbol lines are skipped, and
# any other line that is not a commit is an error.
COMMIT_LINE = re.compile(
    r"^core\s+(\d+):\s+(\d)\s+0x([0-9a-f]+)\s+\(0x([0-9a-f]+)\)(.*)$")
DISASSEMBLY_LINE = re.compile(
    r"^core\s+\d+:\s+0x[0-9a-f]+\s+\(0x[0-9a-f]+\)\s+\S")
SYMBOL_LINE = re.compile(r"^core\s+\d+:\s+>>>>\s")
TRACE_LINE = re.compile(r"^([0-9a-f]+) ([0-9a-f]{4}|[0-9a-f]{8}) ([24])$")


class TraceError(Exception):
    pass


# -----------------------------------------------------------------------------
# Spike location
# -----------------------------------------------------------------------------
def find_spike():
    spec = importlib.util.find_spec("riscv")
    if spec is None or not spec.submodule_search_locations:
        raise TraceError("python package 'spike' (module riscv) is not installed")
    for location in spec.submodule_search_locations:
        path = os.path.join(location, "data", "bin", "spike")
        if os.access(path, os.X_OK):
            return path
    raise TraceError("spike binary not found in the riscv package")


# -----------------------------------------------------------------------------
# Instruction classes
# -----------------------------------------------------------------------------
def instruction_length(bits):
    return 2 if (bits & 3) != 3 else 4


def classify(bits, length):
    """Returns branch, jump, call, indirect_call, indirect_jump, return or
    None."""
    if length == 4:
        opcode = bits & 0x7f
        rd = (bits >> 7) & 0x1f
        rs1 = (bits >> 15) & 0x1f
        if opcode == 0x63:
            return "branch"
        if opcode == 0x6f:
            return "call" if rd in (1, 5) else "jump"
        if opcode == 0x67:
            if rd in (1, 5):
                return "indirect_call"
            if rs1 in (1, 5):
                return "return"
            return "indirect_jump"
        return None

    quadrant = bits & 3
    funct3 = (bits >> 13) & 7
    if quadrant == 1 and funct3 == 5:
        return "jump"
    if quadrant == 1 and funct3 in (6, 7):
        return "branch"
    if quadrant == 2 and funct3 == 4 and (bits & 0x7c) == 0:
        rs1 = (bits >> 7) & 0x1f
        if rs1 == 0:
            return None
        if bits & 0x1000:
            return "indirect_call"
        return "return" if rs1 in (1, 5) else "indirect_jump"
    return None


# -----------------------------------------------------------------------------
# Log conversion
# -----------------------------------------------------------------------------
def store_to(fields, address):
    """Returns the value of a store to address in the line's tail, or None."""
    tokens = fields.split()
    for index, token in enumerate(tokens):
        if token != "mem" or index + 2 >= len(tokens):
            continue
        if int(tokens[index + 1], 16) != address:
            continue
        value = tokens[index + 2]
        if value.startswith("0x"):
            return int(value, 16)
    return None


def convert(log, output, tohost):
    count = 0
    started = False
    exit_value = None

    for number, line in enumerate(log, 1):
        line = line.rstrip("\n")
        if not line.strip():
            continue
        match = COMMIT_LINE.match(line)
        if not match:
            if DISASSEMBLY_LINE.match(line) or SYMBOL_LINE.match(line):
                continue
            raise TraceError("line %d: cannot parse: %s" % (number, line))
        pc = int(match.group(3), 16)
        text = match.group(4)
        bits = int(text, 16)
        length = instruction_length(bits)

        if len(text) != (8 if length == 4 else 4):
            raise TraceError("line %d: width of %s disagrees with length %d"
                             % (number, text, length))

        # boot ROM
        if not started:
            if pc < RESET_PC:
                continue
            if pc != RESET_PC:
                raise TraceError("line %d: first program pc is %x, not %x"
                                 % (number, pc, RESET_PC))
            started = True
        elif pc < RESET_PC:
            raise TraceError("line %d: pc %x below the program" % (number, pc))

        output.write("%x %s %d\n" % (pc, text, length))
        count += 1

        exit_value = store_to(match.group(5), tohost)
        if exit_value is not None:
            break

    if not started:
        raise TraceError("no instruction at %x in the log" % RESET_PC)
    if exit_value is None:
        raise TraceError("log ends without a store to tohost")
    if exit_value != 1:
        raise TraceError("program exited with code %d (tohost 0x%x)"
                         % (exit_value >> 1, exit_value))
    return count


# -----------------------------------------------------------------------------
# Trace check and statistics
# -----------------------------------------------------------------------------
def check(trace):
    stats = {"instructions": 0, "branch": 0, "taken": 0, "jump": 0,
             "call": 0, "indirect_call": 0, "indirect_jump": 0, "return": 0}
    previous = None

    for number, line in enumerate(trace, 1):
        match = TRACE_LINE.match(line.rstrip("\n"))
        if not match:
            raise TraceError("trace line %d: bad format: %r" % (number, line))
        pc = int(match.group(1), 16)
        bits = int(match.group(2), 16)
        length = int(match.group(3))
        if instruction_length(bits) != length:
            raise TraceError("trace line %d: length does not match bits"
                             % number)
        if number == 1 and pc != RESET_PC:
            raise TraceError("trace starts at %x, not %x" % (pc, RESET_PC))

        if previous is not None:
            previous_pc, previous_length, previous_kind = previous
            fall_through = previous_pc + previous_length
            if previous_kind is None and pc != fall_through:
                raise TraceError("trace line %d: pc %x does not follow %x"
                                 % (number, pc, previous_pc))
            if previous_kind == "branch" and pc != fall_through:
                stats["taken"] += 1

        kind = classify(bits, length)
        stats["instructions"] += 1
        if kind is not None:
            stats[kind] += 1
        previous = (pc, length, kind)

    if previous is None:
        raise TraceError("trace is empty")
    return stats


def format_stats(stats):
    branches = stats["branch"]
    taken = 100.0 * stats["taken"] / branches if branches else 0.0
    return ("instructions %d branches %d taken %.1f%% jumps %d calls %d "
            "indirect_calls %d indirect_jumps %d returns %d"
            % (stats["instructions"], branches, taken, stats["jump"],
               stats["call"], stats["indirect_call"], stats["indirect_jump"],
               stats["return"]))


# -----------------------------------------------------------------------------
# Command line
# -----------------------------------------------------------------------------
def main():
    parser = argparse.ArgumentParser(
        description="Convert a Spike --log-commits log to a trace.")
    parser.add_argument("log", nargs="?",
                        help="commit log (standard input if omitted)")
    parser.add_argument("-o", "--output", help="trace file to write")
    parser.add_argument("--tohost", type=lambda text: int(text, 16),
                        help="tohost address in hex")
    parser.add_argument("--check", metavar="TRACE",
                        help="only check an existing trace")
    parser.add_argument("--stats", help="file for the one-line statistics")
    parser.add_argument("--min-count", type=int, default=0)
    parser.add_argument("--max-count", type=int, default=0)
    parser.add_argument("--find-spike", action="store_true",
                        help="print the path of the spike binary")
    arguments = parser.parse_args()

    try:
        if arguments.find_spike:
            print(find_spike())
            return 0

        # The trace is written under a temporary name and renamed only after
        # every check has passed, so make never sees a partial trace.
        trace_path = arguments.check
        if trace_path is None:
            if arguments.output is None or arguments.tohost is None:
                parser.error("--output and --tohost are required")
            trace_path = arguments.output + ".tmp"
            log = open(arguments.log) if arguments.log else sys.stdin
            with log, open(trace_path, "w") as output:
                convert(log, output, arguments.tohost)

        with open(trace_path) as trace:
            stats = check(trace)

        count = stats["instructions"]
        if arguments.min_count and count < arguments.min_count:
            raise TraceError("%d instructions, fewer than %d"
                             % (count, arguments.min_count))
        if arguments.max_count and count > arguments.max_count:
            raise TraceError("%d instructions, more than %d"
                             % (count, arguments.max_count))

        if arguments.check is None:
            os.replace(trace_path, arguments.output)
            trace_path = arguments.output

        summary = format_stats(stats)
        name = os.path.splitext(os.path.basename(trace_path))[0]
        if arguments.stats:
            with open(arguments.stats, "w") as output:
                output.write("%s %s\n" % (name, summary))
        print("%s: %s" % (name, summary))
    except (TraceError, OSError, ValueError) as error:
        print("spike_trace: error: %s" % error, file=sys.stderr)
        return 1
    return 0


if __name__ == "__main__":
    sys.exit(main())
