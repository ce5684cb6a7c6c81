#!/usr/bin/env python3
# ==============================================================================
# replay.py
# Record top-level runs and replay them at the ports
# ==============================================================================

import argparse
import concurrent.futures
import gzip
import hashlib
import json
import os
import re
import shutil
import subprocess
import sys
import time

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
import run_tests  # noqa: E402

MANIFEST = "manifest.json"
RESULT = re.compile(r"^RESULT (\S+) (.*) (PASS|FAIL)$")
HEADER = re.compile(rb"^akb-probe-record \d+ (\S+) inputs=(\d+) ports=(\d+) probes=(\d+)\n")

# Runs of the suite that reach the corrector, the loop predictor, the P1
# checks and candidates of the pipe, the BTB, the FTQ and the return stacks,
# each with the number of trace instructions it is cut to (None keeps the
# run's own length). The record fails a run whose cut comes before one of
# its timed events.
RUNS = [
    # Corrector at NEURAL and LOOP
    ("sc_xor.older.NEURAL", 60000),
    ("sc_xor.pair.NEURAL", 60000),
    ("sc_xor.flat.NEURAL", 60000),
    ("sc_noise.NEURAL", 60000),
    ("sc_row_meet", 60000),
    ("sc_key_change", 50000),
    ("sc_mode_change", 70000),
    ("sc_reinit", 50000),
    ("sc_reset", 50000),
    ("sc_drain_full.on", None),
    ("sc_drain_full.off", None),
    ("quicksort.NEURAL.first30k", None),
    ("kmp.LOOP.first30k.sc_off", None),
    # Loop-heavy code at LOOP
    ("nqueens.LOOP", 100000),
    ("matrix_check.LOOP", None),
    ("edit_distance.LOOP", None),
    ("loop_alias.pair", None),
    ("loop_alias.2h.keyed", 40000),
    # Pairs
    ("pair_rate.loop.LOOP", None),
    ("pair_rate.loop.NEURAL", None),
    ("pair_rate.straight.LOOP", None),
    ("pair_rate.fall.LOOP", None),
    ("pair_fall3.NEURAL", None),
    ("pair_fall5.LOOP", None),
    ("pair_same_target.LOOP", None),
    ("pair_correlated.LOOP", 80000),
    ("pair_call_return", 80000),
    ("pair_meet.retire", 80000),
    ("pair_meet.redirect_ab", 80000),
    ("pair_deep_repair.1h", 60000),
    ("pair_deep_repair.2h", 40000),
    ("pair_indirect.LOOP", 80000),
    # Park, hart-mode change, drain and repair
    ("park_p3.1h", None),
    ("park_p3.2h.h1", None),
    ("park_wait.2h.h0", None),
    ("mode.1to2to1", 60000),
    ("mode.2to1to2", None),
    ("mode_reinit.2to1to2", None),
    ("mode_wait.2to1to2", None),
    ("drain_full.2h.h1.key", None),
    ("drain_cross", None),
    ("repair_full_twice", None),
    ("repair_full.2h.h0", None),
    ("flushall_held_first.2h", None),
    ("ras_wrap", None),
    # Two harts
    ("pair.interp_call+hash_open", 60000),
    ("same_address.2h", 50000),
    ("keyed.2h", 60000),
    # Suite programs
    ("interp_switch.LOOP", 150000),
    ("bst.NEURAL", 100000),
    ("heapsort.BASE", 100000),
]

# Options that place an event at a cycle, and the cycle of each
TIMED = {
    "--apb": lambda v: int(v.split(":")[0]),
    "--mode-change": lambda v: int(v.split(":")[0]),
    "--interrupt": lambda v: int(v.split(":")[1]),
    "--hold-retire": lambda v: int(v.split(":")[0]) + int(v.split(":")[1]),
    "--reset-at": int,
}


def late_events(args, cycles):
    """Timed options of a run that its last cycle did not reach"""
    return [f"{k} {v}" for k, v in zip(args, args[1:]) if k in TIMED and TIMED[k](v) >= cycles]


def plural(n, word):
    return f"{n} {word}" + ("" if n == 1 else "s")


