#!/usr/bin/env python3
"""Coverage report

Reads Verilator coverage data merged over every run, keeps the points of the
RTL files, merges the instances of each point, drops the points listed in the
exclusion file and prints line and branch coverage per file and in total.
Then it lists every cover point of the test plan with its hit count. A point
that was never reached fails unless the known issues list it as cover:NAME,
and a point that is missing from the data fails.
"""
import argparse
import fnmatch
import re
import sys
from collections import defaultdict
from pathlib import Path

FIELD = re.compile("\x01([^\x02]*)\x02([^\x01]*)")
RECORD = re.compile(r"^C '(.*)' (\d+)$")
KINDS = ("line", "branch")
COVER = re.compile(r"^\s*(cover_\w+)\s*:\s*cover\s+property\b", re.MULTILINE)


def read_points(path, fields_of=None):
    """Return {(file, line, column, type, comment): count}, instances merged."""
    points = defaultdict(int)
    with open(path, encoding="utf-8", errors="replace") as data:
        for text in data:
            match = RECORD.match(text.rstrip("\n"))
            if not match:
                continue
            fields = FIELD.findall(match.group(1))
            named = dict(fields)
            key = (named.get("f", ""), int(named.get("l", "0")), int(named.get("n", "0")),
                   named.get("t", ""), named.get("o", ""))
            points[key] += int(match.group(2))
            if fields_of is not None:
                fields_of.setdefault(key, [field for field in fields if field[0] != "h"])
    return points


def write_points(path, points, fields_of, keys):
    """Write one record per point, without the instance, for the annotated sources."""
    with open(path, "w", encoding="utf-8") as out:
        out.write("# SystemC::Coverage-3\n")
        for key in keys:
            text = "".join(f"\x01{name}\x02{value}" for name, value in fields_of[key])
            out.write(f"C '{text}' {points[key]}\n")


def read_exclusions(path, errors):
    """Each line: file glob | line, first-last or /regex/, then an optional arm | reason."""
    rules = []
    for number, text in enumerate(Path(path).read_text().splitlines(), 1):
        text = text.strip()
        if not text or text.startswith("#"):
            continue
        parts = [part.strip() for part in text.split("|", 2)]
        if len(parts) != 3 or not all(parts):
            errors.append(f"{path}:{number}: needs file | lines or /regex/ | reason")
            continue
        glob, selector, reason = parts
        arm = None
        found = re.fullmatch(r"(/.+/|\d+(?:-\d+)?)(?:\s+(\w+))?", selector)
        if not found:
            errors.append(f"{path}:{number}: selector must be a line, first-last or /regex/, then an arm")
            continue
        selector, arm = found.group(1), found.group(2)
        if selector.startswith("/"):
            try:
                test = ("regex", re.compile(selector[1:-1]))
            except re.error as error:
                errors.append(f"{path}:{number}: {error}")
                continue
        else:
            first, _, last = selector.partition("-")
            test = ("lines", int(first), int(last or first))
        rules.append({"where": f"{path}:{number}", "glob": glob, "selector": parts[1], "test": test,
                      "arm": arm, "reason": reason, "points": 0, "reached": 0})
    return rules


def matches(rule, key, source):
    file_name, line = key[0], key[1]
    if not fnmatch.fnmatch(file_name, rule["glob"]) or rule["arm"] not in (None, key[4]):
        return False
    if rule["test"][0] == "lines":
        return rule["test"][1] <= line <= rule["test"][2]
    lines = source.get(file_name, [])
    return 0 < line <= len(lines) and rule["test"][1].search(lines[line - 1]) is not None


def declared_points(paths, errors):
    """[(name, file)] in the order the bind files declare them."""
    names = []
    seen = set()
    for path in paths:
        for name in COVER.findall(Path(path).read_text()):
            if name in seen:
                errors.append(f"{path}: cover point {name} declared twice")
            seen.add(name)
            names.append((name, path))
    return names


def cover_counts(points, paths):
    """{name: hits} of the user points of the bind files, instances summed."""
    files = {Path(path).name for path in paths}
    counts = defaultdict(int)
    for key, count in points.items():
        if key[3] == "user" and Path(key[0]).name in files:
            counts[key[4]] += count
    return counts


def percent(hit, total):
    return 100.0 * hit / total if total else 100.0


def figures(points, keys):
    """{file: {kind: [hit, total]}} over the given keys."""
    table = defaultdict(empty)
    for key in keys:
        kind = key[3]
        if kind in KINDS:
            table[key[0]][kind][1] += 1
            table[key[0]][kind][0] += points.get(key, 0) > 0
    return table


def empty():
    return {kind: [0, 0] for kind in KINDS}


def total_of(table):
    return {kind: [sum(table[name][kind][i] for name in table) for i in (0, 1)] for kind in KINDS}


