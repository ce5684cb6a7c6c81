#!/usr/bin/env python3
# ==============================================================================
# pnr_report.py
# Table of the unit layouts from their flow reports
# ==============================================================================

import argparse
import json
import math
import re
import sys
from pathlib import Path

CORNERS = ("WC", "BC")

# The specification's 384 MHz, in ps
CLOCK_PERIOD = 2604.0
CLOCK_PORT = "clk"
TABLE_CLOCK_PORT = "clk_tables"
# Units whose table clock is clk behind a clock gate of akb_top
TABLE_CLOCK_UNITS = ("akb_bfn", "akb_sc", "akb_loop")

# Instances of akb_top that are no units and are not laid out
GLUE_MODULES = ("akb_rst_sync", "akb_clkgate")
INSTANCE_LINE = re.compile(r"^[ \t]*(akb_\w+)(?:\s*#\s*\(|\s+[A-Za-z_]\w*\s*\()", re.MULTILINE)

CHECK_LINE = re.compile(
    r"^corner (\S+) setup_ws (\S+) setup_tns (\S+) hold_ws (\S+) hold_tns (\S+)$"
)
CLOCK_LINE = re.compile(r"^clock (\S+) early (\S+) late (\S+) reference (\S+)$")
REFERENCE_LINE = re.compile(r"^reference (\S+)$")
COUNT_LINE = re.compile(r"^(nets|unrouted) (\d+)$")
SHARE_LINE = re.compile(r"^dict set share (\S+)\s+\{?([^\s{}]+)\}?\s+(\S+)\s*$")
ARRIVAL_LINE = re.compile(r"^dict set clock_arrival (\S+)\s+\{(.*)\}\s*$")
ARRIVAL_CORNER = re.compile(r"(\w+)\s+\{\s*(\S+)\s+(\S+)\s*\}")
THROUGH_LINE = re.compile(r"^dict set hold_through \{?([^\s{}]+)\}?\s+\{(\S+)\s+([^}]*)\}\s*$")
AFTER_LINE = re.compile(r"^dict set hold_after (\S+)\s+(\S+)\s*$")
MERGED_LINE = re.compile(r"^dict set hold_merged (\S+)\s+\{([^}]*)\}\s*$")
CONSTANTS = ("clk_to_q", "hold_margin", "arrival_tol", "hold_input", "hold_output", "hold_reset")
CONSTANT_LINE = re.compile(rf"^set ({'|'.join(CONSTANTS)})\s+(.+?)\s*$")
HOLD_CELL = re.compile(r"^\s*\S+\s+hold\d+\s*\(")
CELL_LINE = re.compile(r"^\s*\S+\s+\S+\s*\(\.")
HOLD_LOG = re.compile(r"RSZ-0032\] Inserted (\d+) hold buffers")
PORT_LINE = re.compile(r"^\s*(?:input|output)\s+(?:\[[^]]*\]\s*)?\\?([A-Za-z_]\w*)")
PORT_BITS = re.compile(r"^\s*(input|output)\s+(?:\[(\d+):(\d+)\]\s*)?\\?([A-Za-z_]\w*)\s*;")
DELAY_LINE = re.compile(r"^set_(input|output)_delay\s")
GET_PORTS = re.compile(r"get_ports\s+(?:\{([^}]*)\}|([^\s{}\[\]]+))")
GET_CLOCKS = re.compile(r"-clock\s+\[get_clocks\s+(?:\{([^}]*)\}|([^\s{}\[\]]+))\]")
CLOCK_NAME = re.compile(r"-name\s+(\S+)")
CLOCK_PERIOD_FLAG = re.compile(r"-period\s+(\S+)")
NUMBER = re.compile(r"^-?(?:\d+\.?\d*|\.\d+)(?:[eE][-+]?\d+)?$")

