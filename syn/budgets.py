#!/usr/bin/env python3
# Unit port budgets from the whole design's timing

import argparse
import re
import sys
from collections import defaultdict
from pathlib import Path

BIT = re.compile(r"^([A-Za-z_]\w*)\[([0-9]+)\]$")


class BudgetError(Exception):
    pass


def note(message):
    print(f"budgets: {message}", flush=True)


def sdc_value(path, name):
    found = re.findall(rf"^\s*set\s+{name}\s+(-?[0-9.]+)\s*$", Path(path).read_text(), re.M)
    if len(found) != 1:
        raise BudgetError(f"{path}: expected one 'set {name}', found {len(found)}")
    return float(found[0])


def read_times(path, units, clocks, resets):
    pins = []
    for number, line in enumerate(Path(path).read_text().splitlines(), 1):
        if not line.strip() or line.startswith("#"):
            continue
        words = line.split()
        if len(words) != 9 or words[8] not in ("0", "1"):
            raise BudgetError(f"{path}:{number}: cannot read '{line}'")
        module, instance, pin, direction, arrival, required, net, top, from_unit = words
        if pin in clocks:
            continue
        if module not in units:
            raise BudgetError(f"{path}:{number}: {module} is not a unit")
        if direction not in ("input", "output"):
            raise BudgetError(f"{path}:{number}: pin {pin} is {direction}")
        pins.append({
            "module": module, "instance": instance, "pin": pin, "direction": direction,
            "arrival": None if arrival == "-" else float(arrival),
            "required": None if required == "-" else float(required),
            "net": None if net == "-" else net,
            "top": "input" if pin in resets else None if top == "-" else top,
            "from_unit": from_unit == "1",
        })
    missing = set(units) - {pin["module"] for pin in pins}
    if missing:
        raise BudgetError(f"{path}: no pins of {' '.join(sorted(missing))}")
    return pins


def on_grid(value, grid):
    return grid * round(value / grid)


# Give every net one time stamp, the time after the clock edge by which it
# settles. The slack of its worst path is shared in proportion to the delay
# before and after the net, each counted as at least the floor, so that a short
# side such as a port straight into a macro keeps room for hold padding. The
# border timing has already added the allowance of every port on the path,
# and the driving unit's own port counts before the net.
def net_stamps(pins, share, top_delay, grid, allowance, floor):
    nets = defaultdict(list)
    for pin in pins:
        if pin["net"] is not None:
            nets[pin["net"]].append(pin)
    stamps = {}
    for net, on_net in nets.items():
        tops = {pin["top"] for pin in on_net if pin["top"]}
        if "input" in tops:
            stamps[net] = ("top", top_delay)
            continue
        if "output" in tops:
            stamps[net] = ("top", share - top_delay)
            continue
        arrivals = [pin["arrival"] for pin in on_net if pin["arrival"] is not None]
        requireds = [pin["required"] for pin in on_net if pin["required"] is not None]
        if not arrivals or not requireds:
            continue
        arrival = max(arrivals)
        after = share - min(requireds)
        if arrival <= 0 or arrival + after <= 0:
            continue
        if any(pin["from_unit"] for pin in on_net):
            arrival += allowance
            after -= allowance
        slack = share - arrival - after
        before_weight = max(arrival, floor)
        after_weight = max(after, floor)
        stamp = on_grid(arrival + slack * before_weight / (before_weight + after_weight), grid)
        stamps[net] = ("timed", min(max(stamp, grid), share - grid))
    return nets, stamps