def digest_files(paths):
    h = hashlib.sha256()
    for path in sorted(paths):
        h.update(path.encode() + b"\0")
        with open(path, "rb") as f:
            h.update(f.read())
    return h.hexdigest()


def program_inputs(args):
    """Files that a run reads: every file of each of its program stems"""
    stems = [args[args.index("--program") + 1]] + [v for k, v in zip(args, args[1:]) if k == "--program1"]
    files = []
    for stem in stems:
        folder, base = os.path.split(stem)
        files += [os.path.join(folder, n) for n in os.listdir(folder or ".") if n.startswith(base + ".")]
    return files


def runs(opts):
    """The named runs of the suite with their options, cut as RUNS gives"""
    table = {t["name"]: t for t in run_tests.all_runs(opts)}
    missing = [name for name, _ in RUNS if name not in table]
    if missing:
        sys.exit(f"replay: the suite has no run named {', '.join(missing)}")
    chosen = []
    for name, cut in RUNS:
        t = table[name]
        extra = list(t.get("extra", []))
        if cut is not None:
            # The last --trace-lines wins, so the run's own shorter cut is kept
            own = [int(v) for k, v in zip(extra, extra[1:]) if k == "--trace-lines"]
            if not own or min(own) > cut:
                extra += ["--trace-lines", str(cut)]
        args = ["--program", t["stem"], "--name", name, "--level", str(t["level"]), "--seed", str(t["seed"])] + extra
        chosen.append((name, args))
    if opts.only:
        wanted = opts.only.split(",")
        unknown = [n for n in wanted if n not in {name for name, _ in chosen}]
        if unknown:
            sys.exit(f"replay: no run named {', '.join(unknown)} in the replay set")
        chosen = [(n, a) for n, a in chosen if n in wanted]
    return chosen


def run(cmd, timeout):
    start = time.monotonic()
    try:
        p = subprocess.run(cmd, capture_output=True, text=True, timeout=timeout)
    except subprocess.TimeoutExpired:
        return {"ok": False, "detail": f"wall-clock time-out after {timeout} s", "seconds": timeout}
    except OSError as e:
        return {"ok": False, "detail": f"could not run: {e}", "seconds": 0}
    out = p.stdout.splitlines()
    res = {"seconds": time.monotonic() - start, "lines": out, "code": p.returncode}
    for i, line in enumerate(out):
        m = RESULT.match(line)
        if m:
            res["result"] = line
            res["status"] = m.group(3)
            res["fields"] = dict(kv.split("=", 1) for kv in m.group(2).split() if "=" in kv)
            res["detail"] = "\n".join(out[i + 1:i + 3]).strip()
    if "result" not in res:
        tail = "\n".join((p.stdout + p.stderr).strip().splitlines()[-5:])
        res.update(ok=False, detail=f"no RESULT line (exit {p.returncode})\n{tail}")
        return res
    res["ok"] = res["status"] == "PASS" and p.returncode == 0
    if res["status"] == "PASS" and p.returncode != 0:
        res["detail"] = f"exit code {p.returncode}"
    return res


def load_manifest(ref):
    path = os.path.join(ref, MANIFEST)
    if not os.path.exists(path):
        return None
    with open(path) as f:
        return json.load(f)


def save_manifest(ref, manifest):
    path = os.path.join(ref, MANIFEST)
    with open(path + ".new", "w") as f:
        json.dump(manifest, f, indent=1, sort_keys=True)
    os.replace(path + ".new", path)


def table(rows):
    print()
    print(f"{'run':30s} {'cycles':>9s} {'seconds':>7s}  status")
    for name, res in rows:
        print(f"{name:30s} {res.get('fields', {}).get('cycles', '-'):>9s} {res.get('seconds', 0):7.0f}  "
              f"{'PASS' if res['ok'] else 'FAIL'}")
    failed = [(n, r) for n, r in rows if not r["ok"]]
    if failed:
        print()
    for name, res in failed:
        print(f"FAILED       {name}: {res.get('detail', '')}")
    return len(rows) - len(failed), len(failed)


