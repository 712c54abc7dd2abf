#!/usr/bin/env python3
"""Build and run the Verilator testbenches listed in dv/tests.txt."""
import argparse
import concurrent.futures
import os
import re
import shutil
import subprocess
import sys
import time

DEFAULT_SEED = 1
MODELS = "dv/models.f"


def read_tests(path, selected):
    tests, names = [], set()
    if not os.path.exists(path):
        sys.exit(f"run_tests: missing {path}")
    with open(path) as handle:
        for number, raw in enumerate(handle, 1):
            words = raw.split()
            if not words:
                continue
            if len(words) < 3:
                sys.exit(f"run_tests: {path}:{number}: expected <name> <file list> <top> [plusargs]")
            name, flist, top, plusargs = words[0], words[1], words[2], words[3:]
            if name in names:
                sys.exit(f"run_tests: {path}:{number}: duplicate test {name}")
            if any(not arg.startswith("+") for arg in plusargs):
                sys.exit(f"run_tests: {path}:{number}: plusargs must start with +")
            names.add(name)
            seed = DEFAULT_SEED
            for arg in plusargs:
                if arg.startswith("+verilator+seed+"):
                    seed = int(arg.split("+")[-1])
            plusargs = [arg for arg in plusargs if not arg.startswith("+verilator+seed+")]
            key = top + "__" + re.sub(r"[^A-Za-z0-9]+", "_", flist)
            tests.append(dict(name=name, flist=flist, top=top, key=key, seed=seed, plusargs=plusargs))
    if selected:
        missing = set(selected) - names
        if missing:
            sys.exit(f"run_tests: unknown tests {' '.join(sorted(missing))}")
        tests = [test for test in tests if test["name"] in selected]
    if not tests:
        sys.exit(f"run_tests: no tests in {path}")
    return tests


def read_known(path):
    known = {}
    if not os.path.exists(path):
        return known
    with open(path) as handle:
        for number, raw in enumerate(handle, 1):
            words = raw.split(maxsplit=1)
            if not words:
                continue
            if len(words) < 2:
                sys.exit(f"run_tests: {path}:{number}: a known issue needs a reason")
            known[words[0]] = words[1].strip()
    return known


def build(key, flist, top, root, jobs, cache):
    directory = os.path.join(root, key)
    os.makedirs(directory, exist_ok=True)
    log = os.path.join(directory, "build.log")
    obj = os.path.join(directory, "obj")
    start = time.time()
    with open(log, "w") as out:
        files = os.path.join(directory, "files.f")
        with open(files, "w") as flat:
            status = subprocess.call(["python3", "scripts/flist.py", flist, MODELS],
                                     stdout=flat, stderr=out)
        if status == 0:
            # No -j here: Verilator would then concatenate its output into as many files as
            # jobs, and the compiler cache could not reuse the files a mutant leaves unchanged.
            command = [
                "verilator", "--cc", "--exe", "--main", "--timing", "--assert", "-Wno-fatal",
                "-O3", "--x-assign", "unique", "--x-initial", "unique",
                "--top-module", top, "--Mdir", obj, "-o", "sim", "-f", files,
            ]
            out.write(" ".join(command) + "\n")
            out.flush()
            status = subprocess.call(command, stdout=out, stderr=subprocess.STDOUT)
        if status == 0:
            # -O1 for the C++ halves the build time of the top-level testbench against -O2,
            # and the tests run for seconds either way.
            command = ["make", "-C", obj, "-f", f"V{top}.mk", "-j", str(jobs),
                       "OPT_FAST=-O1", "OPT_SLOW=-O1", "OPT_GLOBAL=-O1"]
            env = dict(os.environ)
            if cache:
                command.append("OBJCACHE=ccache")
                env.update(CCACHE_DIR=cache, CCACHE_MAXSIZE="20G",
                           CCACHE_SLOPPINESS="pch_defines,time_macros,include_file_mtime,"
                                             "include_file_ctime")
            out.write(" ".join(command) + "\n")
            out.flush()
            status = subprocess.call(command, stdout=out, stderr=subprocess.STDOUT, env=env)
    return key, status == 0, time.time() - start


