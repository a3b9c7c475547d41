#!/usr/bin/env python3
"""Check that a synthesis run left every report, and print its figures."""
import sys
from pathlib import Path

REPORTS = ('results.rpt', 'cells.rpt', 'area.rpt', 'memories.rpt', 'wns.rpt', 'tns.rpt',
           'endpoints.rpt', 'paths.rpt', 'estimate.rpt', 'summary.txt')
FIGURES = ('cells', 'registers', 'area', 'setup_wns', 'setup_tns', 'estimate_slack')


def main():
    if len(sys.argv) != 2:
        sys.exit('usage: check_reports.py REPORT_DIR')
    folder = Path(sys.argv[1])
    errors = []

    for name in REPORTS:
        path = folder / name
        if not path.is_file() or path.stat().st_size == 0:
            errors.append(f'{path}: missing or empty')

    figures = {}
    macros = {}
    summary = folder / 'summary.txt'
    if summary.is_file():
        for number, line in enumerate(summary.read_text().splitlines(), 1):
            words = line.split()
            try:
                if len(words) == 3 and words[0] == 'macro':
                    macros[words[1]] = int(words[2])
                elif len(words) == 2 and words[0] in FIGURES:
                    figures[words[0]] = float(words[1])
                else:
                    raise ValueError
            except ValueError:
                errors.append(f'{summary}:{number}: cannot parse "{line}"')

    for name in FIGURES:
        if name not in figures:
            errors.append(f'{summary}: no {name} figure')
    if not macros:
        errors.append(f'{summary}: no macro counts')

    for error in errors:
        print(error)
    if errors:
        sys.exit(1)

    print(f"cells             {figures['cells']:.0f}")
    print(f"registers         {figures['registers']:.0f}")
    print(f"area (um2)        {figures['area']:.1f}")
    for name, count in sorted(macros.items()):
        print(f'macro             {name} x {count}')
    print(f"setup WNS (ps)    {figures['setup_wns']:.1f}  ideal clocks, wires by fan-out")
    print(f"setup TNS (ps)    {figures['setup_tns']:.1f}  ideal clocks, wires by fan-out")
    print(f"estimate (ps)     {figures['estimate_slack']:.1f}  worst slack with layout estimate")


if __name__ == '__main__':
    main()
