#!/usr/bin/env python3
"""Print, for every module of bt_l2, the layout runs of syn/pnr/units.txt that contain it."""
import argparse
import collections
import os
import subprocess
import sys
import tempfile


def read_table(path):
    runs = {}
    with open(path) as handle:
        for line in handle:
            if not line.strip() or line.startswith("#"):
                continue
            words = line.split()
            runs[words[0]] = (words[1], set() if words[4] == "-" else set(words[4].split(",")))
    return runs


def instance_modules(sets):
    # Elaboration names each module after its first instance path, as "module$path".
    with tempfile.TemporaryDirectory() as folder:
        flist = os.path.join(folder, "files.f")
        listed = subprocess.run([sys.executable, "scripts/flist.py", "rtl/bt_l2.f", "rtl/lib/synth.f"],
                                capture_output=True, text=True, check=True).stdout
        with open(flist, "w") as handle:
            handle.write(listed)
        listing = os.path.join(folder, "modules.txt")
        script = (f"read_slang --best-effort-hierarchy -D SYNTHESIS --top bt_l2 -G SETS_PER_BANK={sets} "
                  f"-f {flist} syn/macro_blackboxes.sv; hierarchy -top bt_l2; tee -q -o {listing} ls")
        result = subprocess.run(["yosys", "-q", "-p", script], capture_output=True, text=True)
        if result.returncode != 0:
            sys.exit(f"coverage: yosys failed\n{result.stderr[-3000:]}")
        paths = {"bt_l2": "bt_l2"}
        with open(listing) as handle:
            for line in handle:
                line = line.strip()
                if "$" in line:
                    module, path = line.split("$", 1)
                    paths[path] = module
    return paths


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--table", default="syn/pnr/units.txt")
    parser.add_argument("--sets", default="16")
    args = parser.parse_args()
    runs = read_table(args.table)
    run_of_top = {}
    for run, (top, _boxes) in runs.items():
        run_of_top.setdefault(top, []).append(run)
    paths = instance_modules(args.sets)

    # An instance belongs to a run whose top is the instance or an ancestor, with no black box
    # of that run on the way down.
    covered = collections.defaultdict(set)
    uncovered = set()
    for path, module in paths.items():
        parts = path.split(".")
        found = False
        for depth in range(len(parts), 0, -1):
            ancestor = paths.get(".".join(parts[:depth]))
            below = {paths.get(".".join(parts[:inner])) for inner in range(depth + 1, len(parts) + 1)}
            for run in run_of_top.get(ancestor, []):
                if not below & runs[run][1]:
                    covered[module].add(run)
                    found = True
            if found:
                break
        if not found:
            uncovered.add(module)

    for module in sorted(covered):
        print(f"{module} {' '.join(sorted(covered[module]))}")
    for module in sorted(uncovered):
        print(f"{module} NONE")
    print(f"coverage: {len(covered)} modules in a run, {len(uncovered)} in none")
    return 1 if uncovered or not covered else 0


if __name__ == "__main__":
    sys.exit(main())
