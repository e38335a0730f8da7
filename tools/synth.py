#!/usr/bin/env python3
"""Run gatesyn on the design and print its timing, area and macro figures."""

import argparse
import os
import re
import subprocess
import sys
import time

SCRIPT = os.path.join(os.path.dirname(os.path.abspath(__file__)), "synth.tcl")
ROW = re.compile(r"^\s+(-?[\d.]+)\s+(-?[\d.]+)\s+[v^]\s+\d+\s+[\d.]+\s+[\d.]+\s+(\S+) -> (\S+) \((\S+)\) (\S+)$")


class ReportError(Exception):
    pass


def read_report(path):
    if not os.path.isfile(path) or os.path.getsize(path) == 0:
        raise ReportError(f"report {path} is missing or empty")
    with open(path) as handle:
        return [line.rstrip("\n") for line in handle if not line.startswith("# generated-by")]


def one_match(pattern, lines, path):
    for line in lines:
        match = re.match(pattern, line)
        if match:
            return match
    raise ReportError(f"no line of {path} matches {pattern!r}")


def unit_of(end):
    match = re.match(r"^([A-Za-z0-9_]+)\.", end)
    if match:
        return match.group(1)
    return "top" if "/" in end else "ports"


def parse_paths(path):
    """Split a path report into paths and read start, end, slack and logic depth of each."""
    lines = read_report(path)
    blocks = []
    for line in lines:
        if line.startswith("Endpoint "):
            blocks.append([])
        if blocks:
            blocks[-1].append(line)
    if not blocks:
        raise ReportError(f"no paths in {path}")
    paths = []
    for block in blocks:
        end = one_match(r"^Endpoint (\S+), slack (-?[\d.]+)$", block, path)
        start = one_match(r"^Startpoint (\S+), ", block, path)
        rows = []
        for line in block[3:]:
            if not line.strip():
                continue
            if re.match(r"^\s+-?[\d.]+\s+(-?[\d.]+\s+)?(arrival|required|slack|input delay|output delay)", line):
                continue
            if re.match(r"^\s+-?[\d.]+\s+-?[\d.]+\s+[v^]\s+\d+\s+[\d.]+\s+[\d.]+\s+\S+ \(port\) \S+$", line):
                continue
            match = ROW.match(line)
            if not match:
                raise ReportError(f"unparsed line in {path}: {line.strip()}")
            rows.append(match)
        if not rows:
            raise ReportError(f"no path rows in {path} for {end.group(1)}")
        # The first row is the launching register or macro unless the path starts at a port
        depth = len(rows)
        if "/" in start.group(1):
            depth -= 1
        paths.append({
            "end": end.group(1),
            "slack": float(end.group(2)),
            "start": start.group(1),
            "depth": depth,
        })
    return paths


