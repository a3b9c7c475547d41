#!/usr/bin/env python3
import argparse
import itertools
import os
import queue
import re
import shlex
import shutil
import signal
import subprocess
import sys
import threading
import time
from collections import defaultdict
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parent.parent))
from run_tests import read_tests  # noqa: E402

FAIL_PATTERN = re.compile(r'^(ERROR|FATAL):|%Error|%Fatal|TEST FAILED')
BRANCH_KINDS = {'if', 'elsif', 'else', 'case', 'cond_then', 'cond_else'}
TARGET_PERCENT = 90.0


def read_selection(path, tests):
    by_name = {test['name']: test for test in tests}
    selection = []
    left_out = {}
    for number, line in enumerate(path.read_text().splitlines(), 1):
        fields = line.split('#', 1)[0].split(None, 2)
        if not fields:
            continue
        if fields[0] not in by_name:
            sys.exit(f'{path}:{number}: {fields[0]} is not a test of dv/tests.list')
        if len(fields) > 1 and fields[1] == '-':
            if len(fields) != 3:
                sys.exit(f'{path}:{number}: a test left out with - needs its reason')
            left_out[fields[0]] = fields[2].strip()
            continue
        if len(fields) > 2 or (len(fields) == 2 and not re.fullmatch(r'\d+(,\d+)*', fields[1])):
            sys.exit(f'{path}:{number}: expected a test of dv/tests.list and an optional seed list')
        test = by_name[fields[0]]
        seeds = [int(seed) for seed in fields[1].split(',')] if len(fields) == 2 else test['seeds']
        selection.append((test, seeds))
    return selection, left_out


def read_file_list(path, seen=None):
    seen = set() if seen is None else seen
    for line in Path(path).read_text().splitlines():
        line = line.split('//', 1)[0].strip()
        if not line or line.startswith('+'):
            continue
        if line.startswith('-f '):
            read_file_list(line[3:].strip(), seen)
        else:
            seen.add(line)
    return seen


def read_exclusions(path):
    exclusions = {}
    for number, line in enumerate(path.read_text().splitlines(), 1):
        text = line.split('#', 1)[0].strip()
        if not text:
            continue
        fields = text.split(None, 1)
        match = re.fullmatch(r'([^:\s]+)(?::(\d+))?', fields[0])
        if not match or len(fields) != 2:
            sys.exit(f'{path}:{number}: expected FILE or FILE:LINE and a reason')
        exclusions[(match[1], int(match[2]) if match[2] else None)] = fields[1]
    return exclusions


def read_points(path):
    points = []
    with open(path, errors='replace') as data:
        for number, line in enumerate(data, 1):
            if line.startswith('#') or not line.strip():
                continue
            match = re.fullmatch(r"C '(.*)' (\d+)", line.rstrip('\n'))
            items = [item.split('\x02', 1) for item in match[1].split('\x01') if item] if match else []
            if not items or any(len(item) != 2 for item in items):
                sys.exit(f'{path}:{number}: unparsed coverage line')
            fields = dict(items)
            if not {'f', 'l', 't'} <= fields.keys():
                sys.exit(f'{path}:{number}: coverage point without file, line or type')
            fields['count'] = int(match[2])
            points.append(fields)
    return points


ACTIVE = set()


def stop_children(signum, frame):
    for process in list(ACTIVE):
        os.killpg(process.pid, signal.SIGKILL)
    sys.exit(f'coverage: stopped by signal {signum}')


def killable_run(command, log, timeout, cwd):
    with open(log, 'w') as output:
        process = subprocess.Popen(command, cwd=cwd, stdin=subprocess.DEVNULL, stdout=output,
                                   stderr=subprocess.STDOUT, start_new_session=True)
        ACTIVE.add(process)
        try:
            return process.wait(timeout=timeout)
        except subprocess.TimeoutExpired:
            os.killpg(process.pid, signal.SIGKILL)
            process.wait()
            return None
        finally:
            ACTIVE.discard(process)


def build(workdir, bench, args, root):
    top, files, csources = bench
    shutil.rmtree(workdir, ignore_errors=True)
    workdir.mkdir(parents=True)
    verilate = shlex.split(os.environ['COV_VERILATE']) + [
        '--top-module', top, '-Mdir', str(workdir), '-o', f'V{top}', '-f', files] + list(csources)
    make = shlex.split(os.environ['COV_MAKE']) + ['-C', str(workdir), '-f', f'V{top}.mk'] + \
        shlex.split(os.environ['COV_MAKE_TAIL'])
    for step, command in (('verilate', verilate), ('compile', make)):
        code = killable_run(command, workdir / f'{step}.log', args.build_timeout, root)
        if code != 0:
            detail = 'time-out' if code is None else f'exit code {code}'
            return f'{step} failed: {detail} ({workdir}/{step}.log)'
    return ''


