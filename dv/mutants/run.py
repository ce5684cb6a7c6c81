#!/usr/bin/env python3
# ==============================================================================
# run.py
# Runs each mutant against its catching test
# ==============================================================================

import argparse
import concurrent.futures
import os
import re
import resource
import shutil
import signal
import subprocess
import sys
import threading
import time

ROOT = os.path.dirname(os.path.dirname(os.path.dirname(os.path.abspath(__file__))))
TABLE = os.path.join('dv', 'mutants', 'mutants.tsv')
BUILD = 'build'
OUT = os.path.join(BUILD, 'mutants')
RESULTS = os.path.join(OUT, 'results.tsv')

COLUMNS = ['id', 'unit', 'file', 'line', 'class', 'operator', 'old', 'new', 'test', 'status']
RESULT_COLUMNS = ['id', 'unit', 'test', 'file', 'line', 'class', 'operator', 'status',
                  'seconds', 'build_cpu', 'run_cpu', 'note']
MAX_WAIVERS = 2
OUT_OF_COUNT = ('gone', 'no-build')

# Hist runs last, because its RTL changes most often
TEST_ORDER = ['test-lib', 'test-bfn', 'test-sc', 'test-train', 'test-ctl', 'test-ftq', 'test-hist']

# What each copy holds besides the RTL. The top-level rows also need the
# harness, the reference model and the test runner.
COPIED = ['rtl', os.path.join('dv', 'tb'), 'tools', 'lint', 'Makefile']
COPIED_TOP = ['rtl', 'dv/dv.mk', 'dv/programs.mk', 'dv/harness', 'dv/model', 'dv/scripts']

# A top-level row names its runs as top:NAME[@INSNS][,NAME[@INSNS]], each a
# test of run_tests.py. A run is cut to the first INSNS instructions of its
# program, TOP_INSNS where the row gives none, and a row is killed by the
# first run that fails.
TOP = 'top'
TOP_INSNS = 40000
TOP_SIM = os.path.join('build', 'dv', 'sim', 'akb_tb')

# The wrapper test has no separate build target, so its two steps run one by
# one and the 2-state binary tells a build error from a failed check.
LIB_STEPS = ['test-lib-2state', 'test-lib-4state']
LIB_BINARY = os.path.join('build', 'infra', 'test-lib', 'obj', 'akb_lib_tb')

print_lock = threading.Lock()
running = set()
stopping = threading.Event()


def say(text):
    with print_lock:
        print(text, flush=True)


# =============================================================================
# Table
# =============================================================================

def read_table():
    header = []
    rows = []
    with open(TABLE) as handle:
        for text in handle:
            text = text.rstrip('\n')
            if text.startswith('#') or not text:
                header.append(text)
                continue
            fields = text.split('\t')
            if fields == COLUMNS:
                continue
            if len(fields) != len(COLUMNS):
                sys.exit('run.py: bad table row: %s' % text)
            rows.append(dict(zip(COLUMNS, fields)))
    return header, rows


def write_table(header, rows):
    with open(TABLE, 'w') as handle:
        for text in header:
            handle.write(text + '\n')
        handle.write('\t'.join(COLUMNS) + '\n')
        for row in rows:
            handle.write('\t'.join(row[column] for column in COLUMNS) + '\n')


def waived(row):
    return row['status'].startswith('waived')


# =============================================================================
# Copies and commands
# =============================================================================

source_commit = None


def make_copy(folder, items=COPIED):
    if os.path.exists(folder):
        shutil.rmtree(folder)
    os.makedirs(folder)
    if source_commit:
        archive = subprocess.Popen(['git', 'archive', source_commit] + items,
                                   stdout=subprocess.PIPE)
        subprocess.run(['tar', '-x', '-C', folder], stdin=archive.stdout, check=True)
        if archive.wait() != 0:
            raise RuntimeError('git archive of %s failed' % source_commit)
        return
    for item in items:
        source = os.path.join(ROOT, item)
        target = os.path.join(folder, item)
        if not os.path.exists(source):
            raise RuntimeError('%s is missing' % item)
        if os.path.isdir(source):
            shutil.copytree(source, target)
        else:
            os.makedirs(os.path.dirname(target) or folder, exist_ok=True)
            shutil.copy2(source, target)


