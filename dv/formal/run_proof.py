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


def proof_kind(path):
    """Reach of a .sby file's proof, or ValueError."""
    sections, name = {}, None
    with open(path, encoding="utf-8") as handle:
        for line in handle:
            text = line.split("#", 1)[0].strip()
            match = re.match(r"^\[(\w+)\]", text)
            if match:
                name = match.group(1)
                sections.setdefault(name, [])
            elif name and text:
                sections[name].append(" ".join(text.split()))
    if "tasks" in sections:
        raise ValueError("[tasks] is not supported, one proof per .sby")
    options = {line.split()[0]: line.split()[1:] for line in sections.get("options", [])}
    engines = sections.get("engines", [])
    if not engines:
        raise ValueError("no [engines] section")
    mode = (options.get("mode") or [""])[0]
    depth = options.get("depth", [str(DEFAULT_DEPTH)])
    if len(depth) != 1 or not depth[0].isdigit():
        raise ValueError("depth is not a number")
    pdr = any(engine.startswith("abc pdr") for engine in engines)
    if mode == "prove":
        return "unbounded (pdr)" if pdr else f"unbounded (k-induction, depth {depth[0]})"
    if mode == "bmc" and not pdr:
        return f"bounded at depth {depth[0]}"
    raise ValueError("mode bmc with an abc pdr engine" if mode == "bmc"
                     else f"mode {mode!r} is neither prove nor bmc")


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
        return "TIMEOUT", f"no result within {timeout} s"
    done = DONE.findall(text)
    if len(done) != 1:
        return "ERROR", f"no single DONE line, exit code {code}"
    if done[0] != ("PASS", "0") or code != 0:
        return done[0][0], f"exit code {code}"
    return "PASS", text


def main():
    parser = argparse.ArgumentParser(description="One SymbiYosys proof and its result line")
    parser.add_argument("--sby", required=True, help="the proof's .sby file")
    parser.add_argument("--out", required=True, help="output folder of the run")
    parser.add_argument("--timeout", type=int, default=600, help="wall time limit in seconds")
    parser.add_argument("--result", required=True, help="file for the one result line")
    args = parser.parse_args()

    # A stop ends the engines too, because run_logged ends its tree on the way out
    for number in (signal.SIGTERM, signal.SIGINT):
        signal.signal(number, lambda number, frame: sys.exit(128 + number))
    start = time.monotonic()
    try:
        reach = proof_kind(args.sby)
        status, detail = run(args.sby, os.path.abspath(args.out), args.timeout)
        # A prove that passed only its base case is not unbounded
        if status == "PASS" and reach.startswith("unbounded") and not (
                INDUCTION_PASS.search(detail) or PDR_PASS.search(detail)):
            status, detail = "ERROR", "PASS without induction or pdr"
    except (OSError, ValueError) as error:
        reach, status, detail = "kind unknown", "ERROR", str(error)
    line = "%-24s %-6s %-36s %7.1f s %s" % (
        os.path.splitext(os.path.basename(args.sby))[0], status, reach,
        time.monotonic() - start, "" if status == "PASS" else detail)
    with open(args.result, "w", encoding="utf-8") as handle:
        handle.write(line.rstrip() + "\n")
    print(line.rstrip())
    return 0 if status == "PASS" else 1


if __name__ == "__main__":
    sys.exit(main())
