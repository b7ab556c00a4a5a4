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


# Check that the two sides of every border fit in the period
def check_sums(pins, ports, share, stamps):
    worst = None
    over = 0
    borders = 0
    nets = defaultdict(list)
    for pin in pins:
        if pin["net"] in stamps:
            nets[pin["net"]].append(pin)
    for on_net in nets.values():
        drivers = [pin for pin in on_net if pin["direction"] == "output"]
        loads = [pin for pin in on_net if pin["direction"] == "input"]
        for driver in drivers:
            output_delay = share - ports[driver["module"]][driver["pin"]]["stamp"]
            for load in loads:
                input_delay = ports[load["module"]][load["pin"]]["stamp"]
                borders += 1
                spare = input_delay - (share - output_delay)
                if worst is None or spare < worst:
                    worst = spare
                if spare < 0:
                    over += 1
    return borders, over, worst if worst is not None else 0.0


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


def write_budget(path, module, entries, args, share):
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
            input_min[args.top_min_delay if top_only else args.min_delay].append(name)
        else:
            output_max[share - entry["stamp"]].append(name)
            top_only = entry["top_outputs"] and not entry["unit_loads"]
            output_min[args.top_min_delay if top_only else (-args.min_delay or 0.0)].append(name)

    lines = [
        f"# Port budget of {module}",
        "# Generated by syn/budgets.py from the whole design's timing (make budgets). Do not edit.",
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
    parser.add_argument("units", nargs="+")
    args = parser.parse_args()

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
    out.mkdir(parents=True, exist_ok=True)
    report = [f"{'unit':18} {'ports':>6} {'timed':>6} {'top':>6} {'default':>7} "
              f"{'input min':>9} {'input max':>9} {'output min':>10} {'output max':>10}"]
    for module in args.units:
        entries = ports[module]
        kinds = defaultdict(int)
        for entry in entries.values():
            kinds[entry["kind"]] += 1
        inputs = [entry["stamp"] for entry in entries.values()
                  if entry["direction"] == "input" and entry["kind"] == "timed"]
        outputs = [share - entry["stamp"] for entry in entries.values()
                   if entry["direction"] == "output" and entry["kind"] == "timed"]
        report.append(f"{module:18} {len(entries):6d} {kinds['timed']:6d} {kinds['top']:6d} "
                      f"{kinds['default']:7d} "
                      f"{min(inputs, default=0):9g} {max(inputs, default=0):9g} "
                      f"{min(outputs, default=0):10g} {max(outputs, default=0):10g}")
        write_budget(out / f"{module}.sdc", module, entries, args, share)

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