def run(workdir, top, test, seed, args, root):
    log = workdir / f"{test['name']}.{seed}.log"
    data = workdir / f"{test['name']}.{seed}.dat"
    plusargs = ['+' + arg for arg in test['plusargs']]
    if not any(arg.startswith('+seed=') for arg in plusargs):
        plusargs.append(f'+seed={seed}')
    command = [str(workdir / f'V{top}'), f'+verilator+seed+{seed}', '+verilator+rand+reset+2',
               f'+verilator+coverage+file+{data}'] + plusargs
    began = time.monotonic()
    code = killable_run(command, log, args.timeout, root)
    elapsed = time.monotonic() - began
    lines = log.read_text(errors='replace').splitlines()
    failures = [line for line in lines if FAIL_PATTERN.search(line)]
    if code is None:
        return 'TIMEOUT', f'no end after {args.timeout:.0f} s ({log})', elapsed, None
    if failures:
        return 'FAIL', f'{failures[0].strip()} ({log})', elapsed, None
    if code != 0 or 'TEST PASSED' not in (line.strip() for line in lines):
        return 'FAIL', f'exit code {code}, no TEST PASSED ({log})', elapsed, None
    if not data.is_file():
        return 'ERROR', f'no coverage data ({log})', elapsed, None
    return 'PASS', '', elapsed, str(data)


def build_and_run(benches, args, root):
    results = []
    lock = threading.Lock()
    tasks = queue.PriorityQueue()
    order = itertools.count()

    def report(result, name, seed, detail, elapsed, data):
        with lock:
            results.append((result, name, seed, detail, elapsed, data))
            print(f'{result:7} {name} seed={seed} {elapsed:.1f} s {detail}'.rstrip(), flush=True)

    def run_task(workdir, top, test, seed):
        try:
            result, detail, elapsed, data = run(workdir, top, test, seed, args, root)
        except OSError as error:
            result, detail, elapsed, data = 'ERROR', str(error), 0.0, None
        report(result, test['name'], seed, detail, elapsed, data)

    # the runs of a bench go ahead of the builds of the benches after it
    def build_task(number, bench, runs):
        workdir = (args.build / f'{number:02d}.{bench[0]}').resolve()
        began = time.monotonic()
        try:
            error = build(workdir, bench, args, root)
        except OSError as failure:
            error = str(failure)
        print(f'built {bench[0]} ({bench[1]}) in {time.monotonic() - began:.0f} s {error}'.rstrip(), flush=True)
        for test, seed in runs:
            if error:
                report('ERROR', test['name'], seed, error, 0.0, None)
            else:
                tasks.put(((number, 0), next(order), run_task, (workdir, bench[0], test, seed)))

    def worker():
        while True:
            _, _, function, arguments = tasks.get()
            try:
                if function is None:
                    return
                function(*arguments)
            finally:
                tasks.task_done()

    for number, (bench, runs) in enumerate(benches.items()):
        tasks.put(((number, 1), next(order), build_task, (number, bench, runs)))
    workers = [threading.Thread(target=worker, daemon=True) for _ in range(max(args.jobs, 1))]
    for thread in workers:
        thread.start()
    tasks.join()
    for thread in workers:
        tasks.put(((len(benches), 2), next(order), None, ()))
    for thread in workers:
        thread.join()
    return results


def span_lines(span):
    numbers = set()
    for part in str(span).split(','):
        first, _, last = part.partition('-')
        numbers.update(range(int(first), int(last or first) + 1))
    return numbers