def run(test, root, timeout):
    directory = os.path.join(root, test["name"])
    os.makedirs(directory, exist_ok=True)
    log = os.path.join(directory, "sim.log")
    binary = os.path.abspath(os.path.join(root, test["key"], "obj", "sim"))
    command = [binary, "+verilator+rand+reset+2", f"+verilator+seed+{test['seed']}"] + test["plusargs"]
    start = time.time()
    with open(log, "w") as out:
        out.write(" ".join(command) + "\n")
        out.flush()
        try:
            # Run from the repository root, where test inputs are named relative to it.
            status = subprocess.call(command, stdout=out, stderr=subprocess.STDOUT,
                                     timeout=timeout)
            reason = None if status == 0 else f"exit status {status}"
        except subprocess.TimeoutExpired:
            reason = f"wall-clock time-out after {timeout} s"
    seconds = time.time() - start
    with open(log, errors="replace") as handle:
        lines = handle.read().splitlines()
    if reason is None:
        if any(line.startswith(("%Error", "%Fatal")) or "Assertion failed" in line for line in lines):
            reason = "error in log"
        elif "TEST PASSED" not in lines:
            reason = "no TEST PASSED line"
    return test["name"], reason, seconds


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--tests", default="dv/tests.txt")
    parser.add_argument("--known", default="dv/known_issues.txt")
    parser.add_argument("--build", default="build/test")
    parser.add_argument("--jobs", type=int, default=4)
    parser.add_argument("--timeout", type=int, default=900)
    parser.add_argument("--select", default="")
    parser.add_argument("--cache", default=None,
                        help="ccache folder shared by builds (default: <build>/../ccache)")
    args = parser.parse_args()

    tests = read_tests(args.tests, args.select.split())
    cache = None
    if shutil.which("ccache"):
        cache = os.path.abspath(args.cache or os.path.join(args.build, "..", "ccache"))
        os.makedirs(cache, exist_ok=True)
    else:
        print("run_tests: ccache is not on PATH, so every build compiles from scratch")
    known = read_known(args.known)
    os.makedirs(args.build, exist_ok=True)

    # BUILD
    # Two threads per build and several builds at once, because each top-level build spends
    # most of its time compiling one large file on one thread.
    build_jobs = max(1, min(2, args.jobs))
    builds = {test["key"]: test for test in tests}
    # Largest testbenches first, so the long compiles overlap the short ones.
    size = {}
    for key, test in builds.items():
        listing = subprocess.run(["python3", "scripts/flist.py", test["flist"], MODELS],
                                 capture_output=True, text=True)
        size[key] = sum(os.path.getsize(line) for line in listing.stdout.split()
                        if not line.startswith("+") and os.path.isfile(line))
    builds = dict(sorted(builds.items(), key=lambda item: -size[item[0]]))
    built, build_seconds = {}, {}
    with concurrent.futures.ThreadPoolExecutor(max(1, args.jobs // build_jobs)) as pool:
        futures = [pool.submit(build, key, test["flist"], test["top"], args.build, build_jobs,
                               cache)
                   for key, test in builds.items()]
        for future in concurrent.futures.as_completed(futures):
            key, passed, seconds = future.result()
            built[key] = passed
            build_seconds[key] = seconds
            print(f"build {key}: {'ok' if passed else 'FAILED'} in {seconds:.1f} s", flush=True)

    # RUN
    results = {}
    with concurrent.futures.ThreadPoolExecutor(max(1, args.jobs)) as pool:
        futures = []
        for test in tests:
            if built[test["key"]]:
                futures.append(pool.submit(run, test, args.build, args.timeout))
            else:
                results[test["name"]] = ("build failed", 0.0)
        for future in concurrent.futures.as_completed(futures):
            name, reason, seconds = future.result()
            results[name] = (reason, seconds)

    # SUMMARY
    rows, failures, known_failures, stale = [], 0, 0, []
    for test in tests:
        reason, seconds = results[test["name"]]
        if reason is None:
            result = "PASS"
            if test["name"] in known:
                stale.append(test["name"])
        elif test["name"] in known:
            result = "KNOWN-FAIL"
            known_failures += 1
        else:
            result = "FAIL"
            failures += 1
        detail = "" if reason is None else reason
        rows.append(f"{test['name']:<32} {result:<10} {seconds:8.1f}  {detail}")
    lines = [f"{'test':<32} {'result':<10} {'seconds':>8}", *rows]
    for name in stale:
        lines.append(f"{name} passes, so remove it from {args.known}")
    for name in sorted(set(known) - {test["name"] for test in tests}):
        lines.append(f"{name} in {args.known} is not a test in this run")
    passed = len(tests) - failures - known_failures
    lines.append(f"test: {passed} passed, {known_failures} known failures, {failures} failed "
                 f"of {len(tests)}")
    with open(os.path.join(args.build, "summary.txt"), "w") as handle:
        handle.write("\n".join(lines) + "\n")
    print("\n".join(lines))
    return 1 if failures else 0


sys.exit(main())
