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

UNITS = "dv/coverage/units.list"
EXCLUSIONS = "dv/coverage/exclusions.list"
WAIVERS = "dv/tests/cover_waivers.list"
TARGET = 90.0
BUILDS = ("large", "small")
ARM_COMMENTS = {"if", "elsif", "else", "case"}


class Failure(Exception):
    pass


# ----------------------------------------------------------------------------
# Lists and data
# ----------------------------------------------------------------------------
def list_rows(path, columns, build_column, build=None, allowed=BUILDS + ("all",)):
    """Numbered rows of a list, only those naming the build when one is given."""
    rows = []
    with open(path, encoding="utf-8") as handle:
        for number, line in enumerate(handle, 1):
            words = line.strip().split(None, columns - 1)
            if not words or words[0].startswith("#"):
                continue
            builds = set(words[build_column].split(",")) if len(words) == columns else {""}
            if builds - set(allowed):
                raise Failure(f"{path}:{number}: expected {columns} fields and a known build")
            if build is None or {build, "all"} & builds:
                rows.append((f"{path}:{number}", words))
    return rows


def line_set(text, where):
    lines = set()
    for part in filter(None, text.split(",")):
        match = re.fullmatch(r"(\d+)(?:-(\d+))?", part)
        if not match:
            raise Failure(f"{where}: bad line list '{text}'")
        lines.update(range(int(match.group(1)), int(match.group(2) or match.group(1)) + 1))
    return lines


def read_exclusions(build):
    exclusions = []
    for where, (_, source, what, _) in list_rows(EXCLUSIONS, 4, 0, build):
        try:
            pattern = re.compile(what[3:]) if what.startswith("re:") else None
        except re.error as error:
            raise Failure(f"{where}: bad pattern: {error}")
        exclusions.append({"where": where, "file": os.path.normpath(source), "pattern": pattern,
                           "lines": None if pattern else line_set(what, where), "used": False})
    return exclusions


def parse_data(path):
    with open(path, encoding="utf-8") as handle:
        lines = handle.read().splitlines()
    if not lines or not lines[0].startswith("# SystemC::Coverage"):
        raise Failure(f"{path}: not a coverage data file")
    points = []
    for number, line in enumerate(lines, 1):
        if line.startswith("#") or not line:
            continue
        match = re.fullmatch(r"C '(.*)' (\d+)", line)
        parts = [part.split("\x02") for part in match.group(1).split("\x01")[1:]] if match else []
        if not parts or any(len(part) != 2 for part in parts):
            raise Failure(f"{path}:{number}: cannot parse '{line[:80]}'")
        fields = dict(parts)
        if "t" not in fields or "page" not in fields:
            raise Failure(f"{path}:{number}: no 't' or 'page' field")
        points.append((fields, int(match.group(2))))
    if not points:
        raise Failure(f"{path}: no coverage point")
    return points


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


