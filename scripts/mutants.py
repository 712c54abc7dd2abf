#!/usr/bin/env python3
"""Draw and run the one-line RTL mutants listed in dv/mutants.tsv."""
import argparse
import concurrent.futures
import json
import os
import re
import shutil
import subprocess
import sys
import tempfile
import time

TABLE = "dv/mutants.tsv"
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


def read_table():
    rows = []
    if not os.path.exists(TABLE):
        return rows
    with open(TABLE) as handle:
        for number, raw in enumerate(handle, 1):
            if number == 1 or not raw.strip():
                continue
            fields = raw.rstrip("\n").split("\t")
            if len(fields) != len(COLUMNS):
                sys.exit(f"mutants: {TABLE}:{number}: expected {len(COLUMNS)} columns")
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
        if problem:
            bad += 1
            print(f"mutants: {row['id']} {row['file']}:{row['line']}: {problem}")
    print(f"mutants check: {len(rows)} rows, {bad} whose old text is not on its line")
    return 1 if bad else 0


def run_one(row, build, jobs, jobserver, cache, coverage):
    work = os.path.join(build, row["id"])
    shutil.rmtree(work, ignore_errors=True)
    os.makedirs(work)
    for folder in ("rtl", "dv", "scripts", "syn"):
        shutil.copytree(folder, os.path.join(work, folder))
    if not apply(row, work):
        return row, "line gone", 0.0, 0.0
    # run_tests.py sets the ccache base folder to the copy, so the paths of the copy hash like
    # those of the tree and every file the mutant leaves unchanged is found in the cache.
    command = [sys.executable, "scripts/run_tests.py", "--tests", "dv/tests.txt", "--known",
               "/dev/null", "--build", "build/test", "--jobs", str(jobs), "--select", row["test"],
               "--cache", cache, "--jobserver", f"{jobserver[0]},{jobserver[1]}"]
    if coverage:
        command.append("--coverage")
    with open(os.path.join(work, "run.log"), "w") as handle:
        subprocess.run(command, cwd=work, stdout=handle, stderr=subprocess.STDOUT,
                       pass_fds=jobserver)
    try:
        with open(os.path.join(work, "build", "test", "results.json")) as handle:
            reason = json.load(handle)[row["test"]]
        with open(os.path.join(work, "build", "test", "times.json")) as handle:
            times = json.load(handle)
    except (OSError, KeyError, ValueError):
        return row, "runner error", 0.0, 0.0
    run_seconds = times.get(row["test"], 0.0)
    build_seconds = sum(value for key, value in times.items() if key != row["test"])
    if reason == "build failed":
        outcome = "does not build"
    elif reason and reason.startswith("wall-clock time-out"):
        # Only the testbench's own cycle watchdog counts as a kill.
        outcome = "timed out"
    elif reason:
        outcome = "killed"
    elif row["waiver"].startswith("equivalent:"):
        # A survivor whose waiver starts with "equivalent:" was proved equivalent by make equiv.
        outcome = "equivalent"
    else:
        outcome = "survived"
    return row, outcome, build_seconds, run_seconds


def run(args):
    rows = [row for row in read_table() if not args.ids or row["id"] in args.ids]
    if not rows:
        sys.exit("mutants: no rows to run")
    os.makedirs(args.build, exist_ok=True)
    start = time.time()
    jobserver = os.pipe()
    os.write(jobserver[1], b"+" * args.jobs)
    outcomes = []
    with concurrent.futures.ThreadPoolExecutor(args.jobs) as pool:
        results = pool.map(lambda row: run_one(row, args.build, args.jobs, jobserver, args.cache,
                                               args.coverage), rows)
        for row, outcome, build_seconds, run_seconds in results:
            outcomes.append((row, outcome))
            print(f"{row['id']}  {row['unit']:8} {row['kind']:7} {row['file']}:{row['line']:5} "
                  f"{row['old']!r} -> {row['new']!r}  {row['test']}: {outcome}, build "
                  f"{build_seconds:.0f} s, run {run_seconds:.0f} s", flush=True)
    survived = [row for row, outcome in outcomes if outcome == "survived" and row["waiver"] == "-"]
    equivalent = [row for row, outcome in outcomes if outcome == "equivalent"]
    waived = [row for row, outcome in outcomes if outcome == "survived" and row["waiver"] != "-"]
    broken = [row for row, outcome in outcomes
              if outcome in ("does not build", "line gone", "timed out", "runner error")]
    killed = sum(outcome == "killed" for _, outcome in outcomes)
    print(f"mutants: {len(outcomes)} run, {killed} killed, {len(survived)} survived, "
          f"{len(equivalent)} equivalent, {len(waived)} waived, {len(broken)} not applicable "
          f"or not decided, in {time.time() - start:.0f} s on {args.jobs} jobs")
    if len(waived) > 2:
        print("mutants: more than two waivers")
    return 1 if survived or broken or len(waived) > 2 else 0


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
    run_parser.add_argument("--cache", default=os.path.abspath("build/ccache"),
                            help="ccache folder, shared with make test so unchanged files hit")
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
