#!/usr/bin/env python3
"""Draw and run the one-line RTL mutants listed in dv/mutants.tsv."""
import argparse
import concurrent.futures
import os
import re
import shutil
import subprocess
import sys
import tempfile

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
    for kind, count in (("control", (args.count + 1) // 2), ("data", args.count // 2)):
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


def run_one(row, build, build_jobs, cache):
    work = os.path.join(build, row["id"])
    shutil.rmtree(work, ignore_errors=True)
    os.makedirs(work)
    for folder in ("rtl", "dv", "scripts", "syn"):
        shutil.copytree(folder, os.path.join(work, folder))
    if not apply(row, work):
        return row, "line gone"
    log = os.path.join(work, "run.log")
    with open(log, "w") as handle:
        result = subprocess.run(
            [sys.executable, "scripts/run_tests.py", "--tests", "dv/tests.txt", "--known", "/dev/null",
             "--build", "build", "--jobs", str(build_jobs), "--select", row["test"],
             "--cache", cache],
            cwd=work,
            stdout=handle,
            stderr=subprocess.STDOUT,
        )
    with open(log) as handle:
        text = handle.read()
    if ": FAILED in " in text:
        return row, "does not build"
    return row, ("killed" if result.returncode != 0 else "survived")


def run(args):
    rows = [row for row in read_table() if not args.ids or row["id"] in args.ids]
    if not rows:
        sys.exit("mutants: no rows to run")
    os.makedirs(args.build, exist_ok=True)
    outcomes = []
    with concurrent.futures.ThreadPoolExecutor(args.jobs) as pool:
        for row, outcome in pool.map(lambda row: run_one(row, args.build, args.build_jobs, args.cache), rows):
            outcomes.append((row, outcome))
            print(f"{row['id']}  {row['unit']:8} {row['kind']:7} {row['file']}:{row['line']:5} "
                  f"{row['old']!r} -> {row['new']!r}  {row['test']}: {outcome}", flush=True)
    survived = [row for row, outcome in outcomes if outcome == "survived" and row["waiver"] == "-"]
    waived = [row for row, outcome in outcomes if outcome == "survived" and row["waiver"] != "-"]
    broken = [row for row, outcome in outcomes if outcome in ("does not build", "line gone")]
    killed = sum(outcome == "killed" for _, outcome in outcomes)
    print(f"mutants: {len(outcomes)} run, {killed} killed, {len(survived)} survived, "
          f"{len(waived)} waived, {len(broken)} not applicable")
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
    draw_parser.add_argument("files", nargs="+")
    run_parser = commands.add_parser("run")
    run_parser.add_argument("--build", default="build/mutants")
    run_parser.add_argument("--jobs", type=int, default=4)
    run_parser.add_argument("--build-jobs", type=int, default=2)
    run_parser.add_argument("--cache", default=os.path.abspath("build/ccache"),
                            help="ccache folder, shared with make test so unchanged files hit")
    run_parser.add_argument("ids", nargs="*")
    args = parser.parse_args()
    if args.command == "draw":
        draw(args)
        return 0
    return run(args)


if __name__ == "__main__":
    sys.exit(main())