def run_command(command, folder, log, deadline, kind='build'):
    # Runs in its own process group so a time-out stops the whole build. The
    # CPU time of the command and every child it waited for is added to the
    # copy's build or run account.
    remaining = deadline - time.time()
    if remaining <= 0 or stopping.is_set():
        return 'timeout'
    with open(log, 'a') as handle:
        handle.write('$ %s\n' % ' '.join(command))
        handle.flush()
        process = subprocess.Popen(command, cwd=folder, stdout=handle, stderr=subprocess.STDOUT,
                                   start_new_session=True, env=build_env)
        running.add(process.pid)
        try:
            while True:
                pid, status, usage = os.wait4(process.pid, os.WNOHANG)
                if pid:
                    process.returncode = os.waitstatus_to_exitcode(status)
                    add_cpu(kind, usage.ru_utime + usage.ru_stime)
                    return process.returncode
                if time.time() > deadline:
                    stop_group(process.pid)
                    pid, status, usage = os.wait4(process.pid, 0)
                    process.returncode = os.waitstatus_to_exitcode(status)
                    add_cpu(kind, usage.ru_utime + usage.ru_stime)
                    return 'timeout'
                time.sleep(0.2)
        finally:
            running.discard(process.pid)


# CPU seconds of the copy that the calling thread works on
account = threading.local()


def add_cpu(kind, seconds):
    totals = getattr(account, 'cpu', None)
    if totals is not None:
        totals[kind] = totals.get(kind, 0.0) + seconds


# Copies share one compiler cache. Paths under the work tree are hashed
# relative to the build folder, so a copy reuses every object whose source
# the mutant leaves unchanged.
build_env = dict(os.environ)
use_ccache = False

# A copy builds in its own default folder, so the settings of the calling
# make must not reach it
for name in ('MAKEFLAGS', 'MFLAGS', 'MAKELEVEL', 'MAKEOVERRIDES', 'BUILD'):
    build_env.pop(name, None)


def set_up_cache():
    global use_ccache
    if not shutil.which('ccache'):
        say('ccache not found: every copy is compiled in full')
        return
    use_ccache = True
    build_env.update({
        'OBJCACHE': 'ccache',
        'CCACHE_DIR': os.path.abspath(os.path.join(OUT, 'ccache')),
        'CCACHE_BASEDIR': ROOT,
        'CCACHE_NOHASHDIR': '1',
        'CCACHE_SLOPPINESS': 'include_file_mtime,include_file_ctime,time_macros,pch_defines',
        'CCACHE_MAXSIZE': '4G',
    })


def cache_stats():
    if not use_ccache:
        return ''
    result = subprocess.run(['ccache', '--print-stats'], env=build_env, capture_output=True,
                            text=True)
    stats = dict(text.split('\t', 1) for text in result.stdout.splitlines() if '\t' in text)
    hits = int(stats.get('direct_cache_hit', 0)) + int(stats.get('preprocessed_cache_hit', 0))
    misses = int(stats.get('cache_miss', 0))
    return 'compiler cache: %d hits, %d misses' % (hits, misses)


def stop_group(pid):
    try:
        os.killpg(pid, signal.SIGTERM)
        time.sleep(5)
        os.killpg(pid, signal.SIGKILL)
    except ProcessLookupError:
        pass


def stop_all(number, frame):
    # Builds run in groups of their own, so they are stopped here by id
    stopping.set()
    for pid in list(running):
        stop_group(pid)
    sys.exit(128 + number)


def unit_target(test):
    # A unit test is its make target, followed by settings of the target's
    # make variables that choose some of its runs (test-ftq FTQ_DEPTHS=4)
    return test.split()[0]


def unit_settings(test):
    return test.split()[1:]


def makefile_of(test):
    test = unit_target(test)
    if test == 'test-lib':
        return 'Makefile'
    unit = test[len('test-'):]
    return os.path.join('dv', 'tb', unit, unit + '.mk')


def build_targets(test, folder):
    # The make database names the build products the test target needs
    makefile = makefile_of(test)
    target = unit_target(test)
    result = subprocess.run(['make', '-f', makefile, '-pq'] + COPY_SETTINGS + unit_settings(test)
                            + [target], cwd=folder, capture_output=True, text=True, env=build_env)
    for text in result.stdout.splitlines():
        match = re.match(r'^%s:(.*)$' % re.escape(target), text)
        if match and match.group(1).strip():
            return match.group(1).split()
    raise RuntimeError('no build targets found for %s in %s' % (test, makefile))


