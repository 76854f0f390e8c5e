#!/usr/bin/env python3
# ============================================================================
# run_mutants.py : run each mutant of the table against its test
# ============================================================================
import argparse
import concurrent.futures
import glob
import os
import shlex
import shutil
import signal
import subprocess
import sys

from run_unit_tests import MODULE, file_list_for, strip_comments

COLUMNS = ["id", "unit", "class", "file", "line", "operator", "old", "new", "test"]

# Only these ends count, every other one is reported and fails the run.
KILLED = "killed"
SURVIVED = "survived"
PROVED = "proved unobservable"


def unescape(text):
    out, index = [], 0
    while index < len(text):
        if text[index] == "\\" and index + 1 < len(text):
            out.append({"t": "\t", "\\": "\\"}.get(text[index + 1], text[index + 1]))
            index += 2
        else:
            out.append(text[index])
            index += 1
    return "".join(out)


def read_rows(path):
    rows = []
    with open(path, encoding="utf-8") as handle:
        for line in handle:
            if line.startswith("#") or not line.strip():
                continue
            fields = line.rstrip("\n").split("\t")
            if fields[0] == "id":
                continue
            if len(fields) != len(COLUMNS):
                raise ValueError(f"{path}: row with {len(fields)} fields: {line!r}")
            rows.append(dict(zip(COLUMNS, fields)))
    return rows


def table_committed(path):
    """False when the table is untracked or differs from the last commit."""
    inside = subprocess.run(
        ["git", "rev-parse", "--is-inside-work-tree"],
        capture_output=True, text=True, check=False,
    )
    if inside.returncode != 0:
        print(f"not a git work tree, so the commit state of {path} is not checked")
        return True
    tracked = subprocess.run(
        ["git", "ls-files", "--error-unmatch", "--", path],
        capture_output=True, check=False,
    )
    changed = subprocess.run(
        ["git", "diff-index", "--quiet", "HEAD", "--", path],
        capture_output=True, check=False,
    )
    return tracked.returncode == 0 and changed.returncode == 0


def read_waivers(path):
    waivers = {}
    if os.path.exists(path):
        with open(path, encoding="utf-8") as handle:
            for line in handle:
                if line.startswith("#") or not line.strip():
                    continue
                mutant_id, _, reason = line.rstrip("\n").partition("\t")
                waivers[mutant_id] = reason
    return waivers


# ----------------------------------------------------------------------------
# Work copies
# ----------------------------------------------------------------------------
def make_copy(folder):
    if os.path.exists(folder):
        shutil.rmtree(folder)
    os.makedirs(folder)
    for part in ("rtl", "dv"):
        shutil.copytree(part, os.path.join(folder, part), symlinks=False)


def apply(folder, row):
    path = os.path.join(folder, row["file"])
    if not os.path.exists(path):
        return "line gone", "file is gone"
    with open(path, encoding="utf-8") as handle:
        lines = handle.read().split("\n")
    old, new = unescape(row["old"]), unescape(row["new"])
    number = int(row["line"])
    if not (0 < number <= len(lines) and lines[number - 1] == old):
        matches = [index + 1 for index, text in enumerate(lines) if text == old]
        if len(matches) != 1:
            return "line gone", f"old text found on {len(matches)} lines"
        number = matches[0]
    lines[number - 1] = new
    with open(path, "w", encoding="utf-8") as handle:
        handle.write("\n".join(lines))
    return None, f"applied at line {number}"


# ----------------------------------------------------------------------------
# Tests
# ----------------------------------------------------------------------------
def unit_bench(test):
    unit, name = test[len("unit:"):].split("/", 1)
    bench = os.path.join("dv", "unit", unit, name + ".sv")
    file_list, _ = file_list_for(bench)
    with open(bench, encoding="utf-8") as handle:
        top = MODULE.search(strip_comments(handle.read())).group(1)
    with open(file_list, encoding="utf-8") as handle:
        listed = os.path.basename(bench) in strip_comments(handle.read())
    return bench, file_list, top, listed


def commands(test, args):
    """Build check and run command for a test, both run in the work copy."""
    if test.startswith("unit:"):
        bench, file_list, top, listed = unit_bench(test)
        extra = [] if listed else [bench]
        compile_cmd = shlex.split(args.compile_cmd.format(list=file_list, top=top)) + extra
        run_cmd = shlex.split(args.sim_cmd.format(list=file_list, top=top, seed=args.seed)) + extra
        return compile_cmd, run_cmd
    if test.startswith("top:"):
        build, name = test[len("top:"):].split(":", 1)
        macros = sorted(glob.glob("rtl/macros/*.v"))
        compile_cmd = shlex.split(
            args.compile_cmd.format(list=f"rtl/build_{build}.f", top="bhn_top")
        ) + macros
        run_cmd = [
            args.python, "dv/scripts/run_tests.py", "--sim", args.sim, "--build", build,
            "--tests", name, "--seeds", "1", "--jobs", "1", "--out", "mutant_run",
        ]
        return compile_cmd, run_cmd
    raise ValueError(f"unknown test form {test!r}")


def run(command, cwd, log, timeout):
    log.write("$ " + " ".join(shlex.quote(word) for word in command) + "\n")
    log.flush()
    # The runner starts simulations of its own, so a time-out ends the group.
    process = subprocess.Popen(
        command, cwd=cwd, stdout=log, stderr=subprocess.STDOUT,
        stdin=subprocess.DEVNULL, start_new_session=True,
    )
    try:
        return process.wait(timeout=timeout)
    except subprocess.TimeoutExpired:
        os.killpg(process.pid, signal.SIGKILL)
        process.wait()
        return None


