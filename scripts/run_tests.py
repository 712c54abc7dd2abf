#!/usr/bin/env python3
"""Build and run the Verilator testbenches listed in dv/tests.txt."""
import argparse
import heapq
import json
import os
import re
import select
import shutil
import signal
import subprocess
import sys
import threading
import time

DEFAULT_SEED = 1
MODELS = "dv/models.f"
SHIPPED = "rtl/bt_l2.f"
NOT_SHIPPED = re.compile(r"_(checker|bind|cover)\.sv$")
TIMES = "times.json"


# LISTS
def parse_list(path):
    tests = []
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
            if any(not arg.startswith("+") for arg in plusargs):
                sys.exit(f"run_tests: {path}:{number}: plusargs must start with +")
            seed = DEFAULT_SEED
            for arg in plusargs:
                if arg.startswith("+verilator+seed+"):
                    seed = int(arg.split("+")[-1])
            plusargs = [arg for arg in plusargs if not arg.startswith("+verilator+seed+")]
            tests.append(dict(name=name, flist=flist, top=top, seed=seed, plusargs=plusargs,
                              where=f"{path}:{number}"))
    return tests


def read_tests(paths, others, selected, coverage):
    tests, names = [], {}
    for path in paths:
        for test in parse_list(path):
            if test["name"] in names:
                sys.exit(f"run_tests: {test['where']}: test {test['name']} is also on "
                         f"{names[test['name']]}")
            names[test["name"]] = test["where"]
            test["key"] = test["top"] + "__" + re.sub(r"[^A-Za-z0-9]+", "_", test["flist"])
            if coverage:
                test["key"] += "__coverage"
            tests.append(test)

    # A test belongs to exactly one list, so make test and make regress never run it twice.
    for path in others:
        for test in parse_list(path):
            if test["name"] in names:
                sys.exit(f"run_tests: {test['where']}: test {test['name']} is also on "
                         f"{names[test['name']]}")

    if selected:
        missing = set(selected) - set(names)
        if missing:
            sys.exit(f"run_tests: unknown tests {' '.join(sorted(missing))}")
        tests = [test for test in tests if test["name"] in selected]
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
            # Known coverage misses are read by scripts/coverage.py.
            if words[0].startswith(("coverage:", "cover:")):
                continue
            known[words[0]] = words[1].strip()
    return known


def flatten(flist):
    result = subprocess.run(["python3", "scripts/flist.py", flist, MODELS], capture_output=True,
                            text=True)
    if result.returncode != 0:
        return None, result.stderr
    return result.stdout, ""


def shipped_files():
    result = subprocess.run(["python3", "scripts/flist.py", SHIPPED], capture_output=True,
                            text=True, check=True)
    return {line for line in result.stdout.split() if line.endswith(".sv")
            and not NOT_SHIPPED.search(line)}


# JOBSERVER
# Every build, compile job and simulation holds one token of a GNU make jobserver, so the
# C++ compiles of one large testbench spread over the cores that the other builds and the
# tests leave free, and the total never exceeds --jobs.
class Jobserver:
    def __init__(self, jobs, shared=None):
        # make mutants hands its own jobserver down, so that all its mutants share the cores.
        self.jobs = jobs
        if shared:
            self.read, self.write = (int(fd) for fd in shared.split(","))
        else:
            self.read, self.write = os.pipe()
            os.write(self.write, b"+" * jobs)

    def take(self):
        # make turns the shared read end non-blocking, so wait for a token with select.
        while True:
            select.select([self.read], [], [])
            try:
                return os.read(self.read, 1)
            except BlockingIOError:
                continue

    def give(self, token):
        os.write(self.write, token)

    def make_env(self, env):
        env = dict(env)
        env["MAKEFLAGS"] = f"-j{self.jobs} --jobserver-auth={self.read},{self.write}"
        env.pop("MFLAGS", None)
        return env


def call(command, log, env=None, cwd=None, timeout=None, fds=()):
    # Runs one child and returns its status and the CPU seconds of it and its descendants.
    log.write(" ".join(command) + "\n")
    log.flush()
    process = subprocess.Popen(command, stdout=log, stderr=subprocess.STDOUT, env=env, cwd=cwd,
                               pass_fds=fds, start_new_session=timeout is not None)
    deadline = None if timeout is None else time.time() + timeout
    while True:
        pid, status, usage = os.wait4(process.pid, os.WNOHANG)
        if pid:
            break
        if deadline is not None and time.time() > deadline:
            os.killpg(process.pid, signal.SIGKILL)
            pid, status, usage = os.wait4(process.pid, 0)
            process.returncode = -1
            return None, usage.ru_utime + usage.ru_stime
        time.sleep(0.2)
    process.returncode = os.waitstatus_to_exitcode(status)
    return process.returncode, usage.ru_utime + usage.ru_stime


