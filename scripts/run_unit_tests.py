#!/usr/bin/env python3
# ============================================================================
# run_unit_tests.py : run every unit testbench in the simulator
# ============================================================================
import argparse
import concurrent.futures
import glob
import os
import re
import shlex
import signal
import subprocess
import sys
import time

MODULE = re.compile(r"^\s*module\s+(\w+)", re.MULTILINE)


# ----------------------------------------------------------------------------
# Discovery
# ----------------------------------------------------------------------------
def strip_comments(text):
    text = re.sub(r"/\*.*?\*/", "", text, flags=re.DOTALL)
    return re.sub(r"//[^\n]*", "", text)


def file_list_for(bench):
    folder = os.path.dirname(bench)
    stem = os.path.splitext(os.path.basename(bench))[0]
    lists = sorted(glob.glob(os.path.join(folder, "*.f")))
    for name in (stem, stem[len("tb_"):]):
        path = os.path.join(folder, name + ".f")
        if path in lists:
            return path, None
    if len(lists) == 1:
        return lists[0], None
    if not lists:
        return None, "no .f file beside the testbench"
    return None, "several .f files and none named after the testbench"


def known_issues(folder):
    issues = {}
    path = os.path.join(folder, "known_issues.list")
    if os.path.exists(path):
        with open(path, encoding="utf-8") as handle:
            for line in handle:
                words = line.split(None, 1)
                if words and not words[0].startswith("#"):
                    issues[words[0]] = words[1].strip() if len(words) > 1 else ""
    return issues


def discover():
    benches = []
    paths = glob.glob("dv/unit/*/tb_*.sv") + glob.glob("dv/unit/*/tb_*.v")
    for bench in sorted(paths):
        folder = os.path.dirname(bench)
        name = os.path.splitext(os.path.basename(bench))[0]
        with open(bench, encoding="utf-8", errors="replace") as handle:
            modules = MODULE.findall(strip_comments(handle.read()))
        file_list, problem = file_list_for(bench)
        listed = False
        if file_list:
            with open(file_list, encoding="utf-8", errors="replace") as handle:
                listed = os.path.basename(bench) in strip_comments(handle.read())
        benches.append(
            {
                "unit": os.path.basename(folder),
                "name": name,
                "bench": bench,
                "top": modules[0] if modules else None,
                "list": file_list,
                "listed": listed,
                "problem": problem or ("" if modules else "no module in testbench"),
                "known": known_issues(folder).get(name),
            }
        )
    return benches


# ----------------------------------------------------------------------------
# Runs
# ----------------------------------------------------------------------------
def run_one(bench, template, seed, out, timeout):
    label = f"{bench['unit']}/{bench['name']} seed {seed}"
    log_path = os.path.join(out, bench["unit"], f"{bench['name']}.s{seed}.log")
    os.makedirs(os.path.dirname(log_path), exist_ok=True)
    if bench["problem"]:
        with open(log_path, "w", encoding="utf-8") as log:
            log.write(bench["problem"] + "\n")
        return label, False, bench["problem"], 0.0
    command = shlex.split(
        template.format(list=bench["list"], top=bench["top"], seed=seed)
    )
    if not bench["listed"]:
        command.append(bench["bench"])
    start = time.monotonic()
    with open(log_path, "w", encoding="utf-8") as log:
        log.write(" ".join(shlex.quote(word) for word in command) + "\n")
        log.flush()
        try:
            process = subprocess.Popen(
                command,
                stdout=log,
                stderr=subprocess.STDOUT,
                stdin=subprocess.DEVNULL,
                start_new_session=True,
            )
        except OSError as error:
            return label, False, f"cannot start the simulator: {error}", 0.0
        try:
            code = process.wait(timeout=timeout)
            passed = code == 0
            detail = "" if passed else f"exit code {code}"
        except subprocess.TimeoutExpired:
            os.killpg(process.pid, signal.SIGKILL)
            process.wait()
            passed, detail = False, f"wall-clock time-out after {timeout} s"
    return label, passed, detail, time.monotonic() - start


def main():
    parser = argparse.ArgumentParser(description="Unit testbenches in dv/unit/")
    parser.add_argument("--out", default="build/test/unit")
    parser.add_argument("--jobs", type=int, default=os.cpu_count() or 1)
    parser.add_argument("--seeds", type=int, default=3, help="seeds 1 to N")
    parser.add_argument("--timeout", type=int, default=300)
    args = parser.parse_args()

    template = os.environ.get("BHN_SIM_CMD")
    if not template:
        print("BHN_SIM_CMD is not set, so no testbench can run")
        print("0 passed, 1 failed")
        return 1
    benches = discover()
    if not benches:
        print("no testbench found under dv/unit/")
        print("0 passed, 1 failed")
        return 1

    passed = failed = known = 0
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        futures = {
            pool.submit(run_one, bench, template, seed, args.out, args.timeout): bench
            for bench in benches
            for seed in range(1, args.seeds + 1)
        }
        for future in concurrent.futures.as_completed(futures):
            label, ok, detail, seconds = future.result()
            reason = futures[future]["known"]
            if ok:
                passed += 1
                state = "PASS" if reason is None else "PASS (listed as known issue)"
            elif reason is not None:
                known += 1
                state = f"KNOWN ISSUE ({reason}): {detail}"
            else:
                failed += 1
                state = f"FAIL: {detail}"
            print(f"{label:36s} {seconds:7.1f} s  {state}", flush=True)

    if known:
        print(f"{known} known issues ran and failed, not counted as failures")
    print(f"{passed} passed, {failed} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
