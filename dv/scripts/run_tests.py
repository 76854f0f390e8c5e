#!/usr/bin/env python3
# =============================================================================
# run_tests.py : build and run the top-level tests in parallel
# =============================================================================
"""Run the top-level tests of dv/tests/tests.list on one simulator and build.

Each test runs once per seed when it is marked random (seeds=all), and once
with seed 1 otherwise, and also with every seed of its extra_seeds option. A
run passes when the simulator exits with 0 and the log holds the line 'TEST
PASSED'. Failing runs of a test and build listed in dv/tests/known_issues.list
are reported as KNOWN and do not fail the run.

With --sim verilator the testbench is built once per build with Verilator.
With --coverage as well, the build counts lines, branches and covergroups, and
each run writes its coverage data to cov/<test>.<build>.s<seed>.dat under the
output folder. A run that leaves no coverage file fails.
Any other simulator name runs the command template of BHN_SIM_CMD (fields
{list}, {top} and {seed}), and BHN_SIM_RANDOM_INIT ({seed}, {dut}) is added
for tests that start from a random state. The Makefile sets both.
"""

import argparse
import concurrent.futures
import glob
import os
import re
import shlex
import shutil
import subprocess
import sys
import time

ROOT = os.path.abspath(os.path.join(os.path.dirname(__file__), "..", ".."))
BUILDS = {"large": 0, "small": 1, "proof": 2}
TIMEOUT = 600
COVERAGE_FLAGS = ["--coverage-line", "--coverage-user"]
UNOPTIMIZED_SIZE = 8 * 1024 * 1024
TESTBENCH_PROCESS = "VlCoroutine Vtb___024root___eval_initial__TOP__Vtiming"
FIRST_LIST = os.path.join("dv", "coverage", "first_runs.list")


# -----------------------------------------------------------------------------
# Lists
# -----------------------------------------------------------------------------
def read_tests(path):
    tests = []
    with open(path) as handle:
        for number, raw in enumerate(handle, 1):
            line = raw.split("#", 1)[0].strip()
            if not line:
                continue
            words = line.split()
            if len(words) < 2:
                sys.exit(f"{path}:{number}: expected 'name builds [options]'")
            options = {}
            for word in words[2:]:
                if "=" not in word:
                    sys.exit(f"{path}:{number}: option '{word}' is not key=value")
                key, value = word.split("=", 1)
                options[key] = value
            for build in words[1].split(","):
                if build not in BUILDS:
                    sys.exit(f"{path}:{number}: unknown build '{build}'")
            try:
                options["extra_seeds"] = [int(seed) for seed in
                                          options.get("extra_seeds", "").split(",") if seed]
            except ValueError:
                sys.exit(f"{path}:{number}: extra_seeds must be a list of numbers")
            tests.append((words[0], words[1].split(","), options))
    return tests


def seed_counts(text, builds):
    """--seeds as one count, or as build=count pairs for every build run."""
    if text.isdigit():
        return {build: int(text) for build in builds}
    counts = {}
    for pair in text.split(","):
        build, _, count = pair.partition("=")
        if build not in BUILDS or not count.isdigit():
            sys.exit(f"--seeds: expected N or build=N pairs, not '{text}'")
        counts[build] = int(count)
    missing = set(builds) - set(counts)
    if missing:
        sys.exit(f"--seeds gives no count for build {', '.join(sorted(missing))}")
    return counts


def read_first(path):
    """Seconds of the runs that start first, by test and build."""
    first = {}
    if not os.path.exists(path):
        return first
    with open(path) as handle:
        for number, raw in enumerate(handle, 1):
            words = raw.split("#", 1)[0].split()
            if not words:
                continue
            if len(words) != 3 or not words[2].replace(".", "", 1).isdigit():
                sys.exit(f"{path}:{number}: expected 'name build seconds'")
            first[(words[0], words[1])] = float(words[2])
    return first


def read_known(path):
    known = {}
    if not os.path.exists(path):
        return known
    with open(path) as handle:
        for number, raw in enumerate(handle, 1):
            line = raw.strip()
            if not line or line.startswith("#"):
                continue
            words = line.split(None, 2)
            if len(words) < 3:
                sys.exit(f"{path}:{number}: expected 'name build reason'")
            known[(words[0], words[1])] = words[2]
    return known


