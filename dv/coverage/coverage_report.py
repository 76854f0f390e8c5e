#!/usr/bin/env python3
# ============================================================================
# coverage_report.py : line, branch and cover-bin figures of the builds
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
PARTS = ("unit_cov", "top_cov")


class Failure(Exception):
    pass


# ----------------------------------------------------------------------------
# Lists
# ----------------------------------------------------------------------------
def list_rows(path, columns, build_column, build=None, allowed=BUILDS + ("all",)):
    """Numbered rows of a list, only those naming the build when one is given."""
    rows = []
    with open(path, encoding="utf-8") as handle:
        for number, raw in enumerate(handle, 1):
            words = raw.strip().split(None, columns - 1)
            if not words or words[0].startswith("#"):
                continue
            if len(words) < columns:
                raise Failure(f"{path}:{number}: expected {columns} fields")
            builds = words[build_column].split(",")
            if set(builds) - set(allowed):
                raise Failure(f"{path}:{number}: unknown build '{words[build_column]}'")
            if build is None or build in builds or "all" in builds:
                rows.append((f"{path}:{number}", words))
    return rows


def read_exclusions(path, build):
    exclusions = []
    for where, (_, source, what, reason) in list_rows(path, 4, 0, build):
        match = re.fullmatch(r"(\d+)(?:-(\d+))?", what)
        try:
            pattern = re.compile(what[3:]) if what.startswith("re:") else None
        except re.error as error:
            raise Failure(f"{where}: bad pattern: {error}")
        if not match and not pattern:
            raise Failure(f"{where}: expected a line, a range or re:pattern")
        exclusions.append({"where": where, "file": os.path.normpath(source), "pattern": pattern,
                           "lines": line_set(what, where) if match else None, "used": False})
    return exclusions


# ----------------------------------------------------------------------------
# Coverage data
# ----------------------------------------------------------------------------
def parse_data(path):
    with open(path, encoding="utf-8", errors="strict") as handle:
        lines = handle.read().splitlines()
    if not lines or not lines[0].startswith("# SystemC::Coverage"):
        raise Failure(f"{path}: not a coverage data file")
    points = []
    for number, line in enumerate(lines, 1):
        if line.startswith("#") or not line:
            continue
        match = RECORD.match(line)
        if not match:
            raise Failure(f"{path}:{number}: cannot parse '{line[:80]}'")
        fields = dict(part.partition("\x02")[::2] for part in match.group(1).split("\x01")[1:])
        if not all("\x02" in part for part in match.group(1).split("\x01")[1:]):
            raise Failure(f"{path}:{number}: field without a value")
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


def excluded(exclusions, path, line, cache):
    if path not in cache:
        with open(path, encoding="utf-8") as handle:
            cache[path] = [""] + handle.read().splitlines()
    text = cache[path][line] if line < len(cache[path]) else ""
    for entry in exclusions:
        if entry["file"] == path and (entry["pattern"].search(text) if entry["pattern"]
                                      else line in entry["lines"]):
            entry["used"] = True
            return True
    return False


def measure(points, exclusions, where):
    """Line and branch points of the shipped RTL merged over instances, bins, properties."""
    lines, branches, bins, properties, cache = {}, {}, {}, {}, {}
    for fields, count in points:
        kind = fields["t"]
        if kind == "covergroup":
            if not fields.get("h"):
                raise Failure(f"{where}: cover bin without a name")
            bins[fields["h"]] = bins.get(fields["h"], 0) + count
            continue
        if kind == "user":
            name = "%s:%s %s" % (os.path.normpath(fields.get("f", "")), fields.get("l", ""),
                                 fields.get("o", ""))
            properties[name] = properties.get(name, 0) + count
            continue
        if kind not in ("line", "branch"):
            raise Failure(f"{where}: unexpected point type '{kind}'")
        path = os.path.normpath(fields.get("f", ""))
        if os.path.dirname(path) != "rtl" or not path.endswith(".v"):
            continue
        if any(name not in fields for name in ("l", "n", "o")):
            raise Failure(f"{where}: point in {path} without 'l', 'n' or 'o'")
        for covered in line_set(fields.get("S", ""), where):
            if not excluded(exclusions, path, covered, cache):
                lines[path, covered] = lines.get((path, covered), 0) + count
        line = int(fields["l"])
        if (kind == "branch" or fields["o"] in ARM_COMMENTS) and not excluded(
                exclusions, path, line, cache):
            key = (path, line, fields["n"], fields["o"])
            branches[key] = branches.get(key, 0) + count
    return lines, branches, bins, properties


