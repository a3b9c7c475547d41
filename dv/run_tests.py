#!/usr/bin/env python3
import argparse
import os
import re
import shlex
import shutil
import signal
import subprocess
import sys
import time
from concurrent.futures import ThreadPoolExecutor, as_completed
from pathlib import Path

FIGURE_VERDICT = re.compile(r'^FIGURE ([a-z0-9_]+)\b.*: (PASS|FAIL)$')
FIGURES_MISSED = re.compile(r'TEST FAILED: figures missed: ([a-z0-9_]+(?: [a-z0-9_]+)*)$')


def read_tests(path):
    tests = []
    for number, line in enumerate(path.read_text().splitlines(), 1):
        fields = line.split('#', 1)[0].split()
        if not fields:
            continue
        if len(fields) != 6:
            sys.exit(f'{path}:{number}: expected 6 fields, found {len(fields)}')
        name, top, files, csources, plusargs, seeds = fields
        if not re.fullmatch(r'\d+(,\d+)*', seeds):
            sys.exit(f'{path}:{number}: bad seed list {seeds}')
        if name in {test['name'] for test in tests}:
            sys.exit(f'{path}:{number}: {name} is listed twice')
        tests.append({
            'name': name,
            'top': top,
            'files': files,
            'csources': [] if csources == '-' else csources.split(','),
            'plusargs': [] if plusargs == '-' else plusargs.split(','),
            'seeds': [int(seed) for seed in seeds.split(',')],
        })
    return tests


def read_known_issues(path):
    """Listed figures by test: {test: {figure: reason}}."""
    known = {}
    if path is None:
        return known
    for number, line in enumerate(path.read_text().splitlines(), 1):
        text = line.split('#', 1)[0].strip()
        if not text:
            continue
        fields = text.split(None, 1)
        match = re.fullmatch(r'([^/\s]+)/([a-z0-9_]+)', fields[0])
        if len(fields) != 2 or not match:
            sys.exit(f'{path}:{number}: a known issue needs TEST/FIGURE and a reason')
        if match[2] in known.get(match[1], {}):
            sys.exit(f'{path}:{number}: {fields[0]} is listed twice')
        known.setdefault(match[1], {})[match[2]] = fields[1]
    return known


def figure_verdicts(lines):
    verdicts = {}
    for line in lines:
        match = FIGURE_VERDICT.match(line.strip())
        if match:
            verdicts[match[1]] = 'FAIL' if 'FAIL' in (verdicts.get(match[1]), match[2]) else 'PASS'
    return verdicts


def judge_listed(result, failures, lines, listed):
    """The verdict of a run of a test with listed figures, a note, and the listed misses.

    A failed run is a known issue only when its one failure line names the
    missed figures, every missed figure has its FAIL verdict line, and all of
    them are listed. A time-out, a build error, a crash, an assertion or an
    unlisted miss stays a failure.
    """
    verdicts = figure_verdicts(lines)
    unreported = sorted(set(listed) - set(verdicts))
    passing = sorted(key for key in listed if verdicts.get(key) == 'PASS')
    if result == 'PASS':
        if unreported:
            return 'FAIL', f"no verdict line for listed figure {' '.join(unreported)}", []
        return 'PASS', f"listed figure {' '.join(passing)} now passes", []
    if result != 'FAIL' or len(failures) != 1:
        return result, '', []
    named = FIGURES_MISSED.search(failures[0].strip())
    missed = set(named[1].split()) if named else set()
    failed = {key for key, verdict in verdicts.items() if verdict == 'FAIL'}
    if not missed or missed != failed:
        return result, '', []
    if not missed <= set(listed):
        return result, f"unlisted figure missed: {' '.join(sorted(missed - set(listed)))}", []
    note = f"listed figure {' '.join(passing)} now passes" if passing else ''
    return 'KNOWN', note, sorted(missed)


def link_sources(root, build, workdir):
    """Link the top-level entries of the source tree into a run's folder.

    The simulator runs in that folder and writes its work files there, so
    they stay in the build folder while the file lists' paths still resolve.
    """
    build = build.resolve()
    for entry in sorted(root.iterdir()):
        if entry.name.startswith('.'):
            continue
        target = entry.resolve()
        if target == build or target in build.parents:
            continue
        (workdir / entry.name).symlink_to(target)


