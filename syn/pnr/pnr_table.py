#!/usr/bin/env python3
# Layout figures per unit

import argparse
import json
import math
import re
import sys
from pathlib import Path

PLATFORM = "asap7"
VARIANT = "base"
CORNERS = ("WC", "BC")
COLUMNS = ("unit", "cells", "hold bufs", "macros", "area um2", "util %",
           "WC setup", "WC hold", "BC setup", "BC hold", "DRC", "routed", "result")


class ReportError(Exception):
    pass


def read_text(path):
    if not path.is_file():
        raise ReportError(f"missing report {path}")
    try:
        return path.read_text()
    except OSError as error:
        raise ReportError(f"cannot read {path}: {error}") from error


def read_metrics(path):
    try:
        return json.loads(read_text(path))
    except json.JSONDecodeError as error:
        raise ReportError(f"{path} is not JSON: {error}") from error


def metric(metrics, path, key):
    value = metrics.get(key)
    if not isinstance(value, (int, float)) or isinstance(value, bool) or not math.isfinite(value):
        raise ReportError(f"{path}: no number for {key}")
    return value


def read_checks(path):
    routed = None
    hold_buffers = None
    slack = {}
    for number, line in enumerate(read_text(path).splitlines(), 1):
        if not line.strip():
            continue
        if match := re.fullmatch(r"routed (yes|no)", line):
            routed = match.group(1) == "yes"
        elif match := re.fullmatch(r"hold buffers ([0-9]+)", line):
            hold_buffers = int(match.group(1))
        elif match := re.fullmatch(r"(\w+) (setup|hold) (-?[0-9]+\.[0-9]+)", line):
            slack[match.group(1), match.group(2)] = float(match.group(3))
        else:
            raise ReportError(f"{path}:{number}: cannot read '{line}'")
    if routed is None:
        raise ReportError(f"{path}: no routing line")
    if hold_buffers is None:
        raise ReportError(f"{path}: no hold buffer count")
    for corner in CORNERS:
        for check in ("setup", "hold"):
            if (corner, check) not in slack:
                raise ReportError(f"{path}: no {check} slack for corner {corner}")
    return routed, hold_buffers, slack


def read_unit(out_dir, unit):
    work = out_dir / unit
    logs = work / "logs" / PLATFORM / unit / VARIANT
    reports = work / "reports" / PLATFORM / unit / VARIANT

    # Read cells, area and utilisation after the final report
    finish_path = logs / "6_report.json"
    finish = read_metrics(finish_path)
    cells = metric(finish, finish_path, "finish__design__instance__count__stdcell")
    macros = metric(finish, finish_path, "finish__design__instance__count__macros")
    area = metric(finish, finish_path, "finish__design__instance__area")
    utilisation = metric(finish, finish_path, "finish__design__instance__utilization")

    # Read the router's violation count and check it against its report
    route_path = logs / "5_2_route.json"
    drc = metric(read_metrics(route_path), route_path, "detailedroute__route__drc_errors")
    drc_report = reports / "5_route_drc.rpt"
    listed = len(re.findall(r"^\s*violation type", read_text(drc_report), re.MULTILINE))
    if listed != drc:
        raise ReportError(f"{drc_report} lists {listed} violations, the router counted {drc}")

    routed, hold_buffers, slack = read_checks(reports / "6_checks.rpt")

    misses = []
    if not routed:
        misses.append("unrouted nets")
    if drc:
        misses.append(f"{drc} DRC violations")
    for (corner, check), value in sorted(slack.items()):
        if value < 0:
            misses.append(f"{check} at {corner}")
    row = [unit, str(int(cells)), str(hold_buffers), str(int(macros)), f"{area:.0f}", f"{100 * utilisation:.1f}"]
    row += [slack_text(slack[corner, check]) for corner in CORNERS for check in ("setup", "hold")]
    row += [str(int(drc)), "yes" if routed else "no", "meets" if not misses else "misses"]
    return row, misses


# Name a slack that no path sets, as in a unit without registers
def slack_text(value):
    return "none" if abs(value) > 1e30 else f"{value:.1f}"


def format_table(rows):
    widths = [max(len(row[column]) for row in rows) for column in range(len(COLUMNS))]
    return "\n".join("  ".join(cell.rjust(width) if column else cell.ljust(width)
                               for column, (cell, width) in enumerate(zip(row, widths)))
                     for row in rows)


def main():
    parser = argparse.ArgumentParser(description="Tabulate the layout of each unit")
    parser.add_argument("--table", type=Path, help="also write the table to this file")
    parser.add_argument("out_dir", type=Path, help="folder holding one layout folder per unit")
    parser.add_argument("units", nargs="+")
    args = parser.parse_args()

    rows = [list(COLUMNS)]
    failed = []
    for unit in args.units:
        print(f"pnr_table: reading the reports of {unit}", flush=True)
        try:
            row, misses = read_unit(args.out_dir, unit)
        except ReportError as error:
            print(f"pnr_table: FAIL: {unit}: {error}", flush=True)
            rows.append([unit] + ["-"] * (len(COLUMNS) - 2) + ["no report"])
            failed.append(unit)
            continue
        rows.append(row)
        if misses:
            print(f"pnr_table: FAIL: {unit} misses: {', '.join(misses)}", flush=True)
            failed.append(unit)

    table = format_table(rows)
    print("pnr_table: slack in ps, utilisation of the core area")
    print(table)
    if args.table:
        args.table.parent.mkdir(parents=True, exist_ok=True)
        args.table.write_text(table + "\n")
    if failed:
        print(f"pnr_table: FAIL: {' '.join(failed)}")
    else:
        print("pnr_table: every unit meets timing and routes clean")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