# Commands that the flow writes back from the unit constraints. Any other,
# a path exception or a clock uncertainty among them, fails the unit.
SDC_KEPT = ("current_design", "create_clock", "set_propagated_clock", "set_input_delay",
            "set_output_delay", "set_driving_cell", "set_load")
SDC_VARIABLES = re.compile(
    r"^set\s+(timing_all_clocks_propagated|sta_propagate_all_clocks)\s+(true|1)$"
)
DELAY_FLAGS = ("-clock", "-min", "-max", "-add_delay", "-reference_pin")

# Sources of the share table that are no unit
FIXED_SOURCES = ("input", "reset", "events")


class ReportError(Exception):
    pass


def read_json(path, keys):
    if not path.is_file():
        raise ReportError(f"{path} is missing")
    try:
        data = json.loads(path.read_text())
    except json.JSONDecodeError as error:
        raise ReportError(f"{path} does not parse: {error}") from error
    if not isinstance(data, dict):
        raise ReportError(f"{path} holds no metrics")
    values = {}
    for key in keys:
        if key not in data:
            raise ReportError(f"{path} has no {key}")
        try:
            values[key] = finite(data[key])
        except (TypeError, ValueError) as error:
            raise ReportError(f"{path}: {key}: {error}") from error
    return values


def finite(value):
    """A number of a report, which must be finite."""
    if isinstance(value, bool):
        raise ValueError(f"'{value}' is no number")
    number = float(value)
    if not math.isfinite(number):
        raise ValueError(f"'{value}' is not finite")
    return number


def count(value, name):
    """A count of a report, which must be a whole number of zero or more."""
    if value < 0 or value != int(value):
        raise ValueError(f"{name} {value} is no count")
    return int(value)


def read_checks(path):
    if not path.is_file():
        raise ReportError(f"{path} is missing")
    counts = {}
    corners = {}
    clocks = {}
    references = []
    for number, line in enumerate(path.read_text().splitlines(), 1):
        line = line.strip()
        if not line:
            continue
        counted = COUNT_LINE.match(line)
        check = CHECK_LINE.match(line)
        clock = CLOCK_LINE.match(line)
        reference = REFERENCE_LINE.match(line)
        try:
            if counted:
                table, key, values = counts, counted.group(1), int(counted.group(2))
            elif check:
                table, key = corners, check.group(1)
                values = [finite(value) for value in check.groups()[1:]]
            elif clock:
                table, key = clocks, clock.group(1)
                values = [finite(value) for value in clock.groups()[1:]]
            elif reference:
                references.append(reference.group(1))
                continue
            else:
                raise ReportError(f"{path}:{number}: cannot parse '{line}'")
        except ValueError as error:
            raise ReportError(f"{path}:{number}: {error}") from error
        if table is not counts and key not in CORNERS:
            raise ReportError(f"{path}:{number}: corner {key} is not one of {' '.join(CORNERS)}")
        if key in table:
            raise ReportError(f"{path}:{number}: a second line for {key}")
        table[key] = values
    for name in ("nets", "unrouted"):
        if name not in counts:
            raise ReportError(f"{path} has no {name} line")
    if not counts["nets"]:
        raise ReportError(f"{path} counts no nets")
    for corner in CORNERS:
        if corner not in corners:
            raise ReportError(f"{path} has no corner {corner}")
        if corner not in clocks:
            raise ReportError(f"{path} has no clock arrival of corner {corner}")
        # worst_slack returns a huge figure, not an error, for a corner that
        # times no path, so a worst slack of a period or more is no result
        for kind, index in (("setup", 0), ("hold", 2)):
            if corners[corner][index] >= CLOCK_PERIOD:
                raise ReportError(
                    f"{path}: {kind} worst slack of corner {corner} is "
                    f"{corners[corner][index]:.6g} ps, so no path was timed"
                )
    if len(references) != 1:
        raise ReportError(f"{path} names {len(references)} reference pins, not one")
    return counts, corners, clocks, references[0]


