#!/usr/bin/env python3
"""Merge the coverage files of a test run and report line, branch and cover-point coverage."""
import argparse
import collections
import json
import os
import re
import subprocess
import sys

SHIPPED = "rtl/bt_l2.f"
NOT_SHIPPED = re.compile(r"_(checker|bind|cover)\.sv$")
CODE_TYPES = ("line", "branch")
CODE_TYPES_PLURAL = {"lines": "line", "branches": "branch"}
USER_TYPES = ("user", "covergroup")
POINT = re.compile(r"^C '(.*)' (\d+)$")


def fail(message):
    sys.exit(f"coverage: {message}")


def shipped_files():
    result = subprocess.run(["python3", "scripts/flist.py", SHIPPED], capture_output=True,
                            text=True)
    if result.returncode != 0:
        fail(result.stderr.strip())
    return {line for line in result.stdout.split() if line.endswith(".sv")
            and not NOT_SHIPPED.search(line)}


def expected_tests(paths, selected):
    names = []
    for path in paths:
        with open(path) as handle:
            names += [line.split()[0] for line in handle if line.split()]
    if selected:
        unknown = set(selected) - set(names)
        if unknown:
            fail(f"unknown tests {' '.join(sorted(unknown))}")
        names = [name for name in names if name in selected]
    return names


def read_manifest(path, names, results_path, known):
    # A test that failed may have ended before it wrote its file. Coverage only grows with
    # more tests, so figures without a known failure's file are a lower bound and can still
    # pass. A failing test that is not a known issue fails the target, with or without a file.
    for needed in (path, results_path):
        if not os.path.exists(needed):
            fail(f"{needed} is missing, so the tests did not run with COVERAGE=1")
    files = {}
    with open(path) as handle:
        for number, raw in enumerate(handle, 1):
            words = raw.split()
            if len(words) != 2:
                fail(f"{path}:{number}: cannot parse '{raw.strip()}'")
            files[words[0]] = words[1]
    with open(results_path) as handle:
        results = json.load(handle)
    bad, excused = 0, []
    for name in names:
        if name not in results:
            print(f"coverage: {name} did not run")
            bad += 1
        elif results[name] and name not in known:
            print(f"coverage: {name} failed ({results[name]}) and is not a known issue")
            bad += 1
        elif name not in files:
            if results[name]:
                excused.append(name)
                print(f"coverage: no coverage file from {name}, a known failure ({results[name]})")
            else:
                print(f"coverage: no coverage file from {name}, which passed")
                bad += 1
    if bad:
        fail(f"{bad} tests of the list did not run, failed or wrote no coverage file")
    return [files[name] for name in names if name in files], excused


# KNOWN MISSES
# dv/known_issues.txt holds the known coverage misses next to the known failing tests:
#   coverage:lines <floor>% <reason>      the line figure may sit below the minimum, not below the floor
#   coverage:branches <floor>% <reason>   the same for branches
#   cover:<module>.<point> <reason>       a cover point that no test of the list hits yet
def read_known(path):
    figures, points, tests = {}, {}, {}
    if not os.path.exists(path):
        return figures, points, tests
    with open(path) as handle:
        for number, raw in enumerate(handle, 1):
            words = raw.split(maxsplit=1)
            if not words:
                continue
            where = f"{path}:{number}"
            if len(words) < 2:
                fail(f"{where}: a known issue needs a reason")
            name, rest = words[0], words[1].strip()
            if name.startswith("coverage:"):
                kind = name.split(":", 1)[1]
                match = re.fullmatch(r"(\d+(?:\.\d+)?)%\s+(\S.*)", rest)
                if kind not in CODE_TYPES_PLURAL or not match:
                    fail(f"{where}: expected coverage:lines or coverage:branches, a floor such "
                         f"as 85.0% and a reason")
                figures[CODE_TYPES_PLURAL[kind]] = (float(match.group(1)), match.group(2))
            elif name.startswith("cover:"):
                if not re.fullmatch(r"cover:\w+\.\w+", name):
                    fail(f"{where}: expected cover:<module>.<point> and a reason")
                points[name.split(":", 1)[1]] = rest
            else:
                tests[name] = rest
    return figures, points, tests


# MERGE
def merge(files, merged):
    # verilator_coverage sums the counts of the same point over the tests.
    result = subprocess.run(["verilator_coverage", "--write", merged, *files],
                            capture_output=True, text=True)
    if result.returncode != 0:
        fail("verilator_coverage --write failed\n" + result.stdout + result.stderr)


