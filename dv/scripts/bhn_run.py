#!/usr/bin/env python3
# =============================================================================
# bhn_run.py : job slots, logs, lists and builds of the runners
# =============================================================================
import contextlib
import glob
import hashlib
import itertools
import os
import queue
import re
import shlex
import shutil
import signal
import subprocess
import sys
import threading

ROOT = os.path.abspath(os.path.join(os.path.dirname(__file__), "..", ".."))
VERILATOR_FLAGS = ["--main", "--exe", "--timing", "--assert", "-Wno-fatal", "-Wno-lint",
                   "-Wno-style", "--x-assign", "unique", "--x-initial", "unique",
                   "--output-groups", "0"]
COVERAGE_FLAGS = ["--coverage-line", "--coverage-user"]


# =============================================================================
# Lists
# =============================================================================
def list_rows(path, least, most, inline=False):
    rows = []
    with open(path, encoding="utf-8") as handle:
        for number, line in enumerate(handle, 1):
            if inline or line.lstrip().startswith("#"):
                line = line.split("#", 1)[0]
            words = line.strip().split(None, most - 1)
            if 0 < len(words) < least:
                sys.exit(f"{path}:{number}: expected at least {least} fields")
            if words:
                rows.append(words + [""] * (most - len(words)))
    return rows


def read_known(path, keys=2):
    if not os.path.exists(path):
        return {}
    return {tuple(words[:keys]) if keys == 2 else words[0]: words[-1]
            for words in list_rows(path, keys + 1 if keys == 2 else 1, keys + 1)}


def source_text(path):
    with open(path, encoding="utf-8", errors="replace") as handle:
        return re.sub(r"//[^\n]*", "", re.sub(r"/\*.*?\*/", "", handle.read(), flags=re.S))


def listed_files(path, seen=None):
    seen = set() if seen is None else seen
    full = os.path.join(ROOT, path)
    if full in seen or not os.path.exists(full):
        return []
    seen.add(full)
    tokens = source_text(full).split()
    words = []
    for index, word in enumerate(tokens):
        if word in ("-f", "-F") and index + 1 < len(tokens):
            words += listed_files(tokens[index + 1], seen)
        words.append(word)
    return words


def unit_bench(bench):
    folder, name = os.path.dirname(bench), os.path.splitext(os.path.basename(bench))[0]
    lists = [path for stem in (name, name[3:]) for path in glob.glob(f"{folder}/{stem}.f")]
    modules = re.findall(r"^\s*module\s+(\w+)", source_text(bench), re.M)
    file_list = lists[0] if lists else None
    listed = file_list and os.path.basename(bench) in map(os.path.basename,
                                                           listed_files(file_list))
    problem = ("no .f file named after the testbench" if not file_list
               else "" if modules else "no module in testbench")
    return {"unit": os.path.basename(folder), "name": name, "bench": bench,
            "top": modules[0] if modules else None, "list": file_list,
            "extra": [] if listed else [bench], "problem": problem}


# =============================================================================
# Commands
# =============================================================================
def end_tree(root, keep_root=False):
    # Solvers and nested runners start sessions of their own, so every process
    # below the command is ended by its number, not by its group
    children = {}
    for entry in filter(str.isdigit, os.listdir("/proc")):
        with contextlib.suppress(OSError, IndexError, ValueError):
            with open(f"/proc/{entry}/stat", encoding="utf-8") as handle:
                parent = int(handle.read().rsplit(")", 1)[1].split()[1])
            children.setdefault(parent, []).append(int(entry))
    waiting = list(children.get(root, [])) + ([] if keep_root else [root])
    while waiting:
        pid = waiting.pop()
        waiting += children.get(pid, [])
        with contextlib.suppress(OSError):
            os.kill(pid, signal.SIGKILL)


def run_logged(command, log, timeout=None, cwd=ROOT, env=None):
    """Exit code of a command run into an open log, or None on time-out."""
    log.write("$ " + shlex.join(command) + "\n")
    log.flush()
    try:
        process = subprocess.Popen(command, cwd=cwd, stdout=log, stderr=subprocess.STDOUT,
                                   stdin=subprocess.DEVNULL, env=env, start_new_session=True)
    except OSError as error:
        log.write(f"cannot start: {error}\n")
        return 127
    try:
        return process.wait(timeout=timeout)
    except subprocess.TimeoutExpired:
        end_tree(process.pid)
        process.wait()
        log.write(f"wall-clock time-out after {timeout} s\n")
        return None
    except BaseException:
        end_tree(process.pid)
        raise


def cannot_run(message):
    print(f"{message}\n0 passed, 1 failed")
    return 1


def count_line(passed, failed):
    print(f"{passed} passed, {failed} failed", flush=True)
    return 1 if failed else 0


def sim_template(sim, coverage=False):
    """None for Verilator, else the simulator's command, or exit with a count line."""
    if sim == "verilator":
        problem = "" if shutil.which("verilator") else "verilator not found"
    elif coverage:
        problem = f"--coverage needs --sim verilator, not {sim}"
    else:
        problem = "" if os.environ.get("BHN_SIM_CMD") else f"BHN_SIM_CMD is not set for {sim}"
    if problem:
        sys.exit(cannot_run(f"{problem}: no test can run"))
    return None if sim == "verilator" else os.environ["BHN_SIM_CMD"]


