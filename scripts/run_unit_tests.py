#!/usr/bin/env python3
# ============================================================================
# run_unit_tests.py : run the unit testbenches in parallel
# ============================================================================
import argparse
import concurrent.futures
import glob
import hashlib
import os
import re
import shlex
import shutil
import signal
import subprocess
import sys
import threading
import time

MODULE = re.compile(r"^\s*module\s+(\w+)", re.MULTILINE)
# The testbench models loop over every way and core, and Verilator's default
# unrolling of those loops took over 9 GB for one directory pipeline testbench.
# The benches are small and short, so their C++ is compiled unoptimized, which
# compiles about six times faster. Every C++ file is compiled on its own, so
# the largest benches spread over the free jobs.
VERILATOR_FLAGS = [
    "--main", "--exe", "--timing", "--assert", "-Wno-fatal", "-Wno-lint", "-Wno-style",
    "--x-assign", "unique", "--x-initial", "unique", "--unroll-count", "4",
    "--output-groups", "0",
]
MAKE_FLAGS = ["OPT_FAST=-O0"]
COVERAGE_FLAGS = ["--coverage-line", "--coverage-user"]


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


def listed_benches(path):
    benches = set()
    with open(path, encoding="utf-8") as handle:
        for line in handle:
            words = line.split()
            if len(words) >= 2 and not words[0].startswith("#") and words[1] != "none":
                benches.add(words[0])
    return benches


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
# Job server
# ----------------------------------------------------------------------------
class JobServer:
    """Job slots shared by the builds, their make jobs and the runs.

    Each build and run holds one slot while it works. The make of a build
    takes further slots from the same pipe, as GNU make's job server does, so
    a large testbench compiles on every slot that the others leave free.
    """

    def __init__(self, slots, folder):
        self.slots = slots
        self.path = os.path.join(folder, f"jobserver.{os.getpid()}")
        if os.path.exists(self.path):
            os.unlink(self.path)
        os.mkfifo(self.path)
        self.pipe = os.open(self.path, os.O_RDWR)
        os.write(self.pipe, b"+" * slots)

    def acquire(self):
        return os.read(self.pipe, 1)

    def release(self, token):
        os.write(self.pipe, token)

    def environment(self):
        env = dict(os.environ)
        env["MAKEFLAGS"] = f" -j{self.slots} --jobserver-auth=fifo:{self.path}"
        return env

    def close(self):
        os.close(self.pipe)
        os.unlink(self.path)


def with_slot(server, function, *arguments):
    token = server.acquire()
    try:
        return function(*arguments)
    finally:
        server.release(token)


# ----------------------------------------------------------------------------
# Verilator builds
# ----------------------------------------------------------------------------
RUNTIME_LOCK = threading.Lock()


def runtime_objects(obj, prefix, args, server, log):
    """Take Verilator's run-time library objects from the first build.

    Every testbench of one run has the same Verilator options, so the library
    compiles once into a folder named after the model's makefile settings and
    each later build copies it. The copies are newer than the makefile, so
    make leaves them alone.
    """
    with open(os.path.join(obj, f"{prefix}.mk"), encoding="utf-8") as handle:
        settings = handle.read().replace(prefix, "MODEL")
    with open(os.path.join(obj, f"{prefix}_classes.mk"), encoding="utf-8") as handle:
        classes = handle.read()
    names = []
    for variable in ("VM_GLOBAL_FAST", "VM_GLOBAL_SLOW"):
        match = re.search(rf"^{variable} \+= \\\n((?:  \S+ \\\n)*)", classes, re.M)
        names += match.group(1).split()[::2] if match else []
    key = hashlib.sha1((settings + " ".join(names)).encode()).hexdigest()[:12]
    shared = os.path.join(args.out, "obj", "runtime", key)
    objects = [name + ".o" for name in names]
    with RUNTIME_LOCK:
        if not all(os.path.exists(os.path.join(shared, name)) for name in objects):
            command = ["make", "-C", obj, "-f", f"{prefix}.mk"] + MAKE_FLAGS + objects
            log.write(" ".join(shlex.quote(word) for word in command) + "\n")
            log.flush()
            result = subprocess.run(command, stdout=log, stderr=subprocess.STDOUT,
                                    stdin=subprocess.DEVNULL, env=server.environment())
            if result.returncode != 0:
                return False
            os.makedirs(shared, exist_ok=True)
            for name in objects:
                shutil.copyfile(os.path.join(obj, name), os.path.join(shared, name))
        else:
            for name in objects:
                shutil.copyfile(os.path.join(shared, name), os.path.join(obj, name))
            log.write(f"run-time library copied from {shared}\n")
    return True


