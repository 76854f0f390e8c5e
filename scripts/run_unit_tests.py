#!/usr/bin/env python3
# ============================================================================
# run_unit_tests.py : unit testbenches of dv/unit
# ============================================================================
import argparse
import glob
import os
import shlex
import shutil
import sys
import time

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "dv", "scripts"))
from bhn_run import (COVERAGE_FLAGS, Pool, cannot_run, count_line, list_rows, read_known,
                     run_logged, sim_template, unit_bench, verilator_build)

# Verilator's default unrolling of the models' loops over every way and core
# took over 9 GB for one directory pipeline testbench. The benches are short,
# so their C++ is compiled at -O0, which compiles about six times faster.
UNIT_FLAGS = ["--unroll-count", "4", "-j", "1"]
MAKE_FLAGS = ["OPT_FAST=-O0"]


def build(bench, args, pool):
    if bench["problem"]:
        return bench["problem"]
    log = os.path.join(args.out, bench["unit"], f"{bench['name']}.build.log")
    arguments = UNIT_FLAGS + (COVERAGE_FLAGS if args.coverage else [])
    arguments += ["--top-module", bench["top"], "-f", bench["list"]] + bench["extra"]
    bench["binary"] = verilator_build(
        arguments, os.path.join(args.out, "obj", bench["unit"], bench["name"]),
        "V" + bench["top"], log, pool.env, MAKE_FLAGS,
        shared_root=os.path.join(args.out, "obj", "runtime"))
    return "" if bench["binary"] else f"Verilator build failed, see {log}"


def run_one(bench, template, seed, args):
    coverage = os.path.join(args.out, "cov", f"{bench['name']}.s{seed}.dat")
    start = time.monotonic()
    with open(os.path.join(args.out, bench["unit"], f"{bench['name']}.s{seed}.log"), "w",
              encoding="utf-8") as log:
        if bench["problem"]:
            log.write(bench["problem"] + "\n")
            return False, bench["problem"], 0.0
        if template is None:
            command = [bench["binary"], f"+verilator+seed+{seed}"]
            command += [f"+verilator+coverage+file+{coverage}"] if args.coverage else []
        else:
            command = shlex.split(template.format(list=bench["list"], top=bench["top"],
                                                  seed=seed)) + bench["extra"]
        code = run_logged(command, log, args.timeout)
    seconds = time.monotonic() - start
    if code is None:
        return False, f"wall-clock time-out after {args.timeout} s", seconds
    if code != 0:
        return False, f"exit code {code}", seconds
    if args.coverage and not os.path.exists(coverage):
        return False, "no coverage file written", seconds
    return True, "", seconds


def main():
    parser = argparse.ArgumentParser(description="Unit testbenches in dv/unit/")
    parser.add_argument("--out", default="build/test/unit")
    parser.add_argument("--jobs", type=int, default=os.cpu_count())
    parser.add_argument("--seeds", type=int, default=1, help="seeds 1 to N")
    parser.add_argument("--timeout", type=int, default=300)
    parser.add_argument("--sim", default="verilator")
    parser.add_argument("--coverage", action="store_true")
    parser.add_argument("--only", help="only the testbenches this list joins to a build")
    parser.add_argument("--except", dest="skip", help="only those it joins to none")
    args = parser.parse_args()
    args.out = os.path.abspath(args.out)

    template = sim_template(args.sim, args.coverage)
    benches = [unit_bench(path) for path in
               sorted(glob.glob("dv/unit/*/tb_*.sv") + glob.glob("dv/unit/*/tb_*.v"))]
    for bench in benches:
        known = os.path.join("dv", "unit", bench["unit"], "known_issues.list")
        bench["known"] = read_known(known, keys=1).get(bench["name"])
    for path, keep in ((args.only, True), (args.skip, False)):
        if path:
            joined = {name for name, builds, _ in list_rows(path, 2, 3) if builds != "none"}
            left = [bench["name"] for bench in benches if (bench["name"] in joined) != keep]
            benches = [bench for bench in benches if (bench["name"] in joined) == keep]
            if left:
                print(f"not run, {path} joins them to {'no' if keep else 'a'} build: "
                      + " ".join(left))
    if not benches:
        return cannot_run("no testbench under dv/unit/ is left to run")

    if args.coverage:
        shutil.rmtree(os.path.join(args.out, "cov"), ignore_errors=True)
        os.makedirs(os.path.join(args.out, "cov"))
    for unit in {bench["unit"] for bench in benches}:
        os.makedirs(os.path.join(args.out, unit), exist_ok=True)
    pool = Pool(args.jobs, args.out)
    tally = {"passed": 0, "failed": 0, "known": 0}

    def report(bench, seed, result):
        passed, detail, seconds = result
        reason = bench["known"]
        if passed:
            tally["passed"] += 1
            state = "PASS" if reason is None else "PASS (listed as known issue)"
        elif reason is not None:
            tally["known"] += 1
            state = f"KNOWN ISSUE ({reason}): {detail}"
        else:
            tally["failed"] += 1
            state = f"FAIL: {detail}"
        print(f"{bench['unit']}/{bench['name']} seed {seed}".ljust(36)
              + f" {seconds:7.1f} s  {state}", flush=True)

    # The runs of a testbench start as soon as its build ends
    def runs(bench, problem=""):
        if template is None:
            print(f"{bench['unit']}/{bench['name']} build".ljust(36)
                  + f" {'FAIL: ' + problem if problem else 'ok'}", flush=True)
            bench["problem"] = problem
        for seed in range(1, args.seeds + 1):
            pool.submit(1, lambda result, seed=seed: report(bench, seed, result),
                        run_one, bench, template, seed, args)

    for bench in benches:
        if template is None:
            pool.submit(0, lambda problem, bench=bench: runs(bench, problem), build, bench,
                        args, pool)
        else:
            runs(bench)
    pool.run()

    if tally["known"]:
        print(f"{tally['known']} known issues ran and failed, not counted as failures")
    return count_line(tally["passed"], tally["failed"])


if __name__ == "__main__":
    sys.exit(main())