def read_budgets(path):
    """Share table, clock arrival rows and hold settings of the SDC."""
    if not path.is_file():
        raise ReportError(f"{path} is missing")
    shares = {}
    rows = {}
    through = {}
    merged = {}
    measured = {}
    constants = {}
    for number, line in enumerate(path.read_text().splitlines(), 1):
        share = SHARE_LINE.match(line)
        arrival = ARRIVAL_LINE.match(line)
        path_through = THROUGH_LINE.match(line)
        merge = MERGED_LINE.match(line)
        after = AFTER_LINE.match(line)
        constant = CONSTANT_LINE.match(line)
        if share:
            shares[share.group(2)] = (share.group(1), share.group(3))
        elif arrival:
            row = {
                corner: (float(early), float(reference))
                for corner, early, reference in ARRIVAL_CORNER.findall(arrival.group(2))
            }
            if set(row) != set(CORNERS):
                raise ReportError(f"{path}:{number}: the row of {arrival.group(1)} lacks a corner")
            rows[arrival.group(1)] = row
        elif path_through:
            through[path_through.group(1)] = (path_through.group(2), tuple(path_through.group(3).split()))
        elif merge:
            merged[merge.group(1)] = tuple(merge.group(2).split())
        elif after:
            measured[after.group(1)] = after.group(2)
        elif constant:
            constants[constant.group(1)] = constant.group(2)
    if not shares or not rows:
        raise ReportError(f"{path} has no share or clock arrival table")
    missing = set(CONSTANTS) - set(constants)
    if missing:
        raise ReportError(f"{path} does not set {', '.join(sorted(missing))}")
    try:
        constants["arrival_tol"] = float(constants["arrival_tol"])
    except ValueError as error:
        raise ReportError(f"{path}: arrival_tol: {error}") from error
    return {
        "shares": shares,
        "rows": rows,
        "through": through,
        "merged": merged,
        "after": measured,
        "constants": constants,
    }


def hold_nets(budgets, name):
    """Nets whose entries set the hold budget of a net."""
    nets = {name}
    for net in budgets["merged"].get(name, ()):
        nets |= hold_nets(budgets, net)
    for net in budgets["through"].get(name, (None, ()))[1]:
        nets |= hold_nets(budgets, net)
    return nets


def hold_sources(budgets, name):
    """Units whose rows set the hold budget of a net."""
    shares = budgets["shares"]
    return {
        shares[net][0] for net in hold_nets(budgets, name) if net in shares
    } - set(FIXED_SOURCES)


def check_budgets(root, unit, sdc):
    """The layout must have been made with the budgets now in the SDC."""
    netlist = root / unit / f"{unit}.synth.v"
    if not netlist.is_file():
        raise ReportError(f"{netlist} is missing")
    ports = set()
    for line in netlist.read_text().splitlines():
        match = PORT_LINE.match(line)
        if match:
            ports.add(match.group(1))
    if not ports:
        raise ReportError(f"{netlist} declares no ports")
    now = read_budgets(sdc)
    try:
        used = read_budgets(root / unit / f"{unit}.sdc")
    except ReportError as error:
        raise ReportError(f"laid out with other budgets: {error}") from error
    if used["constants"] != now["constants"]:
        raise ReportError("laid out with other hold settings")
    stale = set()
    units = {unit}
    for name in set(used["shares"]) | set(now["shares"]):
        port = name.split("[")[0]
        if port not in ports:
            continue
        if used["shares"].get(name) != now["shares"].get(name):
            stale.add(port)
        for net in hold_nets(now, name) | hold_nets(used, name):
            for table in ("through", "merged", "after"):
                if used[table].get(net) != now[table].get(net):
                    stale.add(port)
        units |= hold_sources(now, name) | hold_sources(used, name)
    for source in sorted(units):
        if used["rows"].get(source) != now["rows"].get(source):
            stale.add(f"the clock arrival row of {source}")
    if stale:
        raise ReportError(f"laid out with other budgets for {', '.join(sorted(stale))}")
    return now


