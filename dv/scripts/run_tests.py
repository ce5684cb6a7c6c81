#!/usr/bin/env python3
# ==============================================================================
# run_tests.py
# Run the top-level tests in parallel and summarize
# ==============================================================================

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

# Suite MPKI of release 1.0, one block per cycle (make test). The release
# gives no per-program figures.
RELEASE_MPKI = {0: 26.97, 2: 17.42}

# Blocks per prediction cycle that the pair-rate runs must sustain
PAIR_RATE = 1.9

# Pair events 16 to 22 at the port, in the order of the RESULT line
PAIR_EVENTS = ("ev_pair", "ev_half", "ev_l0", "ev_credit", "ev_restart", "ev_disc_p1", "ev_disc_p3")

# Statistical corrector: the mispredictions of a branch that the SC must at
# least halve, and the most it may raise those of a branch of pure noise
SC_XOR_GAIN = 0.5
SC_NOISE_LOSS = 0.05

# The SC settings of the suite are compared over the first instructions of
# each program. The LOOP runs with the SC enabled give that figure as a mark
# of their full run, and the other three settings run on a cut path.
SC_MARK = 30000
SC_CUT = SC_MARK + 2000
SC_PROGRAMS = ("syn_sc_xor_older", "syn_sc_xor_pair", "syn_sc_xor_flat", "syn_sc_noise")


def read_known(path):
    """Entries of the known-failure file by run name, each with the text that
    the run's failure detail must hold and the reason"""
    known = {}
    entry = field = None
    with open(path) as f:
        for number, line in enumerate(f, 1):
            text = line.rstrip("\n")
            if not text.strip() or text.lstrip().startswith("#"):
                continue
            if not text[0].isspace():
                if text.strip() in known:
                    sys.exit(f"{path}:{number}: second entry for {text.strip()}")
                entry = known[text.strip()] = {"expect": "", "reason": ""}
                field = None
                continue
            if entry is None:
                sys.exit(f"{path}:{number}: indented line before the first run name")
            key, colon, value = text.strip().partition(":")
            if colon and key in ("expect", "reason"):
                if entry[key]:
                    sys.exit(f"{path}:{number}: second '{key}:' line of the entry")
                field = key
                entry[key] = value.strip()
            elif field:
                entry[field] += " " + text.strip()
            else:
                sys.exit(f"{path}:{number}: 'expect:' or 'reason:' must follow the run name")
    for name, entry in known.items():
        for key in ("expect", "reason"):
            entry[key] = entry[key].strip()
            if not entry[key]:
                sys.exit(f"{path}: entry for {name} has no {key}")
        entry["pattern"] = re.compile(".*".join(re.escape(part) for part in entry["expect"].split("*")))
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


# -----------------------------------------------------------------------------
# Two-hart runs
# -----------------------------------------------------------------------------
# Pairs that load the shared tables from both harts at once
PAIRS = [("interp_switch", "quicksort"), ("interp_call", "hash_open"), ("interp_goto", "mergesort"),
         ("bst", "huffman"), ("trie", "heapsort")]
KEY0, KEY1 = "0x5a17c3e9", "0x3c6ef372"


def two_hart_tests(args, programs):
    """Runs of both harts: program pairs, hart-mode and key changes under
    traffic, settings changes against a full FTQ half, repairs at a full half"""
    tests = []

    def add(name, prog0, prog1, extra, level=2, stem_dir=None):
        folder = stem_dir or args.programs
        names = programs if stem_dir is None else args.synthetic_names.split()
        if prog0 not in names or prog1 not in names:
            return
        tests.append({"name": name, "stem": os.path.join(folder, prog0), "level": level, "program": prog0,
                      "suite": False, "two_hart": True,
                      "extra": ["--program1", os.path.join(folder, prog1)] + extra})

    timing = ["--resolve", "0:3:30", "--resolve", "1:3:30"]
    limit = ["--repair-limit", str(REPAIR_LIMIT)]
    for i, (a, b) in enumerate(PAIRS):
        # One interrupt per hart, at cycles where the other hart runs
        irq = ["--interrupt", f"0:{15000 + 4000 * i}", "--interrupt", f"1:{26000 + 3000 * i}"]
        add(f"pair.{a}+{b}", a, b, ["--two-hart", "--pair-redirects"] + timing + irq)

    # One program on both harts at the same addresses. No prediction of one
    # hart may come from an entry of the other.
    add("same_address.2h", "interp_switch", "interp_switch", ["--two-hart"] + timing +
        ["--interrupt", "0:15000", "--interrupt", "1:26000"])

    # Hart-mode changes under traffic, both directions
    add("mode.1to2to1", "quicksort", "interp_switch", timing + ["--mode-change", "12000", "--mode-change", "40000"])
    add("mode.2to1to2", "interp_call", "bst", ["--two-hart"] + timing +
        ["--mode-change", "15000", "--mode-change", "35000"])

    # Hart-mode changes whose CTRL write also sets re-initialize, so that
    # the sweep follows the new mode
    add("mode_reinit.2to1to2", "syn_region", "syn_correlated", ["--two-hart"] + timing +
        ["--trace-lines", "40000", "--mode-change", "5000:reinit", "--mode-change", "15000:reinit",
         "--require", "mode_reinits", "--require", "mode_sweeps"], stem_dir=args.synthetic)

    # Keyed isolation, each hart's key changed on its own schedule, in
    # both hart modes
    keyed2 = ["--apb", f"0:0x00C:{KEY0}", "--apb", f"0:0x010:{KEY1}", "--apb", "0:0x004:0x1112"]
    add("keyed.2h", "hash_open", "interp_switch", ["--two-hart"] + timing + keyed2 +
        ["--apb", "14000:0x00C:0x0badf00d", "--apb", "21000:0x010:0x1234abcd",
         "--apb", "33000:0x00C:0x77aa5501", "--apb", "47000:0x010:0x0"])
    keyed1 = ["--apb", f"0:0x00C:{KEY0}", "--apb", f"0:0x010:{KEY1}", "--apb", "0:0x004:0x1102"]
    add("keyed.modes", "hash_chain", "kmp", timing + keyed1 +
        ["--apb", "9000:0x00C:0x0badf00d", "--apb", "13000:0x010:0x1234abcd", "--mode-change", "18000",
         "--apb", "30000:0x010:0x99887766", "--apb", "38000:0x00C:0x13572468", "--mode-change", "50000",
         "--apb", "60000:0x00C:0x2468ace0"])

    # An APB access, a redirect and a retire in the first cycle after a
    # drain. The three meet only when a redirect is due at the drain's end,
    # so the run has many drains.
    add("drain_edge.2h", "avl", "edit_distance", ["--two-hart"] + timing + keyed2 + ["--drain-edge"] +
        [x for c in range(8000, 152000, 3000) for x in ("--apb", f"{c}:0x0{'C' if c % 12000 else '10'}:{hex(c * 2654435761 & 0xffffffff)}")])

    # Settings change requested with the FTQ half full and a redirect
    # pending, per hart mode and hart, on the region-crossing program
    syn = args.synthetic
    hold = ["--hold-retire", "3000:3000", "--force-redirect", "1", "--require", "pairs_at_force"]
    add("drain_full.1h.key", "syn_cross", "syn_cross", keyed1 + hold + limit +
        ["--force-apb", "0x00C:0x0badf00d"], stem_dir=syn)
    # A hart redirected during a hart-mode change issues nothing until the
    # change applies, so those runs carry no repair limit
    add("drain_full.1h.mode", "syn_cross", "syn_cross", hold + ["--force-apb", "0x004:0x1012"], stem_dir=syn)
    for h in (0, 1):
        pair = ("syn_cross", "syn_cross")
        add(f"drain_full.2h.h{h}.key", *pair, ["--two-hart"] + keyed2 + hold + limit +
            ["--force-hart", str(h), "--force-apb", f"0x0{'C' if h == 0 else '10'}:0x0badf00d"], stem_dir=syn)
        add(f"drain_full.2h.h{h}.mode", *pair, ["--two-hart"] + hold +
            ["--force-hart", str(h), "--force-apb", "0x004:0x1002"], stem_dir=syn)
        # Two redirects at the youngest entry of a full half
        add(f"repair_full.2h.h{h}", *pair, ["--two-hart", "--hold-retire", "3000:3000",
            "--force-redirect", "2", "--force-hart", str(h)] + limit, stem_dir=syn)
        # The same later in the run, so that the parked restart block gets
        # its free entry while the other hart commits at P3
        add(f"park_wait.2h.h{h}", *pair, ["--two-hart", "--hold-retire", "5000:3000",
            "--force-redirect", "2", "--force-hart", str(h), "--park-wait", "--require", "park_wait"] + limit,
            stem_dir=syn)
    # Hart 0 again with the hold at cycle 6,000
    add("park_wait.2h.h0.at6000", "syn_cross", "syn_cross", ["--two-hart", "--hold-retire", "6000:3000",
        "--force-redirect", "2", "--force-hart", "0", "--park-wait", "--require", "park_wait"] + limit, stem_dir=syn)
    return tests