def waiver_for(name, waivers):
    parts = name.split(".")
    for waiver in waivers:
        wanted = waiver.split(".")
        if any(parts[start:start + len(wanted)] == wanted
               for start in range(len(parts) - len(wanted) + 1)):
            return waiver
    return None


def verilator_coverage(*arguments):
    result = subprocess.run(["verilator_coverage"] + list(arguments), stdout=subprocess.PIPE,
                            stderr=subprocess.STDOUT, text=True)
    if result.returncode != 0:
        raise Failure(f"verilator_coverage {' '.join(arguments[:2])} failed: "
                      f"{result.stdout.strip()[-300:]}")


# ----------------------------------------------------------------------------
# Report of one build
# ----------------------------------------------------------------------------
def report(args, build, out):
    top = sorted(glob.glob(os.path.join(args.test_out, "top_cov", "cov", f"*.{build}.s*.dat")))
    if not top:
        raise Failure(f"no coverage data of build {build} in {args.test_out}/top_cov/cov")
    benches = {words[0]: words[1].split(",") for _, words in
               list_rows(args.units, 3, 1, allowed=BUILDS + ("none",))}
    unit = []
    for path in sorted(glob.glob(os.path.join(args.test_out, "unit_cov", "cov", "*.dat"))):
        bench = re.sub(r"\.s\d+\.dat$", "", os.path.basename(path))
        if bench not in benches:
            raise Failure(f"{path}: testbench {bench} is not in {args.units}")
        unit += [path] if build in benches[bench] else []
    for bench, builds in benches.items():
        if build in builds and not any(os.path.basename(path).startswith(bench + ".s")
                                       for path in unit):
            raise Failure(f"no coverage data of unit testbench {bench} in {args.test_out}/unit_cov")
    exclusions = read_exclusions(args.exclusions, build)

    # The merge skips lines that it cannot read, so every input is read here first
    for path in top + unit:
        if not parse_data(path):
            raise Failure(f"{path}: no coverage point")
    os.makedirs(out, exist_ok=True)
    top_data, unit_data, merged = (os.path.join(out, name) for name in ("top.dat", "unit.dat",
                                                                         "merged.dat"))
    verilator_coverage("--write", top_data, *top)
    if unit:
        verilator_coverage("--write", unit_data, *unit)
    verilator_coverage("--write", merged, top_data, *([unit_data] if unit else []))
    verilator_coverage("--annotate", os.path.join(out, "annotate"), "--annotate-min", "1", merged)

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
        print(f"{build:6} {len(unit)} unit runs joined, {dropped} of their points "
              f"not in the build's elaboration left out")
    if not lines or not branches:
        raise Failure(f"{top_data}: no line or branch point of the shipped RTL")
    failed = False
    for label, table in (("lines", lines), ("branches", branches)):
        hit = sum(1 for count in table.values() if count)
        figure = 100.0 * hit / len(table)
        failed |= figure < args.target
        print(f"{build:6} {label:9} {hit:6} of {len(table):6}  {figure:5.1f} %  "
              f"(target {args.target:.0f} %) {'pass' if figure >= args.target else 'FAIL'}")
    with open(os.path.join(out, "missed.txt"), "w", encoding="utf-8") as handle:
        handle.writelines(f"line   {path}:{line}\n"
                          for (path, line), count in sorted(lines.items()) if not count)
        handle.writelines(f"branch {path}:{line}:{column} {comment}\n"
                          for (path, line, column, comment), count in sorted(branches.items())
                          if not count)

    # Cover properties of the checkers are reported, not judged
    hit = sum(1 for count in properties.values() if count)
    print(f"{build:6} cover properties {hit} of {len(properties)} hit (reported only)")
    for name, count in sorted(properties.items()):
        if not count:
            print(f"  unhit cover property {name}")
    for entry in exclusions:
        if not entry["used"]:
            print(f"{entry['where']}: exclusion matches no point of build {build}")
            failed = True

    if args.lines_only:
        print(f"{build:6} cover bins not checked (line and branch figures only)")
        return not failed
    if not os.path.exists(args.waivers) or not bins:
        print(f"{build:6} cover bins cannot be checked: "
              f"{args.waivers + ' is missing' if bins else 'no covergroup in the data'}")
        return False
    waivers = {words[0]: {"where": where, "used": False}
               for where, words in list_rows(args.waivers, 3, 1, build)}
    unhit, waived = [], 0
    for name in (name for name, count in sorted(bins.items()) if not count):
        waiver = waiver_for(name, waivers)
        if waiver:
            waivers[waiver]["used"] = True
            waived += 1
        else:
            unhit.append(name)
    hit = sum(1 for count in bins.values() if count)
    print(f"{build:6} cover bins {hit:5} of {len(bins):5} hit, {waived} waived, "
          f"{len(unhit)} unhit {'FAIL' if unhit else 'pass'}")
    for name in unhit:
        print(f"  unhit bin {name}")
    for name, waiver in waivers.items():
        if not waiver["used"]:
            print(f"  {waiver['where']}: waiver {name} matches no unhit bin of build {build}")
    return not failed and not unhit


