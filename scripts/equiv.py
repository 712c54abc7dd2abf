#!/usr/bin/env python3
"""Prove surviving mutants of dv/mutants.tsv equivalent to the design with eqy."""
import argparse
import os
import re
import shutil
import subprocess
import sys

import mutants

CONFIG_DIR = "syn/eqy"
EQUIVALENT = "equivalent:"


def prove(row, build, spawn=subprocess.Popen, wait=None):
    stem = os.path.splitext(os.path.basename(row["file"]))[0]
    config = os.path.abspath(os.path.join(CONFIG_DIR, f"{stem}.eqy"))
    if not os.path.exists(config):
        return "no configuration", None

    # The gate is a copy of rtl/ with the row applied exactly as make mutants applies it.
    work = os.path.abspath(os.path.join(build, row["id"]))
    shutil.rmtree(work, ignore_errors=True)
    os.makedirs(os.path.join(work, "gate"))
    os.symlink(os.path.abspath("."), os.path.join(work, "gold"))
    shutil.copytree("rtl", os.path.join(work, "gate", "rtl"))
    if not mutants.apply(row, os.path.join(work, "gate")):
        return "line gone", None

    log = os.path.join(work, "eqy.log")
    with open(log, "w") as handle:
        process = spawn(["eqy", "-f", config, "-d", "eqy"], cwd=work, stdout=handle,
                        stderr=subprocess.STDOUT)
        returncode = wait(process) if wait else process.wait()
    with open(log) as handle:
        text = handle.read()

    # eqy calls every partition that is not proved a failure, so the partitions' own results
    # (FAIL for a counterexample, UNKNOWN, TIMEOUT, ERROR) are read back for the summary.
    done = re.search(r"DONE \((\w+), rc=(\d+)\)", text)
    status = done.group(1) if done else "ERROR"
    partitions = partition_results(os.path.join(work, "eqy"))
    if (returncode == 0 and status == "PASS" and partitions
            and all(value == "PASS" for value in partitions.values())):
        return "equivalent", log
    found = ", ".join(f"{name} {value}" for name, value in sorted(partitions.items()))
    return f"not proved ({found or status})", log


def partition_results(workdir):
    results = {}
    targets = os.path.join(workdir, "summary_targets.list")
    if not os.path.exists(targets):
        return results
    with open(targets) as handle:
        for line in handle:
            status_file = os.path.join(workdir, line.strip())
            partition = line.strip().split("/")[1]
            value = "ERROR"
            if os.path.exists(status_file):
                with open(status_file) as status:
                    value = (status.read().split() or ["ERROR"])[0]
            results[partition] = value
    return results


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--build", default="build/equiv")
    parser.add_argument("ids", nargs="*", help="rows to prove, by default every row whose waiver "
                        f"begins with '{EQUIVALENT}'")
    args = parser.parse_args()

    if shutil.which("eqy") is None:
        sys.exit("equiv: eqy is not on PATH")
    table = mutants.read_table()
    if args.ids:
        rows = [row for row in table if row["id"] in args.ids]
        missing = set(args.ids) - {row["id"] for row in rows}
        if missing:
            sys.exit(f"equiv: no such rows: {' '.join(sorted(missing))}")
    else:
        rows = [row for row in table if row["waiver"].startswith(EQUIVALENT)]
    if not rows:
        sys.exit("equiv: no rows to prove")

    os.makedirs(args.build, exist_ok=True)
    failed = 0
    for row in rows:
        outcome, log = prove(row, args.build)
        print(f"equiv  {row['id']}  {row['file']}:{row['line']} {row['old']!r} -> {row['new']!r}: "
              f"{outcome}" + (f", log in {log}" if log and outcome != "equivalent" else ""), flush=True)
        failed += outcome != "equivalent"
    print(f"equiv: {len(rows)} rows, {len(rows) - failed} proved equivalent, {failed} not proved")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
