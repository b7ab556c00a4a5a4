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
    found = {}
    slack = {}
    patterns = {
        "routed": r"routed (yes|no)",
        "parasitics": r"parasitics (extracted|estimated)",
        "registers": r"registers ([0-9]+)",
        "hold buffers": r"hold buffers ([0-9]+)",
    }
    for number, line in enumerate(read_text(path).splitlines(), 1):
        if not line.strip():
            continue
        for name, pattern in patterns.items():
            if match := re.fullmatch(pattern, line):
                found[name] = match.group(1)
                break
        else:
            match = re.fullmatch(r"(\w+) (setup|hold) (-?[0-9]+\.[0-9]+)", line)
            if not match:
                raise ReportError(f"{path}:{number}: cannot read '{line}'")
            slack[match.group(1), match.group(2)] = match.group(3)
    for name in patterns:
        if name not in found:
            raise ReportError(f"{path}: no {name} line")
    for corner in CORNERS:
        for check in ("setup", "hold"):
            if (corner, check) not in slack:
                raise ReportError(f"{path}: no {check} slack for corner {corner}")
    return found, slack


# Judge one slack as written. A slack just below zero is written as -0.0, and
# no slack (no path checked) as a number past 1e30.
def slack_misses(check, corner, text, registers):
    value = float(text)
    if abs(value) > 1e30:
        if check == "setup":
            return f"no setup path at {corner}"
        if registers:
            return f"no hold path at {corner} with {registers} registers"
        return None
    if text.startswith("-"):
        return f"{check} at {corner}"
    return None


def clock_values(path):
    values = {}
    for name in ("clock_period", "setup_uncertainty", "hold_uncertainty"):
        found = re.findall(rf"^\s*set\s+{name}\s+([0-9.]+)\s*$", read_text(path), re.M)
        if len(found) != 1:
            raise ReportError(f"{path}: expected one 'set {name}', found {len(found)}")
        values[name] = float(found[0])
    return values


def netlist_ports(path, unit):
    match = re.search(rf"^module\s+{re.escape(unit)}\b(.*?)^endmodule", read_text(path), re.M | re.S)
    if not match:
        raise ReportError(f"{path}: no module {unit}")
    ports = {"input": set(), "output": set()}
    for direction, width, names in re.findall(
            r"^\s*(input|output|inout)\s+(?:wire\s+)?(\[\s*\d+\s*:\s*\d+\s*\])?\s*([^;]+);",
            match.group(1), re.M):
        if direction == "inout":
            raise ReportError(f"{path}: inout ports are not budgeted")
        for name in (name.strip() for name in names.split(",")):
            if width:
                high, low = (int(bound) for bound in re.findall(r"\d+", width))
                ports[direction].update(f"{name}[{bit}]" for bit in range(min(high, low), max(high, low) + 1))
            else:
                ports[direction].add(name)
    return ports


def sdc_ports(text):
    return {name for group in re.findall(r"get_ports \{([^}]*)\}", text) for name in group.split()}