def top_runs(test):
    runs = []
    for text in test.split(':', 1)[1].split(','):
        name, _, insns = text.partition('@')
        runs.append((name, int(insns) if insns else TOP_INSNS))
    return runs


def short_programs(lengths):
    # Cut copies of the programs and synthetic traces that the full test
    # uses, one set per run length
    sets = {}
    for length in sorted(set(lengths)):
        short = os.path.abspath(os.path.join(OUT, 'short', str(length)))
        names = {}
        for kind, source in (('programs', os.path.join(BUILD, 'programs')),
                             ('synthetic', os.path.join(BUILD, 'synthetic')),
                             ('directed', os.path.join(BUILD, 'directed'))):
            target = os.path.join(short, kind)
            os.makedirs(target, exist_ok=True)
            names[kind] = []
            for entry in sorted(os.listdir(source)):
                if not entry.endswith('.trace'):
                    continue
                stem = entry[:-len('.trace')]
                for suffix in ('.bin', '.base', '.labels'):
                    if suffix == '.labels' and not os.path.exists(os.path.join(source, stem + suffix)):
                        continue
                    shutil.copy2(os.path.join(source, stem + suffix),
                                 os.path.join(target, stem + suffix))
                with open(os.path.join(source, entry)) as handle, \
                        open(os.path.join(target, entry), 'w') as cut:
                    for number, text in enumerate(handle):
                        if number >= length:
                            break
                        cut.write(text)
                names[kind].append(stem)
            if not names[kind]:
                raise RuntimeError('no traces in %s' % source)
        sets[length] = (short, names)
    return sets


short_sets = {}
copy_jobs = 1

# Copies are built without coverage, which they do not record. Verilator
# keeps each split file as a compile unit of its own, where it would
# otherwise join them into one unit per build job, so a mutant recompiles
# only the few split files that its line changes and takes the rest from
# the compiler cache. The DFG optimization is off because it numbers its
# temporaries across the whole model, so one changed line renamed signals
# in most split files and in the model header that all of them include.
# Without it Verilator reports the adder trees of akb_bfn as circular, as
# the coverage builds do for akb_ftq, so that warning is off.
COPY_SETTINGS = ['COV_VFLAGS=',
                 'VERILATOR=verilator -fno-dfg -Wno-UNOPTFLAT --output-groups 0 '
                 '--output-split 4000 --output-split-cfuncs 4000']

# The top-level copies, harness and model included, are compiled without
# optimization. A cold optimized build of the split files costs several
# times the CPU time of every cut run it would shorten.
TOP_SETTINGS = ['DV_OPT=-MAKEFLAGS OPT_FAST=-O0 -MAKEFLAGS OPT_GLOBAL=-O0 '
                '-MAKEFLAGS OPT_SLOW=-O0']


# Runs of the unmutated top-level copy that failed, with their reasons
top_base_failed = {}


def run_top(test, folder, log, deadline, every=False):
    # The unmutated copy (every) goes on past a failed run, so that the rows
    # whose own runs passed there can still be judged
    sim = os.path.join(folder, TOP_SIM)
    status = run_command(['make', '-f', 'dv/dv.mk', 'BUILD=build', 'JOBS=%d' % copy_jobs]
                         + COPY_SETTINGS + TOP_SETTINGS + ['sim'], folder, log, deadline)
    if status == 'timeout':
        return 'timeout', 'build'
    if status != 0 or not os.path.exists(sim):
        return 'no-build', 'build'
    model_tests = os.path.abspath(os.path.join(BUILD, 'dv', 'model_tests'))
    failed = []
    for name, insns in top_runs(test):
        short, names = short_sets[insns]
        remaining = int(deadline - time.time())
        command = [sys.executable, os.path.join('dv', 'scripts', 'run_tests.py'),
                   '--sim', os.path.abspath(sim), '--model-tests', model_tests,
                   '--programs', os.path.join(short, 'programs'),
                   '--program-names', ' '.join(names['programs']),
                   '--synthetic', os.path.join(short, 'synthetic'),
                   '--synthetic-names', ' '.join(names['synthetic']),
                   '--directed', os.path.join(short, 'directed'),
                   '--directed-names', ' '.join(names['directed']),
                   '--known', os.devnull, '--jobs', '1', '--only', name,
                   '--timeout', str(max(remaining, 1))]
        start = os.path.getsize(log) if os.path.exists(log) else 0
        status = run_command(command, folder, log, deadline + 60, 'run')
        if status == 'timeout':
            return 'timeout', name
        outcome, detail = top_outcome(log, start, name)
        if outcome != 'pass' and not every:
            return outcome, detail
        if outcome != 'pass':
            failed.append(detail or outcome)
            top_base_failed[(name, insns)] = detail or outcome
    if failed:
        return 'fail', '; '.join(failed)
    return 'pass', ''


