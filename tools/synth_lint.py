#!/usr/bin/env python3
# ============================================================================
# synth_lint.py : run gatesyn lint and judge its log
# ============================================================================
import argparse
import json
import os
import re
import subprocess
import sys

# ----------------------------------------------------------------------------
# Log line forms
# ----------------------------------------------------------------------------
STAMP = re.compile(r"^generated-by: gatesyn \S+")
MESSAGE = re.compile(r"^(ERROR|Warning|Note): \[([A-Z]+-[0-9]+)(/[\w-]+)?\]\s?(.*)$")
OFFENDER = re.compile(r"^[\w$./\\\[\]:]+$")

# Lists of --lists that the design must leave empty
EMPTY_LISTS = {
    "init": "start values",
    "latch": "latches and gates off the clock",
    "unlike": "text that a simulator may run otherwise",
    "eqx": "compares with x",
}

# Rule codes by the fault they stand for
FAULT_KINDS = {
    "LINT-001": "refused by a lint option",
    "LINT-002": "undriven, multiply driven or looped net",
    "SV-227": "latch inferred",
}


def run(command, timeout, log_path):
    try:
        result = subprocess.run(
            command,
            stdout=subprocess.PIPE,
            stderr=subprocess.STDOUT,
            stdin=subprocess.DEVNULL,
            timeout=timeout,
            check=False,
        )
    except subprocess.TimeoutExpired as expired:
        text = (expired.stdout or b"").decode("utf-8", "replace")
        with open(log_path, "w", encoding="utf-8") as log:
            log.write(text)
        return None, text
    except OSError as error:
        return -1, f"cannot start {command[0]}: {error}\n"
    text = result.stdout.decode("utf-8", "replace")
    with open(log_path, "w", encoding="utf-8") as log:
        log.write(text)
    return result.returncode, text


def parse(text):
    messages = []
    unparsed = []
    pending = []
    stamped = False
    for line in text.splitlines():
        if not line.strip():
            continue
        if STAMP.match(line):
            stamped = True
            continue
        match = MESSAGE.match(line)
        if match:
            level, code, _rule, detail = match.groups()
            offenders = pending if level == "ERROR" else []
            if pending and level != "ERROR":
                unparsed.extend(pending)
            pending = []
            messages.append((level, code, detail, offenders))
            continue
        if OFFENDER.match(line):
            pending.append(line)
            continue
        unparsed.append(line)
    unparsed.extend(pending)
    return stamped, messages, unparsed


def read_waivers(path):
    waivers = []
    if path and os.path.exists(path):
        with open(path, encoding="utf-8") as handle:
            for line in handle:
                if line.startswith("#") or not line.strip():
                    continue
                code, source, reason = line.split(None, 2)
                waivers.append((code, source, reason.strip()))
    return waivers


def waiver_for(waivers, code, detail):
    for waived_code, source, reason in waivers:
        if waived_code == code and detail.startswith(source + ":"):
            return reason
    return None


def read_record(path):
    try:
        with open(path, encoding="utf-8") as handle:
            return json.load(handle)
    except (OSError, ValueError):
        return None


def main():
    parser = argparse.ArgumentParser(
        description="Pass only on exit 0, a passing run record, no error or "
        "warning and a log whose every line is understood."
    )
    parser.add_argument("--name", required=True)
    parser.add_argument("--record", required=True)
    parser.add_argument("--log", required=True)
    parser.add_argument("--timeout", type=int, default=600)
    parser.add_argument("--waivers", help="warnings waived by code and file, each with a reason")
    parser.add_argument("--lists", help="prefix of the lists that must be written and empty")
    parser.add_argument("command", nargs=argparse.REMAINDER)
    args = parser.parse_args()
    command = args.command[1:] if args.command[:1] == ["--"] else args.command
    if not command:
        parser.error("no command given")

    for path in (args.record, args.log):
        os.makedirs(os.path.dirname(os.path.abspath(path)), exist_ok=True)
    list_paths = [f"{args.lists}{name}.txt" for name in EMPTY_LISTS] if args.lists else []
    for path in [args.record] + list_paths:
        if os.path.exists(path):
            os.remove(path)

    code, text = run(command, args.timeout, args.log)
    stamped, messages, unparsed = parse(text)
    record = read_record(args.record)
    faults = []

    # Verdict of the run itself
    if code is None:
        faults.append(f"timed out after {args.timeout} s")
    elif code != 0:
        faults.append(f"exit code {code}")
    if not stamped:
        faults.append("log has no gatesyn stamp")
    if record is None:
        faults.append("no run record")
    else:
        if record.get("end") != "pass":
            faults.append(f"run record ends in {record.get('end')!r}")
        if code is not None and record.get("exit_code") != code:
            faults.append("run record exit code differs from the exit status")
        for check in record.get("checks", []):
            if check.get("state") not in ("pass", "off"):
                faults.append(f"check {check.get('name')} is {check.get('state')}")

    # Findings in the log
    waivers = read_waivers(args.waivers)
    waived = []
    for level, code_name, detail, offenders in messages:
        if level == "Note":
            continue
        reason = waiver_for(waivers, code_name, detail) if level == "Warning" else None
        if reason is not None:
            waived.append(f"[{code_name}] {detail} (waived: {reason})")
            continue
        kind = FAULT_KINDS.get(code_name, "")
        label = f" ({kind})" if kind else ""
        faults.append(f"{level} [{code_name}]{label} {detail}")
        for offender in offenders:
            faults.append(f"    {offender}")
    for line in unparsed:
        faults.append(f"unparsed log line: {line}")

    # The log shows at most 20 warnings of a code, the record counts them all
    if record is not None:
        counted = record.get("counts", {}).get("warnings_by_code", {})
        for code_name, total in sorted(counted.items()):
            shown = sum(1 for m in messages if m[0] == "Warning" and m[1] == code_name)
            if total > shown:
                faults.append(f"{total - shown} more warnings [{code_name}] not shown in the log")

    # Lists of start values, latches, simulation mismatches and x compares
    for path in list_paths:
        if not os.path.exists(path):
            faults.append(f"list {path} was not written")
            continue
        with open(path, encoding="utf-8", errors="replace") as handle:
            entries = [line.rstrip() for line in handle if line.strip()]
        for entry in entries:
            faults.append(f"{os.path.basename(path)}: {entry}")

    notes = sum(1 for message in messages if message[0] == "Note")
    for line in waived:
        print(f"  {line}")
    if faults:
        print(f"{args.name}: FAIL (log {args.log})")
        for fault in faults:
            print(f"  {fault}")
        return 1
    print(f"{args.name}: pass (0 errors, {len(waived)} waived warnings, {notes} notes)")
    return 0


if __name__ == "__main__":
    sys.exit(main())