def measure(paths, exclusions):
    """Line and branch points of rtl/*.v, bins and properties, summed over files."""
    lines, branches, bins, properties, cache = {}, {}, {}, {}, {}
    for where in paths:
        for fields, count in parse_data(where):
            kind, path = fields["t"], os.path.normpath(fields.get("f", ""))
            if kind == "covergroup":
                if not fields.get("h"):
                    raise Failure(f"{where}: cover bin without a name")
                bins[fields["h"]] = bins.get(fields["h"], 0) + count
            elif kind == "user":
                name = f"{path}:{fields.get('l', '')} {fields.get('o', '')}"
                properties[name] = properties.get(name, 0) + count
            elif kind not in ("line", "branch"):
                raise Failure(f"{where}: unexpected point type '{kind}'")
            elif os.path.dirname(path) == "rtl" and path.endswith(".v"):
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
def report(test_out, build, out):
    top = sorted(glob.glob(os.path.join(test_out, "top_cov", "cov", f"*.{build}.s*.dat")))
    if not top:
        raise Failure(f"no coverage data of build {build} in {test_out}/top_cov/cov")
    benches = {words[0]: words[1].split(",")
               for _, words in list_rows(UNITS, 3, 1, allowed=BUILDS + ("none",))}
    unit = []
    for path in sorted(glob.glob(os.path.join(test_out, "unit_cov", "cov", "*.dat"))):
        bench = re.sub(r"\.s\d+\.dat$", "", os.path.basename(path))
        if bench not in benches:
            raise Failure(f"{path}: testbench {bench} is not in {UNITS}")
        unit += [path] if build in benches[bench] else []
    for bench, builds in benches.items():
        if build in builds and not any(os.path.basename(path).startswith(bench + ".s")
                                       for path in unit):
            raise Failure(f"no coverage data of unit testbench {bench} in {test_out}/unit_cov")
    exclusions = read_exclusions(build)

    # Figures from the runs' own files, because verilator_coverage skips lines
    # that it cannot read. Unit points count only where the build's own
    # elaboration has them, because the others come from other sizes.
    lines, branches, bins, properties = measure(top, exclusions)
    unit_lines, unit_branches, _, _ = measure(unit, exclusions)
    dropped = 0
    for table, extra in ((lines, unit_lines), (branches, unit_branches)):
        for key, count in extra.items():
            if key in table:
                table[key] += count
            else:
                dropped += 1
    if unit:
        print(f"{build:6} {len(unit)} unit runs joined, {dropped} of their points "
              f"not in the build's elaboration left out")

    # Merged data and annotated sources for reading
    os.makedirs(out, exist_ok=True)
    verilator_coverage("--write", os.path.join(out, "merged.dat"), *top, *unit)
    verilator_coverage("--annotate", os.path.join(out, "annotate"), "--annotate-min", "1",
                       os.path.join(out, "merged.dat"))
    if not lines or not branches:
        raise Failure(f"build {build}: no line or branch point of the shipped RTL")

    # Lines and branches
    failed = False
    for label, table in (("lines", lines), ("branches", branches)):
        hit = sum(1 for count in table.values() if count)
        figure = 100.0 * hit / len(table)
        failed |= figure < TARGET
        print(f"{build:6} {label:9} {hit:6} of {len(table):6}  {figure:5.1f} %  "
              f"(target {TARGET:.0f} %) {'pass' if figure >= TARGET else 'FAIL'}")
    with open(os.path.join(out, "missed.txt"), "w", encoding="utf-8") as handle:
        handle.writelines(f"line   {path}:{line}\n"
                          for (path, line), count in sorted(lines.items()) if not count)
        handle.writelines(f"branch {path}:{line}:{column} {comment}\n"
                          for (path, line, column, comment), count in sorted(branches.items())
                          if not count)
    for entry in exclusions:
        if not entry["used"]:
            print(f"{entry['where']}: exclusion matches no point of build {build}")
            failed = True

    # Cover properties, reported only
    hit = sum(1 for count in properties.values() if count)
    print(f"{build:6} cover properties {hit} of {len(properties)} hit (reported only)")
    for name, count in sorted(properties.items()):
        if not count:
            print(f"  unhit cover property {name}")

    # Cover bins
    if not bins:
        raise Failure("no covergroup in the data, cover bins cannot be checked")
    waivers = {words[0]: where for where, words in list_rows(WAIVERS, 3, 1, build)}
    unhit, used = [], set()
    for name in (name for name, count in sorted(bins.items()) if not count):
        waiver = waiver_for(name, waivers)
        if waiver:
            used.add(waiver)
        else:
            unhit.append(name)
    stale = [name for name in waivers if name not in used]
    hit = sum(1 for count in bins.values() if count)
    print(f"{build:6} cover bins {hit:5} of {len(bins):5} hit, "
          f"{len(bins) - hit - len(unhit)} waived, {len(unhit)} unhit "
          f"{'FAIL' if unhit or stale else 'pass'}")
    for name in unhit:
        print(f"  unhit bin {name}")
    for name in stale:
        print(f"  {waivers[name]}: waiver {name} matches no unhit bin of build {build}")
    return not failed and not unhit and not stale

def read_text(path):
    if not os.path.exists(path):
        return ""
    with open(path, encoding="utf-8", errors="replace") as handle:
        return handle.read()


def main():
    parser = argparse.ArgumentParser(description="Coverage figures from the counts of make test")
    parser.add_argument("--builds", default=",".join(BUILDS))
    parser.add_argument("--test-out", required=True)
    parser.add_argument("--out", required=True)
    args = parser.parse_args()

    # Both builds are reported even when a part of make test failed, and the
    # figures and the parts' statuses together decide
    passed, missing = True, False
    for part in ("unit_cov", "top_cov"):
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
            passed &= report(args.test_out, build, os.path.join(args.out, build))
        except (Failure, OSError, UnicodeDecodeError, ValueError) as error:
            print(f"{build}: {error}")
            passed = False
    print(f"coverage: {'pass' if passed else 'FAIL'}")
    return 0 if passed else 1


if __name__ == "__main__":
    sys.exit(main())
