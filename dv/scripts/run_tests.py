#!/usr/bin/env python3
# =============================================================================
# run_tests.py : run the top-level tests in parallel and summarize
# =============================================================================

import argparse
import concurrent.futures
import os
import re
import subprocess
import sys
import time
import zlib

LEVELS = {0: "BASE", 1: "NEURAL", 2: "LOOP"}
RESULT = re.compile(r"^RESULT (\S+) (.*) (PASS|FAIL)$")
UNIT = re.compile(r"^(\S+): (\d+) passed, (\d+) failed$")

# Targets of the requirements
ACCURACY_GAIN = 0.20
TRAIN_SLOT_SHARE = 0.03
REPAIR_LIMIT = 6


def read_known(path):
    known = {}
    if not os.path.exists(path):
        return known
    with open(path) as f:
        for line in f:
            line = line.strip()
            if not line or line.startswith("#"):
                continue
            name, _, reason = line.partition(" ")
            known[name] = reason.strip()
    return known


def run_unit(exe, timeout):
    try:
        p = subprocess.run([exe], capture_output=True, text=True, timeout=timeout)
    except (OSError, subprocess.TimeoutExpired) as e:
        return False, f"could not run: {e}"
    lines = p.stdout.strip().splitlines()
    m = UNIT.match(lines[-1]) if lines else None
    if not m:
        return False, "no summary line"
    ok = p.returncode == 0 and int(m.group(3)) == 0
    detail = "" if ok else "\n".join(l for l in lines if l.startswith("FAIL"))[:2000]
    return ok, f"{m.group(2)} checks passed, {m.group(3)} failed" + (("\n" + detail) if detail else "")


def run_sim(test, sim, timeout, coverage=None):
    cmd = [sim, "--program", test["stem"], "--name", test["name"], "--level", str(test["level"]),
           "--seed", str(test["seed"])] + test.get("extra", []) + ["+verilator+rand+reset+2",
                                                                    f"+verilator+seed+{test['seed']}"]
    if coverage:
        cmd.append(f"+verilator+coverage+file+{os.path.join(coverage, test['name'] + '.dat')}")
    start = time.monotonic()
    try:
        p = subprocess.run(cmd, capture_output=True, text=True, timeout=timeout)
    except subprocess.TimeoutExpired:
        return {"status": "FAIL", "detail": f"wall-clock time-out after {timeout} s"}
    except OSError as e:
        return {"status": "FAIL", "detail": f"could not run: {e}"}
    out = p.stdout.splitlines()
    res = None
    for i, line in enumerate(out):
        m = RESULT.match(line)
        if m:
            res = {"status": m.group(3), "fields": dict(kv.split("=", 1) for kv in m.group(2).split())}
            res["detail"] = "\n".join(out[i + 1:i + 3]).strip()
    if res is None:
        tail = "\n".join((p.stdout + p.stderr).strip().splitlines()[-5:])
        return {"status": "FAIL", "detail": f"no RESULT line (exit {p.returncode})\n{tail}"}
    if res["status"] == "PASS" and p.returncode != 0:
        res["status"] = "FAIL"
        res["detail"] = f"exit code {p.returncode}"
    res["seconds"] = time.monotonic() - start
    return res