def read_points(merged):
    # A point is keyed by file, line, column, type and name. Instances of one module, and the
    # parameter sets of a module, fold into one point that is covered if any of them is.
    points = collections.Counter()
    with open(merged, errors="replace") as handle:
        for number, raw in enumerate(handle, 1):
            raw = raw.rstrip("\n")
            if number == 1 and raw.startswith("# SystemC::Coverage"):
                continue
            match = POINT.match(raw)
            if not match:
                fail(f"{merged}:{number}: cannot parse '{raw[:80]}'")
            fields = dict(item.split("\x02", 1) for item in match.group(1).split("\x01")
                          if item)
            kind = fields.get("t")
            if kind not in CODE_TYPES + USER_TYPES:
                fail(f"{merged}:{number}: unknown point type {kind!r}")
            name = fields.get("bin", fields.get("o", ""))
            if kind == "user":
                # Named as the known issues name it, <module>.<point>. The module is taken from
                # the file name, because Verilator adds a suffix to each parameter set.
                module = os.path.splitext(os.path.basename(fields.get("f", "")))[0]
                name = module + "." + fields.get("o", "")
            elif kind == "covergroup":
                name = fields.get("h", name)
            key = (fields.get("f", ""), int(fields.get("l", 0)), int(fields.get("n", 0)), kind,
                   name)
            points[key] += int(match.group(2))
    return points


# WAIVERS
def read_waivers(path, points):
    lines_with_points = collections.defaultdict(set)
    for path_name, line, _, kind, _ in points:
        if kind in CODE_TYPES:
            lines_with_points[path_name].add(line)
    waivers, errors = [], []
    if not os.path.exists(path):
        fail(f"{path} is missing")
    with open(path) as handle:
        for number, raw in enumerate(handle, 1):
            words = raw.split(maxsplit=2)
            if not words:
                continue
            where = f"{path}:{number}"
            match = re.fullmatch(r"(\d+)(?:-(\d+))?", words[1]) if len(words) > 1 else None
            if len(words) < 3:
                errors.append(f"{where}: expected <path> <first line>[-<last line>] <reason>")
                continue
            if not match:
                errors.append(f"{where}: cannot read the line range '{words[1]}'")
                continue
            first = int(match.group(1))
            last = int(match.group(2) or first)
            # Both ends of a range must hold a point, so a waiver follows its code or fails.
            for line in sorted({first, last}):
                if line not in lines_with_points[words[0]]:
                    errors.append(f"{where}: {words[0]}:{line} has no line or branch point")
            if last < first:
                errors.append(f"{where}: the range ends before it starts")
            waivers.append((words[0], first, last, words[2].strip(), where))
    for error in errors:
        print(f"coverage: {error}")
    if errors:
        fail(f"{len(errors)} bad lines in {path}")
    return waivers


def waiver_of(waivers, path, line):
    for waiver in waivers:
        if waiver[0] == path and waiver[1] <= line <= waiver[2]:
            return waiver
    return None


# REPORT
def unit_of(path):
    parts = path.split("/")
    return "/".join(parts[:2]) if len(parts) > 2 else parts[0]