def prove(row, args):
    """A row whose test is proof:DIR is proved unobservable by DIR/run.sh.

    The script gets an output folder and the work copy that holds the fault,
    and compares that copy's RTL with the unmutated RTL of this tree.
    """
    folder = os.path.abspath(os.path.join(args.out, row["id"]))
    make_copy(folder)
    problem, detail = apply(folder, row)
    if problem:
        return row, problem, detail
    script = os.path.join(row["test"][len("proof:"):], "run.sh")
    with open(folder + ".log", "w", encoding="utf-8") as log:
        code = run(["sh", script, folder + "_proof", folder], os.getcwd(), log, args.timeout)
    if code == 0:
        return row, PROVED, f"{script} proves it unobservable"
    return row, "proof failed", f"{script} exit {code} (not a kill)"


def judge(row, args, baseline):
    if row["test"].startswith("proof:"):
        return prove(row, args)
    folder = os.path.abspath(os.path.join(args.out, row["id"]))
    make_copy(folder)
    with open(folder + ".log", "w", encoding="utf-8") as log:
        if baseline is not None and baseline.get(row["test"]) != 0:
            return row, "baseline fails", "the unmutated test does not pass"
        if not row["id"].startswith("baseline"):
            problem, detail = apply(folder, row)
            if problem:
                return row, problem, detail
        else:
            detail = "no fault"
        compile_cmd, run_cmd = commands(row["test"], args)
        code = run(compile_cmd, folder, log, args.timeout)
        if code != 0:
            return row, "build error", "does not build (not a kill)"
        code = run(run_cmd, folder, log, args.timeout)
    with open(folder + ".log", encoding="utf-8", errors="replace") as log:
        timed_out = "wall-clock time-out" in log.read()
    if code is None or timed_out:
        return row, "time-out", f"wall clock over {args.timeout} s (not a kill)"
    if code == 0:
        return row, SURVIVED, detail
    if code == 1:
        return row, KILLED, detail
    return row, "simulator error", f"exit code {code} (not a kill)"


def main():
    parser = argparse.ArgumentParser(description="Mutant runs on copies of the RTL")
    parser.add_argument("--table", default="dv/mutants/mutants.tsv")
    parser.add_argument("--waivers", default="dv/mutants/waivers.tsv")
    parser.add_argument("--out", default="build/mutants")
    parser.add_argument("--jobs", type=int, default=os.cpu_count() or 1)
    parser.add_argument("--units", default="", help="comma-separated units, default all")
    parser.add_argument("--ids", default="", help="comma-separated ids, default all")
    parser.add_argument("--seed", default="1")
    parser.add_argument("--timeout", type=int, default=600)
    parser.add_argument("--python", default=sys.executable)
    parser.add_argument("--sim", required=True, help="simulator name for the top-level runner")
    args = parser.parse_args()

    args.sim_cmd = os.environ.get("BHN_SIM_CMD", "")
    args.compile_cmd = os.environ.get("BHN_SIM_COMPILE_CMD", "")
    if not (args.sim_cmd and args.compile_cmd):
        print("BHN_SIM_CMD and BHN_SIM_COMPILE_CMD must be set (make sets them)")
        return 1
    if not os.path.exists(args.table):
        print(f"{args.table} is missing, so no mutant can run")
        return 1

    if not table_committed(args.table):
        print(f"{args.table} has changes that are not committed; commit the table before a run")
        return 1

    rows = read_rows(args.table)
    if args.units:
        rows = [row for row in rows if row["unit"] in args.units.split(",")]
    if args.ids:
        rows = [row for row in rows if row["id"] in args.ids.split(",")]
    if not rows:
        print("no row of the table is selected")
        return 1
    waivers = read_waivers(args.waivers)
    os.makedirs(args.out, exist_ok=True)

    # Every named test must pass on the unmutated RTL first
    baseline = {}
    tests = sorted({row["test"] for row in rows if not row["test"].startswith("proof:")})
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        jobs = [
            pool.submit(judge, {"id": f"baseline_{index}", "test": test}, args, None)
            for index, test in enumerate(tests)
        ]
        for index, job in enumerate(jobs):
            row, state, detail = job.result()
            baseline[tests[index]] = 0 if state == SURVIVED else 1
            shown = {SURVIVED: "pass", KILLED: "fails"}.get(state, f"{state} ({detail})")
            print(f"baseline {tests[index]}: {shown}", flush=True)

    results = []
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        jobs = [pool.submit(judge, row, args, baseline) for row in rows]
        for job in concurrent.futures.as_completed(jobs):
            row, state, detail = job.result()
            if state == SURVIVED and row["id"] in waivers:
                state = "survived, waived"
                detail = waivers[row["id"]]
            results.append((row, state, detail))
            print(f"{row['id']} {row['unit']:8s} {row['file']}:{row['line']} "
                  f"{row['test']}: {state} ({detail})", flush=True)

    results.sort(key=lambda item: item[0]["id"])
    with open(os.path.join(args.out, "report.tsv"), "w", encoding="utf-8") as report:
        report.write("id\tunit\tfile\tline\ttest\tresult\tdetail\n")
        for row, state, detail in results:
            report.write("\t".join([row["id"], row["unit"], row["file"], row["line"],
                                    row["test"], state, detail]) + "\n")

    killed = sum(1 for _, state, _ in results if state == KILLED)
    waived = sum(1 for _, state, _ in results if state == "survived, waived")
    survived = sum(1 for _, state, _ in results if state == SURVIVED)
    proved = sum(1 for _, state, _ in results if state == PROVED)
    other = len(results) - killed - waived - survived - proved
    print(f"{killed} killed, {proved} proved unobservable, {survived} survived, "
          f"{waived} waived, {other} not counted")
    return 0 if survived == 0 and other == 0 and waived <= 2 else 1


if __name__ == "__main__":
    sys.exit(main())