def main():
    ap = argparse.ArgumentParser()
    ap.add_argument("--sim", required=True)
    ap.add_argument("--model-tests", required=True)
    ap.add_argument("--programs", required=True, help="folder of NAME.trace, NAME.bin, NAME.base")
    ap.add_argument("--program-names", required=True)
    ap.add_argument("--synthetic", required=True)
    ap.add_argument("--synthetic-names", required=True)
    ap.add_argument("--known", required=True)
    ap.add_argument("--jobs", type=int, default=os.cpu_count())
    ap.add_argument("--timeout", type=int, default=900)
    ap.add_argument("--only", default="", help="comma-separated test names")
    ap.add_argument("--coverage", default="", help="folder for the coverage data of each run")
    args = ap.parse_args()

    known = read_known(args.known)
    tests = []
    programs = args.program_names.split()
    for name in programs:
        for level in (0, 2):
            tests.append({"name": f"{name}.{LEVELS[level]}", "stem": os.path.join(args.programs, name),
                          "level": level, "program": name, "suite": True})
    for name in args.synthetic_names.split():
        for level in (0, 2):
            tests.append({"name": f"{name}.{LEVELS[level]}", "stem": os.path.join(args.synthetic, name),
                          "level": level, "program": name, "suite": False})
    # Directed runs: reset, level change, keyed mode with a key change and a
    # re-initialize, all under traffic, and the NEURAL level
    directed = [
        ("interp_switch", "reset_mid", 2, ["--reset-at", "30000"]),
        ("quicksort", "level_change", 2, ["--apb", "20000:0x004:0x0", "--apb", "60000:0x004:0x2"]),
        ("hash_open", "keyed", 2, ["--apb", "0:0x00C:0x5a17c3e9", "--apb", "0:0x004:0x102",
                                   "--apb", "40000:0x00C:0x0badf00d"]),
        ("heapsort", "reinit", 2, ["--apb", "30000:0x004:0x10002"]),
        ("bst", "NEURAL", 1, []),
        ("trie", "NEURAL", 1, []),
    ]
    for prog, tag, level, extra in directed:
        if prog in programs:
            tests.append({"name": f"{prog}.{tag}", "stem": os.path.join(args.programs, prog), "level": level,
                          "program": prog, "suite": False, "extra": extra})
    # Design-review cases on the region-crossing program, named as the review
    # cites them
    keyed = ["--apb", "0:0x00C:0x5a17c3e9", "--apb", "0:0x004:0x102"]
    limit = ["--repair-limit", str(REPAIR_LIMIT)]
    review = [
        ("cross_branch", []),
        ("repair_full", ["--hold-retire", "3000:2000", "--force-redirect", "1"] + limit),
        ("repair_full_twice", ["--hold-retire", "3000:2000", "--force-redirect", "2"] + limit),
        ("late_redirect", ["--late-decode"]),
        ("drain_cross", keyed + ["--hold-retire", "3000:2000", "--force-redirect", "1",
                                 "--force-apb", "0x00C:0x0badf00d"]),
        ("reset_first_cycle", ["--reset-at", "8000"]),
    ]
    if "syn_cross" in args.synthetic_names.split():
        for tag, extra in review:
            tests.append({"name": tag, "stem": os.path.join(args.synthetic, "syn_cross"), "level": 2,
                          "program": "syn_cross", "suite": False, "extra": extra})
    for t in tests:
        t["seed"] = zlib.crc32(t["name"].encode()) & 0xffff
    if args.only:
        wanted = set(args.only.split(","))
        tests = [t for t in tests if t["name"] in wanted]

    results = {}
    ok, detail = run_unit(args.model_tests, 120)
    results["model_tests"] = {"status": "PASS" if ok else "FAIL", "detail": detail}

    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        if args.coverage:
            os.makedirs(args.coverage, exist_ok=True)
        # Longest traces first, so that no long run starts last
        def cost(t):
            path = t["stem"] + ".trace"
            return os.path.getsize(path) if os.path.exists(path) else 0

        futures = {pool.submit(run_sim, t, args.sim, args.timeout, args.coverage): t
                   for t in sorted(tests, key=cost, reverse=True)}
        for f in concurrent.futures.as_completed(futures):
            t = futures[f]
            results[t["name"]] = f.result()

    # Per-run table
    print()
    print(f"{'test':28s} {'instructions':>12s} {'cycles':>10s} {'MPKI':>8s} {'repair':>6s} "
          f"{'lost slots':>10s} {'dropped':>7s} {'seconds':>7s}  status")
    for t in tests:
        r = results[t["name"]]
        fl = r.get("fields", {})
        cyc = int(fl.get("cycles", "0") or 0)
        lost = int(fl.get("lost_slots", "0") or 0)
        share = f"{100.0 * lost / cyc:.2f}%" if cyc else "-"
        print(f"{t['name']:28s} {fl.get('insns', '-'):>12s} {fl.get('cycles', '-'):>10s} "
              f"{fl.get('mpki', '-'):>8s} {fl.get('worst_repair', '-'):>6s} {share:>10s} "
              f"{fl.get('dropped', '-'):>7s} {r.get('seconds', 0):7.0f}  {r['status']}")

    # Targets over the program suite
    def suite(level):
        rows = [results[t["name"]] for t in tests if t["suite"] and t["level"] == level]
        if not rows or any(r["status"] != "PASS" for r in rows):
            return None
        return rows

    base, loop = suite(0), suite(2)
    if base is None or loop is None:
        for tname in ("target_accuracy", "target_train_slots", "target_repair"):
            results[tname] = {"status": "FAIL", "detail": "not measured: a suite run failed or none ran"}
    else:
        mb = sum(float(r["fields"]["mpki"]) for r in base) / len(base)
        ml = sum(float(r["fields"]["mpki"]) for r in loop) / len(loop)
        gain = (mb - ml) / mb if mb else 0.0
        results["target_accuracy"] = {
            "status": "PASS" if gain >= ACCURACY_GAIN else "FAIL",
            "detail": f"suite MPKI BASE {mb:.3f}, LOOP {ml:.3f}, reduction {100 * gain:.1f}% "
                      f"(target {100 * ACCURACY_GAIN:.0f}%)"}
        # Port conflicts are lost block slots plus dropped jobs, over the
        # LOOP-level suite, where the neural tables train
        lost = sum(int(r["fields"]["lost_slots"]) for r in loop)
        dropped = sum(int(r["fields"]["dropped"]) for r in loop)
        cyc = sum(int(r["fields"]["cycles"]) for r in loop)
        share = (lost + dropped) / cyc if cyc else 1.0
        results["target_train_slots"] = {
            "status": "PASS" if share <= TRAIN_SLOT_SHARE else "FAIL",
            "detail": f"port conflicts {100 * share:.3f}% of LOOP-level cycles "
                      f"({100 * lost / cyc:.3f}% lost slots, {100 * dropped / cyc:.3f}% dropped jobs; "
                      f"target {100 * TRAIN_SLOT_SHARE:.0f}%)"}
        rows = base + loop
        worst = max(int(r["fields"]["worst_repair"]) for r in rows)
        results["target_repair"] = {
            "status": "PASS" if worst <= REPAIR_LIMIT else "FAIL",
            "detail": f"worst repair {worst} cycles (target {REPAIR_LIMIT})"}

    # Summary
    print()
    npass = nfail = nknown = 0
    for name, r in results.items():
        status = r["status"]
        if status == "PASS":
            npass += 1
            label = "passed"
        elif name in known:
            nknown += 1
            nfail += 1
            label = "failed-known"
        else:
            nfail += 1
            label = "FAILED"
        if status != "PASS" or name.startswith("target_") or name == "model_tests":
            print(f"{label:12s} {name}: {r.get('detail', '')}".rstrip())
            if name in known and status != "PASS":
                print(f"{'':12s} known issue: {known[name]}")
    worst = [int(r["fields"]["worst_repair"]) for r in results.values() if "fields" in r]
    print(f"worst repair latency: {max(worst) if worst else '-'} cycles")
    print(f"{npass} passed, {nfail} failed")
    sys.exit(1 if nfail > nknown else 0)


if __name__ == "__main__":
    main()
