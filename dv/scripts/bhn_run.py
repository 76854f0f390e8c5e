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
MODULE = re.compile(r"^\s*module\s+(\w+)", re.MULTILINE)
VERILATOR_FLAGS = [
    "--main", "--exe", "--timing", "--assert", "-Wno-fatal", "-Wno-lint", "-Wno-style",
    "--x-assign", "unique", "--x-initial", "unique", "--output-groups", "0",
]
COVERAGE_FLAGS = ["--coverage-line", "--coverage-user"]


# =============================================================================
# Lists
# =============================================================================
def list_rows(path, least, most, what, inline=False):
    """Rows of a list file, each split into at most the given number of words."""
    rows = []
    with open(path, encoding="utf-8") as handle:
        for number, raw in enumerate(handle, 1):
            line = raw.split("#", 1)[0] if inline or raw.lstrip().startswith("#") else raw
            words = line.strip().split(None, most - 1)
            if words and len(words) < least:
                sys.exit(f"{path}:{number}: expected '{what}'")
            if words:
                rows.append(words + [""] * (most - len(words)))
    return rows


def read_known(path, keys=2):
    """Known issues by name and build (keys=2) or by name, with their reasons."""
    if not os.path.exists(path):
        return {}
    what = "name build reason" if keys == 2 else "name [reason]"
    rows = list_rows(path, keys + 1 if keys == 2 else 1, keys + 1, what)
    return {tuple(words[:keys]) if keys == 2 else words[0]: words[-1] for words in rows}


def strip_comments(text):
    text = re.sub(r"/\*.*?\*/", "", text, flags=re.DOTALL)
    return re.sub(r"//[^\n]*", "", text)


def listed_files(path, seen=None):
    """Every word of a file list and of the lists it includes."""
    seen = set() if seen is None else seen
    full = os.path.join(ROOT, path)
    if full in seen or not os.path.exists(full):
        return []
    seen.add(full)
    with open(full) as handle:
        tokens = strip_comments(handle.read()).split()
    words = []
    for index, word in enumerate(tokens):
        if word in ("-f", "-F") and index + 1 < len(tokens):
            words += listed_files(tokens[index + 1], seen)
        words.append(word)
    return words


def unit_bench(bench):
    """Unit, name, top module, file list and problem of a unit testbench."""
    folder = os.path.dirname(bench)
    name = os.path.splitext(os.path.basename(bench))[0]
    lists = sorted(glob.glob(os.path.join(folder, "*.f")))
    named = [path for stem in (name, name[3:]) for path in lists
             if os.path.basename(path) == stem + ".f"]
    file_list = (named or (lists if len(lists) == 1 else [None]))[0]
    with open(bench, encoding="utf-8", errors="replace") as handle:
        modules = MODULE.findall(strip_comments(handle.read()))
    problem = ""
    if file_list is None:
        problem = ("several .f files and none named after the testbench" if lists
                   else "no .f file beside the testbench")
    elif not modules:
        problem = "no module in testbench"
    listed = file_list is not None and os.path.basename(bench) in {
        os.path.basename(word) for word in listed_files(file_list)}
    return {"unit": os.path.basename(folder), "name": name, "bench": bench,
            "top": modules[0] if modules else None, "list": file_list,
            "extra": [] if listed else [bench], "problem": problem}


# =============================================================================
# Commands
# =============================================================================
def descendants(root):
    children = {}
    for entry in os.listdir("/proc"):
        if entry.isdigit():
            try:
                with open(f"/proc/{entry}/stat", encoding="utf-8") as handle:
                    parent = int(handle.read().rsplit(")", 1)[1].split()[1])
                children.setdefault(parent, []).append(int(entry))
            except (OSError, IndexError, ValueError):
                pass
    found, waiting = [], [root]
    while waiting:
        pid = waiting.pop()
        found.append(pid)
        waiting += children.get(pid, [])
    return found


def end_tree(pid):
    # Solvers and nested runners start sessions of their own, so every process
    # below the command is ended by its number, not by its group.
    for member in descendants(pid):
        with contextlib.suppress(OSError):
            os.kill(member, signal.SIGKILL)