# -----------------------------------------------------------------------------
# Record
# -----------------------------------------------------------------------------
def record(opts):
    chosen = runs(opts)
    os.makedirs(opts.ref, exist_ok=True)
    manifest = load_manifest(opts.ref)
    if manifest and (manifest["commit"] != opts.commit or manifest["harness"] != opts.harness):
        sys.exit(f"replay: {opts.ref} holds records of commit {manifest['commit']} with another harness or "
                 f"commit, so a new folder is needed")
    if not manifest:
        manifest = {"commit": opts.commit, "harness": opts.harness, "runs": {}}
    print(f"replay: recording {plural(len(chosen), 'run')} on the RTL of {opts.commit}")

    def one(name, args):
        path = os.path.join(opts.ref, name + ".probes.gz")
        res = run([opts.sim] + args + ["--record-probes", path, "+verilator+rand+reset+0"], opts.timeout)
        if not res["ok"] and not res.get("detail"):
            res["detail"] = "the recorded run failed"
        late = late_events(args, int(res.get("fields", {}).get("cycles", 0))) if res["ok"] else []
        if late:
            res.update(ok=False, detail=f"the run ended at cycle {res['fields']['cycles']}, before "
                       + ", ".join(late))
        return res

    rows = []
    with concurrent.futures.ThreadPoolExecutor(max_workers=opts.jobs) as pool:
        futures = {pool.submit(one, name, args): (name, args) for name, args in chosen}
        for f in concurrent.futures.as_completed(futures):
            name, args = futures[f]
            res = f.result()
            rows.append((name, res))
            manifest["runs"].pop(name, None)
            if res["ok"]:
                manifest["runs"][name] = {"args": args, "inputs": digest_files(program_inputs(args)),
                                          "result": res["result"]}
            save_manifest(opts.ref, manifest)
    rows.sort(key=lambda r: [n for n, _ in chosen].index(r[0]))
    npass, nfail = table(rows)
    print(f"replay-record: {npass} passed, {nfail} failed")
    return 1 if nfail else 0


# -----------------------------------------------------------------------------
# Replay
# -----------------------------------------------------------------------------
def differing_fields(recorded, seen):
    a = RESULT.match(recorded)
    b = RESULT.match(seen)
    fa = dict(kv.split("=", 1) for kv in a.group(2).split() if "=" in kv)
    fb = dict(kv.split("=", 1) for kv in b.group(2).split() if "=" in kv)
    keys = [k for k in fa if fa.get(k) != fb.get(k)] + [k for k in fb if k not in fa]
    return ", ".join(f"{k} recorded {fa.get(k, '-')} seen {fb.get(k, '-')}" for k in keys[:8])


def replay(opts):
    manifest = load_manifest(opts.ref)
    if not manifest:
        sys.exit(f"replay: no records in {opts.ref} (make -f dv/dv.mk replay-record writes them)")
    chosen = runs(opts) if opts.only else None
    names = [n for n, _ in chosen] if chosen else [n for n, _ in RUNS]
    current = dict(runs(argparse.Namespace(**{**vars(opts), "only": ""})))
    print(f"replay: {plural(len(names), 'run')} recorded on the RTL of {manifest['commit']}, replayed on the RTL of "
          f"{opts.label} with {'every output bit' if opts.ports == 'all' else 'the valid outputs'} compared")

    def one(name):
        entry = manifest["runs"].get(name)
        if entry is None:
            return {"ok": False, "detail": "not recorded: the folder holds no passed record of this run"}
        if manifest["harness"] != opts.harness:
            return {"ok": False, "detail": "the harness or model differs from that of the record"}
        if entry["args"] != current[name]:
            return {"ok": False, "detail": "the options of the run differ from those of the record"}
        if digest_files(program_inputs(entry["args"])) != entry["inputs"]:
            return {"ok": False, "detail": "the program files differ from those of the record"}
        path = os.path.join(opts.ref, name + ".probes.gz")
        res = run([opts.sim] + entry["args"] + ["--replay-probes", path, "--compare-ports", opts.ports,
                                                "+verilator+rand+reset+0"], opts.timeout)
        lines = res.get("lines", [])
        if "result" in res and not any(l.startswith("PORT-COMPARE ") for l in lines):
            res.update(ok=False, detail="the run compared no output with the record")
        elif res["ok"] and res["result"] != entry["result"]:
            res.update(ok=False, detail="every cycle agreed, but the run figures differ: " +
                       differing_fields(entry["result"], res["result"]))
        return res

    rows = []
    with concurrent.futures.ThreadPoolExecutor(max_workers=opts.jobs) as pool:
        futures = {pool.submit(one, name): name for name in names}
        for f in concurrent.futures.as_completed(futures):
            rows.append((futures[f], f.result()))
    rows.sort(key=lambda r: names.index(r[0]))
    npass, nfail = table(rows)
    print(f"replay: {npass} passed, {nfail} failed")
    return 1 if nfail else 0


