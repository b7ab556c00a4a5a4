#!/usr/bin/env python3
# Layout coverage of the design

import argparse
import json
import re
import subprocess
import sys
from pathlib import Path

# Cells that check the design in simulation and proofs and hold no logic
FORMAL_CELLS = {"$assert", "$assume", "$cover", "$check", "$print", "$live", "$fair"}


class CoverageError(Exception):
    pass


def note(message):
    print(f"pnr-cover: {message}", flush=True)


def run(command, log):
    with open(log, "w") as handle:
        status = subprocess.run(command, stdout=handle, stderr=subprocess.STDOUT).returncode
    if status != 0:
        raise CoverageError(f"{command[0]} exited with status {status}, see {log}")


def read_json(path):
    try:
        return json.loads(Path(path).read_text())
    except (OSError, json.JSONDecodeError) as error:
        raise CoverageError(f"cannot read {path}: {error}") from error


def elaborate(top, sources, work):
    path = work / f"{top}.json"
    run(["slang", "--top", top, *sources, "--disable-instance-caching", "--ast-json", str(path), "-q"],
        work / f"{top}.slang.log")
    for member in read_json(path)["design"]["members"]:
        if member.get("kind") == "Instance" and member.get("name") == top:
            return member
    raise CoverageError(f"{path} holds no instance of {top}")


# Name an instance's module. The body of a macro's stub is written as a
# reference alone, which ends with the module's name.
def definition_of(instance):
    body = instance["body"]
    return body.split()[-1] if isinstance(body, str) else body["name"]


# Parameters that an instance can be given, with their values
def parameters(instance):
    values = {}
    body = instance["body"]
    for member in [] if isinstance(body, str) else body.get("members", []):
        if member.get("kind") == "Parameter" and not member.get("isLocal"):
            values[member["name"]] = member.get("value")
        elif member.get("kind") == "TypeParameter" and not member.get("isLocal"):
            values[member["name"]] = str(member.get("type")).split()[-1]
    return values


# Walk the instances below a scope, down to the laid-out units
def unit_instances(scope, path, units, found):
    for member in scope.get("members", []):
        kind = member.get("kind")
        name = member.get("name", "")
        if kind == "Instance":
            definition = definition_of(member)
            if definition in units:
                found.append((f"{path}.{name}", definition, parameters(member)))
            elif isinstance(member["body"], dict):
                unit_instances(member["body"], f"{path}.{name}", units, found)
        elif kind == "GenerateBlock" and member.get("branchKind") == "LoopIteration":
            unit_instances(member, f"{path}[{member.get('constructIndex')}]", units, found)
        elif kind in ("GenerateBlock", "GenerateBlockArray", "InstanceArray"):
            if not member.get("isUninstantiated"):
                unit_instances(member, f"{path}.{name}" if name else path, units, found)


# Count the logic of each module outside the laid-out units
def glue(stat, top, units, macros):
    modules = {name.lstrip("\\"): module for name, module in stat["modules"].items()}
    if top not in modules:
        raise CoverageError(f"no module {top} in the elaborated design")
    found = []
    pending = [top]
    while pending:
        name = pending.pop()
        local = 0
        for kind, count in modules[name].get("num_cells_by_type", {}).items():
            if kind in modules:
                base = kind.split("$", 1)[0]
                if base in macros:
                    found.append((kind, count))
                elif base not in units:
                    pending.append(kind)
            elif kind not in FORMAL_CELLS:
                local += count
        if local:
            found.append((name, local))
    return sorted(found)


def main():
    parser = argparse.ArgumentParser(description="Check that the laid-out units hold every block of the design")
    parser.add_argument("--top", required=True)
    parser.add_argument("--rtl-list", required=True)
    parser.add_argument("--stubs", required=True)
    parser.add_argument("--work", type=Path, required=True)
    parser.add_argument("units", nargs="+")
    args = parser.parse_args()
    args.work.mkdir(parents=True, exist_ok=True)
    sources = [args.stubs, "-f", args.rtl_list]
    units = set(args.units)
    misses = []

    try:
        # Elaborate the design and each unit alone, as synthesis builds it for layout
        note(f"elaborating {args.top}")
        design = elaborate(args.top, sources, args.work)
        instances = []
        unit_instances(design["body"], args.top, units, instances)
        defaults = {}
        for unit in sorted(units):
            note(f"elaborating {unit} alone")
            defaults[unit] = parameters(elaborate(unit, sources, args.work))

        # Compare each instance's parameters with those of its unit's layout
        counts = {unit: 0 for unit in units}
        for path, unit, values in instances:
            counts[unit] += 1
            differ = sorted(name for name in values if values[name] != defaults[unit].get(name))
            if differ:
                misses.append(f"{path} takes {', '.join(f'{name}={values[name]}' for name in differ)}, "
                              f"its layout ({unit}) {', '.join(f'{name}={defaults[unit].get(name)}' for name in differ)}")
        for unit in sorted(units):
            note(f"{unit}: {counts[unit]} instances in {args.top}")
            if not counts[unit]:
                misses.append(f"{unit} is laid out but not instantiated in {args.top}")

        # Find logic above the units
        note("counting the logic outside the units")
        stat_path = args.work / "stat.json"
        script = (f"read_slang --keep-hierarchy --top {args.top} {' '.join(sources)}; hierarchy -top {args.top}; "
                  f"proc; opt_clean; tee -q -o {stat_path} stat -json")
        run(["yosys", "-q", "-p", script], args.work / "yosys.log")
        macros = set(re.findall(r"^\s*module\s+(\w+)", Path(args.stubs).read_text(), re.M))
        for module, cells in glue(read_json(stat_path), args.top, units, macros):
            misses.append(f"{cells} cells of {module} are in no laid-out unit")
    except CoverageError as error:
        note(f"FAIL: {error}")
        return 1

    for miss in misses:
        note(f"FAIL: {miss}")
    if misses:
        note(f"FAIL: {len(misses)} blocks of {args.top} are not laid out as they are built")
        return 1
    note(f"every block of {args.top} is in a laid-out unit")
    return 0


if __name__ == "__main__":
    sys.exit(main())