# -----------------------------------------------------------------------------
# Directed programs of the discovered-branch, candidate, hart-mode and park rules
# -----------------------------------------------------------------------------
# Instructions after which a quiet branch or loop may no longer mispredict or
# be overridden in P1
WARMUP_INSNS = 2000


def directed_tests(args):
    """Discovered branches found not taken, loops whose first block falls
    through, the delayed flush-all of a hart-mode change and the restart
    block that parks under a P3 override"""
    tests = []
    names = args.directed_names.split()

    def add(name, prog, level, extra, two_hart=False):
        if prog in names:
            tests.append({"name": name, "stem": os.path.join(args.directed, prog), "level": level, "program": prog,
                          "suite": False, "extra": extra, "two_hart": two_hart})

    # The back end redirects at the branch's first execution, which is not
    # taken, so it is discovered not taken
    for level in (0, 1, 2):
        add(f"disc_first_nt.{LEVELS[level]}", "dir_disc_nt", level,
            ["--flush-first", "disc_br", "--count-branch", "disc_br", "--quiet-branch", f"disc_br:{WARMUP_INSNS}"])
        add(f"disc_never_taken.{LEVELS[level]}", "dir_disc_never", level,
            ["--flush-first", "disc_br", "--count-branch", "disc_br", "--never-taken", "disc_br:0"])

    # Loops of two to five regions that fall through up to a closing jump,
    # under the conditions of the pair-rate runs
    rate = ["--stall", "0", "--single", "0", "--split", "0", "--resolve", "0:3:6", "--quiet-p1", str(WARMUP_INSNS)]
    for level in (0, 1, 2):
        add(f"pair_rate.fall.{LEVELS[level]}", "dir_fall_loop2", level, rate + ["--min-bpc", str(PAIR_RATE)])
        for regions in (3, 4, 5):
            add(f"pair_fall{regions}.{LEVELS[level]}", f"dir_fall_loop{regions}", level, rate)

    # Hart-mode changes in which the back end retires every held block and
    # software starts the harts 40 cycles after STATUS shows the new mode
    if "syn_region" in args.synthetic_names.split() and "syn_correlated" in args.synthetic_names.split():
        tests.append({"name": "mode_wait.2to1to2", "stem": os.path.join(args.synthetic, "syn_region"), "level": 2,
                      "program": "syn_region", "suite": False, "two_hart": True,
                      "extra": ["--program1", os.path.join(args.synthetic, "syn_correlated"), "--two-hart",
                                "--trace-lines", "20000", "--resolve", "0:3:30", "--resolve", "1:3:30",
                                "--mode-change", "5000", "--mode-change", "12000", "--mode-retire",
                                "--mode-wait", "40"]})

    # Restart blocks of a full FTQ half that park in the cycle of a P3
    # override at them
    park = ["--trace-lines", "30000", "--hold-retire", "3000:6000", "--force-redirect", "12",
            "--repair-limit", str(REPAIR_LIMIT), "--require", "park_p3"]
    alt = os.path.join(args.directed, "dir_p3_alt")
    add("park_p3.1h", "dir_p3_alt", 2, park)
    for h in (0, 1):
        add(f"park_p3.2h.h{h}", "dir_p3_alt", 2, ["--two-hart", "--program1", alt, "--force-hart", str(h)] + park,
            two_hart=True)
    return tests


