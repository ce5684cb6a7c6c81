#!/usr/bin/env python3
# ==============================================================================
# synth_report.py
# Area, slack and storage report from a gatesyn run
# ==============================================================================

import argparse
import re
import sys
from collections import defaultdict

# ----------------------------------------------------------------------------
# Limits and table rules
# ----------------------------------------------------------------------------

KIB = 8192
TABLE_LIMIT = 48 * KIB
NEURAL_LIMIT = 32 * KIB
NEURAL_UNITS = ("akb_bfn", "akb_sc", "akb_loop")

MACRO_BITS = {
    "fakeram_256x64": 256 * 64,
    "fakeram7_256x34": 256 * 34,
    "fakeregfile_128x64": 128 * 64,
    "fakeregfile_64x64": 64 * 64,
}

# RAM wrappers in these units hold table state
WRAPPER_TABLE_UNITS = ("akb_btb", "akb_bfn", "akb_sc", "akb_loop", "akb_ind", "akb_ras")

# These units keep flop tables outside the wrappers. Hierarchy does not
# separate those tables from the units' other flops, so every flop of the
# unit outside a wrapper is counted as table state.
FLOP_TABLE_UNITS = ("akb_l0", "akb_loop", "akb_ras")

WRAPPER_STORE = re.compile(r"\.g_flops\.ram_mem\[")
WRAPPER_PORT = re.compile(r"\.g_(flops|macros|packed)\.ram_")
FLOP_CELL = re.compile(r"^(DFF|SDF)")
LATCH_CELL = re.compile(r"^(DHL|DLL)")
STD_CELL = re.compile(r"_ASAP7_75t_[RLS]$")
KEYWORDS = {"module", "endmodule", "input", "output", "inout", "wire", "reg", "assign", "supply0", "supply1"}


class ReportError(Exception):
    pass


# ----------------------------------------------------------------------------
# Readers
# ----------------------------------------------------------------------------


def read_results(path):
    figures = {}
    with open(path) as handle:
        for line in handle:
            match = re.match(r"^(cells|registers|area|worst slack|total negative slack)\s+(\S+)\s*$", line)
            if match:
                figures[match.group(1)] = match.group(2)
    for name in ("cells", "registers", "area", "worst slack"):
        if name not in figures:
            raise ReportError(f"{path}: no '{name}' line")
    if figures["worst slack"] == "none":
        raise ReportError(f"{path}: no timed path")
    return figures


def read_clocks(path):
    clocks = {}
    with open(path) as handle:
        for number, line in enumerate(handle, 1):
            match = re.match(r"^clock\s+(\S+)\s+([0-9.]+)\s*$", line)
            if not match:
                raise ReportError(f"{path}:{number}: not a clock line")
            clocks[match.group(1)] = float(match.group(2))
    if len(clocks) != 1:
        raise ReportError(f"{path}: {len(clocks)} clocks, expected one")
    return clocks


def read_netlist(path):
    """Cells by module: {module: [(cell, instance)]}, and the module order."""
    modules = {}
    order = []
    current = None
    with open(path) as handle:
        for line in handle:
            match = re.match(r"^module\s+([^\s(]+)", line)
            if match:
                current = match.group(1)
                modules[current] = []
                order.append(current)
                continue
            if line.startswith("endmodule"):
                current = None
                continue
            if current is None:
                continue
            match = re.match(r"^\s+([A-Za-z_][\w$]*)\s+(\\\S+|[A-Za-z_][\w$]*)\s*\(", line)
            if match and match.group(1) not in KEYWORDS:
                modules[current].append((match.group(1), match.group(2).lstrip("\\")))
    if not modules:
        raise ReportError(f"{path}: no module")
    return modules, order


def read_record(path):
    """Source bits that own a flip-flop: {source: instance}."""
    bits = {}
    fates = defaultdict(int)
    with open(path) as handle:
        for number, line in enumerate(handle, 1):
            if line.startswith("#") or not line.strip():
                continue
            fields = line.rstrip("\n").split("\t")
            if len(fields) < 6:
                raise ReportError(f"{path}:{number}: {len(fields)} fields")
            source, fate, instance = fields[0], fields[1], fields[2]
            fates[fate] += 1
            if fate in ("kept", "copied", "moved"):
                bits.setdefault(source, instance)
            elif fate in ("merged", "removed"):
                continue
            else:
                raise ReportError(f"{path}:{number}: fate '{fate}' is not counted")
    return bits, fates


# ----------------------------------------------------------------------------
# Counting
# ----------------------------------------------------------------------------


def base_module(name):
    return re.sub(r"(__[0-9a-f]+)?(\$v?\d+)?$", "", name)


def count_cells(modules, module, memo):
    """Flip-flops, latches and macros under one module, kept levels included."""
    if module in memo:
        return memo[module]
    flops = 0
    latches = 0
    macros = defaultdict(int)
    for cell, _ in modules[module]:
        if cell in modules:
            sub_flops, sub_latches, sub_macros = count_cells(modules, cell, memo)
            flops += sub_flops
            latches += sub_latches
            for name, count in sub_macros.items():
                macros[name] += count
        elif cell in MACRO_BITS:
            macros[cell] += 1
        elif FLOP_CELL.match(cell):
            flops += 1
        elif LATCH_CELL.match(cell):
            latches += 1
        elif not STD_CELL.search(cell):
            raise ReportError(f"cell {cell} in {module} is neither a known macro nor a standard cell")
    memo[module] = (flops, latches, dict(macros))
    return memo[module]