def percent(hit, total):
    return 100.0 * hit / total if total else 0.0


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--tests", action="append", default=[])
    parser.add_argument("--select", default="", help="a subset of the tests, by name")
    parser.add_argument("--manifest", default="build/test/coverage_files.txt")
    parser.add_argument("--results", default=None, help="results.json of the test run")
    parser.add_argument("--known", default="dv/known_issues.txt")
    parser.add_argument("--build", default="build/coverage")
    parser.add_argument("--waivers", default="dv/coverage_waivers.txt")
    parser.add_argument("--minimum", type=float, default=90.0)
    args = parser.parse_args()

    os.makedirs(args.build, exist_ok=True)
    selected = args.select.split()
    names = expected_tests(args.tests or ["dv/tests.txt"], selected)
    if not names:
        fail("no tests to measure")
    known_figures, known_points, known_tests = read_known(args.known)
    results = args.results or os.path.join(os.path.dirname(args.manifest), "results.json")
    files, excused = read_manifest(args.manifest, names, results, known_tests)
    if not files:
        fail("no coverage files to merge")
    merged = os.path.join(args.build, "merged.dat")
    merge(files, merged)
    points = read_points(merged)
    shipped = shipped_files()
    waivers = read_waivers(args.waivers, points)

    # Line and branch points of the shipped RTL only. Testbenches, models, checkers, binds and
    # cover modules are built without them, and any that reach the data are left out here.
    table = collections.defaultdict(lambda: collections.Counter())
    holes, waived, covered_waived = [], 0, set()
    seen_files = set()
    for (path, line, column, kind, name), count in sorted(points.items()):
        if kind not in CODE_TYPES or path not in shipped:
            continue
        seen_files.add(path)
        waiver = waiver_of(waivers, path, line)
        if waiver:
            waived += 1
            if count:
                covered_waived.add(waiver[4])
            continue
        unit = unit_of(path)
        table[unit][kind] += 1
        table[unit][kind + " hit"] += count > 0
        if not count:
            holes.append(f"{path}:{line}:{column} {kind} {name}")
    unseen = sorted(shipped - seen_files)

    # Cover properties and covergroup bins, wherever they are.
    user = [(key, count) for key, count in sorted(points.items()) if key[3] in USER_TYPES]
    never = [key for key, count in user if count == 0]

    with open(os.path.join(args.build, "holes.txt"), "w") as handle:
        handle.write("\n".join(holes) + ("\n" if holes else ""))
    print(f"{'unit':<14} {'lines':>7} {'hit':>7} {'line %':>7} {'branches':>9} {'hit':>7} "
          f"{'branch %':>8}")
    total = collections.Counter()
    for unit in sorted(table):
        row = table[unit]
        total.update(row)
        print(f"{unit:<14} {row['line']:>7} {row['line hit']:>7} "
              f"{percent(row['line hit'], row['line']):>7.1f} {row['branch']:>9} "
              f"{row['branch hit']:>7} {percent(row['branch hit'], row['branch']):>8.1f}")
    figures = {kind: percent(total[kind + " hit"], total[kind]) for kind in CODE_TYPES}
    print(f"{'total':<14} {total['line']:>7} {total['line hit']:>7} {figures['line']:>7.1f} "
          f"{total['branch']:>9} {total['branch hit']:>7} {figures['branch']:>8.1f}")

    failed, known_misses, stale = [], [], []
    # Packages, interfaces and pure wiring have no procedural code and so no points. A file
    # with an always or initial block and no point was built by no test of the list.
    unbuilt = [path for path in unseen
               if re.search(r"^\s*(always\w*|initial)\b", open(path).read(), re.M)]
    for path in unbuilt:
        print(f"coverage: no test of the list builds {path}")
    if unbuilt:
        failed.append(f"{len(unbuilt)} files of the shipped RTL built by no test")
    for waiver in waivers:
        if waiver[4] in covered_waived:
            print(f"coverage: {waiver[4]} waives a point that the tests reach")
    if covered_waived:
        failed.append(f"{len(covered_waived)} waivers of code that the tests reach")

    # Line and branch figures
    for kind in CODE_TYPES:
        label = {"line": "lines", "branch": "branches"}[kind]
        figure = figures[kind]
        if total[kind] == 0:
            failed.append(f"no {kind} points of the shipped RTL")
        elif figure >= args.minimum:
            if kind in known_figures:
                stale.append(f"coverage:{label}")
        elif kind in known_figures and figure >= known_figures[kind][0]:
            known_misses.append(f"{label} {figure:.1f}% (minimum {args.minimum:.0f}%, floor "
                                f"{known_figures[kind][0]:.1f}%): {known_figures[kind][1]}")
        elif kind in known_figures:
            failed.append(f"{label} {figure:.1f}% below the known floor of "
                          f"{known_figures[kind][0]:.1f}%")
        else:
            failed.append(f"{label} {figure:.1f}% below {args.minimum:.0f}%")

    # Cover points
    if not user:
        failed.append("no cover points in the coverage data")
    never_names = set()
    unlisted = 0
    for path, line, column, kind, name in never:
        never_names.add(name)
        if name in known_points:
            known_misses.append(f"cover point {name} never hit: {known_points[name]}")
        else:
            unlisted += 1
            print(f"coverage: cover point never hit: {path}:{line} {kind} {name}")
    if unlisted:
        failed.append(f"{unlisted} of {len(user)} cover points never hit")
    names_in_data = {key[4] for key, _ in user}
    for name in sorted(known_points):
        if name not in names_in_data:
            print(f"coverage: cover:{name} of {args.known} is not a cover point of this run")
        elif name not in never_names:
            stale.append(f"cover:{name}")

    for miss in known_misses:
        print(f"coverage: KNOWN-MISS {miss}")
    for name in stale:
        print(f"coverage: {name} is met, so remove it from {args.known}")
    scope = (f"{len(files)} of {len(names)} tests" + (", a subset of the list" if selected else "")
             + (f", {len(excused)} known failures without a file, so the figures are a lower "
                f"bound" if excused else ""))
    if failed:
        verdict = f"FAILED: {'; '.join(failed)}"
    elif known_misses:
        verdict = f"KNOWN-MISS: {len(known_misses)} listed in {args.known}"
    else:
        verdict = "PASSED"
    print(f"coverage: {scope}, lines {figures['line']:.1f}%, branches {figures['branch']:.1f}%, "
          f"{len(user) - len(never)} of {len(user)} cover points hit, {waived} points waived, "
          f"holes in {args.build}/holes.txt, {verdict}")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
