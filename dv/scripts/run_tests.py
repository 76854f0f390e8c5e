#!/usr/bin/env python3
# =============================================================================
# run_tests.py : top-level tests and the seed sweep
# =============================================================================
import argparse
import collections
import glob
import os
import re
import shlex
import shutil
import sys
import time

from bhn_run import (COVERAGE_FLAGS, ROOT, Pool, cannot_run, list_rows,
                     listed_files, read_known, run_logged, sim_template, verilator_build)

BUILDS = {"large": 0, "small": 1, "proof": 2}
UNOPTIMIZED_SIZE = 8 * 1024 * 1024
TESTBENCH_PROCESS = "VlCoroutine Vtb___024root___eval_initial__TOP__Vtiming"


# =============================================================================
# Lists
# =============================================================================
def read_tests(path):
    tests = []
    for name, builds, options in list_rows(path, 2, 3, inline=True):
        settings = dict(word.split("=", 1) for word in options.split())
        settings["extra_seeds"] = [int(seed) for seed in
                                   settings.get("extra_seeds", "").split(",") if seed]
        if set(builds.split(",")) - set(BUILDS):
            sys.exit(f"{path}: {name}: unknown build in '{builds}'")
        tests.append((name, builds.split(","), settings))
    return tests


def seed_counts(text, builds):
    """--seeds as one count for every build, or as build=count pairs."""
    if text.isdigit():
        return {build: int(text) for build in builds}
    pairs = [pair.partition("=")[::2] for pair in text.split(",")]
    if any(build not in BUILDS or not count.isdigit() for build, count in pairs):
        sys.exit(cannot_run(f"--seeds: expected N or build=N pairs, not '{text}'"))
    return {build: int(count) for build, count in pairs}


# =============================================================================
# Testbench builds
# =============================================================================
def design_args(args, build):
    words = ["--timescale", "1ns/1ps", "+incdir+rtl/include", "-f", args.design]
    if not args.no_checkers:
        listed = {os.path.normpath(word) for word in listed_files(args.design)}
        words += [path for path in sorted(glob.glob("rtl/checkers/*.sv", root_dir=ROOT))
                  if os.path.normpath(path) not in listed]
    return words + ["-f", "dv/tb.f", f"-GBUILD={BUILDS[build]}"]


def mostly_processes(path):
    inside, process_lines, lines = False, 0, 0
    with open(path, errors="replace") as handle:
        for line in handle:
            lines += 1
            if line.startswith(TESTBENCH_PROCESS) and line.rstrip().endswith("{"):
                inside = True
            elif inside and line.startswith("}"):
                inside = False
            process_lines += inside
    return process_lines * 10 > lines * 9


def unoptimized_makefile(obj):
    # The tests are inlined into the processes of the tb module, coroutines of
    # over a hundred thousand lines that the optimizer takes far longer to
    # compile than the whole design. Files made mostly of them, or over
    # UNOPTIMIZED_SIZE, compile at -O0 with the optimized precompiled header
    # read as text. The rest compiles at -O1 instead of -Os, which halves the
    # small build's compile for runs about 5 percent slower.
    with open(os.path.join(obj, "Vtb_unoptimized.mk"), "w") as handle:
        handle.write("include Vtb.mk\nOPT_FAST = -O1\n")
        for name in sorted(os.listdir(obj)):
            full = os.path.join(obj, name)
            if name.endswith(".cpp") and not name.endswith("__Slow.cpp") and (
                    os.path.getsize(full) > UNOPTIMIZED_SIZE or mostly_processes(full)):
                target = os.path.splitext(name)[0] + ".o"
                handle.write(f"{target}: OPT_FAST = -O0\n")
                handle.write(f"{target}: VK_PCH_I_FAST = -include Vtb__pch.h\n")
    return "Vtb_unoptimized.mk"


def prepare(args, template, build, share, out):
    """The binary or file list that the runs of one build take, or None."""
    if template is not None:
        path = os.path.join(out, f"tb_{build}.f")
        with open(path, "w") as handle:
            handle.write("\n".join(design_args(args, build)) + "\n")
        return path
    start = time.time()
    log = os.path.join(out, f"build_{build}.log")
    arguments = ["--top-module", "tb", "-j", str(share)]
    arguments += (COVERAGE_FLAGS if args.coverage else []) + design_args(args, build)
    binary = verilator_build(arguments, os.path.join(out, f"obj_{build}"), "Vtb", log,
                             None, ["-j", str(share)], makefile=unoptimized_makefile)
    print(f"build {build}: {'ok' if binary else 'FAILED'} "
          f"({time.time() - start:.0f} s, {log})", flush=True)
    return binary


