#!/usr/bin/env python3
"""Print one line per layout run of syn/pnr/units.txt from its reports in build/pnr/<unit>."""
import argparse
import json
import os
import re
import sys

PERIOD_PS = 2083


class Missing(Exception):
    pass


def load_json(path):
    if not os.path.isfile(path):
        raise Missing(f"no {path}")
    with open(path) as handle:
        return json.load(handle)


def metric(data, key, path):
    if key not in data:
        raise Missing(f"no {key} in {path}")
    return data[key]


CHECKS = ("setup_wc", "hold_bc", "setup_bc", "hold_wc", "unclocked", "unconstrained", "unrouted")


def final_checks(path):
    # Every check must appear exactly once with a number. A check printed as none had no path or
    # no parsable count, and fails like a missing one.
    if not os.path.isfile(path):
        raise Missing(f"no {path}")
    values = {}
    pattern = re.compile(r"^(" + "|".join(CHECKS) + r") (\S+)$")
    with open(path) as handle:
        for line in handle:
            match = pattern.match(line.strip())
            if not match:
                continue
            key, value = match.groups()
            if key in values:
                raise Missing(f"{key} twice in {path}")
            if not re.fullmatch(r"-?[0-9]+(\.[0-9]+)?", value):
                raise Missing(f"{key} {value} in {path}")
            values[key] = float(value)
    for key in CHECKS:
        if key not in values:
            raise Missing(f"no {key} line in {path}")
    return values


def drc_count(path):
    # An empty report means no violation. Each violation starts with a "violation type" line.
    if not os.path.isfile(path):
        raise Missing(f"no {path}")
    with open(path) as handle:
        return sum(1 for line in handle if line.startswith("violation type"))


def unit_line(runs, unit):
    base = os.path.join(runs, unit, "flow")
    logs = os.path.join(base, "logs", "asap7", unit, "base")
    reports = os.path.join(base, "reports", "asap7", unit, "base")
    finish_path = os.path.join(logs, "6_report.json")
    route_path = os.path.join(logs, "5_2_route.json")
    finish = load_json(finish_path)
    route = load_json(route_path)
    cells = metric(finish, "finish__design__instance__count__stdcell", finish_path)
    macros = metric(finish, "finish__design__instance__count__macros", finish_path)
    area = metric(finish, "finish__design__instance__area", finish_path)
    utilization = metric(finish, "finish__design__instance__utilization", finish_path)
    route_drc = metric(route, "detailedroute__route__drc_errors", route_path)
    report_drc = drc_count(os.path.join(reports, "5_route_drc.rpt"))
    checks = final_checks(os.path.join(runs, unit, "final.txt"))
    drc = max(route_drc, report_drc)
    tree_path = os.path.join(runs, unit, "tree.txt")
    tree = open(tree_path).read().strip() if os.path.isfile(tree_path) else "-"
    slacks = [checks[key] for key in ("setup_wc", "hold_bc", "setup_bc", "hold_wc")]
    counts = [drc] + [checks[key] for key in ("unclocked", "unconstrained", "unrouted")]
    passed = min(slacks) >= 0 and max(counts) == 0
    return passed, (f"{unit:<18} {cells:>8} {macros:>6} {area:>11.1f} {100 * utilization:>6.1f} "
                    + " ".join(f"{slack:>9.1f}" for slack in slacks)
                    + f" {drc:>5} {int(checks['unclocked']):>9} {int(checks['unconstrained']):>13} "
                    f"{int(checks['unrouted']):>8}  {'pass' if passed else 'FAIL':<6} {tree}")


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--table", required=True)
    parser.add_argument("--runs", required=True)
    parser.add_argument("--unit", help="report only this unit")
    args = parser.parse_args()

    with open(args.table) as handle:
        units = [line.split()[0] for line in handle if line.strip() and not line.startswith("#")]
    if args.unit:
        if args.unit not in units:
            sys.exit(f"pnr_report: {args.unit} is not in {args.table}")
        units = [args.unit]

    print(f"{'unit':<18} {'cells':>8} {'macros':>6} {'area_um2':>11} {'util%':>6} "
          f"{'setup_WC':>9} {'hold_BC':>9} {'setup_BC':>9} {'hold_WC':>9} {'drc':>5} {'unclocked':>9} "
          f"{'unconstrained':>13} {'unrouted':>8}  result tree   (ps at {PERIOD_PS})")
    failed = []
    for unit in units:
        try:
            passed, line = unit_line(args.runs, unit)
        except Missing as error:
            print(f"{unit:<18} MISSING  {error}")
            failed.append(unit)
            continue
        print(line)
        if not passed:
            failed.append(unit)
    print(f"pnr_report: {len(units) - len(failed)} passed, {len(failed)} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
