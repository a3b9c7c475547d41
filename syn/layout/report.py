#!/usr/bin/env python3
"""Check the layout flow's reports and print the figures of the layout build."""
import json
import re
import sys
from pathlib import Path

PLATFORM = 'asap7'
VARIANT = 'base'
CORNERS = ('WC', 'BC')
CORNER_LINE = re.compile(r'^(\w+) (max|min) worst (-?[0-9.]+) total (-?[0-9.]+)$')
ASYNC_LINE = re.compile(r'^(\w+) (\w+) (max|min) endpoint (\S+) arrival (-?[0-9.]+) required (-?[0-9.]+) '
                        r'slack (-?[0-9.]+)$')
# each asynchronous pin and the first flop of its synchronizer
ASYNC_PINS = {
    'rst_n': re.compile(r'u_rst_sync\W+meta_reg'),
    'time_mark': re.compile(r'u_time_mark_sync\W+meta_reg'),
}
FINISH_KEYS = {
    'cells': 'finish__design__instance__count__stdcell',
    'taps': 'finish__design__instance__count__class:tap_cell',
    'macros': 'finish__design__instance__count__macros',
    'area': 'finish__design__instance__area',
    'stdcell_area': 'finish__design__instance__area__stdcell',
    'utilization': 'finish__design__instance__utilization',
    'core_area': 'finish__design__core__area',
    'die_area': 'finish__design__die__area',
}
ROUTE_KEYS = {
    'nets': 'detailedroute__route__net',
    'drc': 'detailedroute__route__drc_errors',
    'wirelength': 'detailedroute__route__wirelength',
}


class ReportError(Exception):
    pass


def read_metrics(path, keys):
    if not path.is_file():
        raise ReportError(f'{path}: missing')
    try:
        metrics = json.loads(path.read_text())
    except ValueError as error:
        raise ReportError(f'{path}: cannot parse ({error})') from error
    figures = {}
    for name, key in keys.items():
        if key not in metrics:
            raise ReportError(f'{path}: no {key}')
        try:
            figures[name] = float(metrics[key])
        except (TypeError, ValueError) as error:
            raise ReportError(f'{path}: {key} is not a number') from error
    return figures


def read_corners(path):
    if not path.is_file():
        raise ReportError(f'{path}: missing')
    slacks = {}
    for number, line in enumerate(path.read_text().splitlines(), 1):
        match = CORNER_LINE.match(line.strip())
        if not match:
            raise ReportError(f'{path}:{number}: cannot parse "{line}"')
        corner, check, worst, total = match.groups()
        slacks[corner, check] = (float(worst), float(total))
    for corner in CORNERS:
        for check in ('max', 'min'):
            if (corner, check) not in slacks:
                raise ReportError(f'{path}: no {check} slack at corner {corner}')
    return slacks


def read_async(path):
    if not path.is_file():
        raise ReportError(f'{path}: missing')
    paths = {}
    for number, line in enumerate(path.read_text().splitlines(), 1):
        match = ASYNC_LINE.match(line.strip())
        if not match:
            raise ReportError(f'{path}:{number}: cannot parse "{line}"')
        corner, port, check, endpoint, arrival, required, slack = match.groups()
        if port not in ASYNC_PINS:
            raise ReportError(f'{path}:{number}: unknown pin {port}')
        if (corner, port, check) in paths:
            raise ReportError(f'{path}:{number}: {port} reaches a second endpoint {endpoint}')
        if not ASYNC_PINS[port].search(endpoint):
            raise ReportError(f'{path}:{number}: {port} ends at {endpoint}, not at its synchronizer')
        paths[corner, port, check] = (endpoint, float(arrival), float(required), float(slack))
    for corner in CORNERS:
        for port in ASYNC_PINS:
            for check in ('max', 'min'):
                if (corner, port, check) not in paths:
                    raise ReportError(f'{path}: no {check} path from {port} at corner {corner}')
    return paths


def count_drc(path):
    # one 'violation type' line per violation; the router leaves the file empty when there is none
    if not path.is_file():
        raise ReportError(f'{path}: missing')
    return sum(1 for line in path.read_text().splitlines() if line.startswith('violation type'))


def main():
    if len(sys.argv) != 3:
        sys.exit('usage: report.py FLOW_WORK_DIR TOP')
    work = Path(sys.argv[1])
    top = sys.argv[2]
    logs = work / 'logs' / PLATFORM / top / VARIANT
    reports = work / 'reports' / PLATFORM / top / VARIANT
    results = work / 'results' / PLATFORM / top / VARIANT

    try:
        for name in ('6_final.v', '6_final.def', '6_final.gds'):
            if not (results / name).is_file():
                raise ReportError(f'{results / name}: missing')
        finish = read_metrics(logs / '6_report.json', FINISH_KEYS)
        route = read_metrics(logs / '5_2_route.json', ROUTE_KEYS)
        slacks = read_corners(reports / '6_corners.rpt')
        async_paths = read_async(reports / '6_async_pins.rpt')
        drc = count_drc(reports / '5_route_drc.rpt')
    except ReportError as error:
        print(f'report.py: {error}')
        return 1

    print(f"standard cells    {finish['cells']:.0f}, of them {finish['taps']:.0f} tap cells, fill not counted")
    print(f"macros            {finish['macros']:.0f}")
    print(f"area (um2)        {finish['area']:.1f}, standard cells {finish['stdcell_area']:.1f}")
    print(f"die, core (um2)   {finish['die_area']:.1f}, {finish['core_area']:.1f}")
    print(f"utilization       {100 * finish['utilization']:.1f} %")
    print(f"routed nets       {route['nets']:.0f}")
    print(f"wire length (um)  {route['wirelength']:.0f}")
    print(f"router DRC        {route['drc']:.0f} ({drc} in 5_route_drc.rpt)")
    failed = []
    for corner in CORNERS:
        for check, name in (('max', 'setup'), ('min', 'hold')):
            worst, total = slacks[corner, check]
            print(f'{corner} {name:5}          worst {worst:9.2f} ps  total {total:11.2f} ps')
            if worst < 0:
                failed.append(f'{name} at {corner}')
    for corner in CORNERS:
        for port in ASYNC_PINS:
            for check in ('max', 'min'):
                endpoint, arrival, required, slack = async_paths[corner, port, check]
                print(f'{corner} {port:9} {check}   arrival {arrival:8.2f} ps  required {required:8.2f} ps  '
                      f'slack {slack:8.2f} ps  at {endpoint}')
                if slack < 0:
                    failed.append(f'{check} delay of {port} at {corner}')
    if route['drc'] != 0 or drc != 0:
        failed.append('router DRC')
    if failed:
        print(f"report.py: missed: {', '.join(failed)}")
        return 1
    return 0


if __name__ == '__main__':
    sys.exit(main())
