#!/usr/bin/env python3
# ============================================================================
# draw_mutants.py : draw one-line RTL faults into the mutant table
# ============================================================================
import argparse
import collections
import glob
import hashlib
import math
import os
import re
import subprocess
import sys

from run_mutants import COLUMNS, read_rows

TABLE = "dv/mutants/mutants.tsv"
SEED = "dv/tests/cases/mutant_draw.seed"

TABLE_HEADER = """\
# Deliberate test bugs. Each row is a one-line fault that the mutant run
# applies to a copy of the RTL, never to the design itself. Rows are drawn by
# scripts/draw_mutants.py, a later draw only adds rows, and a row is removed
# only when it does not build or its line is gone.
"""

# ----------------------------------------------------------------------------
# Units and their own testbenches
# ----------------------------------------------------------------------------
UNITS = [
    ("front", r"bhn_(ingress|egress|regs|maint|patrol|fifo|ram_sp|ram_1r1w)\.v"),
    ("tracker", r"bhn_(tracker\w*|req_queue|ack_table|grant_queue|age_matrix)\.v"),
    ("pipe", r"bhn_(dir_\w+|sharer_\w+|secded|conflict_arb|plru|evict_queue|spec_set_map)\.v"),
    ("tx", r"bhn_(tx_\w+|scrubber)\.v"),
    ("data", r"bhn_(snoop|evict_buffer|popcount|xfer\w*|atomic_alu|mem_\w+|wb_buffer|write_order)\.v"),
    ("dma", r"bhn_dma_\w+\.v"),
    ("top", r"bhn_top\.v"),
]

# ----------------------------------------------------------------------------
# Fault operators, tried in this order from a rotating start
# ----------------------------------------------------------------------------
NOT_OPERATOR = r"(?<![=!<>&|^~])"


def flip_constant(match):
    width, base, digits = match.group(1), match.group(2), match.group(3)
    value = int(digits.replace("_", ""), {"b": 2, "d": 10, "h": 16}[base.lower()]) ^ 1
    size = len(digits.replace("_", ""))
    text = {"b": format(value, f"0{size}b"), "d": str(value), "h": format(value, f"0{size}x")}
    return f"{width}'{base}{text[base.lower()]}"


OPERATORS = [
    ("eq_to_ne", r"==", "!="),
    ("and_to_or", r"&&", "||"),
    ("add_to_sub", r"(?<=\S )\+(?= )", "-"),
    ("lt_to_le", r"(?<![<])<(?![<=])", "<="),
    ("drop_invert", r"~(?=[\w(])", ""),
    ("zero_to_one", r"1'b0", "1'b1"),
    ("ne_to_eq", r"!=", "=="),
    ("or_to_and", r"\|\|", "&&"),
    ("sub_to_add", r"(?<=\S )-(?= )", "+"),
    ("ge_to_gt", r">=", ">"),
    ("drop_not", r"!(?=[\w(])", ""),
    ("one_to_zero", r"1'b1", "1'b0"),
    ("gt_to_ge", r"(?<![>-])>(?![>=])", ">="),
    ("bitand_to_bitor", NOT_OPERATOR + r"&(?![&=])", "|"),
    ("bitor_to_bitand", NOT_OPERATOR + r"\|(?![|=])", "&"),
    ("flip_constant", r"\b(\d+)'([bdhBDH])([0-9a-fA-F_]+)\b", flip_constant),
]

DATA = re.compile(r"data|addr|tag|flit|line|set|way|mask|beat|node|src|dbid|entry|vec|"
                  r"sharer|owner|tgt|status|resp|code|_id\b|idx|index|op\b|class|value|"
                  r"operand", re.IGNORECASE)
CONTROL = re.compile(r"state|valid|ready|credit|busy|full|empty|count|ptr|grant|lock|hit|"
                     r"stall|wake|retry|done|pend|push|pop|enable|_en\b|ack|init|select|"
                     r"_sel\b|last|head|tail|alloc|free|match|block|replay|fail|older|win|"
                     r"prio|park|issue", re.IGNORECASE)