def top_outcome(log, start, name):
    # The runner prints one table row per test, status last, and a line with
    # the reason of a failure. A wall-clock time-out of the simulation is no
    # kill, a failed check or the cycle watchdog is.
    with open(log, errors='replace') as handle:
        handle.seek(start)
        text = handle.read()
    status = None
    detail = ''
    for line in text.splitlines():
        fields = line.split()
        if len(fields) >= 2 and fields[0] == name and fields[-1] in ('PASS', 'FAIL'):
            status = fields[-1]
        if line.startswith('FAILED') and (' %s: ' % name) in line:
            detail = line.split(': ', 1)[1].strip() if ': ' in line else ''
    if status is None:
        return 'no-run', '%s: no result line' % name
    if status == 'PASS':
        return 'pass', ''
    if 'wall-clock time-out' in detail:
        return 'timeout', '%s: wall-clock time-out' % name
    return 'fail', ('%s: %s' % (name, detail))[:200]


def run_test(test, folder, log, deadline, every=False):
    """Returns (outcome, note) with outcome pass, fail, no-build or timeout."""
    if test.startswith(TOP + ':'):
        return run_top(test, folder, log, deadline, every)
    makefile = makefile_of(test)
    if not os.path.exists(os.path.join(folder, makefile)):
        return 'no-run', '%s is missing' % makefile

    settings = COPY_SETTINGS + unit_settings(test)
    if unit_target(test) == 'test-lib':
        for step in LIB_STEPS:
            start = os.path.getsize(log) if os.path.exists(log) else 0
            status = run_command(['make', '-f', makefile] + settings + [step], folder, log,
                                 deadline, 'run' if step == LIB_STEPS[-1] else 'build')
            if status == 'timeout':
                return 'timeout', step
            if status != 0:
                if step == LIB_STEPS[0] and not os.path.exists(os.path.join(folder, LIB_BINARY)):
                    return 'no-build', step
                # The four-state step compiles and runs in one call, so a
                # failure counts as a kill only once the testbench has run
                if step == LIB_STEPS[-1] and not lib_ran(log, start):
                    return 'no-build', step
                return 'fail', first_failure(log) or step
        return 'pass', ''

    targets = build_targets(test, folder)
    status = run_command(['make', '-f', makefile] + settings + targets, folder, log, deadline)
    if status == 'timeout':
        return 'timeout', 'build'
    if status != 0:
        return 'no-build', 'build'
    status = run_command(['make', '-f', makefile] + settings + [unit_target(test)], folder, log,
                         deadline, 'run')
    if status == 'timeout':
        return 'timeout', 'run'
    if status != 0:
        return 'fail', first_failure(log)
    return 'pass', ''


def lib_ran(log, start):
    """True when the wrapper testbench printed a result after offset start."""
    with open(log, errors='replace') as handle:
        handle.seek(start)
        return any(re.match(r'(PASS|FAIL) |test-lib: ', line) for line in handle)


def first_failure(log):
    with open(log, errors='replace') as handle:
        for text in handle:
            if text.startswith('FAIL '):
                return text.strip()
    return ''


# =============================================================================
# One mutant
# =============================================================================

def spaced(text):
    # Lines are compared with their runs of blanks collapsed, because a
    # formatter that realigns a declaration leaves its line standing
    return ' '.join(text.split())


def apply_mutant(row, folder):
    """Edits the copy; returns the line used and the lines that hold the old text."""
    path = os.path.join(folder, row['file'])
    if not os.path.exists(path):
        return None, []
    with open(path) as handle:
        lines = handle.read().split('\n')
    number = int(row['line'])
    old = spaced(row['old'])
    if not (1 <= number <= len(lines) and spaced(lines[number - 1]) == old):
        # A moved line is followed only where its text is unique in the file
        matches = [index + 1 for index, text in enumerate(lines) if spaced(text) == old]
        if len(matches) != 1:
            return None, matches
        number = matches[0]
    text = lines[number - 1]
    indent = text[:len(text) - len(text.lstrip())]
    lines[number - 1] = indent + row['new']
    with open(path, 'w') as handle:
        handle.write('\n'.join(lines))
    return number, [number]