def sdc_commands(path):
    """Commands of a written SDC file, continued lines joined."""
    commands = []
    pending = ""
    for line in path.read_text().splitlines():
        if line.endswith("\\"):
            pending += line[:-1] + " "
            continue
        commands.append(pending + line)
        pending = ""
    return commands


def port_names(command):
    return [
        name
        for braced, bare in GET_PORTS.findall(command)
        for name in (braced.split() if braced else [bare])
    ]


def read_clock(sdc, command, ports):
    """Faults of one create_clock line against the stated clock."""
    name = CLOCK_NAME.search(command)
    period = CLOCK_PERIOD_FLAG.search(command)
    if not name or not period:
        raise ReportError(f"{sdc}: cannot parse '{command}'")
    name = name.group(1)
    try:
        value = finite(period.group(1))
    except ValueError as error:
        raise ReportError(f"{sdc}: clock {name}: {error}") from error
    faults = []
    if abs(value - CLOCK_PERIOD) > 0.001:
        faults.append(f"clock {name} has a period of {value:g} ps, not {CLOCK_PERIOD:.0f}")
    if "-waveform" in command.split():
        faults.append(f"clock {name} has a waveform of its own")
    if not ports or "get_pins" in command or "get_nets" in command:
        faults.append(f"clock {name} is not on ports alone")
    return name, faults


def read_final_sdc(root, unit):
    """Every port bit but the clocks needs a min and a max delay in the
    constraints that the flow wrote at the end, and every clock must be the
    stated one."""
    netlist = root / unit / f"{unit}.final.v"
    sdc = root / unit / f"{unit}.final.sdc"
    for path in (netlist, sdc):
        if not path.is_file():
            raise ReportError(f"{path} is missing")
    ports = {}
    for line in netlist.read_text().splitlines():
        match = PORT_BITS.match(line)
        if not match:
            continue
        direction, high, low, name = match.groups()
        if high is None:
            ports[name] = direction
        else:
            for bit in range(min(int(high), int(low)), max(int(high), int(low)) + 1):
                ports[f"{name}[{bit}]"] = direction
    if not ports:
        raise ReportError(f"{netlist} declares no ports")
    clocks = set()
    clock_names = set()
    faults = []
    foreign = {}
    delays = {}
    delay_clocks = set()
    for command in sdc_commands(sdc):
        command = command.strip()
        if not command or command.startswith("#") or SDC_VARIABLES.match(command):
            continue
        words = command.split()
        if words[0] not in SDC_KEPT:
            foreign[words[0]] = foreign.get(words[0], 0) + 1
            continue
        names = port_names(command)
        if words[0] == "create_clock":
            name, clock_faults = read_clock(sdc, command, names)
            clock_names.add(name)
            faults += clock_faults
            clocks.update(names)
            continue
        match = DELAY_LINE.match(command)
        if not match:
            continue
        flags = {word for word in words[1:] if word.startswith("-") and not NUMBER.match(word)}
        unknown = flags - set(DELAY_FLAGS)
        if unknown:
            raise ReportError(
                f"{sdc}: cannot count a delay with {' '.join(sorted(unknown))}: '{command}'"
            )
        clock = GET_CLOCKS.search(command)
        if not names or not clock:
            raise ReportError(f"{sdc}: cannot parse '{command}'")
        delay_clocks.add(clock.group(1) or clock.group(2))
        kinds = {kind for kind in ("min", "max") if f"-{kind}" in words} or {"min", "max"}
        for name in names:
            delays.setdefault((match.group(1), name), set()).update(kinds)
    for command, lines in sorted(foreign.items()):
        times = "once" if lines == 1 else f"{lines} times"
        faults.append(f"{sdc.name} holds {command} {times}, which no unit layout may keep")
    wanted = {CLOCK_PORT}
    if unit in TABLE_CLOCK_UNITS or TABLE_CLOCK_PORT in ports:
        wanted.add(TABLE_CLOCK_PORT)
    for name in sorted(wanted - clocks):
        faults.append(f"port {name} has no clock")
    for name in sorted(clocks - set(ports)):
        faults.append(f"clock port {name} is not a port of the routed netlist")
    for name in sorted(delay_clocks - clock_names):
        faults.append(f"port delays refer to clock {name}, which is not defined")
    missing = sorted(
        name
        for name, direction in ports.items()
        if name not in clocks | wanted and delays.get((direction, name), set()) != {"min", "max"}
    )
    if missing:
        raise ReportError(
            f"{sdc}: {len(missing)} port bits lack a min or max delay, first {missing[0]}"
        )
    return len(ports) - len((clocks | wanted) & set(ports)), faults