DECLARATION = re.compile(
    r"^\s*(input|output|inout|integer|genvar|localparam|parameter|module|"
    r"endmodule|function|endfunction|generate|endgenerate|for\b|`|\.|\)|\()"
)
NET = re.compile(r"^\s*(wire|reg)\b")
STATEMENT = re.compile(r"(<=|=|\bif\s*\(|\?)")

# A reset test is caught by any test, and a tie-off to a constant by none
SKIPPED = re.compile(r"^\s*if\s*\(\s*!\s*rst_n\s*\)")


def tie_off(code):
    match = re.match(r"^\s*assign\s+[^=]+=(.*);", code)
    if match is None:
        return False
    value = re.sub(r"\d*'[bdhBDH][0-9a-fA-F_]+|`\w+", "", match.group(1))
    return not re.search(r"[a-z]", value)


def strip_comment(text):
    return re.sub(r"//.*$", "", text)


def bracket_depth(code, position):
    return code[:position].count("[") - code[:position].count("]")


def between_constants(code, match):
    left = re.search(r"([\w']+)[\s()]*$", code[: match.start()])
    right = re.match(r"[\s()]*([\w']+)", code[match.end():])
    return all(side is not None and re.fullmatch(r"[A-Z0-9_]+|\d+'[bdhBDH][0-9a-fA-F_]+",
                                                 side.group(1)) for side in (left, right))


def apply_operator(text, start):
    code = strip_comment(text)
    for step in range(len(OPERATORS)):
        name, pattern, replacement = OPERATORS[(start + step) % len(OPERATORS)]
        for match in re.finditer(pattern, code):
            # Faults inside an index or between parameters change constants only
            if bracket_depth(code, match.start()) > 0 or between_constants(code, match):
                continue
            new = replacement(match) if callable(replacement) else replacement
            if new == match.group(0):
                continue
            return name, text[: match.start()] + new + text[match.end():]
    return None, None


# ----------------------------------------------------------------------------
# Candidate lines
# ----------------------------------------------------------------------------
def unit_of(path):
    for unit, pattern in UNITS:
        if re.fullmatch(pattern, os.path.basename(path)):
            return unit
    return None


def candidates(files, match=""):
    pools = {"control": [], "data": []}
    for path in sorted(glob.glob("rtl/bhn_*.v")):
        unit = unit_of(path)
        if unit is None:
            raise SystemExit(f"{path} belongs to no unit: add it to UNITS")
        if files and not re.fullmatch(files, os.path.basename(path)):
            continue
        with open(path, encoding="utf-8") as handle:
            lines = handle.read().split("\n")
        in_block_comment = False
        for number, text in enumerate(lines, start=1):
            code = strip_comment(text)
            if "/*" in code or in_block_comment:
                in_block_comment = "*/" not in code.split("/*")[-1]
                continue
            if not code.strip() or DECLARATION.match(code) or not STATEMENT.search(code):
                continue
            if NET.match(code) and "=" not in code:
                continue
            if SKIPPED.search(code) or tie_off(code):
                continue
            if match and not re.search(match, code, re.IGNORECASE):
                continue
            if apply_operator(text, 0)[0] is None:
                continue
            if CONTROL.search(code):
                pools["control"].append((path, number, unit, text))
            elif DATA.search(code):
                pools["data"].append((path, number, unit, text))
    return pools


def shuffled(items, seed_file):
    keys = "".join(f"{index}\n" for index in range(len(items)))
    result = subprocess.run(["shuf", f"--random-source={seed_file}"], input=keys,
                            capture_output=True, text=True, check=True)
    return [items[int(key)] for key in result.stdout.split()]


# ----------------------------------------------------------------------------
# Table
# ----------------------------------------------------------------------------
def escape(text):
    return text.replace("\\", "\\\\").replace("\t", "\\t")


