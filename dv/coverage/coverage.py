#!/usr/bin/env python3
# ==============================================================================
# coverage.py
# Line, branch and cover point figures of the RTL
# ==============================================================================

import argparse
import glob
import os
import re
import subprocess
import sys

# Requirement figures, percent
LINE_TARGET = 90.0
BRANCH_TARGET = 90.0

SHIPPED = [re.compile(r"^rtl/[^/]+\.v$"), re.compile(r"^rtl/lib/[^/]+\.v$")]
CHECKERS = re.compile(r"^rtl/chk/[^/]+\.sv$")

POINT = re.compile(r"^C '(.*)' (\d+)$")
EXCLUSION = re.compile(r"^(\S+?):(\d+)(?:-(\d+))?\s*\|\s*(.*?)\s*\|\s*(.+)$")
COVER_NAME = re.compile(r"``(cp_\w+)``")


class Failure(Exception):
    pass


def parse_keys(text):
    # Keys and values are separated by \x01 and \x02
    keys = {}
    for field in text.split("\x01"):
        if not field:
            continue
        key, sep, value = field.partition("\x02")
        if not sep:
            raise Failure(f"unparsed coverage key {field!r}")
        keys[key] = value
    return keys


def line_set(spec, first):
    lines = set()
    for part in (spec or str(first)).split(","):
        low, _, high = part.partition("-")
        lines.update(range(int(low), int(high or low) + 1))
    return lines


def read_points(path, root):
    points = {}
    with open(path, errors="replace") as f:
        for number, raw in enumerate(f, 1):
            raw = raw.rstrip("\n")
            if not raw or raw.startswith("#"):
                continue
            m = POINT.match(raw)
            if not m:
                raise Failure(f"{path}:{number}: unparsed line")
            keys = parse_keys(m.group(1))
            for key in ("f", "l", "t", "o"):
                if key not in keys:
                    raise Failure(f"{path}:{number}: point without key {key}")
            name = keys["f"]
            if os.path.isabs(name):
                name = os.path.relpath(name, root)
            name = os.path.normpath(name)

            # Instances of one source point are summed
            ident = (name, int(keys["l"]), keys.get("n", ""), keys["t"], keys["o"])
            entry = points.setdefault(ident, {"count": 0, "lines": line_set(keys.get("S"), keys["l"]),
                                              "body": "S" in keys})
            entry["count"] += int(m.group(2))
    return points


def read_exclusions(path, root):
    exclusions = []
    with open(path) as f:
        for number, raw in enumerate(f, 1):
            raw = raw.strip()
            if not raw or raw.startswith("#"):
                continue
            m = EXCLUSION.match(raw)
            if not m:
                raise Failure(f"{path}:{number}: unparsed exclusion")
            name, first, last, text, reason = m.groups()
            first = int(first)
            last = int(last or first)
            source = os.path.join(root, name)
            if not os.path.exists(source):
                raise Failure(f"{path}:{number}: {name} does not exist")
            with open(source) as s:
                lines = s.read().splitlines()
            if last > len(lines) or text not in lines[first - 1]:
                raise Failure(f"{path}:{number}: {name}:{first} no longer reads '{text}'")
            exclusions.append({"file": name, "lines": set(range(first, last + 1)),
                               "where": f"{name}:{first}" + (f"-{last}" if last != first else ""),
                               "reason": reason, "used": False})
    return exclusions


def doc_cover_points(path):
    # Names in the Cover points section of the verification document
    names = []
    inside = False
    with open(path) as f:
        lines = f.read().splitlines()
    for i, line in enumerate(lines):
        underline = i + 1 < len(lines) and re.match(r"^[-=~]{3,}$", lines[i + 1] or "")
        if underline and line.strip() == "Cover points":
            inside = True
            continue
        if inside and underline and line.strip():
            break
        if inside:
            names.extend(COVER_NAME.findall(line))
    if not names:
        raise Failure(f"{path}: no cover points found in the Cover points section")
    return names


def percent(hit, total):
    return 100.0 * hit / total if total else 0.0


