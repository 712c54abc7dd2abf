#!/usr/bin/env python3
"""Run the SymbiYosys proofs of dv/formal/proofs.tsv, or their planted faults."""
import argparse
import concurrent.futures
import os
import re
import shutil
import signal
import subprocess
import sys
import time

PROOFS = "dv/formal/proofs.tsv"
FAULTS = "dv/formal/faults.tsv"
TIME_LIMIT = 600


def read_table(path):
    rows = []
    with open(path) as handle:
        header = None
        for line in handle:
            line = line.rstrip("\n")
            if not line or line.startswith("#"):
                continue
            fields = line.split("\t")
            if header is None:
                header = fields
                continue
            if len(fields) != len(header):
                sys.exit(f"{path}: cannot parse line: {line}")
            rows.append(dict(zip(header, fields)))
    return rows


def sby_settings(path):
    section = None
    settings = {"mode": "?", "depth": "?", "engine": "?", "files": []}
    with open(path) as handle:
        for line in handle:
            line = line.strip()
            if not line or line.startswith("#"):
                continue
            heading = re.fullmatch(r"\[(\w+)\]", line)
            if heading:
                section = heading.group(1)
                continue
            if section == "options":
                key, _, value = line.partition(" ")
                if key in ("mode", "depth"):
                    settings[key] = value.strip()
            elif section == "engines" and settings["engine"] == "?":
                settings["engine"] = line
            elif section == "files":
                settings["files"].append(line)
    return settings


def run_sby(config, workdir, limit):
    # sby runs in its own session, so a time-out ends the solvers it started as well.
    start = time.monotonic()
    log = workdir + ".log"
    with open(log, "w") as handle:
        process = subprocess.Popen(["sby", "-f", "-d", workdir, config], stdout=handle,
                                   stderr=subprocess.STDOUT, start_new_session=True)
        try:
            process.wait(timeout=limit)
        except subprocess.TimeoutExpired:
            os.killpg(process.pid, signal.SIGKILL)
            process.wait()
            return "TIMEOUT", time.monotonic() - start
    with open(log) as handle:
        text = handle.read()
    done = re.search(r"DONE \((\w+), rc=(\d+)\)", text)
    status = done.group(1) if done else "ERROR"
    return status, time.monotonic() - start


def depth_text(settings):
    # A pdr proof has no depth bound, a k-induction proof is unbounded once its step passes,
    # and a bmc run holds only up to its depth.
    engine = settings["engine"].split()[0] if settings["engine"] != "?" else "?"
    if settings["mode"] == "prove" and engine == "abc":
        return "unbounded"
    if settings["mode"] == "prove":
        return f"unbounded, k={settings['depth']}"
    return f"bounded, {settings['depth']} cycles"


def prove(row, build):
    config = os.path.join("dv/formal", row["proof"] + ".sby")
    if not os.path.exists(config):
        return row, sby_settings_missing(), "MISSING", 0.0
    settings = sby_settings(config)
    status, seconds = run_sby(config, os.path.join(build, row["proof"]), int(row["limit"]))
    return row, settings, status, seconds


def sby_settings_missing():
    return {"mode": "?", "depth": "?", "engine": "?", "files": []}


def plant(row, build):
    # The fault goes into a copy of the unit's file, and a copy of the proof reads that copy.
    config = os.path.join("dv/formal", row["proof"] + ".sby")
    work = os.path.join(build, "faults", row["id"])
    shutil.rmtree(work, ignore_errors=True)
    os.makedirs(work)
    # A \n in the table stands for a line break, for a fault that needs two lines to be unique.
    original = row["original"].replace("\\n", "\n")
    replacement = row["replacement"].replace("\\n", "\n")
    with open(row["file"]) as handle:
        text = handle.read()
    if text.count(original) != 1:
        return row, "line not found once", 0.0
    copy = os.path.join(work, os.path.basename(row["file"]))
    with open(copy, "w") as handle:
        handle.write(text.replace(original, replacement))
    with open(config) as handle:
        lines = handle.read().splitlines()
    if row["file"] not in lines:
        return row, "file not read by the proof", 0.0
    lines = [copy if line == row["file"] else line for line in lines]
    # The copy is checked by bmc from reset, so that a caught fault shows a real trace rather
    # than an induction step that no longer holds.
    lines = [line for line in lines if not line.startswith("depth ")]
    lines = [f"mode bmc\ndepth {row['depth']}" if line in ("mode prove", "mode bmc") else line
             for line in lines]
    lines = ["smtbmc yices" if line == "abc pdr" else line for line in lines]
    faulty = os.path.join(work, row["proof"] + ".sby")
    with open(faulty, "w") as handle:
        handle.write("\n".join(lines) + "\n")
    limits = {proof["proof"]: int(proof["limit"]) for proof in read_table(PROOFS)}
    status, seconds = run_sby(faulty, os.path.join(work, "sby"), limits.get(row["proof"], TIME_LIMIT))
    # Only a counterexample counts, never an error or a time-out.
    outcome = "caught" if status == "FAIL" else f"MISSED ({status})"
    return row, outcome, seconds


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--build", required=True)
    parser.add_argument("--jobs", type=int, default=2)
    parser.add_argument("--faults", action="store_true")
    parser.add_argument("names", nargs="*")
    args = parser.parse_args()
    os.makedirs(args.build, exist_ok=True)
    start = time.monotonic()

    if args.faults:
        rows = [row for row in read_table(FAULTS) if not args.names or row["proof"] in args.names]
        failed = 0
        with concurrent.futures.ThreadPoolExecutor(args.jobs) as pool:
            for row, outcome, seconds in pool.map(lambda r: plant(r, args.build), rows):
                print(f"fault {row['id']:<4} {row['proof']:<24} {outcome:<22} {seconds:6.1f} s"
                      f"  {row['file']}")
                failed += outcome != "caught"
        print(f"formal-faults: {len(rows)} planted faults, {len(rows) - failed} caught, "
              f"{failed} missed, {time.monotonic() - start:.0f} s")
        return 1 if failed or not rows else 0

    table = read_table(PROOFS)
    unknown = set(args.names) - {row["proof"] for row in table}
    if unknown:
        sys.exit(f"formal: no proof named {', '.join(sorted(unknown))} in {PROOFS}")
    rows = [row for row in table if not args.names or row["proof"] in args.names]
    failed = 0
    with concurrent.futures.ThreadPoolExecutor(args.jobs) as pool:
        for row, settings, status, seconds in pool.map(lambda r: prove(r, args.build), rows):
            result = "PASS" if status == "PASS" else f"FAIL ({status})"
            known = row["known"] == "yes" and status != "PASS"
            print(f"formal {row['proof']:<22} {row['unit']:<18} {settings['engine']:<13} "
                  f"{depth_text(settings):<17} {result:<16} {seconds:6.1f} s"
                  f"{'  known issue' if known else ''}")
            failed += status != "PASS" and not known
    print(f"formal: {len(rows)} proofs, {failed} failed outside the known issues, "
          f"{time.monotonic() - start:.0f} s")
    return 1 if failed or not rows else 0


if __name__ == "__main__":
    sys.exit(main())
