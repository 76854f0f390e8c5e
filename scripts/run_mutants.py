#!/usr/bin/env python3
# ============================================================================
# run_mutants.py : each mutant of the table against its test
# ============================================================================
import argparse
import glob
import os
import shlex
import shutil
import subprocess
import sys

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "dv", "scripts"))
from bhn_run import Pool, run_logged, unit_bench

COLUMNS = ["id", "unit", "class", "file", "line", "operator", "old", "new", "test"]
KILLED, SURVIVED, WAIVED, PROVED = "killed", "survived", "survived, waived", "proved unobservable"
MOST_WAIVED = 2


# ----------------------------------------------------------------------------
# Table
# ----------------------------------------------------------------------------
def unescape(text):
    return text.replace("\\\\", "\0").replace("\\t", "\t").replace("\0", "\\")


def read_rows(path):
    rows = []
    with open(path, encoding="utf-8") as handle:
        for line in handle:
            fields = line.rstrip("\n").split("\t")
            if line.startswith("#") or not line.strip() or fields[0] == "id":
                continue
            if len(fields) != len(COLUMNS):
                sys.exit(f"{path}: row with {len(fields)} fields: {line!r}")
            rows.append(dict(zip(COLUMNS, fields)))
    return rows


# ----------------------------------------------------------------------------
# Work copies
# ----------------------------------------------------------------------------
def apply(folder, row):
    """Problem or None, and where the fault went."""
    path = os.path.join(folder, row["file"])
    if not os.path.exists(path):
        return "line gone", "file is gone"
    with open(path, encoding="utf-8") as handle:
        lines = handle.read().split("\n")
    old, number = unescape(row["old"]), int(row["line"])
    if not (0 < number <= len(lines) and lines[number - 1] == old):
        matches = [index + 1 for index, text in enumerate(lines) if text == old]
        if len(matches) != 1:
            return "line gone", f"old text found on {len(matches)} lines"
        number = matches[0]
    lines[number - 1] = unescape(row["new"])
    with open(path, "w", encoding="utf-8") as handle:
        handle.write("\n".join(lines))
    return None, f"applied at line {number}"


def commands(test, args):
    """Build check and run of a test, both run in the work copy."""
    compile_template, run_template = os.environ["BHN_SIM_COMPILE_CMD"], os.environ["BHN_SIM_CMD"]
    kind, _, name = test.partition(":")
    if kind == "unit":
        bench = unit_bench(os.path.join("dv", "unit", name + ".sv"))
        if bench["problem"]:
            raise ValueError(f"{test}: {bench['problem']}")
        fields = {"list": bench["list"], "top": bench["top"], "seed": 1}
        return (shlex.split(compile_template.format(**fields)) + bench["extra"],
                shlex.split(run_template.format(**fields)) + bench["extra"])
    build, name = name.split(":", 1)
    return (shlex.split(compile_template.format(list=f"rtl/build_{build}.f", top="bhn_top"))
            + sorted(glob.glob("rtl/macros/*.v")),
            [sys.executable, "dv/scripts/run_tests.py", "--sim", args.sim, "--build", build,
             "--tests", name, "--seeds", "1", "--jobs", "1", "--out", "mutant_run"])


# ----------------------------------------------------------------------------
# Judging
# ----------------------------------------------------------------------------
def judge(row, args):
    """The end of one row, or of a baseline (a row without a fault)."""
    folder = os.path.abspath(os.path.join(args.out, row["id"]))
    shutil.rmtree(folder, ignore_errors=True)
    for part in ("rtl", "dv"):
        shutil.copytree(part, os.path.join(folder, part))
    detail = "no fault"
    if "file" in row:
        problem, detail = apply(folder, row)
        if problem:
            return problem, detail
    with open(folder + ".log", "w+", encoding="utf-8", errors="replace") as log:
        # A proof row's script compares the work copy's RTL with this tree's
        if row["test"].startswith("proof:"):
            script = os.path.join(row["test"][len("proof:"):], "run.sh")
            code = run_logged(["sh", script, folder + "_proof", folder], log, args.timeout,
                              cwd=os.getcwd())
            if code == 0:
                return PROVED, f"{script} proves it unobservable"
            if code is None:
                return "time-out", f"wall clock over {args.timeout} s (not a kill)"
            return "proof failed", f"{script} exit {code} (not a kill)"
        compile_command, run_command = commands(row["test"], args)
        if run_logged(compile_command, log, args.timeout, cwd=folder) != 0:
            return "build error", "does not build (not a kill)"
        code = run_logged(run_command, log, args.timeout, cwd=folder)
        log.seek(0)
        timed_out = "wall-clock time-out" in log.read()

    # Only exit 1 is a kill, the testbenches' cycle watchdogs included
    if code is None or timed_out:
        return "time-out", f"wall clock over {args.timeout} s (not a kill)"
    if code in (0, 1):
        return (SURVIVED, KILLED)[code], detail
    return "simulator error", f"exit code {code} (not a kill)"