# BUILD
def changed_files(obj, reference):
    # Generated C++ files that differ from those of the same testbench in the reference build.
    changed = []
    for name in sorted(os.listdir(obj)):
        if not name.endswith(".cpp"):
            continue
        other = os.path.join(reference, name)
        if not os.path.isfile(other):
            changed.append(name)
            continue
        with open(os.path.join(obj, name), "rb") as mine, open(other, "rb") as theirs:
            if mine.read() != theirs.read():
                changed.append(name)
    return changed


def build(key, test, root, cache, coverage, shipped, jobserver, optimize, reference=None,
          changed_optimize=None):
    directory = os.path.join(root, key)
    shutil.rmtree(directory, ignore_errors=True)
    os.makedirs(directory)
    obj = os.path.join(directory, "obj")
    cpu = 0.0
    with open(os.path.join(directory, "build.log"), "w") as log:
        listing, error = flatten(test["flist"])
        if listing is None:
            log.write(error)
            return False, cpu, {}
        files = os.path.join(directory, "files.f")
        with open(files, "w") as handle:
            handle.write(listing)

        # No -j for Verilator: it would then concatenate its output into as many files as
        # jobs, and the compiler cache could not reuse the files a mutant leaves unchanged.
        command = [
            "verilator", "--cc", "--exe", "--main", "--timing", "--assert", "-Wno-fatal",
            "-O3", "--x-assign", "unique", "--x-initial", "unique",
            "--top-module", test["top"], "--Mdir", obj, "-o", "sim",
        ]
        if coverage:
            # Only the shipped RTL is instrumented. Cover properties and covergroups keep their
            # points in every file, because coverage_off leaves user coverage on.
            config = os.path.join(directory, "coverage.vlt")
            with open(config, "w") as handle:
                handle.write("`verilator_config\n")
                for path in listing.split():
                    if path.endswith(".sv") and path not in shipped:
                        handle.write(f'coverage_off -file "{path}"\n')
            command += ["--coverage-line", "--coverage-user", config]
        command += ["-f", files]
        status, seconds = call(command, log)
        cpu += seconds
        if status != 0:
            return False, cpu, {}

        # -O1 for the C++ halves the build time of the top-level testbench against -O2,
        # and the tests run for seconds either way. -O0 would make the simulation about nine
        # times slower (tb_mramc), so only the code that runs once (constructors, initial
        # values) is built without optimization, which compiles it more than ten times faster.
        # Without the precompiled header, because gcc writes a different one in every build
        # folder and the cache would then miss on every file of a mutant's build.
        command = ["make", "-C", obj, "-f", f"V{test['top']}.mk",
                   f"OPT_FAST={optimize}", "OPT_SLOW=-O0", f"OPT_GLOBAL={optimize}",
                   "VK_PCH_I_FAST=", "VK_PCH_I_SLOW="]

        # A mutant's build compiles the files its fault changed with less optimization, and
        # takes every other file from the cache at the flags of the reference build.
        reference_obj = os.path.join(reference, key, "obj") if reference else None
        if changed_optimize and reference_obj and os.path.isdir(reference_obj):
            changed = changed_files(obj, reference_obj)
            with open(os.path.join(obj, "changed.mk"), "w") as handle:
                for name in changed:
                    handle.write(f"{name[:-4]}.o: override OPT_FAST := {changed_optimize}\n")
            command[5:5] = ["-f", "changed.mk"]
            log.write(f"{len(changed)} generated files differ from {reference_obj}: "
                      f"{' '.join(changed)}\n")
        env = jobserver.make_env(os.environ)
        statslog = os.path.abspath(os.path.join(directory, "ccache.log"))
        if cache:
            # The base folder makes the cached paths relative to the tree, so the copies that
            # make mutants builds in share the entries of the tree itself.
            command.append("OBJCACHE=ccache")
            env.update(CCACHE_DIR=cache, CCACHE_BASEDIR=os.getcwd(), CCACHE_MAXSIZE="20G",
                       CCACHE_NOHASHDIR="1", CCACHE_STATSLOG=statslog,
                       CCACHE_SLOPPINESS="pch_defines,time_macros,include_file_mtime,"
                                         "include_file_ctime")
        status, seconds = call(command, log, env=env, fds=(jobserver.read, jobserver.write))
        cpu += seconds
    return status == 0, cpu, cache_use(statslog, obj)


