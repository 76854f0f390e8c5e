#!/usr/bin/env python3
# ============================================================================
# coverage_report.py : line, branch and cover-bin figures of one build
# ============================================================================
import argparse
import glob
import os
import re
import subprocess
import sys

RECORD = re.compile(r"^C '(.*)' (\d+)$")
ARM_COMMENTS = {"if", "elsif", "else", "case"}
BUILDS = ("large", "small")


class Failure(Exception):
    pass


# ----------------------------------------------------------------------------
# Lists
# ----------------------------------------------------------------------------
def list_rows(path, columns):
    """Rows of a list file with at least the given number of words."""
    rows = []
    with open(path, encoding="utf-8") as handle:
        for number, raw in enumerate(handle, 1):
            line = raw.strip()
            if not line or line.startswith("#"):
                continue
            words = line.split(None, columns - 1)
            if len(words) < columns:
                raise Failure(f"{path}:{number}: expected {columns} fields")
            rows.append((number, words))
    return rows


def read_exclusions(path, build):
    exclusions = []
    for number, (builds, source, what, reason) in list_rows(path, 4):
        for name in builds.split(","):
            if name not in BUILDS + ("all",):
                raise Failure(f"{path}:{number}: unknown build '{name}'")
        if build not in builds.split(",") and builds != "all":
            continue
        match = re.fullmatch(r"(\d+)(?:-(\d+))?", what)
        if match:
            first = int(match.group(1))
            last = int(match.group(2) or first)
            test = (lambda low, high: lambda line, text: low <= line <= high)(first, last)
        elif what.startswith("re:"):
            try:
                pattern = re.compile(what[3:])
            except re.error as error:
                raise Failure(f"{path}:{number}: bad pattern: {error}")
            test = (lambda regex: lambda line, text: regex.search(text) is not None)(pattern)
        else:
            raise Failure(f"{path}:{number}: expected a line, a range or re:pattern")
        exclusions.append({"where": f"{path}:{number}", "file": source, "test": test,
                           "reason": reason, "used": False})
    return exclusions


def read_waivers(path, build):
    waivers = {}
    for number, (name, builds, reason) in list_rows(path, 3):
        for word in builds.split(","):
            if word not in BUILDS + ("all",):
                raise Failure(f"{path}:{number}: unknown build '{word}'")
        if build in builds.split(",") or builds == "all":
            waivers[name] = {"where": f"{path}:{number}", "reason": reason, "used": False}
    return waivers


# ----------------------------------------------------------------------------
# Coverage data
# ----------------------------------------------------------------------------
def parse_data(path):
    points = []
    with open(path, encoding="utf-8", errors="strict") as handle:
        lines = handle.read().splitlines()
    if not lines or not lines[0].startswith("# SystemC::Coverage"):
        raise Failure(f"{path}: not a coverage data file")
    for number, line in enumerate(lines, 1):
        if line.startswith("#") or not line:
            continue
        match = RECORD.match(line)
        if not match:
            raise Failure(f"{path}:{number}: cannot parse '{line[:80]}'")
        fields = {}
        for part in match.group(1).split("\x01")[1:]:
            name, separator, value = part.partition("\x02")
            if not separator:
                raise Failure(f"{path}:{number}: field without a value")
            fields[name] = value
        for name in ("t", "page"):
            if name not in fields:
                raise Failure(f"{path}:{number}: no '{name}' field")
        points.append((fields, int(match.group(2))))
    return points


def line_set(text, where):
    lines = set()
    for part in filter(None, text.split(",")):
        match = re.fullmatch(r"(\d+)(?:-(\d+))?", part)
        if not match:
            raise Failure(f"{where}: bad line list '{text}'")
        lines.update(range(int(match.group(1)), int(match.group(2) or match.group(1)) + 1))
    return lines


def shipped(path):
    path = os.path.normpath(path)
    return os.path.dirname(path) == "rtl" and path.endswith(".v")


def source_text(path, cache):
    if path not in cache:
        with open(path, encoding="utf-8") as handle:
            cache[path] = [""] + handle.read().splitlines()
    return cache[path]


def excluded(exclusions, path, line, cache):
    text = source_text(path, cache)
    for entry in exclusions:
        if os.path.normpath(entry["file"]) == path and entry["test"](line, text[line] if line < len(text) else ""):
            entry["used"] = True
            return True
    return False