# -----------------------------------------------------------------------------
# Statistical corrector runs
# -----------------------------------------------------------------------------
def sc_tests(args, programs):
    """The suite at the three other SC settings on a cut path, the synthetic
    branches with the SC enabled and disabled, and the directed SC runs"""
    tests = []
    synthetic = args.synthetic_names.split()

    def seed_of(name):
        return zlib.crc32(name.encode()) & 0xffff

    for name in programs:
        seed = seed_of(f"{name}.LOOP")
        for level, off in ((1, False), (1, True), (2, True)):
            tests.append({"name": f"{name}.{LEVELS[level]}.first{SC_MARK // 1000}k" + (".sc_off" if off else ""),
                          "stem": os.path.join(args.programs, name), "level": level, "program": name,
                          "suite": False, "sc_cut": True, "seed": seed,
                          "extra": ["--trace-lines", str(SC_CUT), "--mark-insns", str(SC_MARK)] +
                                   (["--sc-off"] if off else [])})

    # Each pair of runs shares its seed
    def pair(tag, prog, level, extra):
        if prog not in synthetic:
            return
        for off in (False, True):
            tests.append({"name": tag + (".sc_off" if off else ""), "stem": os.path.join(args.synthetic, prog),
                          "level": level, "program": prog, "suite": False, "seed": seed_of(tag),
                          "extra": extra + (["--sc-off"] if off else [])})

    pair("sc_xor.older.NEURAL", "syn_sc_xor_older", 1, ["--count-branch", "xor_z"])
    pair("sc_xor.pair.NEURAL", "syn_sc_xor_pair", 1, ["--count-branch", "xor_z", "--require", "ev_pair"])
    pair("sc_xor.flat.NEURAL", "syn_sc_xor_flat", 1, ["--count-branch", "xor_z"])
    pair("sc_noise.NEURAL", "syn_sc_noise", 1, ["--count-branch", "noise_br"])

    # Directed runs
    syn = args.synthetic
    limit = ["--repair-limit", str(REPAIR_LIMIT)]
    hold = ["--hold-retire", "3000:3000", "--force-redirect", "1", "--require", "pairs_at_force",
            "--require", "sc_en_changes"]
    trained = ["--require", "sc_changes", "--require", "sc_jobs"]
    keys = ["--apb", f"0:0x00C:{KEY0}", "--apb", f"0:0x010:{KEY1}"]
    directed = [
        ("sc_row_meet", "syn_sc_noise", ["--require", "meet_sc_row"]),
        ("sc_drain_full.off", "syn_cross", hold + limit + ["--force-apb", "0x004:0x2"]),
        ("sc_drain_full.on", "syn_cross", hold + limit + ["--sc-off", "--force-apb", "0x004:0x1002"]),
        ("sc_key_change", "syn_sc_xor_older", keys + ["--apb", "0:0x004:0x1102",
                                                      "--apb", "30000:0x00C:0x0badf00d"] + trained),
        ("sc_mode_change", "syn_sc_xor_older", ["--program1", os.path.join(syn, "syn_sc_xor_pair"),
                                                "--mode-change", "30000", "--mode-change", "60000"] + trained),
        ("sc_reinit", "syn_sc_xor_older", ["--apb", "40000:0x004:0x11002"] + trained),
        ("sc_reset", "syn_sc_xor_pair", ["--reset-at", "40000", "--require", "pairs_at_reset",
                                         "--first-apb", "0x004:0x1002"] + trained),
    ]
    for tag, prog, extra in directed:
        if prog in synthetic:
            tests.append({"name": tag, "stem": os.path.join(syn, prog), "level": 2, "program": prog,
                          "suite": False, "extra": extra, "two_hart": "--mode-change" in extra})
    return tests


def sc_figures(fl, mark):
    """MPKI, SC changes and their accuracy of one run, over its mark or the
    whole run"""
    if not fl:
        return None
    p = "mark_" if mark else ""
    if mark and "mark_insns" not in fl:
        return None
    insns = int(fl[p + "insns"])
    mis = int(fl[p + "mispredicts"])
    right, wrong = int(fl[p + "sc_right"]), int(fl[p + "sc_wrong"])
    return {"insns": insns, "mis": mis, "mpki": 1000.0 * mis / insns if insns else None,
            "changes": int(fl[p + "sc_changes"]), "right": right, "wrong": wrong,
            "acc": right / (right + wrong) if right + wrong else None}


