#!/usr/bin/env python3
# Equivalence of one routed unit with gatesyn and eqcheck

import argparse
import gzip
import json
import re
import shutil
import subprocess
import sys
import time
from pathlib import Path

PHYSICAL_ONLY = re.compile(r"^(TAPCELL|FILLER|DECAP)\w*_ASAP7_75t_[RLS]L?$")
INSTANCE = re.compile(r"^\s*(\\?[A-Za-z_][\w$]*)\s+(\\\S+|[A-Za-z_][\w$]*)\s*\(")
KEYWORDS = {"module", "input", "output", "inout", "wire", "reg", "assign", "endmodule", "supply0", "supply1"}


class Refusal(Exception):
    pass


def note(unit, message):
    print(f"equiv: {unit}: {message}", flush=True)


def library_cells(paths):
    cells = set()
    for path in paths:
        opener = gzip.open if path.endswith(".gz") else open
        try:
            with opener(path, "rt", errors="replace") as handle:
                for line in handle:
                    found = re.match(r"\s*cell\s*\(\s*\"?([\w$]+)\"?\s*\)", line)
                    if found:
                        cells.add(found.group(1))
        except OSError as error:
            raise Refusal(f"cannot read library {path}: {error}") from error
    if not cells:
        raise Refusal("the libraries name no cell")
    return cells


# Copy the netlist without the physical-only cells, which have no function
def copy_netlist(source, target, cells, modules):
    dropped = {}
    unknown = set()
    kept = []
    skipping = False
    for line in source.read_text().splitlines(keepends=True):
        if skipping:
            if line.rstrip().endswith(";"):
                skipping = False
            continue
        found = INSTANCE.match(line)
        if found and found.group(1) not in KEYWORDS:
            master = found.group(1)
            if PHYSICAL_ONLY.match(master) and master not in modules:
                dropped[master] = dropped.get(master, 0) + 1
                skipping = not line.rstrip().endswith(";")
                continue
            if master not in cells and master not in modules:
                unknown.add(master)
        kept.append(line)
    if unknown:
        raise Refusal(f"cells in no library: {' '.join(sorted(unknown))}")
    target.write_text("".join(kept))
    return dropped


def netlist_modules(path):
    return set(re.findall(r"^\s*module\s+(\\?\S+?)\s*[(;]", path.read_text(), re.M))