def count_hold_buffers(root, unit, logs):
    """Buffers of hold repair left in the routed netlist, named hold<N>."""
    netlist = root / unit / f"{unit}.final.v"
    if not netlist.is_file():
        raise ReportError(f"{netlist} is missing")
    cells = 0
    holds = 0
    for line in netlist.read_text().splitlines():
        if CELL_LINE.match(line):
            cells += 1
            if HOLD_CELL.match(line):
                holds += 1
    if not cells:
        raise ReportError(f"{netlist} holds no cells")
    cts_log = logs / "4_1_cts.log"
    if not cts_log.is_file():
        raise ReportError(f"{cts_log} is missing")
    inserted = 0
    for log in sorted(logs.glob("*.log")):
        inserted += sum(int(count) for count in HOLD_LOG.findall(log.read_text()))
    if holds > inserted:
        raise ReportError(
            f"{netlist} holds {holds} hold cells, the logs report {inserted} inserted"
        )
    return holds


def check_arrivals(budgets, unit, clocks, tolerance):
    """Reference arrivals of the layout against the row of its unit."""
    row = budgets["rows"].get(unit)
    if row is None:
        raise ReportError(f"the constraints have no clock arrival row for {unit}")
    faults = []
    for corner in CORNERS:
        measured = clocks[corner][2]
        expected = row[corner][1]
        if abs(measured - expected) > tolerance:
            faults.append(
                f"reference arrival at {corner} is {measured:.1f} ps, the row gives {expected:.0f}"
            )
    return faults


def read_unit(root, unit, sdc):
    budgets = check_budgets(root, unit, sdc)
    base = f"asap7/{unit}/base"
    logs = root / unit / "logs" / base
    reports = root / unit / "reports" / base
    route = read_json(logs / "5_2_route.json", ["detailedroute__route__drc_errors"])
    final = read_json(
        logs / "6_report.json",
        [
            "finish__design__instance__count__stdcell",
            "finish__design__instance__count__macros",
            "finish__design__instance__area",
            "finish__design__instance__utilization",
        ],
    )
    counts, corners, clocks, reference = read_checks(reports / "6_unit_checks.rpt")
    holds = count_hold_buffers(root, unit, logs)
    ports, faults = read_final_sdc(root, unit)
    faults += check_arrivals(budgets, unit, clocks, budgets["constants"]["arrival_tol"])
    try:
        drc = count(route["detailedroute__route__drc_errors"], "router faults")
        cells = count(final["finish__design__instance__count__stdcell"], "cells")
        macros = count(final["finish__design__instance__count__macros"], "macros")
    except ValueError as error:
        raise ReportError(str(error)) from error
    return {
        "ports": ports,
        "nets": counts["nets"],
        "unrouted": counts["unrouted"],
        "drc": drc,
        "cells": cells,
        "macros": macros,
        "area": final["finish__design__instance__area"],
        "util": final["finish__design__instance__utilization"],
        "holds": holds,
        "corners": corners,
        "clocks": clocks,
        "reference": reference,
        "row": budgets["rows"][unit],
        "faults": faults,
    }