# Take the latest stamp of an input and the earliest of an output over the instances
def port_stamps(pins, stamps, nets, default):
    ports = defaultdict(dict)
    for pin in pins:
        entry = ports[pin["module"]].setdefault(pin["pin"], {
            "direction": pin["direction"], "values": [], "kinds": set(), "unit_loads": False,
            "top_outputs": 0, "top_inputs": 0})
        if entry["direction"] != pin["direction"]:
            raise BudgetError(f"{pin['module']}.{pin['pin']} is an input and an output")
        found = stamps.get(pin["net"])
        if found:
            entry["kinds"].add(found[0])
            entry["values"].append(found[1])
        if pin["direction"] == "input" and pin["top"] == "input":
            entry["top_inputs"] += 1
        if pin["direction"] == "output" and pin["net"] is not None:
            if pin["top"] == "output":
                entry["top_outputs"] += 1
            if any(other["direction"] == "input" for other in nets[pin["net"]]):
                entry["unit_loads"] = True
    for module in ports:
        for entry in ports[module].values():
            if not entry["values"]:
                entry["stamp"] = 0.0 if entry["direction"] == "input" else default
                entry["kind"] = "default"
            else:
                pick = max if entry["direction"] == "input" else min
                entry["stamp"] = pick(entry["values"])
                entry["kind"] = "top" if entry["kinds"] == {"top"} else "timed"
    return ports


# Sum the two sides of every driver and load pair on the given nets, against
# the period. A side whose delay is None cannot be summed, and its pair is
# returned apart.
def sum_pairs(on_nets, output_delay, input_delay, share, keep=lambda driver, load: True):
    worst = None
    over = 0
    borders = 0
    unchecked = []
    for on_net in on_nets:
        drivers = [pin for pin in on_net if pin["direction"] == "output"]
        loads = [pin for pin in on_net if pin["direction"] == "input"]
        for driver in drivers:
            for load in loads:
                if not keep(driver, load):
                    continue
                output = output_delay(driver)
                inputs = None if output is None else input_delay(load)
                if inputs is None:
                    unchecked.append((driver, load))
                    continue
                borders += 1
                spare = inputs - (share - output)
                if worst is None or spare < worst:
                    worst = spare
                if spare < 0:
                    over += 1
    return borders, over, worst if worst is not None else 0.0, unchecked


# Check that the two sides of every border fit in the period
def check_sums(pins, ports, share, stamps):
    nets = defaultdict(list)
    for pin in pins:
        if pin["net"] in stamps:
            nets[pin["net"]].append(pin)
    borders, over, worst, _ = sum_pairs(
        nets.values(), lambda pin: share - ports[pin["module"]][pin["pin"]]["stamp"],
        lambda pin: ports[pin["module"]][pin["pin"]]["stamp"], share)
    return borders, over, worst

DELAY = re.compile(
    r"^set_(input|output)_delay -clock (\S+)(?: \{\*\}\$port_reference)? -(max|min) (-?[0-9.]+) "
    r"(\[all_inputs -no_clocks\]|\[all_outputs\]|\[get_ports \{([^{}]*)\}\])$")
BUDGET_LINES = (
    "set reference_pins [", "set port_reference {}", "if {[llength $reference_pins]} {",
    "set port_reference [list -reference_pin ", "}", "set_driving_cell ", "set_load ",
    "set_false_path -hold -from [all_inputs -no_clocks] -to [all_outputs]")


# Read the port delays of a budget that this script wrote. A port that only the
# blanket line covers is one that the whole design did not time.
def read_budget(path, module, unit_ports):
    buses = defaultdict(list)
    for name in unit_ports:
        match = BIT.match(name)
        if match:
            buses[match.group(1)].append(name)
    try:
        text = Path(path).read_text()
    except OSError as error:
        raise BudgetError(f"no committed budget of {module}: {error}")

    commands = []
    pending = ""
    start = 0
    for number, line in enumerate(text.splitlines(), 1):
        if not pending:
            start = number
        pending += " " + line.strip() if pending else line.strip()
        if pending.endswith("\\"):
            pending = pending[:-1].rstrip()
            continue
        commands.append((start, pending))
        pending = ""
    if pending:
        raise BudgetError(f"{path}:{start}: the last line goes on past the end of the file")

    delays = {}
    for number, command in commands:
        if not command or command.startswith("#"):
            continue
        match = DELAY.match(" ".join(command.split()))
        if not match:
            if any(command == known or (known.endswith((" ", "[")) and command.startswith(known))
                   for known in BUDGET_LINES):
                continue
            raise BudgetError(f"{path}:{number}: cannot read '{command}'")
        direction, clock, bound, value, target, names = match.groups()
        if clock != "clk":
            raise BudgetError(f"{path}:{number}: delay on clock {clock}, not clk")
        table = delays.setdefault((direction, bound), {})
        if names is None:
            if target != ("[all_inputs -no_clocks]" if direction == "input" else "[all_outputs]"):
                raise BudgetError(f"{path}:{number}: {direction} delay on {target}")
            for name, port_direction in unit_ports.items():
                if port_direction == direction:
                    table[name] = (float(value), False)
            continue
        for name in names.split():
            match = re.match(r"^([A-Za-z_]\w*)\[\*\]$", name)
            if match and match.group(1) in buses:
                bits = buses[match.group(1)]
            elif name in unit_ports:
                bits = [name]
            else:
                raise BudgetError(f"{path}:{number}: {module} has no port {name}")
            for bit in bits:
                if unit_ports[bit] != direction:
                    raise BudgetError(f"{path}:{number}: {module}.{bit} is not an {direction}")
                table[bit] = (float(value), True)
    return delays