# -----------------------------------------------------------------------------
# Simulator commands
# -----------------------------------------------------------------------------
def listed_files(path, seen=None):
    """Every word of a file list and of the lists it includes."""
    seen = seen if seen is not None else set()
    full = os.path.join(ROOT, path)
    if full in seen or not os.path.exists(full):
        return []
    seen.add(full)
    words = []
    with open(full) as handle:
        tokens = [word for line in handle for word in line.split("//")[0].split()]
    for index, word in enumerate(tokens):
        if word in ("-f", "-F") and index + 1 < len(tokens):
            words += listed_files(tokens[index + 1], seen)
        words.append(word)
    return words


def design_args(args, build):
    files = ["--timescale", "1ns/1ps", "+incdir+rtl/include", "-f", args.design]
    checkers = sorted(glob.glob(os.path.join("rtl", "checkers", "*.sv"), root_dir=ROOT))
    listed = {os.path.normpath(word) for word in listed_files(args.design)}
    if not args.no_checkers:
        files += [path for path in checkers if os.path.normpath(path) not in listed]
    return files + ["-f", "dv/tb.f", f"-GBUILD={BUILDS[build]}"]


def write_list(args, build, out):
    path = os.path.join(out, f"tb_{build}.f")
    with open(path, "w") as handle:
        for word in design_args(args, build):
            handle.write(word + "\n")
    return path


def verilator_build(args, build, out):
    """Verilate and compile one build, and return its binary or None.

    Verilator's output is compiled file by file. Verilator's default groups
    the files into one per job, and with one job the testbench's processes
    went into the single group with the whole design and were compiled
    optimized.
    """
    obj = os.path.join(out, f"obj_{build}")
    log = os.path.join(out, f"build_{build}.log")
    command = [
        "verilator", "--main", "--exe", "--timing", "--assert", "-Wno-fatal", "-Wno-lint",
        "-Wno-style", "--x-assign", "unique", "--x-initial", "unique",
        "--top-module", "tb", "-Mdir", obj, "-o", "Vtb", "-j", str(build_jobs(args, build)),
        "--output-groups", "0",
    ]
    if args.coverage:
        command += COVERAGE_FLAGS
    command += design_args(args, build)
    start = time.time()
    with open(log, "w") as handle:
        result = subprocess.run(command, cwd=ROOT, stdout=handle, stderr=subprocess.STDOUT)
        if result.returncode == 0:
            makefile = slow_build_makefile(os.path.join(ROOT, obj))
            result = subprocess.run(["make", "-C", obj, "-f", makefile, "-j", str(build_jobs(args, build))],
                                    cwd=ROOT, stdout=handle, stderr=subprocess.STDOUT)
    print(f"build {build}: {'ok' if result.returncode == 0 else 'FAILED'} "
          f"({time.time() - start:.0f} s, {log})", flush=True)
    return os.path.join(obj, "Vtb") if result.returncode == 0 else None


def build_jobs(args, build):
    """The builds compile side by side and share the job count."""
    builds = args.build.split(",")
    share, rest = divmod(args.jobs, len(builds))
    return max(1, share + (builds.index(build) < rest))


def mostly_processes(path):
    """Whether nine lines in ten of a C++ file are the testbench's processes."""
    inside = False
    process_lines = 0
    lines = 0
    with open(path, errors="replace") as handle:
        for line in handle:
            lines += 1
            if line.startswith(TESTBENCH_PROCESS) and line.rstrip().endswith("{"):
                inside = True
            elif inside and line.startswith("}"):
                inside = False
            process_lines += inside
    return lines > 0 and process_lines * 10 > lines * 9


def slow_build_makefile(obj):
    """Verilator's makefile, with the testbench's processes compiled unoptimized.

    The tests are inlined into the processes of the tb module, each group of
    tests a coroutine of over a hundred thousand lines, which the optimizer
    takes far longer to compile than the whole design. Files made mostly of
    those processes, and any file over UNOPTIMIZED_SIZE, are compiled
    unoptimized. The precompiled header is built optimized, so these files
    read the header as text.
    """
    path = os.path.join(obj, "Vtb_unoptimized.mk")
    large = []
    for name in sorted(os.listdir(obj)):
        if not name.endswith(".cpp") or name.endswith("__Slow.cpp"):
            continue
        full = os.path.join(obj, name)
        if os.path.getsize(full) > UNOPTIMIZED_SIZE or mostly_processes(full):
            large.append(os.path.splitext(name)[0] + ".o")
    with open(path, "w") as handle:
        handle.write("include Vtb.mk\n")
        for name in large:
            handle.write(f"{name}: OPT_FAST = -O0\n")
            handle.write(f"{name}: VK_PCH_I_FAST = -include Vtb__pch.h\n")
    return os.path.basename(path)