def run_mutant(row, timeout):
    folder = os.path.join(OUT, row['id'])
    log = os.path.abspath(os.path.join(folder + '.log'))
    if os.path.exists(log):
        os.remove(log)
    account.cpu = {}
    start = time.time()
    make_copy(folder, COPIED_TOP if row['test'].startswith(TOP + ':') else COPIED)
    line, matches = apply_mutant(row, folder)
    if line is None:
        shutil.rmtree(folder)
        if matches:
            return 'not run', 0, 'line moved and old text found at lines %s' % ' '.join(
                str(match) for match in matches)
        return 'gone', 0, 'old text not found in %s' % row['file']
    note = '' if line == int(row['line']) else 'applied at line %d' % line
    outcome, detail = run_test(row['test'], folder, log, start + timeout)
    seconds = int(time.time() - start)
    status = {'pass': 'survived', 'fail': 'killed', 'no-build': 'no-build',
              'timeout': 'timeout', 'no-run': 'not run'}[outcome]
    if detail:
        note = '; '.join(part for part in (note, detail) if part)
    return status, seconds, note


def old_text_present(row):
    if source_commit:
        result = subprocess.run(['git', 'show', '%s:%s' % (source_commit, row['file'])],
                                capture_output=True, text=True)
        text = result.stdout if result.returncode == 0 else ''
    elif os.path.exists(os.path.join(ROOT, row['file'])):
        with open(os.path.join(ROOT, row['file'])) as handle:
            text = handle.read()
    else:
        text = ''
    old = spaced(row['old'])
    return any(spaced(line) == old for line in text.split('\n'))


def baseline_name(test):
    if test.startswith(TOP + ':'):
        return 'base-top'
    return 'base-' + re.sub(r'[^A-Za-z0-9]+', '-', test[len('test-'):]).strip('-')


def run_baseline(test, timeout):
    folder = os.path.join(OUT, baseline_name(test))
    log = os.path.abspath(folder + '.log')
    if os.path.exists(log):
        os.remove(log)
    account.cpu = {}
    start = time.time()
    make_copy(folder, COPIED_TOP if test.startswith(TOP + ':') else COPIED)
    outcome, detail = run_test(test, folder, log, start + timeout, every=True)
    return outcome, int(time.time() - start), detail, dict(account.cpu)


# =============================================================================
# Main
# =============================================================================

def write_results(results):
    with open(RESULTS, 'w') as handle:
        handle.write('\t'.join(RESULT_COLUMNS) + '\n')
        for result in results:
            handle.write('\t'.join(str(result[column]) for column in RESULT_COLUMNS) + '\n')


def record(header, rows):
    # Copies the outcomes of the last run into the table's status column
    if not os.path.exists(RESULTS):
        sys.exit('run.py: %s is missing, so there is nothing to record' % RESULTS)
    outcome = {}
    with open(RESULTS) as handle:
        names = handle.readline().rstrip('\n').split('\t')
        for text in handle:
            result = dict(zip(names, text.rstrip('\n').split('\t')))
            outcome[result['id']] = result['status']
    changed = 0
    for row in rows:
        status = outcome.get(row['id'])
        if status is None or status == 'not run':
            continue
        if waived(row) and status == 'survived':
            continue
        if row['status'] != status:
            row['status'] = status
            changed += 1
    write_table(header, rows)
    print('run.py: %d statuses recorded in %s' % (changed, TABLE))