# =============================================================================
# Runs
# =============================================================================
def coverage_file(out, build, name, seed):
    return os.path.join(out, "cov", f"{name}.{build}.s{seed}.dat")


def run_command(args, template, build, name, seed, options, binary, out):
    plusargs = [f"+TEST={name}", f"+SEED={seed}"]
    plusargs += [f"+{key}={value}" for key, value in options.items() if key.isupper()]
    random_init = options.get("init") == "random"
    if template is not None:
        command = shlex.split(template.format(list=binary, top="tb", seed=seed))
        if random_init:
            command += shlex.split(os.environ.get("BHN_SIM_RANDOM_INIT", "").format(
                seed=seed, dut="bhn_top"))
        return command + plusargs
    command = [binary] + plusargs + [f"+verilator+seed+{seed}"]
    if args.coverage:
        command.append(f"+verilator+coverage+file+{coverage_file(out, build, name, seed)}")
    return command + (["+verilator+rand+reset+2"] if random_init else [])


def run_one(args, template, build, name, seed, options, binary, out):
    start = time.time()
    with open(os.path.join(out, f"{name}.{build}.s{seed}.log"), "w+", errors="replace") as log:
        code = run_logged(run_command(args, template, build, name, seed, options, binary, out),
                          log, args.timeout)
        log.seek(0)
        text = log.read()
    passed = code == 0 and re.search(r"^TEST PASSED", text, re.M) is not None
    match = re.search(r"^(ERROR.*|%Error.*|fill_rate build.*)$", text, re.M)
    detail = match.group(1)[:150] if match else f"exit {code}, no TEST PASSED line"
    if code is None:
        detail = f"wall-clock time-out after {args.timeout} s"
    if passed and args.coverage and not os.path.exists(coverage_file(out, build, name, seed)):
        passed, detail = False, "no coverage file written"
    rate = re.search(r"^fill_rate build.*$", text, re.M)
    return passed, time.time() - start, detail, rate.group(0) if rate else ""


def select_runs(args, tests, builds, counts, random_only):
    wanted = None if args.tests == "all" else set(args.tests.split(","))
    runs = []
    for build in builds:
        for name, test_builds, options in tests:
            random = options.get("seeds") == "all"
            if build not in test_builds or (wanted and name not in wanted) or (
                    random_only and not random):
                continue
            if args.seed_list:
                seeds = {int(seed) for seed in args.seed_list.split(",")}
            else:
                seeds = set(range(1, counts[build] + 1) if random else [1])
                seeds |= set(options["extra_seeds"])
            runs += [(build, name, seed, options) for seed in sorted(seeds)]
    return runs