# -----------------------------------------------------------------------------
# Planted difference
# -----------------------------------------------------------------------------
def plant(opts):
    """Copies one run's record with one bit of pmu_event_o flipped at one
    cycle, as a deliberate test bug for the replay itself"""
    manifest = load_manifest(opts.ref)
    if not manifest or opts.run not in manifest["runs"]:
        sys.exit(f"replay: no record of {opts.run} in {opts.ref}")
    with gzip.open(os.path.join(opts.ref, opts.run + ".probes.gz"), "rb") as f:
        data = bytearray(f.read())
    m = HEADER.match(data)
    if not m or m.group(1).decode() != opts.run:
        sys.exit(f"replay: the record of {opts.run} has no header that this script reads")
    n_in, n_ports, n_probes = (int(m.group(i)) for i in (2, 3, 4))
    size = n_in + n_ports + n_probes
    cycles = (len(data) - m.end()) // size
    if (len(data) - m.end()) % size or opts.cycle >= cycles:
        sys.exit(f"replay: the record of {opts.run} holds {cycles} whole cycles, no cycle {opts.cycle}")
    # pmu_event_o is the last field of the outputs, a 32-bit word
    offset = m.end() + opts.cycle * size + n_in + n_ports - 4 + opts.bit // 8
    data[offset] ^= 1 << (opts.bit % 8)
    if os.path.exists(opts.out):
        shutil.rmtree(opts.out)
    os.makedirs(opts.out)
    with gzip.open(os.path.join(opts.out, opts.run + ".probes.gz"), "wb", compresslevel=1) as f:
        f.write(data)
    copy = dict(manifest, runs={opts.run: manifest["runs"][opts.run]})
    save_manifest(opts.out, copy)
    print(f"replay: deliberate test bug in a copy of the record of {opts.run}: bit {opts.bit} of pmu_event_o "
          f"flipped in cycle {opts.cycle}")
    return 0


def main():
    ap = argparse.ArgumentParser()
    sub = ap.add_subparsers(dest="step", required=True)
    for name in ("record", "replay"):
        p = sub.add_parser(name)
        p.add_argument("--sim", required=True)
        p.add_argument("--ref", required=True, help="folder of records")
        p.add_argument("--harness", required=True, help="digest of the harness and model sources")
        p.add_argument("--programs", required=True)
        p.add_argument("--program-names", required=True)
        p.add_argument("--synthetic", required=True)
        p.add_argument("--synthetic-names", required=True)
        p.add_argument("--directed", default="")
        p.add_argument("--directed-names", default="")
        p.add_argument("--jobs", type=int, default=2)
        p.add_argument("--timeout", type=int, default=900)
        p.add_argument("--only", default="")
        if name == "record":
            p.add_argument("--commit", required=True)
        else:
            p.add_argument("--label", required=True, help="what the replayed RTL is, for the first line")
            p.add_argument("--ports", choices=("all", "valid"), default="all")
    p = sub.add_parser("plant")
    p.add_argument("--ref", required=True)
    p.add_argument("--run", required=True)
    p.add_argument("--cycle", type=int, required=True)
    p.add_argument("--bit", type=int, default=0)
    p.add_argument("--out", required=True)
    opts = ap.parse_args()
    if opts.step == "plant" and not 0 <= opts.bit < 26:
        sys.exit("replay: pmu_event_o has bits 0 to 25")
    sys.exit({"record": record, "replay": replay, "plant": plant}[opts.step](opts))


if __name__ == "__main__":
    main()