def main():
    parser = argparse.ArgumentParser(description="Mutant runs on copies of the RTL")
    parser.add_argument("--table", default="dv/mutants/mutants.tsv")
    parser.add_argument("--waivers", default="dv/mutants/waivers.tsv")
    parser.add_argument("--out", default="build/mutants")
    parser.add_argument("--jobs", type=int, default=os.cpu_count())
    parser.add_argument("--units", default="", help="comma-separated units, default all")
    parser.add_argument("--ids", default="", help="comma-separated ids, default all")
    parser.add_argument("--timeout", type=int, default=600)
    parser.add_argument("--sim", required=True, help="simulator of the top-level runner")
    args = parser.parse_args()

    if not (os.environ.get("BHN_SIM_CMD") and os.environ.get("BHN_SIM_COMPILE_CMD")):
        print("BHN_SIM_CMD and BHN_SIM_COMPILE_CMD must be set (make sets them)")
        return 1
    state = subprocess.run(["git", "status", "--porcelain", "--", args.table],
                           capture_output=True, text=True)
    if state.returncode != 0 or state.stdout or not os.path.exists(args.table):
        print(f"{args.table} is missing or not committed; commit the table before a run")
        return 1
    rows = [row for row in read_rows(args.table)
            if (not args.units or row["unit"] in args.units.split(","))
            and (not args.ids or row["id"] in args.ids.split(","))]
    if not rows:
        print("no row of the table is selected")
        return 1
    waivers = {}
    if os.path.exists(args.waivers):
        with open(args.waivers, encoding="utf-8") as handle:
            waivers = dict(line.rstrip("\n").partition("\t")[::2] for line in handle
                           if line.strip() and not line.startswith("#"))
    results = []
    pool = Pool(args.jobs, args.out)

    def report(row, result):
        state, detail = result
        if state == SURVIVED and row["id"] in waivers:
            state, detail = WAIVED, waivers[row["id"]]
        results.append((row, state, detail))
        print(f"{row['id']} {row['unit']:8s} {row['file']}:{row['line']} "
              f"{row['test']}: {state} ({detail})", flush=True)

    def submit(row):
        pool.submit(1, lambda result: report(row, result), judge, row, args)

    # The rows of a test start once the test passes on the unmutated RTL
    def baseline(test, result):
        state, detail = result
        shown = {SURVIVED: "pass", KILLED: "fails"}.get(state, f"{state} ({detail})")
        print(f"baseline {test}: {shown}", flush=True)
        for row in (row for row in rows if row["test"] == test):
            if state == SURVIVED:
                submit(row)
            else:
                report(row, ("baseline fails", "the unmutated test does not pass"))

    tests = sorted({row["test"] for row in rows if not row["test"].startswith("proof:")})
    for index, test in enumerate(tests):
        pool.submit(0, lambda result, test=test: baseline(test, result), judge,
                    {"id": f"baseline_{index}", "test": test}, args)
    for row in rows:
        if row["test"].startswith("proof:"):
            submit(row)
    pool.run()

    results.sort(key=lambda item: item[0]["id"])
    with open(os.path.join(args.out, "report.tsv"), "w", encoding="utf-8") as report_file:
        report_file.write("id\tunit\tfile\tline\ttest\tresult\tdetail\n")
        for row, state, detail in results:
            report_file.write("\t".join([row["id"], row["unit"], row["file"], row["line"],
                                         row["test"], state, detail]) + "\n")
    ends = [state for _, state, _ in results]
    counted = {end: ends.count(end) for end in (KILLED, PROVED, SURVIVED, WAIVED)}
    other = len(ends) - sum(counted.values())
    print(f"{counted[KILLED]} killed, {counted[PROVED]} proved unobservable, "
          f"{counted[SURVIVED]} survived, {counted[WAIVED]} waived, {other} not counted")
    return 0 if counted[SURVIVED] == other == 0 and counted[WAIVED] <= MOST_WAIVED else 1


if __name__ == "__main__":
    sys.exit(main())
