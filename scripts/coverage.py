#!/usr/bin/env python3
"""Merge the coverage files of a test run and report line, branch and cover-point coverage."""
import argparse
import collections
import os
import re
import subprocess
import sys

SHIPPED = "rtl/bt_l2.f"
NOT_SHIPPED = re.compile(r"_(checker|bind|cover)\.sv$")
CODE_TYPES = ("line", "branch")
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


def expected_tests(paths):
    names = []
    for path in paths:
        with open(path) as handle:
            names += [line.split()[0] for line in handle if line.split()]
    return names


def read_manifest(path, names):
    if not os.path.exists(path):
        fail(f"{path} is missing, so the tests did not run with COVERAGE=1")
    files = {}
    with open(path) as handle:
        for raw in handle:
            name, data = raw.split()
            files[name] = data
    missing = [name for name in names if name not in files]
    for name in missing:
        print(f"coverage: no coverage file from {name}")
    if missing:
        fail(f"{len(missing)} tests of the list wrote no coverage file")
    return [files[name] for name in names]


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
            if kind == "covergroup":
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
    parser.add_argument("--manifest", default="build/test/coverage_files.txt")
    parser.add_argument("--build", default="build/coverage")
    parser.add_argument("--waivers", default="dv/coverage_waivers.txt")
    parser.add_argument("--minimum", type=float, default=90.0)
    args = parser.parse_args()

    os.makedirs(args.build, exist_ok=True)
    files = read_manifest(args.manifest, expected_tests(args.tests or ["dv/tests.txt"]))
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
    line_percent = percent(total["line hit"], total["line"])
    branch_percent = percent(total["branch hit"], total["branch"])
    print(f"{'total':<14} {total['line']:>7} {total['line hit']:>7} {line_percent:>7.1f} "
          f"{total['branch']:>9} {total['branch hit']:>7} {branch_percent:>8.1f}")
    # Packages, interfaces and pure wiring have no procedural code and so no points. A file
    # with an always or initial block and no point was built by no test of the list.
    unbuilt = [path for path in unseen
               if re.search(r"^\s*(always\w*|initial)\b", open(path).read(), re.M)]
    for path in unbuilt:
        print(f"coverage: no test of the list builds {path}")
    for waiver in waivers:
        if waiver[4] in covered_waived:
            print(f"coverage: {waiver[4]} waives a point that the tests reach")
    for path, line, column, kind, name in never:
        print(f"coverage: cover point never hit: {path}:{line} {kind} {name}")

    failed = []
    if total["line"] == 0 or total["branch"] == 0:
        failed.append("no line or branch points of the shipped RTL")
    if line_percent < args.minimum:
        failed.append(f"lines {line_percent:.1f}% below {args.minimum:.0f}%")
    if branch_percent < args.minimum:
        failed.append(f"branches {branch_percent:.1f}% below {args.minimum:.0f}%")
    if unbuilt:
        failed.append(f"{len(unbuilt)} files of the shipped RTL built by no test")
    if not user:
        failed.append("no cover points in the coverage data")
    if never:
        failed.append(f"{len(never)} of {len(user)} cover points never hit")
    print(f"coverage: {len(files)} tests, lines {line_percent:.1f}%, branches "
          f"{branch_percent:.1f}%, {len(user) - len(never)} of {len(user)} cover points hit, "
          f"{waived} points waived, holes in {args.build}/holes.txt"
          + (f", FAILED: {'; '.join(failed)}" if failed else ""))
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