# Find the delays of a committed port, or None where its budget leaves it untimed
def committed_delays(budgets, pin):
    delays = budgets[pin["module"]]
    found = []
    for bound in ("max", "min"):
        value = delays.get((pin["direction"], bound), {}).get(pin["pin"])
        if value is None:
            raise BudgetError(f"the budget of {pin['module']} gives {pin['pin']} no {bound} "
                              f"{pin['direction']} delay")
        found.append(value)
    if not found[0][1]:
        return None
    return found[0][0], found[1][0]


# Time the new unit's side of every border with a committed unit from that
# unit's budget. Its input arrives when the driver's output delay leaves, and
# its output leaves by the earliest arrival that its committed loads assume.
# The hold side follows the same pairing. Borders with the top, with another
# instance of the new unit or with a committed port that its budget leaves
# untimed keep the shared stamp.
def neighbour_ports(pins, nets, stamps, ports, new, budgets, share, args):
    instances = defaultdict(list)
    timed_nets = set()
    untimed = []
    for pin in pins:
        if pin["module"] != new:
            continue
        on_net = nets[pin["net"]] if pin["net"] is not None else []
        found = []
        for other in on_net:
            if other["module"] == new or other["direction"] == pin["direction"]:
                continue
            delays = committed_delays(budgets, other)
            if delays is None:
                untimed.append((pin, other))
            else:
                found.append(delays)
        if found:
            timed_nets.add(pin["net"])
        instances[pin["pin"]].append((pin, found))

    for name, entries in instances.items():
        if not any(found for _, found in entries):
            continue
        entry = ports[new][name]
        values = []
        mins = []
        for pin, found in entries:
            on_net = nets[pin["net"]] if pin["net"] is not None else []
            stamp = stamps.get(pin["net"])
            if pin["direction"] == "input":
                if found:
                    maximum, minimum = found[0]
                    values.append(share - maximum)
                    mins.append(0.0 - minimum)
                    continue
                if stamp:
                    values.append(stamp[1])
                top_only = pin["top"] == "input" and stamp and stamp[0] == "top"
                mins.append(args.top_min_delay if top_only else args.min_delay)
                continue
            shared = not found or pin["top"] == "output" or any(
                other["module"] == new and other["direction"] == "input" for other in on_net)
            for maximum, minimum in found:
                values.append(maximum)
                mins.append(0.0 - minimum)
            if shared:
                if stamp:
                    values.append(stamp[1])
                unit_loads = any(other["direction"] == "input" for other in on_net)
                top_only = pin["top"] == "output" and not unit_loads
                mins.append(args.top_min_delay if top_only else 0.0 - args.min_delay)
        pick = max if entry["direction"] == "input" else min
        entry["stamp"] = pick(values)
        entry["min"] = min(mins)
        entry["kind"] = "neighbour"
    return timed_nets, untimed