def read_text(path):
    if not os.path.exists(path):
        return ""
    with open(path, encoding="utf-8", errors="replace") as handle:
        return handle.read()


def main():
    parser = argparse.ArgumentParser(description="Coverage figures from the counts of make test")
    parser.add_argument("--builds", default=",".join(BUILDS))
    parser.add_argument("--test-out", required=True, help="output folder of make test")
    parser.add_argument("--units", default="dv/coverage/units.list")
    parser.add_argument("--exclusions", default="dv/coverage/exclusions.list")
    parser.add_argument("--waivers", default="dv/tests/cover_waivers.list")
    parser.add_argument("--out", required=True)
    parser.add_argument("--target", type=float, default=90.0)
    parser.add_argument("--lines-only", action="store_true",
                        help="report lines and branches and leave the cover bins unchecked")
    args = parser.parse_args()

    # Both builds are reported even when a part of make test failed, and the
    # figures and the parts' statuses together decide. Without counts the
    # suites are not run a second time.
    passed, missing = True, False
    for part in PARTS:
        folder = os.path.join(args.test_out, part)
        if not os.path.isdir(os.path.join(folder, "cov")):
            print(f"coverage: no counts in {folder}/cov, run make test first")
            passed, missing = False, True
        elif read_text(folder + ".status").strip() != "0":
            last = (read_text(folder + ".log").splitlines() or ["no log"])[-1]
            print(f"coverage: {last} in the {part} part of make test")
            passed = False
    for build in [] if missing else args.builds.split(","):
        try:
            if build not in BUILDS:
                raise Failure(f"unknown build {build}")
            passed &= report(args, build, os.path.join(args.out, build))
        except (Failure, OSError, UnicodeDecodeError, ValueError) as error:
            print(f"{build}: {error}")
            passed = False
    print(f"coverage: {'pass' if passed else 'FAIL'}")
    return 0 if passed else 1


if __name__ == "__main__":
    sys.exit(main())