# Check the constraints that the final slacks were timed under: the clock and
# its uncertainties of the clock file, a minimum and a maximum delay on every
# port, and no exception but hold from inputs straight to outputs
def constraint_misses(sdc_path, netlist_path, unit, clock):
    text = read_text(sdc_path).replace("\\\n", " ")
    ports = netlist_ports(netlist_path, unit)
    misses = []

    clocks = [line for line in text.splitlines() if line.startswith("create_clock")]
    clock_ports = set()
    if len(clocks) != 1:
        misses.append(f"{len(clocks)} clocks")
    else:
        period = re.search(r"-period ([0-9.]+)", clocks[0])
        if not period or float(period.group(1)) != clock["clock_period"]:
            misses.append(f"clock other than {clock['clock_period']:g} ps: {clocks[0][:80]}")
        clock_ports = sdc_ports(clocks[0])
    for check in ("setup", "hold"):
        expected = clock[f"{check}_uncertainty"]
        found = re.findall(rf"^set_clock_uncertainty -{check} ([0-9.]+) ", text, re.M)
        if [float(value) for value in found] != [expected]:
            misses.append(f"{check} uncertainty {', '.join(found) or 'none'}, not {expected:g} ps")
    if clock_ports and not re.search(r"^set_propagated_clock ", text, re.M):
        misses.append("ideal clock")

    delays = {}
    for line in text.splitlines():
        match = re.match(r"set_(input|output)_delay ", line)
        if not match or re.search(r" -(rise|fall)\b", line):
            continue
        sides = [side for side in ("min", "max") if f" -{side} " in line] or ["min", "max"]
        for port in sdc_ports(line):
            delays.setdefault((match.group(1), port), set()).update(sides)
    for direction in ("input", "output"):
        for side in ("min", "max"):
            bare = sorted(port for port in ports[direction] - clock_ports
                          if side not in delays.get((direction, port), set()))
            if bare:
                misses.append(f"no {side} {direction} delay on {len(bare)} ports ({bare[0]} first)")

    exception = re.compile(r"(set_false_path|set_multicycle_path|set_max_delay|set_min_delay|set_disable_timing"
                           r"|set_case_analysis|set_clock_groups|set_logic_(zero|one|dc)|set_clock_sense|set_sense"
                           r"|set_data_check|set_max_time_borrow)\b")
    for line in text.splitlines():
        if not exception.match(line):
            continue
        match = re.fullmatch(r"set_false_path -hold\s+-from (.*?)\s+-to (.*)", line)
        if (match and "-through" not in line and sdc_ports(match.group(1))
                and not re.search(r"get_(pins|cells|clocks|nets)", line)
                and sdc_ports(match.group(1)) <= ports["input"] - clock_ports
                and sdc_ports(match.group(2)) <= ports["output"]):
            continue
        misses.append(f"exception {' '.join(line.split())[:80]}")
    return misses


def read_unit(out_dir, unit, clock):
    work = out_dir / unit
    logs = work / "logs" / PLATFORM / unit / VARIANT
    reports = work / "reports" / PLATFORM / unit / VARIANT
    results = work / "results" / PLATFORM / unit / VARIANT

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

    # Count the violations of the final layout, after any change that followed routing
    final_drc = len(re.findall(r"^\s*violation type", read_text(reports / "6_drc.rpt"), re.MULTILINE))

    found, slack = read_checks(reports / "6_checks.rpt")
    routed = found["routed"] == "yes"
    registers = int(found["registers"])

    misses = []
    if not routed:
        misses.append("unrouted nets")
    if found["parasitics"] != "extracted":
        misses.append("timed without extracted wires")
    if drc:
        misses.append(f"{drc} DRC violations")
    if final_drc:
        misses.append(f"{final_drc} DRC violations in the final layout")
    for (corner, check), text in sorted(slack.items()):
        if miss := slack_misses(check, corner, text, registers):
            misses.append(miss)
    misses += constraint_misses(reports / "6_checks.sdc", results / "6_final.v", unit, clock)
    row = [unit, str(int(cells)), str(int(found["hold buffers"])), str(int(macros)), f"{area:.0f}",
           f"{100 * utilisation:.1f}"]
    row += [slack_text(float(slack[corner, check])) for corner in CORNERS for check in ("setup", "hold")]
    row += [str(int(max(drc, final_drc))), "yes" if routed else "no", "meets" if not misses else "misses"]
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
    parser.add_argument("--clock-sdc", type=Path, required=True, help="clock file that every unit must be timed at")
    parser.add_argument("out_dir", type=Path, help="folder holding one layout folder per unit")
    parser.add_argument("units", nargs="+")
    args = parser.parse_args()

    try:
        clock = clock_values(args.clock_sdc)
    except ReportError as error:
        print(f"pnr_table: FAIL: {error}", flush=True)
        return 1

    rows = [list(COLUMNS)]
    failed = []
    for unit in args.units:
        print(f"pnr_table: reading the reports of {unit}", flush=True)
        try:
            row, misses = read_unit(args.out_dir, unit, clock)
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