def kib(bits):
    return f"{bits / KIB:8.2f} KiB"


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--top", required=True)
    parser.add_argument("--results", required=True)
    parser.add_argument("--netlist", required=True)
    parser.add_argument("--record", required=True)
    parser.add_argument("--clocks", required=True)
    args = parser.parse_args()

    try:
        figures = read_results(args.results)
        (clock, period), = read_clocks(args.clocks).items()
        modules, _ = read_netlist(args.netlist)
        bits, fates = read_record(args.record)
        if args.top not in modules:
            raise ReportError(f"{args.netlist}: no module {args.top}")

        # Top-level instances and their units
        unit_of = {}
        for cell, instance in modules[args.top]:
            if cell in modules:
                unit_of[instance] = base_module(cell)

        # Macros by unit
        memo = {}
        macro_rows = defaultdict(lambda: defaultdict(int))
        top_flops, top_latches, _ = count_cells(modules, args.top, memo)
        for cell, instance in modules[args.top]:
            if cell in MACRO_BITS:
                macro_rows[args.top][cell] += 1
            elif cell in modules:
                for name, count in count_cells(modules, cell, memo)[2].items():
                    macro_rows[unit_of[instance]][name] += count

        if len(bits) != top_flops:
            raise ReportError(f"record holds {len(bits)} flip-flop bits, netlist {top_flops} flip-flops")

        # Flop bits by unit and group
        groups = defaultdict(int)
        for source in bits:
            head = re.split(r"[/.]", source, maxsplit=1)[0]
            unit = unit_of.get(head, args.top) if "/" in source else args.top
            if WRAPPER_STORE.search(source):
                kind = "wrapper"
            elif WRAPPER_PORT.search(source):
                kind = "port"
            else:
                kind = "logic"
            groups[(unit, kind)] += 1
    except (OSError, ReportError) as error:
        print(f"synth report: {error}", file=sys.stderr)
        return 1

    # ------------------------------------------------------------------------
    # Table state
    # ------------------------------------------------------------------------

    table_rows = []
    other_rows = []
    units = sorted(set(unit_of.values()) | {args.top})
    for unit in units:
        for name, count in sorted(macro_rows[unit].items()):
            row = (f"{unit}", f"{count} x {name}", count * MACRO_BITS[name])
            (table_rows if unit in WRAPPER_TABLE_UNITS else other_rows).append(row)
        if groups[(unit, "wrapper")]:
            row = (unit, "RAM wrapper flops", groups[(unit, "wrapper")])
            (table_rows if unit in WRAPPER_TABLE_UNITS else other_rows).append(row)
        if groups[(unit, "logic")]:
            if unit in FLOP_TABLE_UNITS:
                table_rows.append((unit, "flops outside RAM wrappers", groups[(unit, "logic")]))
            else:
                other_rows.append((unit, "flops", groups[(unit, "logic")]))
        if groups[(unit, "port")]:
            other_rows.append((unit, "RAM read and bypass registers", groups[(unit, "port")]))

    table_total = sum(row[2] for row in table_rows)
    neural_total = sum(row[2] for row in table_rows if row[0] in NEURAL_UNITS)
    other_total = sum(row[2] for row in other_rows)
    slack = float(figures["worst slack"])
    checks = [
        ("worst setup slack", slack >= 0.0),
        ("table state", table_total <= TABLE_LIMIT),
        ("akb_bfn, akb_sc and akb_loop", neural_total <= NEURAL_LIMIT),
    ]

    print(f"Synthesis of {args.top} at the ASAP7 slow corner (make synth)")
    print()
    print(f"  {'Clock ' + clock + ' period':<40} {period:>12.0f} ps")
    print(f"  {'Worst setup slack':<40} {slack:>12.1f} ps")
    print(f"  {'Cells':<40} {figures['cells']:>12}")
    print(f"  {'Registers':<40} {figures['registers']:>12}")
    print(f"  {'Area':<40} {float(figures['area']):>12.1f} um2")
    if top_latches:
        print(f"  {'Latches':<40} {top_latches:>12}")
    print()
    print("Table state (macros at full capacity, flops as built)")
    print()
    for unit, what, count in table_rows:
        print(f"  {unit:<12} {what:<40} {count:>9} bits")
    print(f"  {'Table total':<53} {table_total:>9} bits {kib(table_total)}  limit 48 KiB")
    print(f"  {'akb_bfn, akb_sc and akb_loop':<53} {neural_total:>9} bits {kib(neural_total)}  limit 32 KiB")
    print()
    print("Other storage")
    print()
    for unit, what, count in other_rows:
        print(f"  {unit:<12} {what:<40} {count:>9} bits")
    print(f"  {'Other total':<53} {other_total:>9} bits {kib(other_total)}")
    print()
    print(f"  {'Whole design':<53} {table_total + other_total:>9} bits {kib(table_total + other_total)}")
    print()
    print("Flops of " + ", ".join(FLOP_TABLE_UNITS) + " outside RAM wrappers count as table state")
    print("whole, because the hierarchy does not separate their tables from their control.")
    print()
    for name, ok in checks:
        print(f"  {name:<40} {'met' if ok else 'MISSED'}")
    return 0 if all(ok for _, ok in checks) else 1


if __name__ == "__main__":
    sys.exit(main())