def run_one(test, seed, root, build, timeout, simulator):
    workdir = build / f"{test['name']}.{seed}"
    shutil.rmtree(workdir, ignore_errors=True)
    workdir.mkdir(parents=True)
    log = workdir / 'sim.log'
    status = workdir / 'status'

    missing = [name for name in [test['files']] + test['csources'] if not (root / name).is_file()]
    if missing:
        return 'ERROR', f"missing {' '.join(missing)}", 0.0, [], []
    try:
        link_sources(root, build, workdir)
    except OSError as error:
        return 'ERROR', f'cannot link the sources into {workdir}: {error}', 0.0, [], []

    plusargs = [arg if arg.startswith('+') else '+' + arg for arg in test['plusargs']]
    if not any(arg.startswith('+seed=') for arg in plusargs):
        plusargs.append(f'+seed={seed}')
    command = simulator['run'].format(
        top=test['top'],
        seed=seed,
        files=test['files'],
        csources=' '.join(test['csources']),
        plusargs=' '.join(shlex.quote(arg) for arg in plusargs),
        status=status.resolve(),
        workdir=workdir.resolve(),
    )

    start = time.monotonic()
    with open(log, 'w') as output:
        try:
            process = subprocess.Popen(shlex.split(command), cwd=workdir, stdin=subprocess.DEVNULL,
                                       stdout=output, stderr=subprocess.STDOUT, start_new_session=True)
        except OSError as error:
            return 'ERROR', str(error), 0.0, [], []
        try:
            code = process.wait(timeout=timeout)
        except subprocess.TimeoutExpired:
            os.killpg(process.pid, signal.SIGKILL)
            process.wait()
            return 'TIMEOUT', f'no end after {timeout} s ({log})', time.monotonic() - start, [], []
    elapsed = time.monotonic() - start

    state = status.read_text().strip() if status.is_file() else ''
    if not re.search(simulator['ran'], state, re.M):
        first = state.splitlines()[0] if state else 'no status'
        return 'ERROR', f'did not build or run: {first} ({log})', elapsed, [], []

    lines = log.read_text(errors='replace').splitlines()
    failures = [line for line in lines if re.search(simulator['fail'], line) or 'TEST FAILED' in line]
    if failures:
        return 'FAIL', f'{failures[0].strip()} ({log})', elapsed, failures, lines
    if code != 0:
        return 'FAIL', f'exit code {code} ({log})', elapsed, [], []
    if not any(line.strip() == 'TEST PASSED' for line in lines):
        return 'FAIL', f'no TEST PASSED line ({log})', elapsed, [], []
    return 'PASS', '', elapsed, [], lines


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument('--root', default='.')
    parser.add_argument('--list', default='dv/tests.list')
    parser.add_argument('--known-issues', default='dv/known_issues.list',
                        help="'-' for none")
    parser.add_argument('--build', default='build/test')
    parser.add_argument('--only', default='', help='comma-separated test names')
    parser.add_argument('--jobs', type=int, default=min(os.cpu_count() or 1, 8))
    parser.add_argument('--timeout', type=float, default=300.0, help='seconds for each run')
    args = parser.parse_args()

    try:
        simulator = {key: os.environ['SIM_' + key.upper()] for key in ('run', 'ran', 'fail')}
    except KeyError as missing:
        sys.exit(f'{missing} is not set: run the tests through make')

    root = Path(args.root)
    tests = read_tests(root / args.list)
    known = read_known_issues(None if args.known_issues == '-' else root / args.known_issues)
    if args.only:
        wanted = args.only.split(',')
        unknown = [name for name in wanted if name not in {test['name'] for test in tests}]
        if unknown:
            sys.exit(f"not in {args.list}: {' '.join(unknown)}")
        tests = [test for test in tests if test['name'] in wanted]
    else:
        for name in sorted(set(known) - {test['name'] for test in tests}):
            print(f"note: known issue {', '.join(f'{name}/{key}' for key in known[name])} names no test in "
                  f'{args.list}')

    runs = [(test, seed) for test in tests for seed in test['seeds']]
    passed = failed = 0
    known_lines = []
    with ThreadPoolExecutor(max_workers=max(args.jobs, 1)) as pool:
        futures = {pool.submit(run_one, test, seed, root, Path(args.build), args.timeout, simulator):
                   (test, seed) for test, seed in runs}
        for future in as_completed(futures):
            test, seed = futures[future]
            result, detail, elapsed, failures, lines = future.result()
            name = test['name']
            note = ''
            if name in known:
                result, note, missed = judge_listed(result, failures, lines, known[name])
                for key in missed:
                    known_lines.append(f'known issue: {name}/{key} seed={seed}: {known[name][key]}')
                if missed:
                    detail = f"{detail} (known issue: {' '.join(missed)})"
            line = f"{'FAIL' if result == 'KNOWN' else result:7} {name} seed={seed} {elapsed:.1f} s {detail}".rstrip()
            if note:
                line += f' ({note})'
            if result == 'PASS':
                passed += 1
            elif result != 'KNOWN':
                failed += 1
            print(line, flush=True)

    for line in sorted(known_lines):
        print(line)
    if not runs:
        print(f'no tests in {args.list}')
    print(f'{passed} passed, {failed} failed')
    return 0 if runs and failed == 0 else 1


if __name__ == '__main__':
    sys.exit(main())
