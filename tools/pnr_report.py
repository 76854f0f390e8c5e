#!/usr/bin/env python3
# ============================================================================
# pnr_report.py : routed figures and verdict of each layout
# ============================================================================
import argparse
import re
import sys
from pathlib import Path

SIGNOFF_FIELDS = (
    "setup_wns_wc_ps",
    "setup_tns_wc_ps",
    "hold_wns_bc_ps",
    "setup_wns_bc_ps",
    "hold_wns_wc_ps",
    "die_area_um2",
    "core_area_um2",
    "cell_area_um2",
    "macro_area_um2",
    "utilization_pct",
    "macro_count",
    "unrouted_nets",
    "antenna_violations",
)

NUMBER = r"-?\d+(?:\.\d+)?"

# laypnr names the buffers of hold repair hold<N>, as OpenROAD's resizer
# does. The routed netlist leaves out fillers, taps and other cells without
# logic.
HOLD_BUFFER = re.compile(r"hold\d+")
NETLIST_KEYWORDS = {"module", "input", "output", "inout", "wire", "assign", "endmodule"}
INSTANCE = re.compile(r"\s*([A-Za-z_][\w$]*)\s+(\\\S+|[A-Za-z_][\w$]*)\s*\(")


class ReportError(Exception):
    pass


# ----------------------------------------------------------------------------
# Readers
# ----------------------------------------------------------------------------
def read_signoff(path):
    if not path.is_file():
        raise ReportError(f"{path}: missing")
    figures = {}
    macros = {}
    for number, line in enumerate(path.read_text().splitlines(), 1):
        if not line.strip():
            continue
        match = re.fullmatch(r"(macro:)?(\S+)\s+(" + NUMBER + r")\s*", line)
        if not match:
            raise ReportError(f"{path}:{number}: not understood: {line!r}")
        prefix, name, value = match.groups()
        if prefix:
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
    return figures, macros


# The router's DRC report holds one block per violation, each opened by a
# "violation type:" line and followed by its sources and box. An empty
# report means a clean route.
def read_route_drc(path):
    if not path.is_file():
        raise ReportError(f"{path}: missing")
    count = 0
    for number, line in enumerate(path.read_text().splitlines(), 1):
        text = line.strip()
        if not text:
            continue
        if text.startswith("violation type:"):
            count += 1
        elif not re.match(r"(srcs:|bbox\s*=|comment:|type:)", text):
            raise ReportError(f"{path}:{number}: not understood: {line!r}")
    return count


def read_netlist(path):
    if not path.is_file():
        raise ReportError(f"{path}: missing")
    instances = 0
    hold_buffers = 0
    with path.open() as netlist:
        for line in netlist:
            match = INSTANCE.match(line)
            if not match or match.group(1) in NETLIST_KEYWORDS:
                continue
            instances += 1
            if HOLD_BUFFER.fullmatch(match.group(2)):
                hold_buffers += 1
    if instances == 0:
        raise ReportError(f"{path}: no instances found")
    return instances, hold_buffers


def read_exit_code(path):
    if not path.is_file():
        raise ReportError(f"{path}: missing, the flow did not finish")
    text = path.read_text().strip()
    if not text.isdigit():
        raise ReportError(f"{path}: not an exit code: {text!r}")
    return int(text)


# ----------------------------------------------------------------------------
# One build
# ----------------------------------------------------------------------------
def judge(build, reports, results, exit_file):
    code = read_exit_code(exit_file)
    if code != 0:
        raise ReportError(f"{build}: the flow exited with {code}")
    figures, macros = read_signoff(reports / "6_signoff.rpt")
    figures["drc_violations"] = read_route_drc(reports / "5_route_drc.rpt")
    instances, hold_buffers = read_netlist(results / "6_final.v")

    rows = [
        ("setup WNS at WC", f"{figures['setup_wns_wc_ps']:.1f} ps"),
        ("setup TNS at WC", f"{figures['setup_tns_wc_ps']:.1f} ps"),
        ("hold WNS at BC", f"{figures['hold_wns_bc_ps']:.1f} ps"),
        ("setup WNS at BC", f"{figures['setup_wns_bc_ps']:.1f} ps"),
        ("hold WNS at WC", f"{figures['hold_wns_wc_ps']:.1f} ps"),
        ("core area", f"{figures['core_area_um2']:.1f} um2"),
        ("die area", f"{figures['die_area_um2']:.1f} um2"),
        ("utilization", f"{figures['utilization_pct']:.1f} %"),
        ("macros", f"{int(figures['macro_count'])} ("
         + ", ".join(f"{count} x {name}" for name, count in sorted(macros.items())) + ")"),
        ("unrouted nets", f"{int(figures['unrouted_nets'])}"),
        ("router DRC violations", f"{figures['drc_violations']}"),
        ("antenna violations", f"{int(figures['antenna_violations'])}"),
        ("instances", f"{instances}"),
        ("hold buffers", f"{hold_buffers} ({100.0 * hold_buffers / instances:.1f} % of instances)"),
    ]

    misses = []
    if figures["setup_wns_wc_ps"] < 0:
        misses.append("setup at WC")
    if figures["hold_wns_bc_ps"] < 0:
        misses.append("hold at BC")
    if figures["unrouted_nets"] != 0:
        misses.append("unrouted nets")
    if figures["drc_violations"] != 0:
        misses.append("router DRC")
    return rows, misses


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--build", nargs=4, action="append", required=True,
                        metavar=("NAME", "REPORTS", "RESULTS", "EXIT_CODE"))
    args = parser.parse_args()

    status = 0
    for name, reports, results, exit_file in args.build:
        print(f"pnr {name}")
        try:
            rows, misses = judge(name, Path(reports), Path(results), Path(exit_file))
        except ReportError as error:
            print(f"  no result: {error}")
            status = 1
            continue
        for label, value in rows:
            print(f"  {label:<22} {value}")
        if misses:
            print(f"  verdict                missed: {', '.join(misses)}")
            status = 1
        else:
            print("  verdict                met")
    return status


if __name__ == "__main__":
    sys.exit(main())