# Check that the two sides of every border of the new unit fit in the period,
# with the committed side taken from its budget. A committed port that its
# budget leaves untimed on a net that the whole design now times cannot be
# summed, and the caller fails on it.
def check_new_sums(pins, nets, ports, new, budgets, share, stamps, timed_nets):
    def delay(pin, side):
        if pin["module"] == new:
            stamp = ports[new][pin["pin"]]["stamp"]
            return share - stamp if side == "output" else stamp
        delays = committed_delays(budgets, pin)
        return None if delays is None else delays[0]

    borders_of_new = {pin["net"] for pin in pins if pin["module"] == new and pin["net"] is not None}
    return sum_pairs(
        [nets[net] for net in sorted(borders_of_new) if net in stamps or net in timed_nets],
        lambda pin: delay(pin, "output"), lambda pin: delay(pin, "input"), share,
        keep=lambda driver, load: new in (driver["module"], load["module"]))

def port_list(names):
    return "{" + " ".join(names) + "}"


# Name whole buses where every bit takes the same value
def compress(names, all_bits):
    buses = defaultdict(list)
    plain = []
    for name in names:
        match = BIT.match(name)
        if match:
            buses[match.group(1)].append(name)
        else:
            plain.append(name)
    result = list(plain)
    for bus, bits in buses.items():
        if len(bits) == all_bits[bus]:
            result.append(f"{bus}[*]")
        else:
            result.extend(bits)
    return sorted(result, key=sort_key)


def sort_key(name):
    match = BIT.match(name)
    if match:
        return (match.group(1), int(match.group(2)))
    return (name.replace("[*]", ""), -1)


def write_lines(command, groups, all_bits, width=100):
    lines = []
    for value in sorted(groups):
        names = compress(groups[value], all_bits)
        head = f"{command} {value:g} [get_ports {{"
        line = head
        for index, name in enumerate(names):
            piece = name if index == 0 else " " + name
            if len(line) + len(piece) > width and line != head:
                lines.append(line + " \\")
                line = "    " + name
            else:
                line += piece
        lines.append(line + "}]")
    return lines


def delay_lines(command, default, ports, groups, all_bits):
    """Set every port to the default, then the ports whose value differs."""
    others = {value: names for value, names in groups.items() if value != default}
    return [f"{command} {default:g} {ports}"] + write_lines(command, others, all_bits)


def write_budget(path, module, entries, args, share, origin):
    """Write one budget, with origin as the lines that say how it was made."""
    all_bits = defaultdict(int)
    for name in entries:
        match = BIT.match(name)
        if match:
            all_bits[match.group(1)] += 1

    input_max = defaultdict(list)
    input_min = defaultdict(list)
    output_max = defaultdict(list)
    output_min = defaultdict(list)
    for name, entry in entries.items():
        if entry["direction"] == "input":
            input_max[entry["stamp"]].append(name)
            top_only = entry["top_inputs"] and entry["kind"] == "top"
            default = args.top_min_delay if top_only else args.min_delay
            input_min[entry.get("min", default)].append(name)
        else:
            output_max[share - entry["stamp"]].append(name)
            top_only = entry["top_outputs"] and not entry["unit_loads"]
            default = args.top_min_delay if top_only else (-args.min_delay or 0.0)
            output_min[entry.get("min", default)].append(name)

    lines = [
        f"# Port budget of {module}",
        *origin,
        "",
        "# Count the port delays from the clock at one of this unit's registers, so that",
        "# layout times the ports at each corner as if the neighbours' registers were",
        "# clocked with this unit's, as they are on the block's balanced tree. With ideal",
        "# clocks the reference changes nothing.",
        "set reference_pins [lsort [lmap pin [all_registers -edge_triggered -clock_pins] {get_full_name $pin}]]",
        "set port_reference {}",
        "if {[llength $reference_pins]} {",
        "  set port_reference [list -reference_pin [get_pins [lindex $reference_pins 0]]]",
        "}",
        "",
        "# Drive the inputs from a buffer and load the outputs with a wire into a neighbour",
        f"set_driving_cell -lib_cell {args.driving_cell} -pin {args.driving_pin} [all_inputs -no_clocks]",
        f"set_load {args.load:g} [all_outputs]",
        "",
        "# Latest arrival at each input. An input that the whole design does not time",
        "# (constant there, or read by nothing) arrives with the clock.",
    ]
    lines += delay_lines("set_input_delay -clock clk {*}$port_reference -max", 0, "[all_inputs -no_clocks]",
                         input_max, all_bits)
    lines += [
        "",
        "# Time left after each output. An output that the whole design does not time",
        "# may take the whole period.",
    ]
    lines += delay_lines("set_output_delay -clock clk {*}$port_reference -max", 0, "[all_outputs]",
                         output_max, all_bits)
    lines += [
        "",
        "# Earliest change at the inputs, and the same held at the outputs that feed a",
        "# unit. Ports of the top keep the top-level minimum.",
    ]
    lines += delay_lines("set_input_delay -clock clk {*}$port_reference -min", args.min_delay,
                         "[all_inputs -no_clocks]", input_min, all_bits)
    lines += delay_lines("set_output_delay -clock clk {*}$port_reference -min", -args.min_delay or 0.0,
                         "[all_outputs]", output_min, all_bits)
    lines += [
        "",
        "# Leave hold unchecked from an input straight to an output. Both ends count from",
        "# the same clock, so the exact need is a delay of 0 ps or more, which every path",
        "# has, and the hold uncertainty belongs to the neighbours' registers.",
        "set_false_path -hold -from [all_inputs -no_clocks] -to [all_outputs]",
    ]
    path.write_text("\n".join(lines) + "\n")