def measure(points, exclusions, where):
    """Line and branch points of the shipped RTL, merged over instances."""
    lines = {}
    branches = {}
    bins = {}
    properties = {}
    cache = {}
    for fields, count in points:
        kind = fields["t"]
        if kind == "covergroup":
            name = fields.get("h", "")
            if not name:
                raise Failure(f"{where}: cover bin without a name")
            bins[name] = bins.get(name, 0) + count
            continue
        if kind == "user":
            name = f"{os.path.normpath(fields.get('f', ''))}:{fields.get('l', '')} {fields.get('o', '')}"
            properties[name] = properties.get(name, 0) + count
            continue
        if kind not in ("line", "branch"):
            raise Failure(f"{where}: unexpected point type '{kind}'")
        path = os.path.normpath(fields.get("f", ""))
        if not shipped(path):
            continue
        for name in ("l", "n", "o"):
            if name not in fields:
                raise Failure(f"{where}: point in {path} without '{name}'")
        line = int(fields["l"])
        for covered_line in line_set(fields.get("S", ""), where):
            if not excluded(exclusions, path, covered_line, cache):
                key = (path, covered_line)
                lines[key] = lines.get(key, 0) + count
        if kind == "branch" or fields["o"] in ARM_COMMENTS:
            if not excluded(exclusions, path, line, cache):
                key = (path, line, fields["n"], fields["o"])
                branches[key] = branches.get(key, 0) + count
    return lines, branches, bins, properties


def waiver_for(name, waivers):
    parts = name.split(".")
    for waiver in waivers:
        wanted = waiver.split(".")
        for start in range(len(parts) - len(wanted) + 1):
            if parts[start:start + len(wanted)] == wanted:
                return waiver
    return None


# ----------------------------------------------------------------------------
# Main
# ----------------------------------------------------------------------------
def percent(hit, total):
    return 100.0 * hit / total if total else 0.0


def read_benches(path):
    benches = {}
    for number, (bench, builds, _reason) in list_rows(path, 3):
        for name in builds.split(","):
            if name not in BUILDS + ("none",):
                raise Failure(f"{path}:{number}: unknown build '{name}'")
        benches[bench] = builds.split(",")
    return benches


def merge(output, inputs):
    command = ["verilator_coverage", "--write", output] + inputs
    result = subprocess.run(command, stdout=subprocess.PIPE, stderr=subprocess.STDOUT, text=True)
    if result.returncode != 0 or not os.path.exists(output):
        raise Failure(f"verilator_coverage --write {output} failed: {result.stdout.strip()[-300:]}")