def sc_summary(tests, results, programs):
    """MPKI per SC setting over the first instructions of each program, SC
    changes and accuracy, and the targets of the synthetic branches"""
    names = {t["name"] for t in tests}
    settings = (("NEURAL on", 1, False), ("NEURAL off", 1, True), ("LOOP on", 2, False), ("LOOP off", 2, True))

    def run_of(name, level, off):
        if level == 2 and not off:
            return f"{name}.LOOP"
        return f"{name}.{LEVELS[level]}.first{SC_MARK // 1000}k" + (".sc_off" if off else "")

    print()
    print(f"SC settings over the first {SC_MARK} retired instructions of each program: the LOOP runs with the SC "
          f"enabled give the figure at that mark of their full run, the other settings run a path cut at "
          f"{SC_CUT} instructions with the same seed. SC changes and accuracy (SC_RIGHT / (SC_RIGHT + SC_WRONG), "
          f"per slot) are those of the same span.")
    print(f"{'program':16s} " + " ".join(f"{s[0]:>11s}" for s in settings) +
          f" {'changes N':>9s} {'acc N':>6s} {'changes L':>9s} {'acc L':>6s}  status")
    total = {s[0]: [0, 0, 0] for s in settings}      # instructions, mispredictions, runs
    changes = {1: [0, 0, 0], 2: [0, 0, 0]}            # changes, right, wrong
    complete = True
    for name in programs:
        row, status = [], "PASS"
        figs = {}
        for label, level, off in settings:
            rn = run_of(name, level, off)
            r = results.get(rn, {})
            f = sc_figures(r.get("fields"), True) if rn in names else None
            if r.get("status") != "PASS":
                status = "FAIL"
            figs[label] = f
            if f is None or r.get("status") != "PASS":
                complete = False
                row.append(f"{'-':>11s}")
                continue
            total[label][0] += f["insns"]
            total[label][1] += f["mis"]
            total[label][2] += 1
            row.append(f"{f['mpki']:11.3f}")
        extra = ""
        for label, level in (("NEURAL on", 1), ("LOOP on", 2)):
            f = figs[label]
            if f:
                changes[level][0] += f["changes"]
                changes[level][1] += f["right"]
                changes[level][2] += f["wrong"]
            extra += f" {(str(f['changes']) if f else '-'):>9s} {fmt(f['acc'] if f else None, '.1%'):>6s}"
        print(f"{name:16s} " + " ".join(row) + extra + f"  {status}")
    suite = " ".join(f"{(1000.0 * t[1] / t[0]) if t[0] else 0.0:11.3f}" if t[0] else f"{'-':>11s}"
                     for t in total.values())
    acc = ""
    for level in (1, 2):
        c, rt, wr = changes[level]
        acc += f" {c:>9d} {fmt(rt / (rt + wr) if rt + wr else None, '.1%'):>6s}"
    note = "" if complete else "  (not a suite figure: a run failed or gave no figures)"
    print(f"{'suite':16s} {suite}{acc}{note}")

    # Whole LOOP runs with the SC enabled
    c = rt = wr = 0
    for name in programs:
        f = sc_figures(results.get(f"{name}.LOOP", {}).get("fields"), False)
        if f:
            c, rt, wr = c + f["changes"], rt + f["right"], wr + f["wrong"]
    print(f"suite LOOP, SC enabled, whole runs: {c} SC changes, accuracy "
          f"{fmt(rt / (rt + wr) if rt + wr else None, '.1%')} ({rt} right, {wr} wrong)")

    # Synthetic branches: SC enabled against SC disabled, same seed
    print()
    print(f"{'SC branch run':24s} {'executions':>10s} {'mispredictions on':>17s} {'off':>6s} {'ratio':>6s} "
          f"{'limit':>6s}  status")
    for tag, limit in (("sc_xor.older.NEURAL", SC_XOR_GAIN), ("sc_xor.pair.NEURAL", SC_XOR_GAIN),
                       ("sc_xor.flat.NEURAL", SC_XOR_GAIN), ("sc_noise.NEURAL", 1.0 + SC_NOISE_LOSS)):
        if tag not in names or tag + ".sc_off" not in names:
            continue
        on, off = results[tag], results[tag + ".sc_off"]
        fo, ff = on.get("fields", {}), off.get("fields", {})
        if "branch0_mispredicts" not in fo or "branch0_mispredicts" not in ff:
            if on["status"] == "PASS":
                on["status"] = "FAIL"
                on["detail"] = "not measured: a run of the pair gave no branch figures"
            print(f"{tag:24s} {'-':>10s} {'-':>17s} {'-':>6s} {'-':>6s} {limit:6.2f}  {on['status']}")
            continue
        m_on, m_off = int(fo["branch0_mispredicts"]), int(ff["branch0_mispredicts"])
        ratio = m_on / m_off if m_off else None
        if on["status"] == "PASS" and off["status"] == "PASS" and (ratio is None or ratio > limit):
            on["status"] = "FAIL"
            on["detail"] = (f"condition not met: {m_on} mispredictions of the branch with the SC enabled, "
                            f"{m_off} with it disabled, at most {limit:.2f} times allowed")
        elif off["status"] != "PASS" and on["status"] == "PASS":
            on["status"] = "FAIL"
            on["detail"] = "not measured: the run with the SC disabled failed"
        print(f"{tag:24s} {fo.get('branch0_execs', '-'):>10s} {m_on:>17d} {m_off:>6d} {fmt(ratio, '.3f'):>6s} "
              f"{limit:6.2f}  {on['status']}")


def two_hart_summary(tests, results):
    """MPKI per hart, port conflicts and repair latency per hart mode"""
    rows = [(t, results[t["name"]]) for t in tests if t.get("two_hart")]
    if not rows:
        return
    print()
    print(f"{'two-hart run':34s} {'insns 0':>10s} {'insns 1':>10s} {'MPKI 0':>8s} {'MPKI 1':>8s} "
          f"{'repair 2h':>9s} {'both':>5s} {'cross':>5s}  status")
    for t, r in rows:
        fl = r.get("fields", {})
        print(f"{t['name']:34s} {fl.get('insns0', '-'):>10s} {fl.get('insns1', '-'):>10s} {fl.get('mpki0', '-'):>8s} "
              f"{fl.get('mpki1', '-'):>8s} {fl.get('repair_2h', '-'):>9s} {fl.get('dual', '-'):>5s} "
              f"{fl.get('cross_repair', '-'):>5s}  {r['status']}")

    # Redirects of both harts in one cycle and redirects during the other
    # hart's repair must occur in the program pairs. The same-address run
    # must predict no slot at a place that holds no branch.
    for t, r in rows:
        fl = r.get("fields")
        if t["name"].startswith("same_address.") and r["status"] == "PASS" and fl:
            if fl.get("alias") != "0":
                r["status"] = "FAIL"
                r["detail"] = f"condition not met: {fl.get('alias', 'no')} predicted slots at no branch"
        if t["name"].startswith("pair.") and r["status"] == "PASS" and fl:
            if int(fl["dual"]) == 0 or int(fl["cross_repair"]) == 0:
                r["status"] = "FAIL"
                r["detail"] = (f"condition not met: {fl['dual']} cycles with redirects of both harts, "
                               f"{fl['cross_repair']} redirects during the other hart's repair")

    measured = [r for _, r in rows if "fields" in r]
    cyc = sum(int(r["fields"]["cycles_2h"]) for r in measured)
    lost = sum(int(r["fields"]["lost_2h"]) for r in measured)
    dropped = sum(int(r["fields"]["dropped_2h"]) for r in measured)
    if cyc:
        print(f"two-hart port conflicts: {100 * (lost + dropped) / cyc:.3f}% of {cyc} two-hart cycles "
              f"({100 * lost / cyc:.3f}% lost slots, {100 * dropped / cyc:.3f}% dropped jobs; not a target)")
    else:
        print("two-hart port conflicts: not measured, no two-hart cycle ran")


def pair_figures(rows):
    """Blocks per prediction cycle, pairs with two blocks and the pair
    events summed over the given RESULT fields"""
    issues = sum(int(fl.get("issues", 0)) for fl in rows)
    blocks = sum(int(fl.get("issue_blocks", 0)) for fl in rows)
    ev = {e: sum(int(fl.get(e, 0)) for fl in rows) for e in PAIR_EVENTS}
    pairs = ev["ev_pair"] + ev["ev_half"] + ev["ev_l0"] + ev["ev_credit"] + ev["ev_restart"]
    return {"bpc": blocks / issues if issues else None, "issues": issues,
            "two": ev["ev_pair"] / pairs if pairs else None, "pairs": pairs, **ev}


def fmt(v, spec):
    return "-" if v is None else format(v, spec)