def main():
    ap = argparse.ArgumentParser()
    ap.add_argument("--data", required=True, help="folder of .dat files, searched recursively")
    ap.add_argument("--exclusions", required=True)
    ap.add_argument("--plan", required=True, help="verification document with the cover points")
    ap.add_argument("--out", required=True, help="folder for the merged data, annotation and report")
    ap.add_argument("--expect", default="", help="space-separated folders under --data that must hold data")
    args = ap.parse_args()

    root = os.getcwd()
    os.makedirs(args.out, exist_ok=True)
    report_path = os.path.join(args.out, "report.txt")
    report = []

    def say(text=""):
        report.append(text)
        print(text)

    try:
        files = sorted(glob.glob(os.path.join(args.data, "**", "*.dat"), recursive=True))
        if not files:
            raise Failure(f"no coverage data under {args.data}")
        for folder in args.expect.split():
            if not glob.glob(os.path.join(args.data, folder, "**", "*.dat"), recursive=True):
                raise Failure(f"no coverage data from {folder}")

        # A data file written from the wrong simulation context holds only
        # its header, so every file must hold points
        for path in files:
            if not read_points(path, root):
                raise Failure(f"{os.path.relpath(path, args.data)}: no coverage points")

        # Merge and annotate
        merged = os.path.join(args.out, "merged.dat")
        subprocess.run(["verilator_coverage", "--write", merged] + files, check=True,
                       stdout=subprocess.DEVNULL)
        subprocess.run(["verilator_coverage", "--annotate", os.path.join(args.out, "annotated"),
                        "--annotate-all", merged], check=True, stdout=subprocess.DEVNULL)
        points = read_points(merged, root)

        # Cover property hits of the top-level suite apart from the unit runs
        top_covers = {}
        for path in files:
            if os.path.relpath(path, args.data).split(os.sep)[0] != "dv":
                continue
            for (name, line, _, kind, comment), entry in read_points(path, root).items():
                if kind == "user":
                    key = (comment, name, line)
                    top_covers[key] = top_covers.get(key, 0) + entry["count"]

        exclusions = read_exclusions(args.exclusions, root)
        wanted = doc_cover_points(args.plan)

        # Line and branch points of the shipped RTL
        shipped = sorted({p[0] for p in points if any(r.match(p[0]) for r in SHIPPED)})
        on_disk = sorted(f for f in glob.glob("rtl/*.v") + glob.glob("rtl/lib/*.v"))
        # Files of continuous assignments and instances alone have no points
        structural = [f for f in on_disk if f not in shipped]

        def excluded(name, lines):
            hits = [e for e in exclusions if e["file"] == name and lines <= e["lines"]]
            for e in hits:
                e["used"] = True
            return bool(hits)

        per_file = {}
        line_hits = {}
        for (name, _, _, kind, comment), entry in points.items():
            if name not in shipped:
                continue
            if kind not in ("line", "branch"):
                raise Failure(f"{name}: unexpected point type {kind}")
            stats = per_file.setdefault(name, {"branches": 0, "branches_hit": 0})

            # An arm without a body, such as an absent else, holds no line
            for line in entry["lines"] if entry["body"] else ():
                if excluded(name, {line}):
                    continue
                line_hits.setdefault((name, line), False)
                if entry["count"]:
                    line_hits[(name, line)] = True
            if kind != "branch" or excluded(name, entry["lines"]):
                continue
            stats["branches"] += 1
            stats["branches_hit"] += 1 if entry["count"] else 0
        for (name, _), hit in line_hits.items():
            stats = per_file[name]
            stats["lines"] = stats.get("lines", 0) + 1
            stats["lines_hit"] = stats.get("lines_hit", 0) + (1 if hit else 0)

        unused = [e["where"] for e in exclusions if not e["used"]]
        if unused:
            raise Failure("exclusions that match no point: " + ", ".join(unused))

        say("Line and branch coverage of the shipped RTL")
        say()
        say(f"{'file':32s} {'lines':>13s} {'%':>6s} {'branches':>13s} {'%':>6s}")
        total = {"lines": 0, "lines_hit": 0, "branches": 0, "branches_hit": 0}
        for name in shipped:
            stats = per_file[name]
            for key in total:
                total[key] += stats.get(key, 0)
            say(f"{name:32s} {stats.get('lines_hit', 0):>6d}/{stats.get('lines', 0):<6d} "
                f"{percent(stats.get('lines_hit', 0), stats.get('lines', 0)):6.1f} "
                f"{stats['branches_hit']:>6d}/{stats['branches']:<6d} "
                f"{percent(stats['branches_hit'], stats['branches']):6.1f}")
        line_figure = percent(total["lines_hit"], total["lines"])
        branch_figure = percent(total["branches_hit"], total["branches"])
        say(f"{'total':32s} {total['lines_hit']:>6d}/{total['lines']:<6d} {line_figure:6.1f} "
            f"{total['branches_hit']:>6d}/{total['branches']:<6d} {branch_figure:6.1f}")

        if structural:
            say()
            say("No line or branch points (no procedural code): " + ", ".join(structural))
        say()
        say(f"Exclusions ({len(exclusions)}, from {args.exclusions})")
        for e in exclusions:
            say(f"  {e['where']}: {e['reason']}")

        # Cover properties of the checkers, summed over instances
        covers = {}
        for (name, line, _, kind, comment), entry in points.items():
            if kind != "user":
                continue
            if not CHECKERS.match(name) and not name.startswith("dv/"):
                continue
            key = (comment, name, line)
            covers[key] = covers.get(key, 0) + entry["count"]
        say()
        say("Cover points, hits of every run and of the top-level runs alone")
        say()
        say(f"{'cover point':28s} {'source':34s} {'hits':>10s} {'top level':>10s}")
        unhit = []
        for (comment, name, line), count in sorted(covers.items()):
            plan = "" if comment in wanted else "  (not in the plan)"
            top = top_covers.get((comment, name, line), 0)
            say(f"{comment:28s} {name + ':' + str(line):34s} {count:>10d} {top:>10d}{plan}")
            if count == 0:
                unhit.append(comment)
        absent = [n for n in wanted if n not in {c[0] for c in covers}]

        say()
        failures = []
        if line_figure < LINE_TARGET:
            failures.append(f"line coverage {line_figure:.1f}% below {LINE_TARGET:.0f}%")
        if branch_figure < BRANCH_TARGET:
            failures.append(f"branch coverage {branch_figure:.1f}% below {BRANCH_TARGET:.0f}%")
        if unhit:
            failures.append("cover points never hit: " + ", ".join(unhit))
        if absent:
            failures.append("cover points of the plan missing from the data: " + ", ".join(absent))
        say(f"coverage: lines {line_figure:.1f}% (target {LINE_TARGET:.0f}%), "
            f"branches {branch_figure:.1f}% (target {BRANCH_TARGET:.0f}%), "
            f"cover points {len(covers) - len(unhit)}/{len(covers)} hit, "
            f"{len(files)} data files")
        for text in failures:
            say(f"coverage: FAILED, {text}")
        if not failures:
            say("coverage: passed")
    except (Failure, OSError, subprocess.CalledProcessError, ValueError) as e:
        say(f"coverage: FAILED, {e}")
        failures = [str(e)]

    with open(report_path, "w") as f:
        f.write("\n".join(report) + "\n")
    print(f"coverage: report in {report_path}")
    sys.exit(1 if failures else 0)


if __name__ == "__main__":
    main()