def parse_log(path):
    with open(path) as handle:
        text = handle.read()
    match = re.search(
        r"\[FLOW-040\] (\d+) cells, (\d+) of them registers, area ([\d.]+); the clock of ([\d.]+) ps is "
        r"(missed by|met)\D*([\d.]+) ps", text)
    if not match:
        raise ReportError(f"no layout estimate of the clock in {path}")
    slack = float(match.group(6))
    if match.group(5) == "missed by":
        slack = -slack
    return {"period": float(match.group(4)), "estimate_slack": slack}


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--top", required=True)
    parser.add_argument("--files", required=True, help="synthesis file list")
    parser.add_argument("--sdc", nargs="+", required=True)
    parser.add_argument("--libs", nargs="+", required=True, help="Liberty files, macros last")
    parser.add_argument("--lefs", nargs="*", default=[])
    parser.add_argument("--dont-use", nargs="*", default=[])
    parser.add_argument("--units", nargs="+", required=True, help="unit instance names in the top")
    parser.add_argument("--macro", required=True, help="library cell name of the RAM macro")
    parser.add_argument("--threads", default="4")
    parser.add_argument("--out", required=True)
    parser.add_argument("--report-only", action="store_true", help="summarize the reports of an earlier run")
    args = parser.parse_args()

    for path in [args.files] + args.sdc + args.libs + args.lefs:
        if not os.path.isfile(path):
            print(f"synth: input {path} not found", file=sys.stderr)
            return 2

    out = os.path.abspath(args.out)
    log_path = os.path.join(out, "synth.log")
    if args.report_only:
        return summarize(args, out, log_path, None)

    os.makedirs(out, exist_ok=True)
    for name in os.listdir(out):
        if name.endswith(".rpt") or name in ("synth.log", "run.json"):
            os.remove(os.path.join(out, name))

    env = dict(os.environ)
    env.update({
        "SYN_OUT": out,
        "SYN_TOP": args.top,
        "SYN_FILES": os.path.abspath(args.files),
        "SYN_THREADS": str(args.threads),
        "SYN_SDC": " ".join(os.path.abspath(p) for p in args.sdc),
        "SYN_LIBS": " ".join(os.path.abspath(p) for p in args.libs),
        "SYN_LEFS": " ".join(os.path.abspath(p) for p in args.lefs),
        "SYN_DONT_USE": " ".join(args.dont_use),
        "SYN_UNITS": " ".join(args.units + ["ports"]),
        "TMPDIR": "/tmp",
    })

    # Run synthesis, echoing its log
    command = ["gatesyn", "--run-record", os.path.join(out, "run.json"), SCRIPT]
    print("synth: " + " ".join(command), flush=True)
    began = time.time()
    with open(log_path, "w") as log:
        proc = subprocess.Popen(command, env=env, stdout=subprocess.PIPE, stderr=subprocess.STDOUT, text=True)
        for line in proc.stdout:
            log.write(line)
            if line.startswith(("synth:", "Error", "Warning")) or "FLOW-040" in line or "FLOW-042" in line:
                print(line.rstrip(), flush=True)
        code = proc.wait()
    minutes = (time.time() - began) / 60.0
    if code != 0:
        print(f"synth: gatesyn exited with {code}; see {log_path}", file=sys.stderr)
        return 1
    return summarize(args, out, log_path, minutes)


def summarize(args, out, log_path, minutes):
    # Collect the figures
    try:
        estimate = parse_log(log_path)
        worst = one_match(r"^worst slack (-?[\d.]+)$", read_report(os.path.join(out, "worst_slack.rpt")),
                          "worst_slack.rpt")
        area = one_match(r"^area ([\d.]+)$", read_report(os.path.join(out, "area.rpt")), "area.rpt")
        results = read_report(os.path.join(out, "results.rpt"))
        cells = one_match(r"^cells (\d+)$", results, "results.rpt")
        registers = one_match(r"^registers (\d+)$", results, "results.rpt")
        macro = one_match(r"^\s+(\d+)\s+([\d.]+)\s+" + re.escape(args.macro) + r"$",
                          read_report(os.path.join(out, "cells.rpt")), "cells.rpt")
        units = {}
        for path in parse_paths(os.path.join(out, "units.rpt")):
            units[unit_of(path["end"])] = path
        missing = [unit for unit in args.units + ["ports"] if unit not in units]
        if missing:
            raise ReportError(f"no worst path for {', '.join(missing)} in units.rpt")
    except ReportError as error:
        print(f"synth: FAIL: {error}", file=sys.stderr)
        return 1

    # Print the summary
    print()
    run_time = "not timed" if minutes is None else f"{minutes:.1f} min"
    print(f"Design {args.top}, clock period {estimate['period']:.0f} ps, run time {run_time}")
    print(f"Worst setup slack, layout estimate:              {estimate['estimate_slack']:8.1f} ps")
    print(f"Worst setup slack, ideal clock and fan-out wires: {float(worst.group(1)):8.1f} ps")
    print(f"Cells {cells.group(1)}, registers {registers.group(1)}, cell area {float(area.group(1)):.1f} um2")
    print(f"Macros {args.macro}: {macro.group(1)} (area {float(macro.group(2)):.1f} um2)")
    print()
    print("Worst path of each unit (ideal clock and fan-out wires):")
    print(f"  {'unit':<12} {'slack':>8} {'depth':>5}  start -> end")
    for unit, path in sorted(units.items(), key=lambda item: item[1]["slack"]):
        print(f"  {unit:<12} {path['slack']:8.1f} {path['depth']:5d}  {path['start']} -> {path['end']}")
    failing = [unit for unit, path in units.items() if path["slack"] < 0]
    print()
    if failing or estimate["estimate_slack"] < 0:
        print(f"synth: timing VIOLATED in {', '.join(sorted(failing)) or 'the layout estimate'}")
    else:
        print("synth: timing met")
    return 0


if __name__ == "__main__":
    sys.exit(main())