def pair_summary(tests, results, programs):
    """MPKI beside release 1.0, blocks per prediction cycle, B left out and
    discarded, per suite program and over the suite"""
    print()
    print("Per-program release 1.0 MPKI figures are not given by the release, so only its suite figures are "
          "printed beside the suite.")
    print(f"{'program':16s} {'MPKI BASE':>9s} {'MPKI LOOP':>9s} {'blk/cyc':>7s} {'two':>6s} {'half':>7s} "
          f"{'L0':>7s} {'credit':>7s} {'restart':>7s} {'disc P1':>7s} {'disc P3':>7s}")
    by_level = {0: [], 2: []}
    for name in programs:
        row = {}
        for level in (0, 2):
            r = results.get(f"{name}.{LEVELS[level]}", {})
            if "fields" in r:
                row[level] = r["fields"]
                by_level[level].append(r)
        if not row:
            continue
        loop = row.get(2, row.get(0))
        pf = pair_figures([loop])
        mb = row[0]["mpki"] if 0 in row else "-"
        ml = row[2]["mpki"] if 2 in row else "-"
        print(f"{name:16s} {mb:>9s} {ml:>9s} {fmt(pf['bpc'], '.3f'):>7s} {fmt(pf['two'], '.1%'):>6s} "
              f"{pf['ev_half']:>7d} {pf['ev_l0']:>7d} {pf['ev_credit']:>7d} {pf['ev_restart']:>7d} "
              f"{pf['ev_disc_p1']:>7d} {pf['ev_disc_p3']:>7d}")
    for level in (0, 2):
        rows = by_level[level]
        failed = sum(1 for r in rows if r["status"] != "PASS")
        mpki = sum(float(r["fields"]["mpki"]) for r in rows) / len(rows) if rows else None
        pf = pair_figures([r["fields"] for r in rows])
        note = ""
        if len(rows) < len(programs) or failed:
            note = (f" (not a suite figure: {len(rows)} of {len(programs)} runs gave figures, {failed} of them "
                    f"failed)")
        print(f"suite {LEVELS[level]:5s} MPKI {fmt(mpki, '.2f')} (release 1.0: {RELEASE_MPKI[level]:.2f}), "
              f"{fmt(pf['bpc'], '.3f')} blocks per prediction cycle over {pf['issues']} cycles, "
              f"{fmt(pf['two'], '.1%')} of {pf['pairs']} pairs with two blocks{note}")
        print(f"      B left out: half {pf['ev_half']}, L0 {pf['ev_l0']}, credit {pf['ev_credit']}, "
              f"restart {pf['ev_restart']}; B discarded: P1 {pf['ev_disc_p1']}, P3 {pf['ev_disc_p3']}")

    # Directed pair runs
    print()
    print(f"{'pair run':28s} {'blk/cyc':>7s} {'two':>6s} {'half':>7s} {'credit':>7s} {'at A':>6s} {'at B':>6s} "
          f"{'split':>6s} {'flush':>5s} {'same':>5s} {'deep':>4s} {'repair':>6s} {'jobs':>4s}  status")
    for t in tests:
        if t["suite"] or not t["name"].startswith("pair_"):
            continue
        r = results[t["name"]]
        fl = r.get("fields", {})
        pf = pair_figures([fl]) if fl else {"bpc": None, "two": None, "ev_half": "-", "ev_credit": "-"}
        print(f"{t['name']:28s} {fmt(pf['bpc'], '.3f'):>7s} {fmt(pf['two'], '.1%'):>6s} {str(pf['ev_half']):>7s} "
              f"{str(pf['ev_credit']):>7s} {fl.get('rd_first', '-'):>6s} {fl.get('rd_second', '-'):>6s} "
              f"{fl.get('retire_split', '-'):>6s} {fl.get('split_flush', '-'):>5s} {fl.get('same_next_p3', '-'):>5s} "
              f"{fl.get('deep', '-'):>4s} {fl.get('deep_repair', '-'):>6s} {fl.get('jobs_peak', '-'):>4s}  "
              f"{r['status']}")