def passes(row):
    if row["unrouted"] or row["drc"] or row["faults"]:
        return False
    return all(
        row["corners"][corner][index] >= 0 for corner in CORNERS for index in range(4)
    )


def read_units(top):
    """Modules instantiated in akb_top, the glue aside."""
    if not top.is_file():
        raise ReportError(f"{top} is missing")
    text = re.sub(r"/\*.*?\*/", "", top.read_text(), flags=re.DOTALL)
    text = re.sub(r"//[^\n]*", "", text)
    modules = set(INSTANCE_LINE.findall(text)) - set(GLUE_MODULES)
    if not modules:
        raise ReportError(f"{top} instantiates no unit")
    return modules


def main():
    parser = argparse.ArgumentParser(description="Table of the unit layouts")
    parser.add_argument("--dir", required=True, type=Path)
    parser.add_argument("--sdc", required=True, type=Path)
    parser.add_argument(
        "--top", type=Path, default=Path(__file__).resolve().parent.parent / "rtl" / "akb_top.v"
    )
    parser.add_argument("units", nargs="+")
    args = parser.parse_args()

    header = (
        f"{'unit':<10} {'nets':>7} {'unrouted':>8} {'drc':>4} "
        + " ".join(
            f"{corner + ' setup':>9} {corner + ' tns':>9} {corner + ' hold':>8} {corner + ' htns':>8}"
            for corner in CORNERS
        )
        + f" {'cells':>7} {'hold bufs':>9} {'macros':>6} {'area um2':>9} {'util':>5}"
        + f" {'ports':>6}  result"
    )
    print(f"Unit layouts at {CLOCK_PERIOD:.0f} ps, slacks in ps (make pnr)")
    print()
    print(header)

    errors = []
    failed = []
    rows = {}
    try:
        for module in sorted(read_units(args.top) - set(args.units)):
            errors.append(f"{module}: a unit of akb_top that was not named for layout")
    except ReportError as error:
        errors.append(f"akb_top: {error}")
    for unit in args.units:
        try:
            row = read_unit(args.dir, unit, args.sdc)
        except ReportError as error:
            errors.append(f"{unit}: {error}")
            print(f"{unit:<10} no result")
            continue
        rows[unit] = row
        timing = " ".join(
            f"{values[0]:>9.1f} {values[1]:>9.1f} {values[2]:>8.1f} {values[3]:>8.1f}"
            for values in (row["corners"][corner] for corner in CORNERS)
        )
        result = "pass" if passes(row) else "FAIL"
        if result != "pass":
            failed.append(unit)
        print(
            f"{unit:<10} {row['nets']:>7} {row['unrouted']:>8} {row['drc']:>4} {timing} "
            f"{row['cells']:>7} {row['holds']:>9} {row['macros']:>6} {row['area']:>9.1f} "
            f"{row['util']:>5.2f} {row['ports']:>6}  {result}"
        )

    if rows:
        print()
        print("Clock arrival at the registers and at the reference pin, ps (row of the constraints)")
        print()
        print(
            f"{'unit':<10} "
            + " ".join(
                f"{corner + ' early':>9} {corner + ' late':>8} {corner + ' ref':>7} {'(row)':>7}"
                for corner in CORNERS
            )
            + "  reference pin"
        )
        for unit, row in rows.items():
            figures = " ".join(
                f"{row['clocks'][corner][0]:>9.1f} {row['clocks'][corner][1]:>8.1f} "
                f"{row['clocks'][corner][2]:>7.1f} {'(' + format(row['row'][corner][1], '.0f') + ')':>7}"
                for corner in CORNERS
            )
            print(f"{unit:<10} {figures}  {row['reference']}")

    print()
    for unit, row in rows.items():
        for fault in row["faults"]:
            print(f"fail: {unit}: {fault}")
    for error in errors:
        print(f"error: {error}")
    if failed:
        print(f"failed: {' '.join(failed)}")
    if errors:
        return 2
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
