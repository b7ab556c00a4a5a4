#!/usr/bin/env python3
# Core utilization of a unit's floorplan

import argparse
import math
import re
import sys
from pathlib import Path

# Pin slots per micron of die edge on the pin layers, with a margin below the
# 10.3 that the pin placer offers, because corners and the margin hold none
PINS_PER_UM = 9.0
CORE_MARGIN_UM = 2.0


def fail(message):
    print(f"utilization: FAIL: {message}", file=sys.stderr)
    sys.exit(1)


def count_pins(netlist, top):
    text = netlist.read_text()
    match = re.search(rf"\bmodule\s+{re.escape(top)}\b(.*?)\bendmodule\b", text, re.S)
    if not match:
        fail(f"no module {top} in {netlist}")
    pins = 0
    for width in re.findall(r"^\s*(?:input|output)\s+(?:wire\s+)?(\[\s*\d+\s*:\s*\d+\s*\])?",
                            match.group(1), re.M):
        if width:
            high, low = (int(bound) for bound in re.findall(r"\d+", width))
            pins += abs(high - low) + 1
        else:
            pins += 1
    if pins == 0:
        fail(f"no ports of {top} in {netlist}")
    return pins


def read_area(summary):
    match = re.search(r"cell area ([0-9.]+) um2, of which macros ([0-9.]+) um2", summary.read_text())
    if not match:
        fail(f"no cell area in {summary}")
    return float(match.group(1)), float(match.group(2))


def main():
    parser = argparse.ArgumentParser(description="Print the core utilization for a unit's floorplan")
    parser.add_argument("netlist", type=Path)
    parser.add_argument("top")
    parser.add_argument("--target", type=float, default=40.0)
    args = parser.parse_args()

    summary = args.netlist.parent / "summary.txt"
    for path in (args.netlist, summary):
        if not path.is_file():
            fail(f"missing {path}")
    pins = count_pins(args.netlist, args.top)
    area, _ = read_area(summary)

    # Grow the die until its edge holds every pin
    core_side = (pins / PINS_PER_UM) / 4.0 - 2.0 * CORE_MARGIN_UM
    utilization = args.target
    if core_side > 0:
        utilization = min(args.target, 100.0 * area / (core_side * core_side))
    print(f"{math.floor(utilization * 10.0) / 10.0:.1f}")


if __name__ == "__main__":
    main()