def all_runs(args):
    """Every top-level run of the suite with its program, level, seed and
    options"""
    tests = []
    programs = args.program_names.split()
    for name in programs:
        for level in (0, 2):
            tests.append({"name": f"{name}.{LEVELS[level]}", "stem": os.path.join(args.programs, name),
                          "level": level, "program": name, "suite": True,
                          "extra": ["--mark-insns", str(SC_MARK)] if level == 2 else []})
    for name in args.synthetic_names.split():
        if name in SC_PROGRAMS:
            continue
        for level in (0, 2):
            tests.append({"name": f"{name}.{LEVELS[level]}", "stem": os.path.join(args.synthetic, name),
                          "level": level, "program": name, "suite": False})
    # Directed runs: reset, level change, keyed mode with a key change and a
    # re-initialize, all under traffic, and the NEURAL level
    directed = [
        ("interp_switch", "reset_mid", 2, ["--reset-at", "30000", "--require", "pairs_at_reset"]),
        ("quicksort", "level_change", 2, ["--apb", "20000:0x004:0x1000", "--apb", "60000:0x004:0x1002"]),
        ("hash_open", "keyed", 2, ["--apb", "0:0x00C:0x5a17c3e9", "--apb", "0:0x004:0x1102",
                                   "--apb", "40000:0x00C:0x0badf00d"]),
        ("heapsort", "reinit", 2, ["--apb", "30000:0x004:0x11002"]),
        ("bst", "NEURAL", 1, []),
        ("trie", "NEURAL", 1, []),
        ("interp_switch", "LOOP.seed2", 2, []),
    ]
    # A run named with a seed uses that seed instead of one from its name
    for prog, tag, level, extra in directed:
        if prog in programs:
            test = {"name": f"{prog}.{tag}", "stem": os.path.join(args.programs, prog), "level": level,
                    "program": prog, "suite": False, "extra": extra}
            seed = re.search(r"\.seed(\d+)$", tag)
            if seed:
                test["seed"] = int(seed.group(1))
            tests.append(test)
    # Design-review cases on the region-crossing program, named as the review
    # cites them
    keyed = ["--apb", "0:0x00C:0x5a17c3e9", "--apb", "0:0x004:0x1102"]
    limit = ["--repair-limit", str(REPAIR_LIMIT)]
    review = [
        ("cross_branch", []),
        ("repair_full", ["--hold-retire", "3000:2000", "--force-redirect", "1"] + limit),
        ("repair_full_twice", ["--hold-retire", "3000:2000", "--force-redirect", "2"] + limit),
        ("late_redirect", ["--late-decode"]),
        ("drain_cross", keyed + ["--hold-retire", "3000:2000", "--force-redirect", "1",
                                 "--force-apb", "0x00C:0x0badf00d", "--require", "pairs_at_force"]),
        ("reset_first_cycle", ["--reset-at", "8000", "--require", "pairs_at_reset"]),
    ]
    if "syn_cross" in args.synthetic_names.split():
        for tag, extra in review:
            tests.append({"name": tag, "stem": os.path.join(args.synthetic, "syn_cross"), "level": 2,
                          "program": "syn_cross", "suite": False, "extra": extra})
    tests += two_hart_tests(args, programs)
    tests += sc_tests(args, programs)
    # Corner cases forced by their own synthetic programs, each failing when
    # its count stays zero, and the reset cases
    corner = [
        ("status_turn_inflight", "syn_status_turn", 2, ["--require", "nb_turn_inflight"]),
        ("wrong_path_nonbiased", "syn_wrong_path", 2, ["--require", "nb_wrong_path"]),
        ("swept_indirect", "syn_swept_ind", 2, ["--require", "ind_swept_zero"]),
        ("swept_indirect_reset", "syn_swept_ind", 2, ["--require", "ind_swept_zero_each", "--reset-at", "20000"]),
        ("btb_set_full", "syn_btb_ways", 2, []),
        ("btb_set_full.keyed", "syn_btb_ways", 2, keyed),
        ("ras_wrap", "syn_deep_call", 2, []),
        ("reset_idle", "syn_cross", 2, ["--idle-start", "700", "--reset-at", "150"]),
        ("reset_first_apb", "syn_cross", 2, ["--first-apb", "0x004:0x1001"]),
        ("reset_power_up", "syn_cross", 2, []),
    ]
    # Pair cases. The rate runs resolve every branch within 6 cycles and
    # never stall fetch, so that the FTQ credit does not limit the pairs.
    rate = ["--stall", "0", "--single", "0", "--split", "0", "--resolve", "0:3:6", "--min-bpc", str(PAIR_RATE)]
    for level in (0, 1, 2):
        corner.append((f"pair_rate.straight.{LEVELS[level]}", "syn_straight", level, rate))
        corner.append((f"pair_rate.loop.{LEVELS[level]}", "syn_pair_loop", level,
                       rate + ["--watch-pair", "loop_x:loop_y"]))
    corner += [
        ("pair_half", "syn_half_loop", 2, ["--require", "ev_half"]),
        ("pair_redirect_ab", "syn_region", 2, ["--require", "rd_first", "--require", "rd_second"]),
        ("pair_call_return", "syn_region", 2, ["--require", "call_ret_pairs"]),
        ("pair_split_flush", "syn_region", 2, ["--split-flush", "20", "--require", "retire_split"]),
        ("pair_split_flush.2h", "syn_region", 2, ["--two-hart", "--program1",
                                                  os.path.join(args.synthetic, "syn_correlated"),
                                                  "--split-flush", "20"]),
        ("pair_same_target.NEURAL", "syn_same_target", 1, ["--require", "same_next_p3", "--require", "ev_disc_p3"]),
        ("pair_same_target.LOOP", "syn_same_target", 2, ["--require", "same_next_p3", "--require", "ev_disc_p3"]),
        ("pair_correlated.NEURAL", "syn_correlated", 1,
         ["--watch-pair", "corr_a:corr_t", "--watch-pair", "corr_a:corr_f"]),
        ("pair_correlated.LOOP", "syn_correlated", 2,
         ["--watch-pair", "corr_a:corr_t", "--watch-pair", "corr_a:corr_f"]),
        ("pair_deep_repair.1h", "syn_pair_loop", 2, ["--deep-redirect", "2"] + limit),
        ("pair_deep_repair.2h", "syn_pair_loop", 2, ["--two-hart", "--program1",
                                              os.path.join(args.synthetic, "syn_pair_loop"),
                                              "--deep-redirect", "2", "--deep-both"] + limit),
    ]
    # Requests that meet on one entry, pair, row or hart
    split_meet = ["--split-flush", "30", "--split-meet"]
    corner += [
        ("pair_meet.fetch", "syn_region", 2, ["--fetch-redirect", "20", "--require", "meet_fetch_lane0",
                                              "--require", "meet_fetch_second", "--require", "meet_fetch_withdrawn"]),
        # The training writes and prediction reads of one row or entry meet
        # in this run as well
        ("pair_meet.retire", "syn_region", 2, ["--meet-retire", "--require", "meet_ret_a_rd_b"] +
         [x for c in ("meet_bst_row", "meet_w2d_row", "shared_w1d_rows", "meet_btb_half", "meet_loop_entry")
          for x in ("--require", c)]),
        # A random branch ends A, so execute redirects at A are frequent
        ("pair_meet.redirect_ab", "syn_correlated", 2, ["--meet-ab", "--require", "meet_rd_ab_exe",
                                                        "--require", "meet_rd_ab_dec"]),
        ("pair_meet.flush", "syn_region", 2, split_meet + ["--require", "meet_fa_first", "--require", "meet_fa_second",
                                                           "--require", "meet_fa_pair", "--require", "orphan_same",
                                                           "--require", "orphan_held"]),
        ("pair_meet.flush.2h", "syn_region", 2, ["--two-hart", "--program1",
                                                 os.path.join(args.synthetic, "syn_correlated")] + split_meet +
         ["--require", "orphan_wait", "--require", "meet_ret_pair_rd_other", "--require", "meet_fetch_other",
          "--require", "restart_both"]),
    ]
    # Loop branches of A and B on one loop entry, so that the later slot of
    # each such pair reports a miss
    alias = os.path.join(args.synthetic, "syn_loop_alias")
    corner += [
        ("loop_alias.pair", "syn_loop_alias", 2, ["--require", "meet_loop_ab"]),
        ("loop_alias.2h.keyed", "syn_loop_alias", 2, ["--two-hart", "--program1", alias, "--apb",
                                                      "0:0x00C:0x5a17c3e9", "--apb", "0:0x010:0x3c6ef372",
                                                      "--apb", "0:0x004:0x1112", "--require", "meet_loop_ab"]),
    ]
    synthetic = args.synthetic_names.split()
    for tag, prog, level, extra in corner:
        if prog in synthetic:
            tests.append({"name": tag, "stem": os.path.join(args.synthetic, prog), "level": level,
                          "program": prog, "suite": False, "extra": extra,
                          "two_hart": "--two-hart" in extra})
    # Meetings that the stimulus drives at their cycle, on short paths
    short = ["--trace-lines", "40000"]
    both = ["--trace-lines", "20000", "--two-hart", "--program1", os.path.join(args.synthetic, "syn_correlated")]

    # A re-initialize empties the tables, so that every block retired before
    # its BTB entry is trained forms a job with a BTB write and every jump
    # that the BTB has lost gets a decode redirect. The write keeps the hart
    # mode of the run.
    def reinit(cycles, two_hart=False):
        return [x for c in cycles for x in ("--apb", f"{c}:0x004:{0x11012 if two_hart else 0x11002:#x}")]

    meet = [
        ("pair_meet.fetch_lane1", "syn_region", ["--fetch-redirect-lane1", "20", "--require", "meet_fetch_lane1"]),
        ("pair_meet.tie", "syn_region", ["--meet-tie", "--require", "meet_rd_tie"]),
        ("reinit_busy", "syn_region", ["--apb", "0:0x004:0x11002", "--apb", "4000:0x00C:0x1234abcd",
                                       "--apb", "4000:0x004:0x11002", "--require", "meet_reinit_sweep",
                                       "--require", "meet_reinit_drain"]),
        ("flushall_held_first.1h", "syn_region", ["--held-flush", "20", "--require", "held_flush_same",
                                                  "--require", "held_flush_next", "--require", "orphan_same",
                                                  "--require", "orphan_held"]),
        ("flushall_held_first.2h", "syn_region", both + ["--held-flush", "10", "--require", "held_flush_both",
                                                         "--require", "orphan_held"]),
        ("held_part_busy_retire.2h", "syn_region", both + reinit(range(5000, 30000, 7000), True) +
         ["--busy-discard", "3", "--orphan-bound", "0", "--require", "busy_discard"]),
        ("dr18_exe_at_first", "syn_correlated", ["--first-redirect", "exe:20", "--require", "first_rd_exe"]),
        ("dr18_dec_at_first", "syn_correlated", reinit(range(3000, 40000, 3000)) +
         ["--first-redirect", "dec:10", "--require", "first_rd_dec"]),
    ]
    # The merge sort changes the threshold some 20 times and drops jobs
    # within its first 150,000 instructions. THRESHOLD reads are placed on
    # the changes that the model expects.
    if "mergesort" in programs:
        tests.append({"name": "apb_counts", "stem": os.path.join(args.programs, "mergesort"), "level": 2,
                      "program": "mergesort", "suite": False,
                      "extra": ["--trace-lines", "150000", "--poll-counts", "--require", "meet_apb_threshold:10",
                                "--require", "meet_apb_dropped"]})
    for tag, prog, extra in meet:
        if prog in synthetic:
            cut = [] if "--trace-lines" in extra else short
            tests.append({"name": tag, "stem": os.path.join(args.synthetic, prog), "level": 2, "program": prog,
                          "suite": False, "extra": cut + extra, "two_hart": "--two-hart" in extra})

    # Indirect pairs: pairs whose blocks both end in a taken indirect jump.
    # The BASE run takes the directed loop of two such blocks. The others
    # take the directed threaded interpreter, whose handlers alternate
    # between the halves of a line. On interp_goto the case rested on the
    # seed, and the seed no longer reached it once P0 took A's L0 pair for a
    # B off A's L0 path.
    if "dir_ind_pair" in args.directed_names.split():
        tests.append({"name": "pair_indirect.BASE", "stem": os.path.join(args.directed, "dir_ind_pair"),
                      "level": 0, "program": "dir_ind_pair", "suite": False, "extra": ["--require", "ind_pairs"]})
    for level, seed, tag in ((2, 54518, ""), (0, 54518, ".seed54518")):
        if "dir_ind_thread" in args.directed_names.split():
            tests.append({"name": f"pair_indirect.{LEVELS[level]}{tag}",
                          "stem": os.path.join(args.directed, "dir_ind_thread"),
                          "level": level, "program": "dir_ind_thread", "suite": False, "seed": seed,
                          "extra": ["--require", "ind_pairs"] + (["--require", "meet_ind_half"] if level == 2 else [])})
    tests += directed_tests(args)
    for t in tests:
        t.setdefault("seed", zlib.crc32(t["name"].encode()) & 0xffff)
    return tests