# One line per unit of the port counts by kind and of the ranges of the port
# delays that have a stamp (all kinds but top and default)
COLUMN_WIDTHS = {"neighbour": 9, "timed": 6, "top": 6, "default": 7}


def summary_header(columns):
    return " ".join([f"{'unit':18}", f"{'ports':>6}",
                     *(f"{column:>{COLUMN_WIDTHS[column]}}" for column in columns),
                     f"{'input min':>9}", f"{'input max':>9}", f"{'output min':>10}",
                     f"{'output max':>10}"])


def summary_row(module, entries, share, columns):
    kinds = defaultdict(int)
    for entry in entries.values():
        kinds[entry["kind"]] += 1
    stamped = set(columns) - {"top", "default"}
    inputs = [entry["stamp"] for entry in entries.values()
              if entry["direction"] == "input" and entry["kind"] in stamped]
    outputs = [share - entry["stamp"] for entry in entries.values()
               if entry["direction"] == "output" and entry["kind"] in stamped]
    return " ".join([f"{module:18}", f"{len(entries):6d}",
                     *(f"{kinds[column]:{COLUMN_WIDTHS[column]}d}" for column in columns),
                     f"{min(inputs, default=0):9g}", f"{max(inputs, default=0):9g}",
                     f"{min(outputs, default=0):10g}", f"{max(outputs, default=0):10g}"])


