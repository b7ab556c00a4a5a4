#!/usr/bin/env python3
"""Fetch wait trace package writer

Reads the counterexample VCD that the formal tool writes for a failing run of the
fetch_wait proof and writes a SystemVerilog package for the unit test fetch_wait: one
localparam array per input of the proof harness, one value per step of the trace, reset
included. A back-end redirect that thread control does not accept (its be_accept is low
in that step) is cleared, because it has no effect and the testbench reports it.
"""

import argparse
import sys
from pathlib import Path

TOP = "fv_fetch_wait"
ACCEPT = TOP + ".u_thread_ctl.be_accept"
STEP = "smt_step"

# Map each array of the package to its harness input, in the order of the package
ARRAYS = (
    ("TraceReset", "rst_ni"),
    ("TraceRedirect", "redirect_i"),
    ("TracePdRedirect", "pd_redirect_i"),
    ("TraceRegValid", "reg_valid_i"),
    ("TraceRegWrite", "reg_write_i"),
    ("TraceRegAddr", "reg_addr_i"),
    ("TraceRegWdata", "reg_wdata_i"),
    ("TraceBeIcount", "be_icount_i"),
    ("TraceAlignHeld", "align_held_i"),
    ("TraceDeliverHeld", "deliver_held_i"),
    ("TraceTrainDrops", "train_drops_i"),
    ("TraceRestartPredGrant", "restart_pred_grant_i"),
    ("TraceBeReady", "be_ready_i"),
    ("TraceOffer", "offer_i"),
    ("TraceStall", "stall_i"),
    ("TraceFillWait", "fill_wait_i"),
    ("TraceWalkWait", "walk_wait_i"),
    ("TraceAlignFree", "align_free_i"),
    ("TraceFillReq", "fill_req_i"),
)

NOTE = (
    "Inputs of the proof harness in every cycle of the trace, reset included, with the "
    "predecode redirects per thread as thread control takes them. A back-end redirect that "
    "thread control does not accept is cleared, because it has no effect and the testbench "
    "reports it."
)


class TraceError(Exception):
    pass


def read_vcd(path, wanted):
    """Return the width of each wanted signal and the changes of its value."""
    scope = []
    codes = {}
    widths = {}
    current = {}
    changes = {name: [] for name in wanted}
    time = None
    with open(path) as vcd:
        tokens = iter(vcd.read().split())
    for token in tokens:
        if token == "$scope":
            next(tokens)
            scope.append(next(tokens))
            next(tokens)
        elif token == "$upscope":
            scope.pop()
            next(tokens)
        elif token == "$var":
            next(tokens)
            width = int(next(tokens))
            code = next(tokens)
            name = next(tokens)
            rest = next(tokens)
            while rest != "$end":
                rest = next(tokens)
            full = ".".join(scope + [name])
            if full in wanted:
                codes.setdefault(code, []).append(full)
                widths[full] = width
        elif token.startswith("$"):
            if token not in ("$dumpvars", "$end"):
                while next(tokens) != "$end":
                    pass
        elif token.startswith("#"):
            time = int(token[1:])
        elif token[0] in "bB":
            store(codes, current, changes, time, token[1:], next(tokens))
        elif token[0] in "rR":
            next(tokens)
        else:
            store(codes, current, changes, time, token[0], token[1:])
    missing = [name for name in wanted if name not in widths]
    if missing:
        raise TraceError("signals not in the VCD: " + ", ".join(missing))
    return widths, changes


def store(codes, current, changes, time, bits, code):
    """Record a value change of a wanted signal."""
    if time is None:
        raise TraceError("value change before the first time stamp")
    bits = bits.lower()
    if any(bit not in "01" for bit in bits):
        raise TraceError(f"value {bits} is not fully known at time {time}")
    for name in codes.get(code, ()):
        current[name] = int(bits, 2)
        changes[name].append((time, current[name]))


def sample(changes, time):
    """Return the last value set at or before the time."""
    value = None
    for when, new in changes:
        if when > time:
            break
        value = new
    if value is None:
        raise TraceError(f"no value at time {time}")
    return value


def steps(path):
    """Return the widths and the values of every step of the trace."""
    wanted = [f"{TOP}.{port}" for _, port in ARRAYS] + [ACCEPT, STEP]
    widths, changes = read_vcd(path, wanted)
    # Take each step at the time stamp at which the formal tool's step counter reaches it
    starts = {}
    for time, step in changes[STEP]:
        starts.setdefault(step, time)
    if sorted(starts) != list(range(len(starts))) or not starts:
        raise TraceError("the step counter does not count from 0")
    rows = []
    for step in range(len(starts)):
        time = starts[step]
        row = {port: sample(changes[f"{TOP}.{port}"], time) for _, port in ARRAYS}
        if not sample(changes[ACCEPT], time):
            row["redirect_i"] = 0
        rows.append(row)
    return {port: widths[f"{TOP}.{port}"] for _, port in ARRAYS}, rows


def comment(text, width=96):
    """Wrap text into comment lines."""
    lines = []
    line = "//"
    for word in text.split():
        if len(line) + 1 + len(word) > width:
            lines.append(line)
            line = "//"
        line += " " + word
    lines.append(line)
    return lines


def package(name, title, source, note, urgent_wait, widths, rows):
    """Return the text of the package."""
    made = f"Generated by dv/formal/trace_pkg.py from {source}. Do not edit it by hand."
    if note:
        made += " " + note
    out = [f"// {title}", ""] + comment(made) + [""] + comment(NOTE)
    out.append(f"package {name};")
    out.append("")
    if urgent_wait is not None:
        out.append(f"  localparam int TraceUrgentWait = {urgent_wait};")
    out.append(f"  localparam int TraceCycles = {len(rows)};")
    for array, port in ARRAYS:
        width = widths[port]
        out.append("")
        out.append(f"  localparam logic [{width - 1}:0] {array}[TraceCycles] = '{{")
        values = [f"    {width}'h{row[port]:x}" for row in rows]
        out.extend(value + "," for value in values[:-1])
        out.append(values[-1])
        out.append("  };")
    out.append("")
    out.append("endpackage")
    return "\n".join(out) + "\n"


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("vcd", type=Path, help="counterexample VCD of the fetch_wait proof")
    parser.add_argument("output", type=Path, help="package file to write")
    parser.add_argument("--package", required=True, help="package name")
    parser.add_argument("--title", required=True, help="title line of the file")
    parser.add_argument("--source", required=True,
                        help="what the VCD is, for the header (a phrase)")
    parser.add_argument("--note", default="", help="further sentences for the header")
    parser.add_argument("--urgent-wait", type=int, help="urgent wait of the failing build")
    args = parser.parse_args()
    try:
        widths, rows = steps(args.vcd)
    except (OSError, TraceError, StopIteration, ValueError) as error:
        print(f"trace_pkg: {args.vcd}: {error}", file=sys.stderr)
        return 1
    args.output.write_text(
        package(args.package, args.title, args.source, args.note, args.urgent_wait, widths,
                rows))
    print(f"trace_pkg: wrote {args.output}, {len(rows)} cycles")
    return 0


if __name__ == "__main__":
    sys.exit(main())
