#!/usr/bin/env python3
"""Draw and run the one-line RTL mutants listed in dv/mutants.tsv."""
import argparse
import collections
import concurrent.futures
import json
import os
import re
import select
import shutil
import signal
import subprocess
import sys
import tempfile
import threading
import time

import equiv

TABLE = "dv/mutants.tsv"
TESTS = "dv/tests.txt"
PROOFS = "dv/formal/proofs.tsv"
EQUIVALENT = "equivalent:"
FORMAL = "formal:"
COLUMNS = ["id", "unit", "kind", "file", "line", "old", "new", "test", "waiver"]

# Fixed operator list, tried in this order from a start point given by the row number. "<=" is
# left out because it is also the non-blocking assignment.
OPERATORS = [
    ("==", "!="),
    ("!=", "=="),
    ("&&", "||"),
    ("||", "&&"),
    (">=", ">"),
    (" < ", " <= "),
    (" > ", " >= "),
    ("+ 1", "- 1"),
    ("- 1", "+ 1"),
    (" + ", " - "),
    (" - ", " + "),
    (" ^ ", " | "),
    (" & ", " | "),
    (" | ", " & "),
    ("1'b1", "1'b0"),
    ("1'b0", "1'b1"),
    ("!", ""),
    ("~", ""),
]


def find(code, old):
    # A lone "!" must not be the start of "!=".
    start = 0
    while True:
        position = code.find(old, start)
        if position < 0 or old != "!" or code[position + 1:position + 2] != "=":
            return position
        start = position + 1

CONTROL_WORDS = re.compile(r"\b(if|case)\b|valid|ready|state|credit|hold|stall|busy|full|empty|grant|wake|start|done|accept|enable|\?")
SKIP = re.compile(r"^\s*(//|import|module|endmodule|input|output|inout|parameter|localparam|typedef|`|assert|cover|assume|property|endproperty|\$)")


def read_table(path=TABLE):
    rows = []
    if not os.path.exists(path):
        return rows
    with open(path) as handle:
        for number, raw in enumerate(handle, 1):
            if number == 1 or not raw.strip():
                continue
            fields = raw.rstrip("\n").split("\t")
            if len(fields) != len(COLUMNS):
                sys.exit(f"mutants: {path}:{number}: expected {len(COLUMNS)} columns")
            rows.append(dict(zip(COLUMNS, fields)))
    return rows


def write_table(rows):
    with open(TABLE, "w") as handle:
        handle.write("\t".join(COLUMNS) + "\n")
        for row in rows:
            handle.write("\t".join(row[column] for column in COLUMNS) + "\n")


def strip_comment(text):
    return text.split("//", 1)[0]


def candidates(files, kind):
    found = []
    for path in files:
        with open(path) as handle:
            for number, raw in enumerate(handle, 1):
                code = strip_comment(raw).rstrip()
                if not code.strip() or SKIP.match(code):
                    continue
                if not any(old in code for old, _ in OPERATORS):
                    continue
                is_control = bool(CONTROL_WORDS.search(code))
                if (kind == "control") == is_control:
                    found.append(f"{path}:{number}")
    return found


def shuffle(items, count, seed):
    # The draw is made with shuf, fed from a fixed byte stream so that it can be repeated.
    with tempfile.NamedTemporaryFile("wb", delete=False) as source:
        source.write((f"{seed}\n" * 65536).encode())
        source_name = source.name
    try:
        result = subprocess.run(
            ["shuf", "-n", str(count), f"--random-source={source_name}"],
            input="\n".join(items) + "\n",
            capture_output=True,
            text=True,
            check=True,
        )
    finally:
        os.unlink(source_name)
    return [line for line in result.stdout.splitlines() if line]


def pick_operator(code, start):
    for offset in range(len(OPERATORS)):
        old, new = OPERATORS[(start + offset) % len(OPERATORS)]
        if find(code, old) >= 0:
            return old, new
    return None