# Read the committed budgets of the new unit's neighbours, time its borders and
# write its budget alone
def write_new(args, pins, nets, stamps, ports, share, out):
    new = args.new
    neighbours = sorted({other["module"] for pin in pins if pin["module"] == new and pin["net"]
                         for other in nets[pin["net"]]
                         if other["module"] != new and other["direction"] != pin["direction"]})
    unit_ports = defaultdict(dict)
    for pin in pins:
        unit_ports[pin["module"]][pin["pin"]] = pin["direction"]
    try:
        budgets = {}
        for module in neighbours:
            budgets[module] = read_budget(out / f"{module}.sdc", module, unit_ports[module])
            note(f"read the committed budget of {module}")
        timed_nets, untimed = neighbour_ports(pins, nets, stamps, ports, new, budgets, share, args)
        borders, over, worst, unchecked = check_new_sums(pins, nets, ports, new, budgets, share,
                                                         stamps, timed_nets)
    except BudgetError as error:
        note(f"FAIL: {error}")
        return 1

    entries = ports[new]
    columns = ("neighbour", "timed", "top", "default")
    report = [
        summary_header(columns),
        summary_row(new, entries, share, columns),
        "",
        f"neighbours with a committed budget: {' '.join(neighbours) or 'none'}",
        f"{len(timed_nets)} border nets timed from a neighbour's budget",
        f"{len(untimed)} pin pairs with a committed port that its budget leaves untimed, "
        f"{len(unchecked)} of them on a timed net, which cannot be summed",
        f"{borders} driver and load pairs with {new}, {over} over the period, "
        f"least spare {worst:g} ps",
    ]
    listing = ["", "Pairs on a timed net with a committed port that its budget leaves untimed:"]
    listing += [f"{driver['instance']}/{driver['pin']} -> {load['instance']}/{load['pin']}"
                for driver, load in unchecked] or ["none"]
    Path(args.report).write_text("\n".join(report + listing) + "\n")
    for line in report:
        note(line)
    if over:
        note(f"FAIL: {over} borders of {new} take more than {share:g} ps")
    if unchecked:
        note(f"FAIL: {len(unchecked)} borders of {new} meet a committed port that its budget "
             f"leaves untimed, listed in {args.report}")
    if over or unchecked:
        return 1
    write_budget(out / f"{new}.sdc", new, entries, args, share,
                 ["# Generated by syn/budgets.py from the committed budgets of its neighbours",
                  "# and the whole design's timing at its other ports",
                  f"# (make budgets BUDGET_NEW={new}). Do not edit."])
    note(f"wrote the budget of {new} to {out}, every other budget left as it is")
    return 0


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--times", required=True)
    parser.add_argument("--clock-sdc", required=True)
    parser.add_argument("--top-sdc", required=True)
    parser.add_argument("--out", required=True)
    parser.add_argument("--report", required=True)
    parser.add_argument("--grid", type=float, required=True)
    parser.add_argument("--allowance", type=float, required=True)
    parser.add_argument("--floor", type=float, required=True)
    parser.add_argument("--min-delay", type=float, required=True)
    parser.add_argument("--driving-cell", required=True)
    parser.add_argument("--driving-pin", required=True)
    parser.add_argument("--load", type=float, required=True)
    parser.add_argument("--clock", action="append", default=[])
    parser.add_argument("--reset", action="append", default=[])
    parser.add_argument("--new", help="write only this unit's budget, against the committed "
                        "budgets of its neighbours in --out")
    parser.add_argument("units", nargs="+")
    args = parser.parse_args()
    if args.new and args.new not in args.units:
        note(f"FAIL: the new unit {args.new} is not among the units kept")
        return 1

    try:
        period = sdc_value(args.clock_sdc, "clock_period")
        uncertainty = sdc_value(args.clock_sdc, "setup_uncertainty")
        top_delay = sdc_value(args.top_sdc, "io_max_delay")
        args.top_min_delay = sdc_value(args.top_sdc, "io_min_delay")
        share = period - uncertainty
        pins = read_times(args.times, args.units, set(args.clock), set(args.reset))
    except (BudgetError, OSError) as error:
        note(f"FAIL: {error}")
        return 1
    note(f"{len(pins)} unit pins, {period:g} ps less {uncertainty:g} ps to share")

    nets, stamps = net_stamps(pins, share, top_delay, args.grid, args.allowance, args.floor)
    try:
        ports = port_stamps(pins, stamps, nets, share)
    except BudgetError as error:
        note(f"FAIL: {error}")
        return 1

    out = Path(args.out)
    if args.new:
        return write_new(args, pins, nets, stamps, ports, share, out)
    out.mkdir(parents=True, exist_ok=True)
    columns = ("timed", "top", "default")
    report = [summary_header(columns)]
    for module in args.units:
        entries = ports[module]
        report.append(summary_row(module, entries, share, columns))
        write_budget(out / f"{module}.sdc", module, entries, args, share,
                     ["# Generated by syn/budgets.py from the whole design's timing "
                      "(make budgets). Do not edit."])

    borders, over, worst = check_sums(pins, ports, share, stamps)
    report.append("")
    report.append(f"{borders} driver and load pairs between units, {over} over the period, "
                  f"least spare {worst:g} ps")
    Path(args.report).write_text("\n".join(report) + "\n")
    for line in report:
        note(line)
    if over:
        note(f"FAIL: {over} borders take more than {share:g} ps")
        return 1
    note(f"wrote {len(args.units)} budgets to {out}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