def main():
    parser = argparse.ArgumentParser(description='Run the mutants of the table.')
    parser.add_argument('--units', nargs='+', help='run only the rows of these units')
    parser.add_argument('--ids', nargs='+', help='run only these rows')
    parser.add_argument('--jobs', type=int, default=2, help='mutants run at once')
    parser.add_argument('--factor', type=float, default=4.0,
                        help='time-out as a multiple of the unmutated run')
    parser.add_argument('--min-timeout', type=int, default=1200,
                        help='shortest time-out in seconds')
    parser.add_argument('--keep', action='store_true', help='keep the build folders')
    parser.add_argument('--commit', help='copy the tree of this commit, not the work tree')
    parser.add_argument('--record', action='store_true',
                        help='write the last results into the table and run nothing')
    parser.add_argument('--build', default='build', help='build folder of the work tree')
    parser.add_argument('--copy-jobs', type=int, default=1,
                        help='compile jobs of each copy')
    args = parser.parse_args()

    global BUILD, OUT, RESULTS, copy_jobs, short_sets
    BUILD = args.build
    OUT = os.path.join(BUILD, 'mutants')
    RESULTS = os.path.join(OUT, 'results.tsv')
    copy_jobs = args.copy_jobs
    build_env['JOBS'] = str(copy_jobs)
    began = time.time()

    os.chdir(ROOT)
    header, rows = read_table()
    signal.signal(signal.SIGTERM, stop_all)
    signal.signal(signal.SIGINT, stop_all)

    global source_commit
    if args.commit:
        source_commit = subprocess.run(['git', 'rev-parse', '--verify', args.commit + '^{commit}'],
                                       capture_output=True, text=True, check=True).stdout.strip()
        say('copies are taken from commit %s' % source_commit)

    if args.record:
        record(header, rows)
        return 0

    waivers = [row for row in rows if waived(row)]
    for row in waivers:
        if not re.match(r'^waived:\s*\S', row['status']):
            sys.exit('run.py: waiver of %s has no reason' % row['id'])
    if len(waivers) > MAX_WAIVERS:
        sys.exit('run.py: %d waivers, at most %d are allowed' % (len(waivers), MAX_WAIVERS))

    chosen = [row for row in rows
              if (not args.units or row['unit'] in args.units)
              and (not args.ids or row['id'] in args.ids)]
    # A row stays out of the count only while its line is gone or its copy
    # does not build. A gone row whose old text stands again is run, and one
    # whose text stands on several lines other than its own fails as not run
    # until the table gives its line.
    back = [row for row in chosen if row['status'] == 'gone' and old_text_present(row)]
    left = [row for row in chosen if row['status'] in OUT_OF_COUNT and row not in back]
    chosen = [row for row in chosen if row not in left]
    for row in back:
        say('%s %-5s %s:%s marked gone, but its old text stands, run again' % (
            row['id'], row['unit'], row['file'], row['line']))
    for row in left:
        say('%s %-5s %s:%s %s, out of the count, not run' % (row['id'], row['unit'], row['file'],
                                                            row['line'], row['status']))
    pending = [row for row in chosen if row['test'] == TOP]
    to_run = [row for row in chosen if row['test'] != TOP]
    unknown = [row for row in to_run
               if unit_target(row['test']) not in TEST_ORDER
               and not row['test'].startswith(TOP + ':')]
    if unknown:
        sys.exit('run.py: unknown catching test in %s' % ', '.join(row['id'] for row in unknown))

    # Top-level rows share one unmutated build that runs every named test,
    # and go first because their builds take longest
    top_names = []
    for row in to_run:
        if row['test'].startswith(TOP + ':'):
            top_names += [run for run in top_runs(row['test']) if run not in top_names]
    top_test = TOP + ':' + ','.join('%s@%d' % run for run in top_names) if top_names else None

    def suite_of(row):
        return top_test if row['test'].startswith(TOP + ':') else row['test']

    def order(row):
        test = suite_of(row)
        return (-1 if test == top_test else TEST_ORDER.index(unit_target(test)), row['id'])

    to_run.sort(key=order)
    set_up_cache()
    if top_test:
        short_sets = short_programs([insns for name, insns in top_runs(top_test)])

    for row in pending:
        say('%s %-5s %s:%s pending top-level test, not run' % (row['id'], row['unit'],
                                                             row['file'], row['line']))

    # A row whose old text is gone needs no unmutated run of its test
    present = [row for row in to_run if old_text_present(row)]

    os.makedirs(OUT, exist_ok=True)
    tests = ([top_test] if top_test else []) + \
        sorted(set(row['test'] for row in present if not row['test'].startswith(TOP + ':')),
               key=lambda test: (TEST_ORDER.index(unit_target(test)), test))
    baseline = {}
    results = {}

    with concurrent.futures.ThreadPoolExecutor(max_workers=max(1, args.jobs)) as pool:
        def job(row):
            if suite_of(row) not in baseline:
                account.cpu = {}
                return run_mutant(row, 0) + ({},)
            outcome, seconds = baseline[suite_of(row)]
            blocked = []
            if row['test'].startswith(TOP + ':') and outcome == 'fail':
                blocked = ['%s@%d %s' % (run + (top_base_failed[run],))
                           for run in top_runs(row['test']) if run in top_base_failed]
                if not blocked:
                    outcome = 'pass'
            if outcome != 'pass':
                return 'not run', 0, 'unmutated %s: %s' % (
                    suite_of(row), '; '.join(blocked) if blocked else outcome), {}
            timeout = max(args.min_timeout, int(args.factor * seconds))
            status, spent, note = run_mutant(row, timeout)
            if status == 'killed' and not args.keep:
                shutil.rmtree(os.path.join(OUT, row['id'], 'build'), ignore_errors=True)
            return status, spent, note, dict(account.cpu)

        # Unmutated runs first, so a failing test can't count as a kill. The
        # rows of a test start as soon as its own unmutated run is done, so
        # that the unit rows fill the cores while the top-level copy builds.
        futures = {}
        for row in to_run:
            if suite_of(row) not in tests:
                futures[pool.submit(job, row)] = row
        base_futures = {pool.submit(run_baseline, test, 4 * 3600): test for test in tests}
        for future in concurrent.futures.as_completed(base_futures):
            test = base_futures[future]
            outcome, seconds, detail, cpu = future.result()
            baseline[test] = (outcome, seconds)
            say('baseline %-10s %s in %d s, CPU %d s build %d s run %s'
                % (test, outcome, seconds, cpu.get('build', 0), cpu.get('run', 0), detail))
            for row in to_run:
                if suite_of(row) == test:
                    futures[pool.submit(job, row)] = row

        for future in concurrent.futures.as_completed(futures):
            row = futures[future]
            try:
                status, seconds, note, cpu = future.result()
            except Exception as error:
                status, seconds, note, cpu = 'not run', 0, 'runner error: %s' % error, {}
            results[row['id']] = {'id': row['id'], 'unit': row['unit'], 'test': row['test'],
                                  'file': row['file'], 'line': row['line'],
                                  'class': row['class'], 'operator': row['operator'],
                                  'status': status, 'seconds': seconds,
                                  'build_cpu': int(cpu.get('build', 0)),
                                  'run_cpu': int(cpu.get('run', 0)), 'note': note}
            say('%s %-5s %-10s %-9s %5d s, CPU %5d s build %5d s run %s'
                % (row['id'], row['unit'], row['test'], status, seconds, cpu.get('build', 0),
                   cpu.get('run', 0), note))

    ordered = [results[row['id']] for row in to_run]
    write_results(ordered)

    counts = {}
    for result in ordered:
        counts[result['status']] = counts.get(result['status'], 0) + 1
    killed = counts.get('killed', 0)
    survived = [result for result in ordered if result['status'] == 'survived']
    open_survivors = [result for result in survived
                      if not waived(next(row for row in rows if row['id'] == result['id']))]
    unresolved = counts.get('timeout', 0) + counts.get('not run', 0)

    print()
    print('mutants: %d run, %d killed, %d survived (%d waived), %d timeout, %d not run, '
          '%d no-build, %d gone, %d pending top-level test, %d out of the count before the run'
          % (len(ordered), killed, len(survived), len(survived) - len(open_survivors),
             counts.get('timeout', 0), counts.get('not run', 0), counts.get('no-build', 0),
             counts.get('gone', 0), len(pending), len(left)))
    for result in survived:
        print('survived %s %s:%s' % (result['id'], result['file'], result['line']))
    out_of_count = counts.get('no-build', 0) + counts.get('gone', 0)
    if out_of_count:
        print('%d rows leave the count (no-build or gone); draw.py --add draws their '
              'replacements' % out_of_count)
    print('results in %s' % RESULTS)
    stats = cache_stats()
    if stats:
        print(stats)
    print('wall time %d s with %d mutants at once on %d cores' % (time.time() - began, args.jobs,
                                                                 len(os.sched_getaffinity(0))))
    usage = resource.getrusage(resource.RUSAGE_CHILDREN)
    print('CPU time %d s (user and system time of every command of the run)'
          % (usage.ru_utime + usage.ru_stime))
    waived_ids = [result['id'] for result in survived if result not in open_survivors]
    if waived_ids:
        print('waived survivors, not counted: %s' % ' '.join(waived_ids))
    print('%d passed, %d failed' % (killed, len(open_survivors) + unresolved))
    return 1 if open_survivors or unresolved else 0


if __name__ == '__main__':
    sys.exit(main())