def cache_use(statslog, obj):
    # Files compiled and files found in the cache, with their sizes, from ccache's own log.
    use = dict(hit=0, miss=0, hit_bytes=0, miss_bytes=0)
    if not os.path.exists(statslog):
        return use
    with open(statslog) as handle:
        blocks = handle.read().split("# ")[1:]
    for block in blocks:
        lines = block.splitlines()
        source = os.path.join(obj, lines[0].strip())
        size = os.path.getsize(source) if os.path.isfile(source) else 0
        if "direct_cache_hit" in lines or "preprocessed_cache_hit" in lines:
            use["hit"] += 1
            use["hit_bytes"] += size
        elif "cache_miss" in lines:
            use["miss"] += 1
            use["miss_bytes"] += size
    return use


# RUN
def run(test, root, timeout, coverage):
    directory = os.path.join(root, test["name"])
    os.makedirs(directory, exist_ok=True)
    log_path = os.path.join(directory, "sim.log")
    data = os.path.join(directory, "coverage.dat")
    if os.path.exists(data):
        os.unlink(data)
    binary = os.path.abspath(os.path.join(root, test["key"], "obj", "sim"))
    command = [binary, "+verilator+rand+reset+2", f"+verilator+seed+{test['seed']}"]
    if coverage:
        command.append(f"+verilator+coverage+file+{data}")
    command += test["plusargs"]
    with open(log_path, "w") as log:
        # Run from the repository root, where test inputs are named relative to it.
        status, cpu = call(command, log, timeout=timeout)
    if status is None:
        return f"wall-clock time-out after {timeout} s", cpu
    with open(log_path, errors="replace") as handle:
        lines = handle.read().splitlines()
    if status != 0:
        return f"exit status {status}", cpu
    if any(line.startswith(("%Error", "%Fatal")) or "Assertion failed" in line for line in lines):
        return "error in log", cpu
    if "TEST PASSED" not in lines:
        return "no TEST PASSED line", cpu
    if coverage and not os.path.exists(data):
        return "no coverage file", cpu
    return None, cpu


# SCHEDULE
def schedule(tests, args, cache, shipped):
    # Longest path first: a build ranks by its own time plus its longest test, and a test by
    # its time, both from the last run in this folder. Without one, larger testbenches and
    # earlier tests go first.
    history = {}
    history_path = os.path.join(args.build, TIMES)
    if os.path.exists(history_path):
        with open(history_path) as handle:
            history = json.load(handle)
    builds = {}
    for test in tests:
        builds.setdefault(test["key"], []).append(test)
    estimate = {}
    for key, members in builds.items():
        listing, _ = flatten(members[0]["flist"])
        size = sum(os.path.getsize(path) for path in (listing or "").split()
                   if os.path.isfile(path))
        estimate[key] = history.get(key, size / 2000.0) + max(
            history.get(test["name"], 0.0) for test in members)

    jobserver = Jobserver(args.jobs, args.jobserver)
    lock = threading.Condition()
    ready, running = [], [0]
    results, build_results, order = {}, {}, [0]
    start = time.time()

    def push(priority, kind, item):
        order[0] += 1
        heapq.heappush(ready, (-priority, order[0], kind, item))

    for key in builds:
        push(estimate[key], "build", key)

    def work(kind, item, token):
        began = time.time()
        try:
            if kind == "build":
                passed, cpu, use = build(item, builds[item][0], args.build, cache,
                                         args.coverage, shipped, jobserver, args.optimize,
                                         args.reference, args.changed_optimize)
                seconds = time.time() - began
                cached = ""
                if use.get("hit", 0) + use.get("miss", 0):
                    cached = (f", {use['hit']} of {use['hit'] + use['miss']} C++ files from the "
                              f"cache, {use['miss_bytes'] / 1e6:.1f} of "
                              f"{(use['hit_bytes'] + use['miss_bytes']) / 1e6:.1f} MB compiled")
                print(f"build {item}: {'ok' if passed else 'FAILED'} in {seconds:.1f} s "
                      f"({cpu:.0f} CPU s{cached}), at {time.time() - start:.0f} s", flush=True)
            else:
                reason, cpu = run(item, args.build, args.timeout, args.coverage)
                seconds = time.time() - began
        finally:
            jobserver.give(token)
        with lock:
            if kind == "build":
                build_results[item] = (passed, seconds, cpu, use)
                for test in builds[item]:
                    if passed:
                        push(history.get(test["name"], 0.0), "test", test)
                    else:
                        results[test["name"]] = ("build failed", 0.0, 0.0)
            else:
                results[item["name"]] = (reason, seconds, cpu)
            running[0] -= 1
            lock.notify_all()

    while True:
        with lock:
            while not ready and running[0]:
                lock.wait()
            if not ready:
                break
            _, _, kind, item = heapq.heappop(ready)
            running[0] += 1
        token = jobserver.take()
        threading.Thread(target=work, args=(kind, item, token), daemon=True).start()

    history.update({key: value[1] for key, value in build_results.items()})
    history.update({name: value[1] for name, value in results.items() if value[1] > 0})
    with open(history_path, "w") as handle:
        json.dump(history, handle, indent=1, sort_keys=True)
    return results, build_results, time.time() - start