def verilator_build(bench, args, server):
    """Build one testbench with Verilator, once for all its seeds."""
    if bench["problem"]:
        return bench, None, bench["problem"]
    obj = os.path.join(args.out, "obj", bench["unit"], bench["name"])
    if args.reuse and os.path.exists(os.path.join(obj, "Vtb")):
        return bench, os.path.join(obj, "Vtb"), ""
    log_path = os.path.join(args.out, bench["unit"], f"{bench['name']}.build.log")
    os.makedirs(os.path.dirname(log_path), exist_ok=True)
    os.makedirs(obj, exist_ok=True)
    command = ["verilator"] + VERILATOR_FLAGS
    if args.coverage:
        command += COVERAGE_FLAGS
    command += ["--top-module", bench["top"], "-Mdir", obj, "-o", "Vtb", "-j", "1",
                "-f", bench["list"]]
    if not bench["listed"]:
        command.append(bench["bench"])
    prefix = "V" + bench["top"]
    make = ["make", "-C", obj, "-f", f"{prefix}.mk"] + MAKE_FLAGS
    with open(log_path, "w", encoding="utf-8") as log:
        for step in (command, make):
            if step is make and not runtime_objects(obj, prefix, args, server, log):
                return bench, None, f"Verilator run-time library failed, see {log_path}"
            log.write(" ".join(shlex.quote(word) for word in step) + "\n")
            log.flush()
            result = subprocess.run(step, stdout=log, stderr=subprocess.STDOUT,
                                    stdin=subprocess.DEVNULL, env=server.environment())
            if result.returncode != 0:
                break
    if result.returncode != 0:
        return bench, None, f"Verilator build failed, see {log_path}"
    return bench, os.path.join(obj, "Vtb"), ""


def coverage_file(bench, seed, out):
    return os.path.abspath(os.path.join(out, "cov", f"{bench['name']}.s{seed}.dat"))


def verilator_command(bench, seed, out, coverage):
    command = [bench["binary"], f"+verilator+seed+{seed}"]
    if coverage:
        command.append(f"+verilator+coverage+file+{coverage_file(bench, seed, out)}")
    return command


# ----------------------------------------------------------------------------
# Runs
# ----------------------------------------------------------------------------
def run_one(bench, template, seed, out, timeout, coverage=False):
    label = f"{bench['unit']}/{bench['name']} seed {seed}"
    log_path = os.path.join(out, bench["unit"], f"{bench['name']}.s{seed}.log")
    os.makedirs(os.path.dirname(log_path), exist_ok=True)
    if bench["problem"]:
        with open(log_path, "w", encoding="utf-8") as log:
            log.write(bench["problem"] + "\n")
        return label, False, bench["problem"], 0.0
    if template is None:
        command = verilator_command(bench, seed, out, coverage)
    else:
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
    if passed and coverage and not os.path.exists(coverage_file(bench, seed, out)):
        passed, detail = False, "no coverage file written"
    return label, passed, detail, time.monotonic() - start