def main():
    ap = argparse.ArgumentParser()
    ap.add_argument("--sim", required=True)
    ap.add_argument("--model-tests", required=True)
    ap.add_argument("--programs", required=True, help="folder of NAME.trace, NAME.bin, NAME.base")
    ap.add_argument("--program-names", required=True)
    ap.add_argument("--synthetic", required=True)
    ap.add_argument("--synthetic-names", required=True)
    ap.add_argument("--directed", default="", help="folder of the directed programs")
    ap.add_argument("--directed-names", default="")
    ap.add_argument("--known", required=True)
    ap.add_argument("--jobs", type=int, default=len(os.sched_getaffinity(0)))
    ap.add_argument("--timeout", type=int, default=900)
    ap.add_argument("--only", default="", help="comma-separated test names")
    ap.add_argument("--coverage", default="", help="folder for the coverage data of each run")
    ap.add_argument("--record", default="", help="file for the status and RESULT fields of every run")
    args = ap.parse_args()

    known = read_known(args.known)
    tests = all_runs(args)
    programs = args.program_names.split()
    every_run = {t["name"] for t in tests}
    if args.only:
        wanted = set(args.only.split(","))
        unknown = sorted(wanted - {t["name"] for t in tests})
        if unknown:
            sys.exit(f"run_tests.py: no run named {', '.join(map(repr, unknown))} in ONLY")
        tests = [t for t in tests if t["name"] in wanted]

    results = {}
    ok, detail = run_unit(args.model_tests, 120)
    results["model_tests"] = {"status": "PASS" if ok else "FAIL", "detail": detail}

    # Longest runs first, so that the last runs to start are short and every
    # job finishes at about the same time
    lines = {}

    def insns(stem):
        if stem not in lines:
            try:
                with open(stem + ".trace", "rb") as f:
                    lines[stem] = sum(1 for _ in f)
            except OSError:
                lines[stem] = 0
        return lines[stem]

    def cost(t):
        extra = t.get("extra", [])
        stems = [t["stem"]] + [v for k, v in zip(extra, extra[1:]) if k == "--program1"]
        cut = [int(v) for k, v in zip(extra, extra[1:]) if k == "--trace-lines"]

        def length(stem):
            return min([insns(stem)] + cut)

        # Both harts run until each has finished its trace once
        estimate = 2 * max(length(s) for s in stems) if len(stems) > 1 else length(t["stem"])
        for k, v in zip(extra, extra[1:]):
            if k == "--reset-at":
                estimate += int(v)
        return estimate

    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        if args.coverage:
            os.makedirs(args.coverage, exist_ok=True)
        futures = {pool.submit(run_sim, t, args.sim, args.timeout, args.coverage): t
                   for t in sorted(tests, key=cost, reverse=True)}
        for f in concurrent.futures.as_completed(futures):
            t = futures[f]
            results[t["name"]] = f.result()

    # A register write queued after the last cycle was never made
    for t in tests:
        r = results[t["name"]]
        extra = t.get("extra", [])
        writes = [int(v.split(":")[0]) for k, v in zip(extra, extra[1:]) if k == "--apb"]
        if r["status"] == "PASS" and writes and max(writes) >= int(r["fields"]["cycles"]):
            r["status"] = "FAIL"
            r["detail"] = (f"condition not met: the register write at cycle {max(writes)} was never made, "
                           f"the run ended at cycle {r['fields']['cycles']}")

    # Status and figures of every run, for counts that no table prints
    if args.record:
        with open(args.record, "w") as f:
            for t in tests:
                r = results[t["name"]]
                fields = " ".join(f"{k}={v}" for k, v in r.get("fields", {}).items())
                f.write(f"{t['name']} {r['status']} {fields}".rstrip() + "\n")

    # Per-run table
    print()
    print(f"{'test':28s} {'instructions':>12s} {'cycles':>10s} {'MPKI':>8s} {'blk/cyc':>7s} {'repair':>6s} "
          f"{'lost slots':>10s} {'dropped':>7s} {'seconds':>7s}  status")
    for t in tests:
        r = results[t["name"]]
        fl = r.get("fields", {})
        cyc = int(fl.get("cycles", "0") or 0)
        lost = int(fl.get("lost_slots", "0") or 0)
        share = f"{100.0 * lost / cyc:.2f}%" if cyc else "-"
        print(f"{t['name']:28s} {fl.get('insns', '-'):>12s} {fl.get('cycles', '-'):>10s} "
              f"{fl.get('mpki', '-'):>8s} {fl.get('bpc', '-'):>7s} {fl.get('worst_repair', '-'):>6s} {share:>10s} "
              f"{fl.get('dropped', '-'):>7s} {r.get('seconds', 0):7.0f}  {r['status']}")

    # Corner-case counts of every run
    counts = ("nb_turn", "nb_turn_inflight", "nb_wrong_path", "ind_swept_zero_sweeps", "park_wait", "park_p3",
              "alias")
    widths = (8, 10, 10, 12, 9, 8, 7)
    print()
    print(f"{'test':28s} {'turns':>8s} {'in flight':>10s} {'wrong path':>10s} {'swept ind':>12s} "
          f"{'park wait':>9s} {'park P3':>8s} {'alias':>7s}")
    for t in tests:
        fl = results[t["name"]].get("fields", {})
        print(f"{t['name']:28s} " + " ".join(f"{fl.get(c, '-'):>{w}s}" for c, w in zip(counts, widths)))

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

    two_hart_summary(tests, results)
    pair_summary(tests, results, programs)
    sc_summary(tests, results, programs)

    # Repair limit per hart mode, over every run. Two-hart repairs must
    # include one at a full FTQ half.
    fielded = [results[t["name"]] for t in tests if "fields" in results[t["name"]]]
    two = [r for t in tests if t.get("two_hart") for r in [results[t["name"]]]]
    if not fielded or not two or any(r["status"] != "PASS" and "fields" not in r for r in two):
        results["target_repair_modes"] = {"status": "FAIL",
                                          "detail": "not measured: no run, or a two-hart run gave no figures"}
    else:
        w1 = max(int(r["fields"].get("repair_1h", r["fields"]["worst_repair"])) for r in fielded)
        w2 = max(int(r["fields"].get("repair_2h", "0")) for r in fielded)
        n2 = sum(int(r["fields"].get("repairs_2h", "0")) for r in fielded)
        occ = max(int(r["fields"].get("occupancy_max_2h", "-1")) for r in fielded)
        ok = w1 <= REPAIR_LIMIT and w2 <= REPAIR_LIMIT and n2 > 0 and occ >= 24
        results["target_repair_modes"] = {
            "status": "PASS" if ok else "FAIL",
            "detail": f"worst repair one-hart {w1} cycles, two-hart {w2} cycles over {n2} repairs, "
                      f"largest two-hart occupancy {occ} of 24 (target {REPAIR_LIMIT})"}

    # Summary. A known run counts as failed-known only when its failure
    # detail holds the text of its entry. Any other failure of it is new.
    print()
    npass = nfail = nknown = 0
    known_passed = []
    for name, r in results.items():
        status = r["status"]
        entry = known.get(name)
        expected = bool(entry) and status != "PASS" and entry["pattern"].search(r.get("detail", "")) is not None
        if status == "PASS":
            npass += 1
            label = "passed"
            if entry:
                known_passed.append(name)
        elif expected:
            nknown += 1
            nfail += 1
            label = "failed-known"
        else:
            nfail += 1
            label = "FAILED"
        if status != "PASS" or entry or name.startswith("target_") or name == "model_tests":
            detail = r.get("detail", "")
            print(f"{label:12s} {name}" + (f": {detail}" if detail else ""))
        if entry and expected:
            print(f"{'':12s} known issue: {entry['reason']}")
        elif entry and status == "PASS":
            print(f"{'':12s} listed as a known issue, but passed")
        elif entry:
            print(f"{'':12s} known issue expects '{entry['expect']}', which this failure does not give")
    stale = sorted(set(known) - every_run - set(results))
    for name in stale:
        nfail += 1
        print(f"{'FAILED':12s} {args.known}: the entry {name} names no run")
    if known:
        print(f"known issues: {nknown} failed as expected, {len(known_passed)} passed"
              + (f" ({', '.join(known_passed)})" if known_passed else "")
              + f", {sum(1 for n in known if n in results) - nknown - len(known_passed)} failed otherwise")
    worst = [int(r["fields"]["worst_repair"]) for r in results.values() if "fields" in r]
    print(f"worst repair latency: {max(worst) if worst else '-'} cycles")
    sim = [results[t["name"]] for t in tests]
    cpu = os.times()
    print(f"top-level runs: {len(sim)}, {sum(int(r.get('fields', {}).get('cycles', 0)) for r in sim)} cycles, "
          f"{cpu.children_user + cpu.children_system:.0f} s CPU, "
          f"{sum(r.get('seconds', 0) for r in sim):.0f} s of run time over {args.jobs} jobs")
    print(f"{npass} passed, {nfail} failed")
    sys.exit(1 if nfail > nknown else 0)


if __name__ == "__main__":
    main()