# SUMMARY
def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--tests", action="append", default=[])
    parser.add_argument("--other", action="append", default=[],
                        help="another test list whose names must not repeat")
    parser.add_argument("--known", default="dv/known_issues.txt")
    parser.add_argument("--build", default="build/test")
    parser.add_argument("--jobs", type=int, default=4)
    parser.add_argument("--timeout", type=int, default=900)
    parser.add_argument("--select", default="")
    parser.add_argument("--coverage", action="store_true")
    parser.add_argument("--optimize", default="-O1",
                        help="gcc optimization of the evaluation code")
    parser.add_argument("--reference", default=None,
                        help="build folder of the same testbenches from the unchanged tree")
    parser.add_argument("--changed-optimize", default=None,
                        help="gcc optimization of the files that differ from --reference")
    parser.add_argument("--jobserver", default=None,
                        help="read and write descriptors of a jobserver to take tokens from")
    parser.add_argument("--cache", default=None,
                        help="ccache folder shared by builds (default: <build>/../ccache)")
    args = parser.parse_args()

    lists = args.tests or ["dv/tests.txt"]
    tests = read_tests(lists, args.other, args.select.split(), args.coverage)
    if not tests:
        print(f"run_tests: no tests in {' '.join(lists)}, nothing was run")
        return 0
    cache = None
    if shutil.which("ccache"):
        cache = os.path.abspath(args.cache or os.path.join(args.build, "..", "ccache"))
        os.makedirs(cache, exist_ok=True)
    else:
        print("run_tests: ccache is not on PATH, so every build compiles from scratch")
    known = read_known(args.known)
    os.makedirs(args.build, exist_ok=True)
    shipped = shipped_files() if args.coverage else set()

    results, builds, wall = schedule(tests, args, cache, shipped)

    rows, failures, known_failures, stale = [], 0, 0, []
    for test in tests:
        reason, seconds, _ = results[test["name"]]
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

    # CPU time is what a machine with fewer cores has to share out, so it is given with the
    # wall-clock time of the run.
    build_cpu = sum(value[2] for value in builds.values())
    test_cpu = sum(value[2] for value in results.values())
    longest = max(value[1] for value in builds.values()) if builds else 0.0
    lines.append(f"builds: {len(builds)} in {sum(value[1] for value in builds.values()):.0f} s, "
                 f"{build_cpu:.0f} CPU s, longest {longest:.0f} s")
    lines.append(f"runs: {len(results)} in {sum(value[1] for value in results.values()):.0f} s, "
                 f"{test_cpu:.0f} CPU s")
    lines.append(f"wall clock {wall:.0f} s on {args.jobs} jobs, "
                 f"{(build_cpu + test_cpu) / 2:.0f} s of CPU time per core on two cores")
    passed = len(tests) - failures - known_failures
    lines.append(f"test: {passed} passed, {known_failures} known failures, {failures} failed "
                 f"of {len(tests)}")
    if args.coverage:
        # make coverage merges exactly the files this run wrote, one per test.
        with open(os.path.join(args.build, "coverage_files.txt"), "w") as handle:
            for test in tests:
                data = os.path.join(args.build, test["name"], "coverage.dat")
                if results[test["name"]][0] != "build failed" and os.path.exists(data):
                    handle.write(f"{test['name']} {data}\n")
    with open(os.path.join(args.build, "results.json"), "w") as handle:
        json.dump({test["name"]: results[test["name"]][0] for test in tests}, handle, indent=1)
    costs = dict(builds={key: dict(seconds=value[1], cpu=value[2], **value[3])
                         for key, value in builds.items()},
                 runs={name: dict(seconds=value[1], cpu=value[2])
                       for name, value in results.items()})
    with open(os.path.join(args.build, "costs.json"), "w") as handle:
        json.dump(costs, handle, indent=1, sort_keys=True)
    with open(os.path.join(args.build, "summary.txt"), "w") as handle:
        handle.write("\n".join(lines) + "\n")
    print("\n".join(lines))
    return 1 if failures else 0


sys.exit(main())