def draw(args):
    rows = read_table()
    used = {(row["file"], row["line"]) for row in rows}
    next_id = 1 + max([int(row["id"][1:]) for row in rows] or [0])
    # A unit's first draw is half control and half data. A later draw may take one kind only,
    # to bring the whole table back towards half control.
    if args.kind == "both":
        shares = (("control", (args.count + 1) // 2), ("data", args.count // 2))
    else:
        shares = ((args.kind, args.count),)
    for kind, count in shares:
        pool = [item for item in candidates(args.files, kind) if tuple(item.split(":")) not in used]
        for item in shuffle(pool, count, f"{args.seed}-{args.unit}-{kind}"):
            path, number = item.split(":")
            with open(path) as handle:
                code = strip_comment(handle.readlines()[int(number) - 1])
            operator = pick_operator(code, next_id)
            if operator is None:
                continue
            rows.append(
                dict(
                    id=f"M{next_id:02d}",
                    unit=args.unit,
                    kind=kind,
                    file=path,
                    line=number,
                    old=operator[0],
                    new=operator[1],
                    test=args.test,
                    waiver="-",
                )
            )
            next_id += 1
    write_table(rows)


def apply(row, root):
    path = os.path.join(root, row["file"])
    with open(path) as handle:
        lines = handle.readlines()
    index = int(row["line"]) - 1
    code = strip_comment(lines[index]) if index < len(lines) else ""
    position = find(code, row["old"])
    if position < 0:
        return False
    lines[index] = lines[index][:position] + row["new"] + lines[index][position + len(row["old"]):]
    with open(path, "w") as handle:
        handle.writelines(lines)
    return True


def check(args):
    # Every row's old text must still be on its line, so a row whose line moved fails here
    # before any mutant is built.
    rows = read_table()
    with open(TESTS) as handle:
        tests = {line.split()[0] for line in handle if line.split()}
    bad = 0
    for row in rows:
        problem = None
        if not os.path.exists(row["file"]):
            problem = "file is missing"
        else:
            with open(row["file"]) as handle:
                lines = handle.readlines()
            index = int(row["line"]) - 1
            if index >= len(lines):
                problem = f"the file has only {len(lines)} lines"
            elif find(strip_comment(lines[index]), row["old"]) < 0:
                problem = f"{row['old']!r} is not on the line: {lines[index].strip()}"
        if problem is None:
            problem = check_test(row, tests)
        if problem:
            bad += 1
            print(f"mutants: {row['id']} {row['file']}:{row['line']}: {problem}")
    print(f"mutants check: {len(rows)} rows, {bad} whose old text is not on its line or whose "
          f"test is not found")
    return 1 if bad else 0


def proof_limits():
    limits = {}
    with open(PROOFS) as handle:
        lines = [line.rstrip("\n").split("\t") for line in handle
                 if line.strip() and not line.startswith("#")]
    header = lines[0]
    for fields in lines[1:]:
        row = dict(zip(header, fields))
        limits[row["proof"]] = int(row["limit"])
    return limits


def proof_files(proof):
    files, section = [], None
    with open(os.path.join("dv/formal", proof + ".sby")) as handle:
        for line in handle:
            line = line.strip()
            if line.startswith("["):
                section = line
            elif section == "[files]" and line and not line.startswith("#"):
                files.append(line)
    return files


class Processes:
    # Every tool a row starts runs in its own process group, so that the table's time limit can
    # stop whatever is still running. Rows that have not started by then are not run.
    def __init__(self):
        self.lock = threading.Lock()
        self.groups = set()
        self.stopped = False

    def spawn(self, command, **options):
        with self.lock:
            if self.stopped:
                raise StoppedError()
            process = subprocess.Popen(command, start_new_session=True, **options)
            self.groups.add(process.pid)
        return process

    def wait(self, process, timeout=None):
        try:
            return process.wait(timeout=timeout)
        finally:
            if process.returncode is not None:
                with self.lock:
                    self.groups.discard(process.pid)

    def stop(self):
        with self.lock:
            self.stopped = True
            for group in self.groups:
                try:
                    os.killpg(group, signal.SIGKILL)
                except ProcessLookupError:
                    pass


class StoppedError(Exception):
    pass


PROCESSES = Processes()


class Tokens:
    # The jobserver of make mutants. A proof holds one token, and a test run hands the pipe to
    # run_tests.py, which takes one per build job and simulation.
    def __init__(self, jobs):
        self.read, self.write = os.pipe()
        os.write(self.write, b"+" * jobs)

    def __enter__(self):
        # The make run below a test row turns the shared read end non-blocking, so wait for a
        # token with select.
        # A row stopped at the time limit can take its tokens with it, so a wait also ends
        # when the table is stopped.
        while True:
            if PROCESSES.stopped:
                raise StoppedError()
            if not select.select([self.read], [], [], 1.0)[0]:
                continue
            try:
                self.token = os.read(self.read, 1)
                return self
            except BlockingIOError:
                continue

    def __exit__(self, *_):
        os.write(self.write, self.token)


def check_test(row, tests):
    if row["test"].startswith(FORMAL):
        proof = row["test"].split(":", 1)[1]
        if proof not in proof_limits():
            return f"{proof} is not a proof of {PROOFS}"
        if row["file"] not in proof_files(proof):
            return f"the proof {proof} does not read {row['file']}"
    elif row["test"] not in tests:
        return f"{row['test']} is not a test of {TESTS}"
    if row["waiver"].startswith(EQUIVALENT):
        stem = os.path.splitext(os.path.basename(row["file"]))[0]
        if not os.path.exists(os.path.join(equiv.CONFIG_DIR, f"{stem}.eqy")):
            return f"no eqy configuration for {row['file']} in {equiv.CONFIG_DIR}"
    return None


def run_formal(row, work, tokens):
    # The proof runs unchanged on the copy, so a counterexample is the only kill. An error or
    # the proof's time limit decides nothing.
    proof = row["test"].split(":", 1)[1]
    limit = proof_limits()[proof]
    log = os.path.join(work, "sby.log")
    began = time.time()
    with tokens, open(log, "w") as handle:
        process = PROCESSES.spawn(["sby", "-f", "-d", "sby", f"dv/formal/{proof}.sby"], cwd=work,
                                  stdout=handle, stderr=subprocess.STDOUT)
        try:
            PROCESSES.wait(process, timeout=limit)
        except subprocess.TimeoutExpired:
            os.killpg(process.pid, signal.SIGKILL)
            PROCESSES.wait(process)
            return "not decided (TIMEOUT)", time.time() - began
    with open(log) as handle:
        done = re.search(r"DONE \((\w+), rc=(\d+)\)", handle.read())
    status = done.group(1) if done else "ERROR"
    if status == "FAIL":
        return "killed", time.time() - began
    if status == "PASS":
        return "survived", time.time() - began
    return f"not decided ({status})", time.time() - began


def run_test(row, work, args, tokens):
    # run_tests.py builds only the row's testbench, in the copy, through the shared cache.
    command = [sys.executable, "scripts/run_tests.py", "--tests", "dv/tests.txt", "--known",
               "/dev/null", "--build", "build/test", "--jobs", str(args.jobs), "--select",
               row["test"], "--cache", args.cache, "--jobserver", f"{tokens.read},{tokens.write}",
               f"--optimize={args.optimize}", "--reference", args.reference]
    if args.changed_optimize:
        command.append(f"--changed-optimize={args.changed_optimize}")
    if args.coverage:
        command.append("--coverage")
    with open(os.path.join(work, "run.log"), "w") as handle:
        process = PROCESSES.spawn(command, cwd=work, stdout=handle, stderr=subprocess.STDOUT,
                                  pass_fds=(tokens.read, tokens.write))
        PROCESSES.wait(process)
    try:
        with open(os.path.join(work, "build", "test", "results.json")) as handle:
            reason = json.load(handle)[row["test"]]
        with open(os.path.join(work, "build", "test", "costs.json")) as handle:
            costs = json.load(handle)
    except (OSError, KeyError, ValueError):
        return "runner error", {}
    if reason == "build failed":
        outcome = "not built"
    elif reason and reason.startswith("wall-clock time-out"):
        # Only the testbench's own cycle watchdog counts as a kill.
        outcome = "timed out"
    elif reason:
        outcome = "killed"
    else:
        outcome = "survived"
    return outcome, costs


def expected_seconds(row, args):
    # Longest first, from the build and run times of make test in the reference folder.
    times, tests = {}, {}
    try:
        with open(os.path.join(args.reference, "times.json")) as handle:
            times = json.load(handle)
    except (OSError, ValueError):
        pass
    with open(TESTS) as handle:
        for line in handle:
            words = line.split()
            if words:
                tests[words[0]] = words
    if row["test"] not in tests:
        return 60.0
    _, flist, top = tests[row["test"]][:3]
    key = top + "__" + re.sub(r"[^A-Za-z0-9]+", "_", flist) + ("__coverage" if args.coverage
                                                              else "")
    return times.get(key, 600.0) + times.get(row["test"], 0.0)


def run_one(row, args, tokens):
    work = os.path.join(args.build, row["id"])
    shutil.rmtree(work, ignore_errors=True)
    os.makedirs(work)
    began = time.time()
    result = dict(costs={}, proof_seconds=0.0)
    try:
        if row["waiver"].startswith(EQUIVALENT):
            # The proof is run again on every make mutants, and only a passing proof counts.
            with tokens:
                outcome, _ = equiv.prove(row, work, spawn=PROCESSES.spawn, wait=PROCESSES.wait)
            result["outcome"] = outcome if outcome in ("equivalent", "line gone") else \
                f"not decided ({outcome})"
            result["proof_seconds"] = time.time() - began
        else:
            for folder in ("rtl", "dv", "scripts", "syn"):
                shutil.copytree(folder, os.path.join(work, folder))
            if not apply(row, work):
                result["outcome"] = "line gone"
            elif row["test"].startswith(FORMAL):
                result["outcome"], result["proof_seconds"] = run_formal(row, work, tokens)
            else:
                result["outcome"], result["costs"] = run_test(row, work, args, tokens)
    except StoppedError:
        result["outcome"] = "not run (time limit)"
    if PROCESSES.stopped and result.get("outcome") not in ("not run (time limit)",):
        result["outcome"] = "stopped (time limit)"
    clean(work)
    return row, result


def clean(work):
    # A row keeps its logs and results. The copied tree and the compiled testbench go, because
    # the whole table would otherwise leave about 11 GB behind.
    for folder in ("rtl", "dv", "scripts", "syn"):
        shutil.rmtree(os.path.join(work, folder), ignore_errors=True)
    for top, folders, _ in os.walk(work):
        if "obj" in folders:
            shutil.rmtree(os.path.join(top, "obj"), ignore_errors=True)
            folders.remove("obj")


def describe(row, result):
    text = f"{row['id']}  {row['unit']:8} {row['file']}:{row['line']:<5} {row['old']!r} -> " \
           f"{row['new']!r}  {row['test']}: {result['outcome']}"
    for key, build in sorted(result["costs"].get("builds", {}).items()):
        files = build.get("hit", 0) + build.get("miss", 0)
        text += f", build {build['seconds']:.0f} s ({build['cpu']:.0f} CPU s"
        if files:
            text += f", {build['hit']} of {files} C++ files from the cache"
        text += ")"
    for name, run in sorted(result["costs"].get("runs", {}).items()):
        text += f", run {run['seconds']:.0f} s"
    if result["proof_seconds"]:
        text += f", proof {result['proof_seconds']:.0f} s"
    return text


def run(args):
    table = read_table(args.table)
    rows = [row for row in table if not args.ids or row["id"] in args.ids]
    missing = set(args.ids) - {row["id"] for row in rows}
    if missing:
        sys.exit(f"mutants: no such rows: {' '.join(sorted(missing))}")
    if not rows:
        sys.exit("mutants: no rows to run")
    os.makedirs(args.build, exist_ok=True)
    start = time.time()
    tokens = Tokens(args.jobs)
    outcomes = []
    rows.sort(key=lambda row: -expected_seconds(row, args))
    deadline = start + args.limit
    with concurrent.futures.ThreadPoolExecutor(args.jobs) as pool:
        pending = {pool.submit(run_one, row, args, tokens) for row in rows}
        while pending:
            done, pending = concurrent.futures.wait(
                pending, timeout=max(1.0, deadline - time.time()),
                return_when=concurrent.futures.FIRST_COMPLETED)
            for future in done:
                row, result = future.result()
                outcomes.append((row, result))
                print(describe(row, result), flush=True)
            if pending and time.time() >= deadline and not PROCESSES.stopped:
                print(f"mutants: the table's time limit of {args.limit} s is reached, "
                      f"{len(pending)} rows are stopped or not run", flush=True)
                PROCESSES.stop()
    outcomes.sort(key=lambda item: rows.index(item[0]))

    counts = collections.Counter()
    for row, result in outcomes:
        outcome = result["outcome"]
        if outcome == "survived" and row["waiver"] != "-":
            outcome = "waived"
        counts[outcome.split(" (")[0]] += 1
        result["counted"] = outcome
    build_cpu = sum(build["cpu"] for _, result in outcomes
                    for build in result["costs"].get("builds", {}).values())
    run_cpu = sum(run["cpu"] for _, result in outcomes
                  for run in result["costs"].get("runs", {}).values())
    print(f"mutants: {len(outcomes)} rows: {counts['killed']} killed, {counts['equivalent']} "
          f"proved equivalent, {counts['waived']} waived, {counts['survived']} survived, "
          f"{counts['not built']} not built, {counts['line gone']} line gone, "
          f"{counts['timed out']} timed out, {counts['not decided']} not decided, "
          f"{counts['runner error']} runner errors, {counts['stopped']} stopped and "
          f"{counts['not run']} not run at the time limit")
    print(f"mutants: {time.time() - start:.0f} s on {args.jobs} jobs, builds {build_cpu:.0f} CPU s, "
          f"runs {run_cpu:.0f} CPU s")
    failed = len(outcomes) - counts["killed"] - counts["equivalent"] - counts["waived"]
    if counts["waived"] > 2:
        print(f"mutants: {counts['waived']} rows waived, at most two may be")
        failed += 1
    return 1 if failed else 0


def main():
    parser = argparse.ArgumentParser()
    commands = parser.add_subparsers(dest="command", required=True)
    draw_parser = commands.add_parser("draw")
    draw_parser.add_argument("--unit", required=True)
    draw_parser.add_argument("--count", type=int, required=True)
    draw_parser.add_argument("--test", required=True)
    draw_parser.add_argument("--seed", default="buttress")
    draw_parser.add_argument("--kind", choices=("both", "control", "data"), default="both")
    draw_parser.add_argument("files", nargs="+")
    run_parser = commands.add_parser("run")
    run_parser.add_argument("--build", default="build/mutants")
    run_parser.add_argument("--jobs", type=int, default=4)
    run_parser.add_argument("--coverage", action="store_true",
                            help="build as make test does with COVERAGE=1, to share its cache")
    run_parser.add_argument("--optimize", default="-O1",
                            help="gcc optimization of the evaluation code, as in make test")
    run_parser.add_argument("--changed-optimize", default="-O0",
                            help="gcc optimization of the generated files a row changes")
    run_parser.add_argument("--reference", default=os.path.abspath("build/test"),
                            help="build folder of make test, whose generated files a row's "
                                 "build is compared with")
    run_parser.add_argument("--cache", default=os.path.abspath("build/ccache"),
                            help="ccache folder, shared with make test so unchanged files hit")
    run_parser.add_argument("--table", default=TABLE)
    run_parser.add_argument("--limit", type=int, default=3600,
                            help="seconds for the whole table, after which running rows are "
                                 "stopped and the rest not run, each counting as a failure")
    run_parser.add_argument("ids", nargs="*")
    commands.add_parser("check")
    args = parser.parse_args()
    if args.command == "draw":
        draw(args)
        return 0
    if args.command == "check":
        return check(args)
    return run(args)


if __name__ == "__main__":
    sys.exit(main())