def run_logged(command, log, timeout=None, cwd=ROOT, env=None):
    """Exit code of a command run into an open log, or None on time-out."""
    log.write("$ " + " ".join(shlex.quote(word) for word in command) + "\n")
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
        if shutil.which("verilator") is None:
            sys.exit(cannot_run("verilator not found: no test can run"))
        return None
    if coverage:
        sys.exit(cannot_run(f"--coverage needs --sim verilator, not {sim}: no test can run"))
    if not os.environ.get("BHN_SIM_CMD"):
        sys.exit(cannot_run(f"BHN_SIM_CMD is not set, so {sim} cannot run: no test can run"))
    return os.environ["BHN_SIM_CMD"]


# =============================================================================
# Job slots
# =============================================================================
class Pool:
    """Job slots shared by the builds, their make jobs and the runs.

    Waiting tasks start in priority order as slots free. A build's make takes
    further slots from the same pipe, as GNU make's job server does, so a
    large build compiles on every slot that the runs leave free.
    """

    def __init__(self, jobs, folder):
        jobs = max(1, jobs)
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
        """Start and finish every task, calling its then() in this thread."""
        signal.signal(signal.SIGTERM, lambda number, frame: sys.exit(128 + number))
        try:
            while self.open:
                self.start_ready()
                try:
                    then, result = self.finished.get(timeout=0.2)
                except queue.Empty:
                    continue
                self.open -= 1
                if isinstance(result, BaseException):
                    raise result
                then(result)
        except BaseException:
            # Runs sit in sessions of their own, so a stop ends them here
            for pid in descendants(os.getpid())[1:]:
                with contextlib.suppress(OSError):
                    os.kill(pid, signal.SIGKILL)
            raise
        finally:
            os.close(self.pipe)
            os.unlink(self.fifo)

    def start_ready(self):
        while not self.waiting.empty():
            head = self.waiting.queue[0]
            while len(self.tokens) < head[2]:
                try:
                    self.tokens.append(os.read(self.pipe, 1))
                except BlockingIOError:
                    return
            _, _, slots, then, function, arguments = self.waiting.get()
            tokens, self.tokens = self.tokens[:slots], self.tokens[slots:]
            threading.Thread(target=self.work, args=(tokens, then, function, arguments),
                             daemon=True).start()


# =============================================================================
# Verilator builds
# =============================================================================
RUNTIME_LOCK = threading.Lock()


def runtime_objects(obj, prefix, shared_root, make, log, env):
    """Take Verilator's run-time library objects from an earlier build.

    Builds with the same options share one library, compiled once into a
    folder named after the model's makefile settings and copied into each
    later build. The copies are newer than the makefile, so make leaves them.
    """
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
        if all(os.path.exists(os.path.join(shared, name)) for name in objects):
            for name in objects:
                shutil.copyfile(os.path.join(shared, name), os.path.join(obj, name))
            log.write(f"run-time library copied from {shared}\n")
            return True
        if run_logged(make + objects, log, env=env) != 0:
            return False
        os.makedirs(shared, exist_ok=True)
        for name in objects:
            shutil.copyfile(os.path.join(obj, name), os.path.join(shared, name))
    return True


def verilator_build(arguments, obj, prefix, log_path, env, make_flags=(), shared_root=None,
                    makefile=None):
    """Verilate and compile one model, and return its binary or None."""
    os.makedirs(obj, exist_ok=True)
    with open(log_path, "w", encoding="utf-8") as log:
        command = ["verilator"] + VERILATOR_FLAGS + arguments + ["-Mdir", obj, "-o", "Vtb"]
        if run_logged(command, log, env=env) != 0:
            return None
        name = makefile(obj) if makefile else f"{prefix}.mk"
        make = ["make", "-C", obj, "-f", name] + list(make_flags)
        if shared_root and not runtime_objects(obj, prefix, shared_root, make, log, env):
            return None
        if run_logged(make, log, env=env) != 0:
            return None
    return os.path.join(obj, "Vtb")
