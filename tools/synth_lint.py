#!/usr/bin/env python3
# ============================================================================
# synth_lint.py : run gatesyn lint and judge its log
# ============================================================================
import argparse
import json
import re
import subprocess
import sys
from pathlib import Path

STAMP = re.compile(r"generated-by: gatesyn \S+")
MESSAGE = re.compile(r"(ERROR|Warning|Note): \[([A-Z]+-[0-9]+)(?:/[\w-]+)?\]\s?(.*)")
OFFENDER = re.compile(r"[\w$./\\\[\]:]+")
EMPTY_LISTS = ("init", "latch", "unlike", "eqx")
FAULT_KINDS = {
    "LINT-001": "refused by a lint option",
    "LINT-002": "undriven, multiply driven or looped net",
    "SV-227": "latch inferred",
}
EXIT_CAUSES = {124: " (timed out)", 127: " (command not found)"}

parser = argparse.ArgumentParser()
parser.add_argument("--name", required=True)
parser.add_argument("--prefix", required=True, help="of the log, run record and lists")
parser.add_argument("--waivers", required=True)
parser.add_argument("command", nargs=argparse.REMAINDER)
args = parser.parse_args()

# Run
log = Path(args.prefix + ".log")
record_file = Path(args.prefix + ".run.json")
lists = [Path(f"{args.prefix}_{name}.txt") for name in EMPTY_LISTS]
for path in [record_file] + lists:
    path.unlink(missing_ok=True)
with log.open("wb") as handle:
    code = subprocess.run(args.command[1:], stdout=handle, stderr=subprocess.STDOUT,
                          stdin=subprocess.DEVNULL, check=False).returncode

# Log lines
# Offender lines belong to the ERROR that follows them.
stamped = False
messages, unparsed, pending = [], [], []
for line in filter(str.strip, log.read_text(errors="replace").splitlines()):
    message = MESSAGE.fullmatch(line)
    if STAMP.match(line):
        stamped = True
    elif message:
        level, code_name, detail = message.groups()
        messages.append((level, code_name, detail, pending if level == "ERROR" else []))
        unparsed += [] if level == "ERROR" else pending
        pending = []
    elif OFFENDER.fullmatch(line):
        pending.append(line)
    else:
        unparsed.append(line)
unparsed += pending

# Run record
faults = [] if code == 0 else [f"exit code {code}{EXIT_CAUSES.get(code, '')}"]
if not stamped:
    faults.append("log has no gatesyn stamp")
try:
    record = json.loads(record_file.read_text())
except (OSError, ValueError):
    record = None
    faults.append("no run record")
if record is not None:
    if record.get("end") != "pass":
        faults.append(f"run record ends in {record.get('end')!r}")
    if record.get("exit_code") != code:
        faults.append("run record exit code differs from the exit status")
    faults += [f"check {check.get('name')} is {check.get('state')}"
               for check in record.get("checks", []) if check.get("state") not in ("pass", "off")]

# Errors and warnings
waivers = [line.split(None, 2) for line in Path(args.waivers).read_text().splitlines()
           if line.strip() and not line.startswith("#")]
waived = []
for level, code_name, detail, offenders in messages:
    reason = next((reason.strip() for waived_code, source, reason in waivers
                   if level == "Warning" and waived_code == code_name
                   and detail.startswith(source + ":")), None)
    if reason:
        waived.append(f"[{code_name}] {detail} (waived: {reason})")
    elif level != "Note":
        kind = f" ({FAULT_KINDS[code_name]})" if code_name in FAULT_KINDS else ""
        faults += [f"{level} [{code_name}]{kind} {detail}"] + [f"    {name}" for name in offenders]
faults += [f"unparsed log line: {line}" for line in unparsed]

# The log shows at most 20 warnings of a code, the record counts them all.
for code_name, total in sorted((record or {}).get("counts", {}).get("warnings_by_code", {}).items()):
    shown = sum(1 for message in messages if message[:2] == ("Warning", code_name))
    if total > shown:
        faults.append(f"{total - shown} more warnings [{code_name}] not shown in the log")

# Lists that must be empty
for path in lists:
    if not path.exists():
        faults.append(f"list {path} was not written")
    else:
        entries = path.read_text(errors="replace").splitlines()
        faults += [f"{path.name}: {entry.rstrip()}" for entry in entries if entry.strip()]

# Verdict
for line in waived:
    print(f"  {line}")
if faults:
    print(f"{args.name}: FAIL (log {log})")
    print("\n".join(f"  {fault}" for fault in faults))
    sys.exit(1)
notes = sum(1 for message in messages if message[0] == "Note")
print(f"{args.name}: pass (0 errors, {len(waived)} waived warnings, {notes} notes)")