def main():
    parser = argparse.ArgumentParser(description="Unit testbenches in dv/unit/")
    parser.add_argument("--out", default="build/test/unit")
    parser.add_argument("--jobs", type=int, default=os.cpu_count() or 1)
    parser.add_argument("--seeds", type=int, default=3, help="seeds 1 to N")
    parser.add_argument("--timeout", type=int, default=300)
    parser.add_argument("--sim", default="",
                        help="verilator builds each testbench with Verilator, "
                        "otherwise BHN_SIM_CMD runs them")
    parser.add_argument("--coverage", action="store_true",
                        help="with --sim verilator, count lines, branches and covergroups")
    parser.add_argument("--reuse", action="store_true",
                        help="with --sim verilator, keep the binaries of an earlier build")
    parser.add_argument("--only", help="run only the testbenches that this list (name, "
                        "builds, reason) joins to a build other than none")
    parser.add_argument("--except", dest="skip", help="run only the testbenches that this "
                        "list does not join to a build")
    args = parser.parse_args()

    if args.sim == "verilator":
        template = None
        if shutil.which("verilator") is None:
            print("verilator not found, so no testbench can run")
            print("0 passed, 1 failed")
            return 1
    else:
        template = os.environ.get("BHN_SIM_CMD")
        if not template:
            print("BHN_SIM_CMD is not set, so no testbench can run")
            print("0 passed, 1 failed")
            return 1
        if args.coverage:
            print("--coverage needs --sim verilator, so no testbench can run")
            print("0 passed, 1 failed")
            return 1
    benches = discover()
    if not benches:
        print("no testbench found under dv/unit/")
        print("0 passed, 1 failed")
        return 1
    if args.only:
        wanted = listed_benches(args.only)
        skipped = [bench["name"] for bench in benches if bench["name"] not in wanted]
        benches = [bench for bench in benches if bench["name"] in wanted]
        if skipped:
            print(f"not run, {args.only} joins them to no build: {' '.join(skipped)}")
    if args.skip:
        joined = listed_benches(args.skip)
        skipped = [bench["name"] for bench in benches if bench["name"] in joined]
        benches = [bench for bench in benches if bench["name"] not in joined]
        if skipped:
            print(f"not run, {args.skip} joins them to a build: {' '.join(skipped)}")
    if not benches:
        print("no testbench is left to run")
        print("0 passed, 1 failed")
        return 1

    passed = failed = known = 0
    if template is None and args.coverage:
        shutil.rmtree(os.path.join(args.out, "cov"), ignore_errors=True)
        os.makedirs(os.path.join(args.out, "cov"))
    os.makedirs(args.out, exist_ok=True)
    server = JobServer(args.jobs, args.out)

    def runs_of(pool, bench):
        return {pool.submit(with_slot, server, run_one, bench, template, seed, args.out,
                            args.timeout, args.coverage): bench
                for seed in range(1, args.seeds + 1)}

    # The runs of a testbench start as soon as its build ends. The pool is
    # larger than the job count because the job server limits the work.
    try:
        workers = len(benches) * (args.seeds + 1)
        with concurrent.futures.ThreadPoolExecutor(max_workers=workers) as pool:
            pending = {}
            if template is None:
                for bench in benches:
                    future = pool.submit(with_slot, server, verilator_build, bench, args, server)
                    pending[future] = None
            else:
                for bench in benches:
                    pending.update(runs_of(pool, bench))
            while pending:
                done, _ = concurrent.futures.wait(
                    pending, return_when=concurrent.futures.FIRST_COMPLETED)
                for future in done:
                    bench = pending.pop(future)
                    if bench is None:
                        bench, binary, problem = future.result()
                        print(f"{bench['unit'] + '/' + bench['name'] + ' build':36s} "
                              f"{'ok' if binary else 'FAIL: ' + problem}", flush=True)
                        bench["binary"] = binary
                        if binary is None and not bench["problem"]:
                            bench["problem"] = problem
                        pending.update(runs_of(pool, bench))
                        continue
                    label, ok, detail, seconds = future.result()
                    reason = bench["known"]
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
    finally:
        server.close()

    if known:
        print(f"{known} known issues ran and failed, not counted as failures")
    print(f"{passed} passed, {failed} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
