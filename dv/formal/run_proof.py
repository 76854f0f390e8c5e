#!/usr/bin/env python3
# ============================================================================
# run_proof.py : run one SymbiYosys proof and judge its result
# ============================================================================
import argparse
import os
import re
import shutil
import signal
import sys
import time

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "scripts"))
from bhn_run import run_logged

DEFAULT_DEPTH = 20
DONE = re.compile(r"DONE \((\w+), rc=(\d+)\)")
INDUCTION_PASS = re.compile(r"engine_\d+\.induction: .*Status: (passed|PASSED)|"
                            r"summary: engine_\d+ \(smtbmc[^)]*\) returned pass for induction",
                            re.IGNORECASE)
PDR_PASS = re.compile(r"summary: engine_\d+ \(abc pdr\) returned pass", re.IGNORECASE)


# ----------------------------------------------------------------------------
# Proof kind from the .sby
# ----------------------------------------------------------------------------
def sections(path):
    found = {}
    name = None
    with open(path, encoding="utf-8") as handle:
        for line in handle:
            text = line.split("#", 1)[0].rstrip()
            match = re.match(r"^\[(\w+)\]", text)
            if match:
                name = match.group(1)
                found.setdefault(name, [])
            elif name and text.strip():
                found[name].append(text.strip())
    return found


def proof_kind(path):
    """Return (kind, depth, engines) or raise ValueError."""
    parts = sections(path)
    if "tasks" in parts:
        raise ValueError("[tasks] is not supported, one proof per .sby")
    options = {}
    for line in parts.get("options", []):
        words = line.split()
        options[words[0]] = words[1:] if len(words) > 1 else []
    engines = [" ".join(line.split()) for line in parts.get("engines", [])]
    if not engines:
        raise ValueError("no [engines] section")
    mode = options.get("mode", [""])[0]
    depth_words = options.get("depth", [str(DEFAULT_DEPTH)])
    if len(depth_words) != 1 or not depth_words[0].isdigit():
        raise ValueError("depth is not a number")
    depth = int(depth_words[0])
    pdr = [engine for engine in engines if engine.startswith("abc pdr")]
    if mode == "prove":
        return "unbounded", depth, engines
    if mode == "bmc":
        if pdr:
            raise ValueError("mode bmc with an abc pdr engine")
        return "bounded", depth, engines
    raise ValueError("mode %r is neither prove nor bmc" % mode)


# ----------------------------------------------------------------------------
# Run
# ----------------------------------------------------------------------------
def run(sby, out, timeout):
    if shutil.which("sby") is None:
        return "ERROR", "sby not found"
    shutil.rmtree(out, ignore_errors=True)
    os.makedirs(os.path.dirname(out), exist_ok=True)
    with open(out + ".log", "w+", encoding="utf-8", errors="replace") as log:
        code = run_logged(["sby", "-d", out, "-f", os.path.basename(sby)], log, timeout,
                          cwd=os.path.dirname(os.path.abspath(sby)))
        log.seek(0)
        text = log.read()
    if code is None:
        return "TIMEOUT", "no result within %d s" % timeout
    done = DONE.findall(text)
    if len(done) != 1:
        return "ERROR", "no single DONE line, exit code %d" % code
    status, done_code = done[0]
    if status != "PASS" or int(done_code) != 0 or code != 0:
        return status, "exit code %d" % code
    return "PASS", text


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--sby", required=True, help="the proof's .sby file")
    parser.add_argument("--out", required=True, help="output folder of the run")
    parser.add_argument("--timeout", type=int, default=600, help="wall time limit in seconds")
    parser.add_argument("--result", required=True, help="file for the one result line")
    args = parser.parse_args()

    name = os.path.splitext(os.path.basename(args.sby))[0]
    args.out = os.path.abspath(args.out)
    for number in (signal.SIGTERM, signal.SIGINT):
        signal.signal(number, lambda number, frame: sys.exit(128 + number))
    start = time.monotonic()
    try:
        kind, depth, engines = proof_kind(args.sby)
        status, text = run(args.sby, args.out, args.timeout)
        if status == "PASS" and kind == "unbounded":
            # A prove that passed only its base case is not unbounded.
            if not (INDUCTION_PASS.search(text) or PDR_PASS.search(text)):
                status, text = "ERROR", "PASS without induction or pdr"
        detail = "" if status == "PASS" else text
    except (OSError, ValueError) as error:
        kind, depth, status, detail = "unknown", 0, "ERROR", str(error)
    seconds = time.monotonic() - start

    if kind == "unbounded":
        reach = "unbounded (k-induction, depth %d)" % depth
        if any(engine.startswith("abc pdr") for engine in engines):
            reach = "unbounded (pdr)"
    elif kind == "bounded":
        reach = "bounded at depth %d" % depth
    else:
        reach = "kind unknown"
    line = "%-24s %-6s %-36s %7.1f s %s" % (name, status, reach, seconds, detail)
    with open(args.result, "w", encoding="utf-8") as handle:
        handle.write(line.rstrip() + "\n")
    print(line.rstrip())
    return 0 if status == "PASS" else 1


if __name__ == "__main__":
    sys.exit(main())