def quoted(items):
    return "[" + ", ".join(f"'{item}'" for item in items) + "]"


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--unit", required=True)
    parser.add_argument("--netlist", required=True)
    parser.add_argument("--rtl-list", required=True)
    parser.add_argument("--stages", default="")
    parser.add_argument("--work", required=True)
    parser.add_argument("--clock", action="append", required=True)
    parser.add_argument("--lib", action="append", required=True)
    parser.add_argument("--threads", type=int, default=1)
    parser.add_argument("--budget", type=int, default=3600)
    args = parser.parse_args()
    unit = args.unit

    # The checker refuses a path through a symbolic link and inputs in its
    # working folder, so it runs in the real folder with its inputs one below
    work = Path(args.work).resolve()
    inputs = work / "in"
    shutil.rmtree(work, ignore_errors=True)
    inputs.mkdir(parents=True)
    result = work / "result.txt"

    def finish(verdict, detail, status):
        result.write_text(f"{unit} {verdict} {detail}\n")
        note(unit, f"{verdict}: {detail}")
        return status

    netlist = Path(args.netlist)
    if not netlist.is_file():
        return finish("FAIL", f"no routed netlist {netlist}", 1)

    # List the sources
    sources = []
    for line in Path(args.rtl_list).read_text().splitlines():
        line = line.strip()
        if line and not line.startswith(("//", "#")):
            sources.append(str(Path(line).resolve()))

    libraries = [str(Path(path).resolve()) for path in args.lib]
    try:
        cells = library_cells(libraries)
        dropped = copy_netlist(netlist, inputs / "net.v", cells, netlist_modules(netlist))
    except (Refusal, OSError) as error:
        return finish("FAIL", str(error), 1)
    if dropped:
        note(unit, "dropped physical-only cells: " +
             ", ".join(f"{count} {master}" for master, count in sorted(dropped.items())))

    # Write the reference from the RTL
    note(unit, "writing the reference from the RTL")
    reference = subprocess.run(
        ["gatesyn", "ref", "--top", unit, *sum((["--lib", path] for path in libraries), []),
         "-o", str(inputs / "ref.v"), "--findings", str(inputs / "findings.txt"), *sources],
        cwd=work, stdout=subprocess.PIPE, stderr=subprocess.STDOUT, text=True)
    (work / "ref.log").write_text(reference.stdout)
    if reference.returncode != 0 or not (inputs / "ref.v").is_file():
        return finish("FAIL", f"the reference was not written (exit {reference.returncode}), see {work}/ref.log", 1)
    kinds = {}
    for line in (inputs / "findings.txt").read_text().splitlines():
        if line.strip():
            kind = line.split()[0]
            kinds[kind] = kinds.get(kind, 0) + 1
    doubtful = {kind: count for kind, count in kinds.items()
                if kind in ("x", "z", "undriven", "full_case", "parallel_case", "latch", "stop")}
    if doubtful:
        note(unit, "reference findings: " + ", ".join(f"{count} {kind}" for kind, count in sorted(doubtful.items())))
    if "stop" in doubtful:
        return finish("FAIL", "the reference was refused, see in/findings.txt", 1)

    # Copy the stages of synthesis as hints; they guide and prove nothing
    hints = ""
    stages = Path(args.stages) if args.stages else None
    if stages and (stages / "hints.lec").is_file():
        shutil.copytree(stages, inputs / "stages", symlinks=False)
        hints = "hints: ['in/stages']\n"
    else:
        note(unit, f"no synthesis stages in {stages}, proving without hints")

    boxes = "in/ref.v.boxes"
    job = work / "job.yaml"
    job.write_text(
        "input_paths:\n"
        f"  - ['in/ref.v', '{boxes}']\n"
        f"  - ['in/net.v', '{boxes}']\n"
        f"verilog_design1_top: '{unit}'\n"
        f"verilog_design2_top: '{unit}'\n"
        f"liberty_files: {quoted(libraries)}\n"
        "mode: replace\n"
        "golden_x: free\n"
        "coarse_cells: true\n"
        f"clock: {quoted(args.clock)}\n"
        f"{hints}"
        "report_json: 'report.json'\n"
        "log_file: 'check.log'\n"
        f"threads: {args.threads}\n"
        f"budget_wall_s: {args.budget}\n")

    note(unit, f"proving {netlist} against the RTL on {args.threads} threads")
    start = time.time()
    try:
        check = subprocess.run(["eqcheck", "--config", "job.yaml"], cwd=work,
                               stdout=subprocess.PIPE, stderr=subprocess.STDOUT, text=True,
                               timeout=args.budget + 300)
    except subprocess.TimeoutExpired:
        return finish("FAIL", f"no answer within {args.budget + 300} s", 1)
    seconds = time.time() - start
    (work / "run.log").write_text(check.stdout)

    # Pass on exit 0 with a report that says so; anything else fails
    try:
        report = json.loads((work / "report.json").read_text())
    except (OSError, json.JSONDecodeError) as error:
        return finish("FAIL", f"exit {check.returncode}, unreadable report: {error}", 1)
    verdict = report.get("verdict")
    if check.returncode != 0 or report.get("exit_code") != 0 or verdict != "EQUIVALENT":
        why = report.get("why") or ""
        return finish("FAIL", f"exit {check.returncode}, {verdict} {why}".strip() + f", see {work}/run.log", 1)
    points = sum(design.get("compare_points", {}).get("common", 0)
                 for design in report.get("designs", []) if design.get("role") == "golden")
    return finish("PROVED", f"{points} compare points in {seconds:.0f} s", 0)


if __name__ == "__main__":
    sys.exit(main())