def prepare(args, build, out):
    """The binary or file list that the runs of one build take, or None."""
    if args.sim != "verilator":
        return write_list(args, build, out)
    if not args.prebuilt:
        return verilator_build(args, build, out)
    binary = os.path.join(out, f"obj_{build}", "Vtb")
    if not os.path.exists(binary):
        print(f"build {build}: MISSING", flush=True)
        return None
    print(f"build {build}: prebuilt {binary}", flush=True)
    return binary


def run_command(args, build, name, seed, options, binary):
    plusargs = [f"+TEST={name}", f"+SEED={seed}"]
    for key, value in options.items():
        if key.isupper():
            plusargs.append(f"+{key}={value}")
    random_init = options.get("init") == "random"
    if args.sim != "verilator":
        command = shlex.split(os.environ["BHN_SIM_CMD"].format(list=binary, top="tb", seed=seed))
        if random_init:
            command += shlex.split(os.environ.get("BHN_SIM_RANDOM_INIT", "").format(
                seed=seed, dut="bhn_top"))
        return command + plusargs
    command = [binary] + plusargs + [f"+verilator+seed+{seed}"]
    if args.coverage:
        command.append(f"+verilator+coverage+file+{coverage_file(args, build, name, seed)}")
    if random_init:
        command.append("+verilator+rand+reset+2")
    return command


def coverage_file(args, build, name, seed):
    return os.path.join(os.path.abspath(args.out), "cov", f"{name}.{build}.s{seed}.dat")


def run_one(args, build, name, seed, options, binary, out):
    log = os.path.join(out, f"{name}.{build}.s{seed}.log")
    command = run_command(args, build, name, seed, options, binary)
    start = time.time()
    try:
        with open(log, "w") as handle:
            result = subprocess.run(command, cwd=ROOT, stdout=handle, stderr=subprocess.STDOUT,
                                    timeout=args.timeout)
        code = result.returncode
    except subprocess.TimeoutExpired:
        code = "timeout"
    with open(log, errors="replace") as handle:
        text = handle.read()
    passed = code == 0 and re.search(r"^TEST PASSED", text, re.M) is not None
    detail = ""
    match = re.search(r"^(ERROR.*|%Error.*|fill_rate build.*)$", text, re.M)
    if match:
        detail = match.group(1)[:150]
    if code == "timeout":
        detail = f"wall-clock time-out after {args.timeout} s"
    elif not passed and not detail:
        detail = f"exit {code}, no TEST PASSED line"
    if passed and args.coverage and not os.path.exists(coverage_file(args, build, name, seed)):
        passed = False
        detail = "no coverage file written"
    rate = re.search(r"^fill_rate build.*$", text, re.M)
    return name, build, seed, passed, time.time() - start, detail, rate.group(0) if rate else ""


