#!/usr/bin/env python3
"""Mutant draw

Collects the RTL lines that one of the fixed operators can change, splits them
into control and datapath lines, draws lines with shuf from a fixed random
source, and appends one row per drawn line to the mutant table. Rows already in
the table are kept; a later draw only adds rows.
"""
import argparse
import re
import subprocess
import sys
from pathlib import Path

# Fixed operator list: (name, pattern, replacement), tried in this order.
OPERATORS = [
    ("eq-to-ne", r"(?<![=!<>])==(?!=)", "!="),
    ("ne-to-eq", r"!=(?!=)", "=="),
    ("and-to-or", r"&&", "||"),
    ("or-to-and", r"\|\|", "&&"),
    ("lt-to-le", r"(?<![<=])\s<\s(?![<=])", " <= "),
    ("gt-to-ge", r"(?<![->=])\s>\s(?![>=])", " >= "),
    ("ge-to-gt", r"\s>=\s", " > "),
    ("plus-to-minus", r"(?<=\w|\))\s\+\s(?=\w|\()", " - "),
    ("minus-to-plus", r"(?<=\w|\))\s-\s(?=\w|\()", " + "),
    ("not-dropped", r"!(?=[\w(])", ""),
    ("one-to-zero", r"1'b1", "1'b0"),
    ("zero-to-one", r"1'b0", "1'b1"),
    ("bitand-to-bitor", r"(?<=\w|\))\s&\s(?=[\w(~])", " | "),
    ("bitor-to-bitand", r"(?<=\w|\))\s\|\s(?=[\w(~])", " & "),
]

# Unit test that runs each RTL file, where it is not named after the file
TESTS = {
    "mnu_rvc_expand": "predecode",
    "mnu_icache_mshr": "icache",
    "mnu_icache_bank": "icache",
    "mnu_icache_plru": "icache",
    "mnu_icache_victim": "icache",
    "mnu_icache_wait": "icache",
    "mnu_align_thread": "align",
    "mnu_align_window": "align",
    "mnu_align_cut": "align",
    "mnu_align_queue": "align",
    "mnu_align_redirect": "align",
    "mnu_align_share": "align",
    "mnu_ftq_thread": "ftq",
    "mnu_ftq_fetch": "ftq",
    "mnu_pred_train": "stream_pred",
    "mnu_pd_check": "predecode",
    "mnu_pd_end": "predecode",
}

CONTROL_WORDS = re.compile(
    r"\b(if|case|valid|ready|squash|state|grant|stall|restart|flush|stop|busy|full|empty|"
    r"wait|kill|pending|issue|retire|drop|hit|miss|fault|epoch)\w*", re.IGNORECASE)
SKIP = re.compile(r"^\s*(//|`|import|module|endmodule|parameter|localparam|typedef|input|output|"
                  r"logic|assert|assume|cover|property|endproperty|\w+\s*:\s*assert|for\s*\(|\$)")
# elaboration-time checks of the configuration are not logic
ELABORATION = re.compile(r"Cfg\.|\$fatal|\$error|genvar")
# at most this many rows per unit, so the draw spreads across the units
PER_UNIT = 3


def candidates(files):
    rows = []
    for path in files:
        in_checks = False
        for number, text in enumerate(path.read_text().splitlines(), start=1):
            if "`ifndef SYNTHESIS" in text:
                in_checks = True
            if in_checks:
                if "`endif" in text:
                    in_checks = False
                continue
            code = text.split("//")[0]
            if not code.strip() or SKIP.match(code) or ELABORATION.search(code):
                continue
            # mutate only the expression: the right-hand side of an assignment or the line itself
            split = re.match(r"^(\s*[\w\[\]\.:+ ]+?\s*(?:<=|=)(?!=))(.*)$", code)
            head, expr = (split.group(1), split.group(2)) if split else ("", code)
            for name, pattern, replacement in OPERATORS:
                if re.search(pattern, expr):
                    kind = "control" if CONTROL_WORDS.search(code) else "datapath"
                    new = head + re.sub(pattern, replacement, expr, count=1) + text[len(code):]
                    rows.append((str(path), number, kind, name, text, new))
                    break
    return rows


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--table", default="dv/mutants/mutants.tsv")
    parser.add_argument("--count", type=int, default=30)
    parser.add_argument("--seed", default="minuet")
    parser.add_argument("--kind", choices=["control", "datapath"],
                        help="draw --count rows of this class only, to replace rows that left")
    parser.add_argument("files", nargs="+", type=Path)
    args = parser.parse_args()

    table = Path(args.table)
    existing = table.read_text().splitlines() if table.exists() else []
    taken = {tuple(row.split("\t")[1:3]) for row in existing[1:]}
    pool = [row for row in candidates(args.files) if (row[0], str(row[1])) not in taken]
    drawn = []
    seed_file = Path("build/mutants/random_source")
    seed_file.parent.mkdir(parents=True, exist_ok=True)
    seed_file.write_bytes((args.seed * 8192).encode()[:65536])
    per_unit = {}
    for row in existing[1:]:
        unit = row.split("\t")[7]
        per_unit[unit] = per_unit.get(unit, 0) + 1
    kinds = (args.kind,) if args.kind else ("control", "datapath")
    share = args.count if args.kind else args.count // 2
    for kind in kinds:
        lines = [f"{r[0]}:{r[1]}" for r in pool if r[2] == kind]
        order = subprocess.run(["shuf", f"--random-source={seed_file}"],
                               input="\n".join(lines) + "\n", capture_output=True, text=True,
                               check=True).stdout.split()
        taken_here = 0
        for key in order:
            if taken_here == share:
                break
            row = next(r for r in pool if f"{r[0]}:{r[1]}" == key)
            unit = TESTS.get(Path(row[0]).stem, Path(row[0]).stem.replace("mnu_", ""))
            if per_unit.get(unit, 0) >= PER_UNIT:
                continue
            per_unit[unit] = per_unit.get(unit, 0) + 1
            drawn.append(row)
            taken_here += 1
    header = "id\tfile\tline\tclass\toperator\told\tnew\ttest"
    out = existing if existing else [header]
    # ids stay unique after rows have left the table
    next_id = max((int(row.split("\t")[0][1:]) for row in out[1:]), default=0) + 1
    for path, number, kind, name, text, new in sorted(drawn):
        unit = TESTS.get(Path(path).stem, Path(path).stem.replace("mnu_", ""))
        out.append(f"M{next_id:02d}\t{path}\t{number}\t{kind}\t{name}\t{text.strip()}\t{new.strip()}\t{unit}")
        next_id += 1
    table.write_text("\n".join(out) + "\n")
    print(f"mutants: {len(drawn)} rows drawn, {len(out) - 1} in {table}")


if __name__ == "__main__":
    sys.exit(main())