def run_suite(args, builds, runs):
    """Build and run, and return the state, name, build and seed of every run."""
    # A sweep runs the large and small builds in Verilator and the proof build
    # in the simulator
    templates = {build: sim_template("verilator" if args.sweep and build != "proof"
                                     else args.sim, args.coverage) for build in builds}
    if args.coverage:
        shutil.rmtree(os.path.join(args.out, "cov"), ignore_errors=True)
        os.makedirs(os.path.join(args.out, "cov"))
    known = read_known(os.path.join(ROOT, "dv", "tests", "known_issues.list"))
    first_list = os.path.join(ROOT, "dv", "coverage", "first_runs.list")
    first = {(name, build): float(seconds) for name, build, seconds in
             (list_rows(first_list, 3, 3, inline=True) if os.path.exists(first_list) else [])}
    results = []
    pool = Pool(args.jobs, args.out)

    def report(run, result):
        build, name, seed, _ = run
        passed, seconds, detail, rate = result
        reason = known.get((name, build))
        state = "PASS" if passed else "KNOWN" if reason else "FAIL"
        extra = f" {rate}" if passed and rate else ""
        if passed and reason:
            extra += " [passes, still listed as a known issue]"
        elif not passed:
            extra += f"  {detail}" + (f" [known issue: {reason}]" if reason else "")
        print(f"{state:5} {name:18} {build:5} seed {seed:<3} {seconds:6.1f} s{extra}",
              flush=True)
        results.append((state, name, build, seed))

    # Runs start as their build ends, a sweep's in rounds of seeds (extra
    # seeds in the first) so that one stopped early has covered every test,
    # and within a round the longest first
    def built(build, binary):
        own = [(index, run) for index, run in enumerate(runs) if run[0] == build]
        if binary is None:
            print(f"FAIL build {build}: {len(own)} tests not run", flush=True)
            results.extend(("FAIL", name, build, seed) for _, (_, name, seed, _) in own)
            return
        for index, run in own:
            _, name, seed, options = run
            rank = 0 if not args.round or seed in options["extra_seeds"] else (
                (seed - 1) // args.round)
            pool.submit((1, rank, -first.get((name, build), 0), index),
                        lambda result, run=run: report(run, result),
                        run_one, args, templates[build], *run, binary, args.out)

    # Verilator builds share the job count while they verilate and compile
    compiled = [build for build in builds if templates[build] is None]
    for index, build in enumerate(builds):
        share = 1
        if build in compiled:
            share, rest = divmod(args.jobs, len(compiled))
            share = max(1, share + (compiled.index(build) < rest))
        pool.submit((0, index), lambda binary, build=build: built(build, binary),
                    prepare, args, templates[build], build, share, args.out, slots=share)
    pool.run()
    return results


# =============================================================================
# Main
# =============================================================================
def main():
    parser = argparse.ArgumentParser(description="Top-level tests of dv/tests/tests.list")
    parser.add_argument("--sim", default="verilator")
    parser.add_argument("--build", default="small")
    parser.add_argument("--tests", default="all")
    parser.add_argument("--seeds", default="1", help="N, or build=N pairs")
    parser.add_argument("--seed-list", help="exactly these seeds")
    parser.add_argument("--out", default="build/dv")
    parser.add_argument("--jobs", type=int, default=os.cpu_count())
    parser.add_argument("--timeout", type=int, default=600)
    parser.add_argument("--design", default="rtl/sim.f")
    parser.add_argument("--no-checkers", action="store_true")
    parser.add_argument("--coverage", action="store_true")
    parser.add_argument("--sweep", action="store_true",
                        help="random tests of the builds of --seeds, large and small in Verilator")
    parser.add_argument("--round", type=int, default=0, help="seeds per round of a sweep")
    args = parser.parse_args()
    args.out = os.path.abspath(args.out)

    if not os.path.exists(os.path.join(ROOT, args.design)):
        return cannot_run(f"design file list {args.design} not found: no test can run")
    tests = read_tests(os.path.join(ROOT, "dv", "tests", "tests.list"))
    unknown = set(args.tests.split(",")) - {name for name, _, _ in tests} - {"all"}
    if unknown:
        return cannot_run(f"unknown tests: {', '.join(sorted(unknown))}")
    if args.sweep:
        counts = seed_counts(args.seeds, BUILDS)
        builds = [build for build in BUILDS if build in counts]
    else:
        builds = args.build.split(",")
        counts = seed_counts(args.seeds, builds)
    if set(builds) - set(BUILDS) or set(builds) - set(counts):
        return cannot_run(f"unknown build, or no seed count, in {args.build}")
    runs = select_runs(args, tests, builds, counts, args.sweep)
    if not runs:
        return cannot_run(f"no test of the list runs on build {args.build}")
    results = run_suite(args, builds, runs)

    # Summary, by build for a sweep
    lines = []
    if args.sweep:
        for build in builds:
            states = collections.Counter(entry[0] for entry in results if entry[2] == build)
            lines.append(f"build {build:5} {states['PASS']:5} passed, {states['FAIL']:3} failed, "
                         f"{states['KNOWN']:3} known issues")
    for state, label in (("KNOWN", "known issue"), ("FAIL", "failed")):
        lines += [f"{label}: {name} {build} seed {seed}"
                  for name, build, seed in sorted(entry[1:] for entry in results
                                                  if entry[0] == state)]
    known = sum(state == "KNOWN" for state, *_ in results)
    if known:
        lines.append(f"{known} runs failed as listed known issues, not counted")
    lines.append("%d passed, %d failed" % (sum(entry[0] == "PASS" for entry in results),
                                           sum(entry[0] == "FAIL" for entry in results)))
    print("\n".join(lines), flush=True)
    if args.sweep:
        with open(os.path.join(args.out, "summary.txt"), "w") as handle:
            handle.write("\n".join(lines) + "\n")
    return 1 if "FAIL" in (entry[0] for entry in results) else 0


if __name__ == "__main__":
    sys.exit(main())