def test_for(path, top_test):
    """The first unit testbench whose folder lists the file, else the top-level test."""
    for bench in sorted(glob.glob("dv/unit/*/tb_*.sv")):
        folder = os.path.dirname(bench)
        for file_list in glob.glob(os.path.join(folder, "*.f")):
            with open(file_list, encoding="utf-8") as handle:
                if os.path.basename(path) in map(os.path.basename, handle.read().split()):
                    return f"unit:{os.path.basename(folder)}/{os.path.basename(bench)[:-3]}"
    return top_test


def write_seed(path):
    state = b"bayburt-hn mutant draw"
    lines = ["# random source for shuf, written by scripts/draw_mutants.py --write-seed"]
    for _ in range(2048):
        state = hashlib.sha256(state).digest()
        lines.append(state.hex())
    os.makedirs(os.path.dirname(path), exist_ok=True)
    with open(path, "w", encoding="utf-8") as handle:
        handle.write("\n".join(lines) + "\n")


def main():
    parser = argparse.ArgumentParser(description="Add drawn rows to the mutant table")
    parser.add_argument("--count", type=int, default=30)
    parser.add_argument("--table", default=TABLE)
    parser.add_argument("--seed-file", default=SEED)
    parser.add_argument("--top-test", default="",
                        help="top-level test for lines no unit testbench reads, "
                             "as top:BUILD:NAME")
    parser.add_argument("--files", default="",
                        help="draw only from files whose name matches this pattern")
    parser.add_argument("--match", default="",
                        help="draw only lines whose code matches this pattern, any case")
    parser.add_argument("--test", default="",
                        help="test of every drawn row, as unit:FOLDER/BENCH or proof:FOLDER, "
                             "instead of the first unit testbench whose folder lists the file")
    parser.add_argument("--write-seed", action="store_true")
    args = parser.parse_args()

    if args.write_seed:
        write_seed(args.seed_file)
        return 0
    if not os.path.exists(args.seed_file):
        print(f"{args.seed_file} is missing", file=sys.stderr)
        return 1

    rows = read_rows(args.table) if os.path.exists(args.table) else []
    taken = {(row["file"], row["old"]) for row in rows}
    next_id = 1 + max((int(row["id"][1:]) for row in rows), default=0)

    # Half control and half datapath, spread over the units by a cap per unit.
    # A draw restricted to files or lines without lines of one class takes the
    # other only.
    free = {kind: [line for line in lines if (line[0], escape(line[3])) not in taken]
            for kind, lines in candidates(args.files, args.match).items()}
    shares = [("control", args.count // 2), ("data", args.count - args.count // 2)]
    for kind, other in (("control", "data"), ("data", "control")):
        if (args.files or args.match) and not free[other]:
            shares = [(kind, args.count)]
    drawn = []
    for kind, share in shares:
        cap = math.ceil(share / max(1, len({line[2] for line in free[kind]}))) + 1
        chosen, per_unit = [], collections.Counter()
        for path, number, unit, text in shuffled(free[kind], args.seed_file):
            if len(chosen) == share:
                break
            if per_unit[unit] < cap:
                per_unit[unit] += 1
                chosen.append((kind, path, number, unit, text))
        if len(chosen) < share:
            print(f"only {len(free[kind])} {kind} lines could be drawn", file=sys.stderr)
            return 1
        drawn += chosen

    new_rows = []
    for kind, path, number, unit, text in drawn:
        mutant_id = f"M{next_id:02d}"
        operator, new_text = apply_operator(text, next_id - 1)
        test = args.test or test_for(path, args.top_test)
        if not test:
            print(f"{path}: no unit testbench reads it and no --top-test given",
                  file=sys.stderr)
            return 1
        new_rows.append([mutant_id, unit, kind, path, str(number), operator,
                         escape(text), escape(new_text), test])
        next_id += 1

    os.makedirs(os.path.dirname(args.table), exist_ok=True)
    fresh = not os.path.exists(args.table)
    with open(args.table, "a", encoding="utf-8") as handle:
        if fresh:
            handle.write(TABLE_HEADER)
            handle.write("\t".join(COLUMNS) + "\n")
        for row in new_rows:
            handle.write("\t".join(row) + "\n")
    print(f"{len(new_rows)} rows added to {args.table}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