# -----------------------------------------------------------------------------
# Main
# -----------------------------------------------------------------------------
def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("--sim", default="verilator",
                        help="verilator, or the name of the simulator of BHN_SIM_CMD")
    parser.add_argument("--build", default="small", help="large, small, proof or a list")
    parser.add_argument("--tests", default="all")
    parser.add_argument("--seeds", default="3",
                        help="seeds 1 to N of random tests, or build=N pairs")
    parser.add_argument("--seed-list",
                        help="run exactly these seeds, for example 4,10, in place of --seeds")
    parser.add_argument("--random-only", action="store_true",
                        help="run only the tests marked seeds=all")
    parser.add_argument("--out", default="build/dv")
    parser.add_argument("--jobs", type=int, default=os.cpu_count() or 4)
    parser.add_argument("--design", default="rtl/sim.f", help="file list of the design")
    parser.add_argument("--no-checkers", action="store_true",
                        help="leave out the bound checkers of rtl/checkers")
    parser.add_argument("--coverage", action="store_true",
                        help="with --sim verilator, count lines, branches and covergroups")
    parser.add_argument("--timeout", type=int, default=TIMEOUT, help="seconds per run")
    parser.add_argument("--prebuilt", action="store_true",
                        help="with --sim verilator, run on the binaries of an earlier build")
    args = parser.parse_args()
    if args.coverage and args.sim != "verilator":
        print(f"--coverage needs --sim verilator, not {args.sim}: no test can run")
        print("0 passed, 1 failed")
        return 1

    if args.sim == "verilator":
        if shutil.which("verilator") is None:
            print("verilator not found: no test can run")
            print("0 passed, 1 failed")
            return 1
    elif not os.environ.get("BHN_SIM_CMD"):
        print(f"BHN_SIM_CMD is not set, so {args.sim} cannot run: no test can run")
        print("0 passed, 1 failed")
        return 1
    if not os.path.exists(os.path.join(ROOT, args.design)):
        print(f"design file list {args.design} not found: no test can run")
        print("0 passed, 1 failed")
        return 1

    tests = read_tests(os.path.join(ROOT, "dv", "tests", "tests.list"))
    known = read_known(os.path.join(ROOT, "dv", "tests", "known_issues.list"))
    builds = args.build.split(",")
    wanted = None if args.tests == "all" else set(args.tests.split(","))
    if wanted:
        missing = wanted - {name for name, _, _ in tests}
        if missing:
            print(f"unknown tests: {', '.join(sorted(missing))}")
            print("0 passed, 1 failed")
            return 1
    out = os.path.abspath(args.out)
    os.makedirs(out, exist_ok=True)
    if args.coverage:
        shutil.rmtree(os.path.join(out, "cov"), ignore_errors=True)
        os.makedirs(os.path.join(out, "cov"))

    jobs = []
    for build in builds:
        if build not in BUILDS:
            sys.exit(f"unknown build {build}")
    counts = seed_counts(args.seeds, builds)
    for build in builds:
        for name, test_builds, options in tests:
            if build not in test_builds or (wanted and name not in wanted):
                continue
            random = options.get("seeds") == "all"
            if args.random_only and not random:
                continue
            if args.seed_list:
                seeds = [int(seed) for seed in args.seed_list.split(",")]
            else:
                seeds = set(range(1, counts[build] + 1) if random else [1])
                seeds |= set(options["extra_seeds"])
            for seed in sorted(seeds):
                jobs.append((build, name, seed, options))

    if not jobs:
        print(f"no test of the list runs on build {args.build}")
        print("0 passed, 1 failed")
        return 1

    failed = 0
    passed = 0
    known_runs = []
    failed_runs = []
    first = read_first(os.path.join(ROOT, FIRST_LIST))
    order = {(build, name, seed): index for index, (build, name, seed, _) in enumerate(jobs)}

    def priority(entry):
        build, name, seed = entry[:3]
        return (-first.get((name, build), 0), order[(build, name, seed)])

    def report(result):
        nonlocal passed, failed
        name, build, seed, ok, seconds, detail, rate = result
        reason = known.get((name, build))
        if ok:
            state = "PASS"
            passed += 1
        elif reason:
            state = "KNOWN"
            detail = f"{detail} [known issue: {reason}]"
            known_runs.append((name, build, seed))
        else:
            state = "FAIL"
            failed += 1
            failed_runs.append((name, build, seed))
        extra = f" {rate}" if ok and rate else ""
        if ok and reason:
            extra += " [passes, still listed as a known issue]"
        print(f"{state:5} {name:18} {build:5} seed {seed:<3} {seconds:6.1f} s"
              f"{extra}{'  ' + detail if not ok else ''}", flush=True)

    # Builds and runs share the job count. Each build holds its share of the
    # jobs until it ends, and the runs of a build start as soon as its
    # binary exists, the longest first.
    free = args.jobs
    ready = []
    running = {}
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs + len(builds)) as pool:
        for build in builds:
            share = build_jobs(args, build) if args.sim == "verilator" and not args.prebuilt else 0
            future = pool.submit(prepare, args, build, out)
            running[future] = ("build", build, share)
            free -= share
        while running or ready:
            ready.sort(key=priority)
            while ready and free > 0:
                build, name, seed, options, binary = ready.pop(0)
                future = pool.submit(run_one, args, build, name, seed, options, binary, out)
                running[future] = ("run", build, 1)
                free -= 1
            done, _ = concurrent.futures.wait(running, return_when=concurrent.futures.FIRST_COMPLETED)
            for future in done:
                kind, build, share = running.pop(future)
                free += share
                if kind == "run":
                    report(future.result())
                    continue
                binary = future.result()
                own = [job for job in jobs if job[0] == build]
                if binary is None:
                    print(f"FAIL build {build}: {len(own)} tests not run", flush=True)
                    failed += len(own)
                    continue
                ready += [job + (binary,) for job in own]

    for label, runs in (("known issue", known_runs), ("failed", failed_runs)):
        for name, build, seed in sorted(runs):
            print(f"{label}: {name} {build} seed {seed}")
    if known_runs:
        print(f"{len(known_runs)} runs failed as listed known issues, not counted")
    print(f"{passed} passed, {failed} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