def percent(hit, total):
    return 100.0 * hit / total if total else 0.0


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument('--root', default='.')
    parser.add_argument('--build', default='build/coverage', type=Path)
    parser.add_argument('--selection', default='dv/coverage/tests.list', type=Path)
    parser.add_argument('--exclusions', default='dv/coverage/exclusions', type=Path)
    parser.add_argument('--file-list', default='rtl/full.f')
    parser.add_argument('--jobs', type=int, default=4, help='builds and runs at once')
    parser.add_argument('--timeout', type=float, default=900.0, help='seconds for each run')
    parser.add_argument('--build-timeout', type=float, default=1800.0, help='seconds for each build step')
    parser.add_argument('--no-run', action='store_true', help='merge the data already in the build folder')
    args = parser.parse_args()

    for variable in ('COV_VERILATE', 'COV_MAKE', 'COV_MAKE_TAIL'):
        if variable not in os.environ and not args.no_run:
            sys.exit(f'{variable} is not set: run make coverage')
    root = Path(args.root).resolve()
    os.chdir(root)
    tests = read_tests(Path('dv/tests.list'))
    selection, left_out = read_selection(args.selection, tests)
    exclusions = read_exclusions(args.exclusions)
    rtl_files = read_file_list(args.file_list)
    args.build.mkdir(parents=True, exist_ok=True)

    for name, reason in left_out.items():
        print(f'left out: {name} ({reason})')

    # group the runs by testbench build, longest first as listed
    benches = {}
    for test, seeds in selection:
        bench = (test['top'], test['files'], tuple(test['csources']))
        benches.setdefault(bench, []).extend((test, seed) for seed in seeds)

    if args.no_run:
        results = [('PASS', path.stem, 0, '', 0.0, str(path)) for path in sorted(args.build.glob('*/*.dat'))
                   if not path.name.endswith('__verFiles.dat')]
        print(f'coverage: {len(results)} data files merged, no build or run')
    else:
        signal.signal(signal.SIGTERM, stop_children)
        results = build_and_run(benches, args, root)
        if len(results) != sum(len(runs) for runs in benches.values()):
            print('coverage: a build or run ended without a result')
            return 1
    failed = [result for result in results if result[0] != 'PASS']
    data_files = [result[5] for result in results if result[0] == 'PASS']
    if not data_files:
        print('coverage: no run passed')
        return 1

    # merge and annotate
    merged = args.build / 'merged.dat'
    for command in (['verilator_coverage', '--write', str(merged)] + data_files,
                    ['verilator_coverage', '--write-info', str(args.build / 'merged.info'), str(merged)],
                    ['verilator_coverage', '--annotate', str(args.build / 'annotated'), '--annotate-min', '1',
                     str(merged)]):
        if subprocess.run(command, stdout=subprocess.DEVNULL).returncode != 0:
            print(f"coverage: {' '.join(command[:2])} failed")
            return 1

    # fold every instance and parameter set of a point into one
    arms = defaultdict(lambda: [0, None])
    covers = defaultdict(int)
    for point in read_points(merged):
        kind = point.get('t')
        if kind == 'user' and point['f'].startswith('dv/checkers/'):
            covers[(point['f'], int(point['l']), point.get('o', ''))] += point['count']
        elif kind in ('line', 'branch') and point['f'] in rtl_files:
            key = (point['f'], int(point['l']), point.get('n', ''), kind, point.get('o', ''))
            arms[key][0] += point['count']
            arms[key][1] = point.get('S', point['l'])

    used = set()
    line_hits = {}
    branches = {}
    for (path, line, column, kind, label), (count, span) in arms.items():
        excluded = [key for key in ((path, line), (path, None)) if key in exclusions]
        if excluded:
            used.update(excluded)
            continue
        for number in {line} | span_lines(span):
            line_hits[(path, number)] = line_hits.get((path, number), False) or count > 0
        if kind == 'branch' or label in BRANCH_KINDS:
            branches[(path, line, column, label)] = count > 0
    unseen = sorted(rtl_files - {path for path, _, _, _, _ in arms})
    used.update((path, None) for path in unseen if (path, None) in exclusions)
    stale = sorted(set(exclusions) - used, key=str)

    report = [f'{path}:{line} line not run' for (path, line), hit in sorted(line_hits.items()) if not hit]
    report += [f'{path}:{line} {label} (column {column}) not taken'
               for (path, line, column, label), hit in sorted(branches.items()) if not hit]
    report += [f'{path}:{line} cover point {name or "(unnamed)"} not hit'
               for (path, line, name), count in sorted(covers.items()) if count == 0]
    (args.build / 'misses.txt').write_text(''.join(entry + '\n' for entry in report))

    lines_hit = sum(line_hits.values())
    branches_hit = sum(branches.values())
    line_percent = percent(lines_hit, len(line_hits))
    branch_percent = percent(branches_hit, len(branches))
    print(f'cover points: {sum(1 for count in covers.values() if count)} of {len(covers)} hit')
    for (path, line, name), count in sorted(covers.items()):
        print(f"  {'hit' if count else 'NOT HIT':7} {count:>9} {path}:{line} {name}")
    print(f'lines: {lines_hit} of {len(line_hits)} ({line_percent:.1f}%)')
    print(f'branches: {branches_hit} of {len(branches)} ({branch_percent:.1f}%)')
    print(f'exclusions: {len(used)} applied; misses in {args.build / "misses.txt"}, '
          f'annotated sources in {args.build / "annotated"}')

    status = 0
    if failed:
        print(f'coverage: {len(failed)} of {len(results)} runs did not pass, so the figures are partial')
        status = 1
    for path in unseen:
        if (path, None) not in exclusions:
            print(f'coverage: {path} has no coverage point and no exclusion')
            status = 1
    if args.no_run:
        status = 1
    for path, line in stale:
        print(f"coverage: exclusion {path}{'' if line is None else f':{line}'} names no coverage point")
        status = 1
    if not covers or any(count == 0 for count in covers.values()):
        print('coverage: a cover point was not hit')
        status = 1
    if line_percent < TARGET_PERCENT or branch_percent < TARGET_PERCENT:
        print(f'coverage: below {TARGET_PERCENT:.0f}% of lines or branches')
        status = 1
    return status


if __name__ == '__main__':
    sys.exit(main())