def run(args):
    top = sorted(glob.glob(os.path.join(args.top, f"*.{args.build}.s*.dat")))
    if not top:
        raise Failure(f"no coverage data of build {args.build} in {args.top}")
    benches = read_benches(args.units)
    unit = []
    for path in sorted(glob.glob(os.path.join(args.unit, "*.dat"))):
        bench = re.sub(r"\.s\d+\.dat$", "", os.path.basename(path))
        if bench not in benches:
            raise Failure(f"{path}: testbench {bench} is not in {args.units}")
        if args.build in benches[bench]:
            unit.append(path)
    for bench, builds in benches.items():
        if args.build in builds and not any(
                os.path.basename(path).startswith(bench + ".s") for path in unit):
            raise Failure(f"no coverage data of unit testbench {bench} in {args.unit}")
    exclusions = read_exclusions(args.exclusions, args.build)

    # The merge skips lines that it cannot read, so every input is read here first
    for path in top + unit:
        if not parse_data(path):
            raise Failure(f"{path}: no coverage point")

    # Merge, then annotate the merged data
    os.makedirs(args.out, exist_ok=True)
    top_data = os.path.join(args.out, "top.dat")
    unit_data = os.path.join(args.out, "unit.dat")
    merged = os.path.join(args.out, "merged.dat")
    merge(top_data, top)
    inputs = [top_data]
    if unit:
        merge(unit_data, unit)
        inputs.append(unit_data)
    merge(merged, inputs)
    command = ["verilator_coverage", "--annotate", os.path.join(args.out, "annotate"),
               "--annotate-min", "1", merged]
    result = subprocess.run(command, stdout=subprocess.PIPE, stderr=subprocess.STDOUT, text=True)
    if result.returncode != 0:
        raise Failure(f"verilator_coverage --annotate failed: {result.stdout.strip()[-300:]}")

    # The top-level testbench elaborates every point of the build. Unit points
    # elsewhere come from other sizes and are left out.
    lines, branches, bins, properties = measure(parse_data(top_data), exclusions, top_data)
    if unit:
        unit_lines, unit_branches, _, _ = measure(parse_data(unit_data), exclusions, unit_data)
        dropped = 0
        for table, extra in ((lines, unit_lines), (branches, unit_branches)):
            for key, count in extra.items():
                if key in table:
                    table[key] += count
                else:
                    dropped += 1
        print(f"{args.build:6} {len(unit)} unit runs joined, {dropped} of their points "
              f"not in the build's elaboration left out")
    if not lines or not branches:
        raise Failure(f"{top_data}: no line or branch point of the shipped RTL")
    failed = False
    for label, table in (("lines", lines), ("branches", branches)):
        hit = sum(1 for count in table.values() if count)
        figure = percent(hit, len(table))
        verdict = "pass" if figure >= args.target else "FAIL"
        failed |= verdict == "FAIL"
        print(f"{args.build:6} {label:9} {hit:6} of {len(table):6}  {figure:5.1f} %  "
              f"(target {args.target:.0f} %) {verdict}")
    if args.list_missed:
        with open(args.list_missed, "w", encoding="utf-8") as handle:
            for path, line in sorted(key for key, count in lines.items() if not count):
                handle.write(f"line   {path}:{line}\n")
            for path, line, column, comment in sorted(
                    key for key, count in branches.items() if not count):
                handle.write(f"branch {path}:{line}:{column} {comment}\n")
    # Cover properties of the checkers are reported, not judged
    hit = sum(1 for count in properties.values() if count)
    print(f"{args.build:6} cover properties {hit} of {len(properties)} hit (reported only)")
    for name, count in sorted(properties.items()):
        if not count:
            print(f"  unhit cover property {name}")
    for entry in exclusions:
        if not entry["used"]:
            print(f"{entry['where']}: exclusion matches no point of build {args.build}")
            failed = True

    if args.lines_only:
        print(f"{args.build:6} cover bins not checked (line and branch figures only)")
        return 1 if failed else 0
    if not os.path.exists(args.waivers):
        print(f"{args.build:6} cover bins cannot be checked: {args.waivers} is missing")
        return 1
    if not bins:
        print(f"{args.build:6} cover bins cannot be checked: no covergroup in the data")
        return 1
    waivers = read_waivers(args.waivers, args.build)
    unhit = []
    waived = 0
    for name, count in sorted(bins.items()):
        if count:
            continue
        waiver = waiver_for(name, waivers)
        if waiver:
            waivers[waiver]["used"] = True
            waived += 1
        else:
            unhit.append(name)
    hit = sum(1 for count in bins.values() if count)
    print(f"{args.build:6} cover bins {hit:5} of {len(bins):5} hit, {waived} waived, "
          f"{len(unhit)} unhit {'FAIL' if unhit else 'pass'}")
    for name in unhit:
        print(f"  unhit bin {name}")
    for name, waiver in waivers.items():
        if not waiver["used"]:
            print(f"  {waiver['where']}: waiver {name} matches no unhit bin of build {args.build}")
    return 1 if failed or unhit else 0


def main():
    parser = argparse.ArgumentParser(description="Coverage figures of one build")
    parser.add_argument("--build", required=True, choices=BUILDS)
    parser.add_argument("--top", required=True, help="folder of the top-level runs' data")
    parser.add_argument("--unit", required=True, help="folder of the unit runs' data")
    parser.add_argument("--units", default="dv/coverage/units.list")
    parser.add_argument("--exclusions", default="dv/coverage/exclusions.list")
    parser.add_argument("--waivers", default="dv/tests/cover_waivers.list")
    parser.add_argument("--out", required=True)
    parser.add_argument("--target", type=float, default=90.0)
    parser.add_argument("--lines-only", action="store_true",
                        help="report lines and branches and leave the cover bins unchecked")
    parser.add_argument("--list-missed", help="write every missed line and branch here")
    args = parser.parse_args()
    try:
        return run(args)
    except (Failure, OSError, UnicodeDecodeError, ValueError) as error:
        print(f"{args.build}: {error}")
        return 1


if __name__ == "__main__":
    sys.exit(main())