# =============================================================================
# Job slots
# =============================================================================
# Waiting tasks start in priority order as slots free. A build's make takes
# further slots from the same pipe as a GNU make job server client, so a build
# compiles on every slot that the runs leave free.
class Pool:
    def __init__(self, jobs, folder):
        os.makedirs(folder, exist_ok=True)
        self.fifo = os.path.join(os.path.abspath(folder), f"jobserver.{os.getpid()}")
        with contextlib.suppress(FileNotFoundError):
            os.unlink(self.fifo)
        os.mkfifo(self.fifo)
        self.pipe = os.open(self.fifo, os.O_RDWR | os.O_NONBLOCK)
        os.write(self.pipe, b"+" * jobs)
        self.env = dict(os.environ, MAKEFLAGS=f" -j{jobs} --jobserver-auth=fifo:{self.fifo}")
        self.waiting = queue.PriorityQueue()
        self.finished = queue.Queue()
        self.order = itertools.count()
        self.tokens = []
        self.open = 0

    def submit(self, priority, then, function, *arguments, slots=1):
        self.open += 1
        self.waiting.put((priority, next(self.order), slots, then, function, arguments))

    def work(self, tokens, then, function, arguments):
        try:
            result = function(*arguments)
        except BaseException as error:
            result = error
        os.write(self.pipe, b"".join(tokens))
        self.finished.put((then, result))

    def run(self):
        signal.signal(signal.SIGTERM, lambda number, frame: sys.exit(128 + number))
        try:
            while self.open:
                self.start_ready()
                # Only the wait is guarded, so a task's own exception is never
                # taken for an empty queue
                try:
                    then, result = self.finished.get(timeout=0.2)
                except queue.Empty:
                    continue
                self.open -= 1
                if isinstance(result, BaseException):
                    raise result
                then(result)
        except BaseException:
            end_tree(os.getpid(), keep_root=True)
            raise
        finally:
            os.close(self.pipe)
            os.unlink(self.fifo)

    def start_ready(self):
        while not self.waiting.empty():
            slots = self.waiting.queue[0][2]
            while len(self.tokens) < slots:
                try:
                    self.tokens.append(os.read(self.pipe, 1))
                except BlockingIOError:
                    return
            _, _, _, then, function, arguments = self.waiting.get()
            tokens, self.tokens = self.tokens[:slots], self.tokens[slots:]
            threading.Thread(target=self.work, args=(tokens, then, function, arguments),
                             daemon=True).start()


# =============================================================================
# Verilator builds
# =============================================================================
RUNTIME_LOCK = threading.Lock()


def runtime_objects(obj, prefix, shared_root, make, log, env):
    # Builds with the same options share Verilator's run-time library, compiled
    # once into a folder named after the model's makefile settings. The copies
    # are newer than the makefile, so make leaves them.
    with open(os.path.join(obj, f"{prefix}.mk"), encoding="utf-8") as handle:
        settings = handle.read().replace(prefix, "MODEL")
    with open(os.path.join(obj, f"{prefix}_classes.mk"), encoding="utf-8") as handle:
        classes = handle.read()
    names = []
    for variable in ("VM_GLOBAL_FAST", "VM_GLOBAL_SLOW"):
        match = re.search(rf"^{variable} \+= \\\n((?:  \S+ \\\n)*)", classes, re.M)
        names += match.group(1).split()[::2] if match else []
    shared = os.path.join(shared_root, hashlib.sha1(
        (settings + " ".join(names)).encode()).hexdigest()[:12])
    objects = [name + ".o" for name in names]
    with RUNTIME_LOCK:
        copy_from, copy_to = shared, obj
        if not all(os.path.exists(os.path.join(shared, name)) for name in objects):
            if run_logged(make + objects, log, env=env) != 0:
                return False
            os.makedirs(shared, exist_ok=True)
            copy_from, copy_to = obj, shared
        for name in objects:
            shutil.copyfile(os.path.join(copy_from, name), os.path.join(copy_to, name))
        log.write(f"run-time library copied from {copy_from} to {copy_to}\n")
    return True


def verilator_build(arguments, obj, prefix, log_path, env, make_flags=(), shared_root=None,
                    makefile=None):
    """Verilate and compile one model, and return its binary or None."""
    os.makedirs(obj, exist_ok=True)
    with open(log_path, "w", encoding="utf-8") as log:
        command = ["verilator"] + VERILATOR_FLAGS + arguments + ["-Mdir", obj, "-o", "Vtb"]
        if run_logged(command, log, env=env) != 0:
            return None
        make = ["make", "-C", obj, "-f", makefile(obj) if makefile else f"{prefix}.mk"]
        make += list(make_flags)
        if shared_root and not runtime_objects(obj, prefix, shared_root, make, log, env):
            return None
        if run_logged(make, log, env=env) != 0:
            return None
    return os.path.join(obj, "Vtb")