def cell(pair):
    return f"{percent(*pair):6.1f}% {pair[0]:5d}/{pair[1]:<5d}" if pair[1] else f"{'-':>7} {'0/0':>11}"


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--merged", required=True)
    parser.add_argument("--part", action="append", default=[], help="NAME=FILE, coverage of one group of runs")
    parser.add_argument("--rtl", default="rtl/*.sv")
    parser.add_argument("--exclusions", required=True)
    parser.add_argument("--minimum", type=float, default=90.0)
    parser.add_argument("--rtl-data", required=True, help="RTL points without exclusions, for annotation")
    parser.add_argument("--report", required=True)
    parser.add_argument("--lists", nargs="*", default=[], help="file lists of the builds")
    parser.add_argument("--counts", required=True, help="file for the passed and failed checks")
    parser.add_argument("--points", nargs="*", default=[], help="bind files with the test plan's cover points")
    parser.add_argument("--known", default="doc/known_issues.rst", help="known issues, cover:NAME entries")
    args = parser.parse_args()

    for name in ([args.merged, args.exclusions, args.known] + [item.split("=", 1)[-1] for item in args.part]
                 + args.lists + args.points):
        if not Path(name).is_file():
            print(f"coverage: error: {name} is missing")
            return 1

    errors = []
    rtl_files = sorted(str(path) for path in Path(".").glob(args.rtl))
    source = {name: Path(name).read_text(errors="replace").splitlines() for name in rtl_files}
    rules = read_exclusions(args.exclusions, errors)
    fields_of = {}
    merged = read_points(args.merged, fields_of)
    parts = [(name, read_points(path)) for name, path in (item.split("=", 1) for item in args.part)]

    # Keep RTL points, set excluded ones aside
    kept, excluded = [], []
    for key in sorted(merged):
        if key[0] not in source:
            continue
        rule = next((rule for rule in rules if matches(rule, key, source)), None)
        if rule is None:
            kept.append(key)
            continue
        rule["points"] += 1
        rule["reached"] += merged[key] > 0
        excluded.append((key, rule))
    for rule in rules:
        if rule["points"] == 0:
            errors.append(f"{rule['where']}: exclusion matches no point ({rule['glob']} {rule['selector']})")
        elif rule["reached"]:
            errors.append(f"{rule['where']}: {rule['reached']} of {rule['points']} excluded points were reached,"
                          " so the reason does not hold")

    write_points(args.rtl_data, merged, fields_of, kept)

    table = figures(merged, kept)
    part_tables = [(name, figures(points, kept)) for name, points in parts]
    user = [key for key in merged if key[3] == "user"]
    listed = set()
    for list_name in args.lists:
        listed.update(Path(list_name).read_text().split())

    # Per-file table, merged data first, then each group of runs alone
    header = f"{'file':28} {'line':>19} {'branch':>19}"
    for name, _ in part_tables:
        header += f" {name + ' line':>11} {name + ' branch':>13}"
    table_out = [header]
    passed = failed = 0
    for name in rtl_files + ["total"]:
        counts = total_of(table) if name == "total" else table.get(name)
        if counts is None:
            if name in listed:
                table_out.append(f"{name:28} {'no line or branch points':>39}")
            else:
                table_out.append(f"{name:28} {'read by no build':>39}  failed")
                failed += 1
            continue
        row = f"{name:28} {cell(counts['line']):>19} {cell(counts['branch']):>19}"
        for _, part in part_tables:
            pair = total_of(part) if name == "total" else part.get(name, empty())
            row += f" {percent(*pair['line']):10.1f}% {percent(*pair['branch']):12.1f}%"
        ok = all(percent(*counts[kind]) >= args.minimum for kind in KINDS)
        passed += ok
        failed += not ok
        table_out.append(row + ("" if ok else "  below"))
    user_line = (f"user cover points: {sum(merged[key] > 0 for key in user)} of {len(user)} reached"
                 if user else "user cover points: none in the design or its testbenches")

    # Cover points of the test plan, by name
    declared = declared_points(args.points, errors)
    hits = cover_counts(merged, args.points)
    known_text = Path(args.known).read_text()
    points_out = [f"Cover points of the test plan ({len(declared)})"]
    if args.points and not declared:
        errors.append("no cover points declared in " + " ".join(args.points))
    reached = known = 0
    for name, path in declared:
        listed = f"``cover:{name}``" in known_text
        if name not in hits:
            state = "missing from the data, failed"
            failed += 1
        elif hits[name] > 0:
            state = "reached" + (", listed as a known issue" if listed else "")
            reached += 1
            passed += 1
        elif listed:
            state = "never reached, known issue"
            known += 1
        else:
            state = "never reached, failed"
            failed += 1
        points_out.append(f"  {name:52} {hits.get(name, 0):9d}  {state}")
    points_out.append(f"  {reached} reached, {known} known issues, {len(declared) - reached - known} failed")

    # Points never reached, by file
    missed = ["Points never reached (file:line type comment: source)"]
    for key in kept:
        if merged[key] == 0:
            text = source[key[0]][key[1] - 1].strip() if 0 < key[1] <= len(source[key[0]]) else ""
            missed.append(f"  {key[0]}:{key[1]} {key[3]} {key[4]}: {text}")
    if len(missed) == 1:
        missed.append("  none")

    # Exclusions with their reasons
    excluded_out = ["Excluded points"]
    for key, rule in excluded:
        state = "reached" if merged[key] else "not reached"
        excluded_out.append(f"  {key[0]}:{key[1]} {key[3]} {key[4]} ({state}): {rule['reason']}")
    if not excluded:
        excluded_out.append("  none")

    title = (f"Coverage of {args.rtl}: line = statement blocks, branch = if/else and ?: arms,"
             f" {args.minimum:g}% of each required")
    Path(args.report).write_text("\n".join(
        [title, ""] + table_out + ["", user_line, ""] + points_out + [""] + missed + [""] + excluded_out) + "\n")

    for text in [title] + table_out + [user_line] + points_out + (excluded_out if excluded else []):
        print(f"coverage: {text}")
    never = sum(merged[key] == 0 for key in kept)
    print(f"coverage: {never} points never reached, {len(excluded)} excluded by {len(rules)} rules,"
          f" listed in {args.report}")
    for error in errors:
        print(f"coverage: error: {error}")
    failed += len(errors)
    Path(args.counts).write_text(f"{passed} {failed}\n")
    return 0


if __name__ == "__main__":
    sys.exit(main())
