#!/usr/bin/env python3
# ============================================================================
# pnr_report.py : routed figures and verdict of each layout
# ============================================================================
import argparse
import re
import sys
from pathlib import Path

SIGNOFF_FIELDS = ("setup_wns_wc_ps", "setup_tns_wc_ps", "hold_wns_bc_ps", "setup_wns_bc_ps",
                  "hold_wns_wc_ps", "die_area_um2", "core_area_um2", "cell_area_um2",
                  "macro_area_um2", "utilization_pct", "macro_count", "unrouted_nets",
                  "antenna_violations")
SIGNOFF_LINE = re.compile(r"(macro:)?(\S+)\s+(-?\d+(?:\.\d+)?)\s*")
DRC_DETAIL = re.compile(r"(srcs:|bbox\s*=|comment:|type:)")
INSTANCE = re.compile(r"\s*([A-Za-z_][\w$]*)\s+(\\\S+|[A-Za-z_][\w$]*)\s*\(")
NETLIST_KEYWORDS = {"module", "input", "output", "inout", "wire", "assign", "endmodule"}

# laypnr names the buffers of hold repair hold<N>, as OpenROAD's resizer does.
HOLD_BUFFER = re.compile(r"hold\d+")

ROWS = (("setup WNS at WC",       "{setup_wns_wc_ps:.1f} ps"),
        ("setup TNS at WC",       "{setup_tns_wc_ps:.1f} ps"),
        ("hold WNS at WC",        "{hold_wns_wc_ps:.1f} ps"),
        ("setup WNS at BC",       "{setup_wns_bc_ps:.1f} ps"),
        ("hold WNS at BC",        "{hold_wns_bc_ps:.1f} ps"),
        ("core area",             "{core_area_um2:.1f} um2"),
        ("die area",              "{die_area_um2:.1f} um2"),
        ("utilization",           "{utilization_pct:.1f} %"),
        ("macros",                "{macro_count:.0f} ({macro_list})"),
        ("unrouted nets",         "{unrouted_nets:.0f}"),
        ("router DRC violations", "{drc_violations}"),
        ("antenna violations",    "{antenna_violations:.0f}"),
        ("instances",             "{instances}"),
        ("hold buffers",          "{hold_buffers} ({hold_share:.1f} % of instances)"))


class ReportError(Exception):
    pass


def lines_of(path):
    if not path.is_file():
        raise ReportError(f"{path}: missing")
    return [(number, line) for number, line in enumerate(path.read_text().splitlines(), 1)
            if line.strip()]


def judge(build, reports, results, exit_file):
    if not exit_file.is_file():
        raise ReportError(f"{exit_file}: missing, the flow did not finish")
    code = exit_file.read_text().strip()
    if not code.isdigit():
        raise ReportError(f"{exit_file}: not an exit code: {code!r}")
    if int(code) != 0:
        raise ReportError(f"{build}: the flow exited with {int(code)}")

    # Sign-off figures, one name and value a line
    path = reports / "6_signoff.rpt"
    figures, macros = {}, {}
    for number, line in lines_of(path):
        match = SIGNOFF_LINE.fullmatch(line)
        if not match:
            raise ReportError(f"{path}:{number}: not understood: {line!r}")
        macro, name, value = match.groups()
        if macro:
            macros[name] = int(value)
        elif name in SIGNOFF_FIELDS:
            figures[name] = float(value)
        else:
            raise ReportError(f"{path}:{number}: unknown figure {name!r}")
    missing = [name for name in SIGNOFF_FIELDS if name not in figures]
    if missing:
        raise ReportError(f"{path}: no {', '.join(missing)}")
    if sum(macros.values()) != figures["macro_count"]:
        raise ReportError(f"{path}: macro lines disagree with macro_count")
    figures["macro_list"] = ", ".join(f"{count} x {name}" for name, count in sorted(macros.items()))

    # Router DRC, one block a violation; an empty report is a clean route
    path = reports / "5_route_drc.rpt"
    figures["drc_violations"] = 0
    for number, line in lines_of(path):
        if line.strip().startswith("violation type:"):
            figures["drc_violations"] += 1
        elif not DRC_DETAIL.match(line.strip()):
            raise ReportError(f"{path}:{number}: not understood: {line!r}")

    # Instances and hold buffers of the routed netlist
    path = results / "6_final.v"
    names = [match.group(2) for _, line in lines_of(path) if (match := INSTANCE.match(line))
             and match.group(1) not in NETLIST_KEYWORDS]
    if not names:
        raise ReportError(f"{path}: no instances found")
    figures["instances"] = len(names)
    figures["hold_buffers"] = sum(1 for name in names if HOLD_BUFFER.fullmatch(name))
    figures["hold_share"] = 100.0 * figures["hold_buffers"] / len(names)

    misses = [miss for miss, failed in (("setup at WC", figures["setup_wns_wc_ps"] < 0),
                                        ("hold at WC", figures["hold_wns_wc_ps"] < 0),
                                        ("setup at BC", figures["setup_wns_bc_ps"] < 0),
                                        ("hold at BC", figures["hold_wns_bc_ps"] < 0),
                                        ("unrouted nets", figures["unrouted_nets"] != 0),
                                        ("router DRC", figures["drc_violations"] != 0),
                                        ("antenna", figures["antenna_violations"] != 0)) if failed]
    return figures, misses


parser = argparse.ArgumentParser()
parser.add_argument("--build", nargs=4, action="append", required=True,
                    metavar=("NAME", "REPORTS", "RESULTS", "EXIT_CODE"))
status = 0
for name, reports, results, exit_file in parser.parse_args().build:
    print(f"pnr {name}")
    try:
        figures, misses = judge(name, Path(reports), Path(results), Path(exit_file))
    except ReportError as error:
        print(f"  no result: {error}")
        status = 1
        continue
    for label, template in ROWS:
        print(f"  {label:<22} {template.format(**figures)}")
    print(f"  verdict                {'missed: ' + ', '.join(misses) if misses else 'met'}")
    status |= bool(misses)
sys.exit(status)
