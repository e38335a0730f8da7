#!/usr/bin/env python3
"""Synthesize, lay out and check each unit of the design in turn."""

import argparse
import concurrent.futures
import json
import os
import re
import shutil
import subprocess
import sys
import time

import pnr_cut


class StepError(Exception):
    pass


def log_run(command, log_path, cwd=None, env=None, timeout=None):
    """Run a command into a log file and return its exit code, or None on a time-out."""
    with open(log_path, "w") as log:
        log.write("# " + " ".join(command) + "\n")
        log.flush()
        proc = subprocess.Popen(command, cwd=cwd, env=env, stdout=log, stderr=subprocess.STDOUT,
                                start_new_session=True)
        try:
            return proc.wait(timeout=timeout)
        except subprocess.TimeoutExpired:
            os.killpg(proc.pid, 9)
            proc.wait()
            return None


def read_text(path):
    if not os.path.isfile(path):
        raise StepError(f"{path} is missing")
    with open(path, errors="replace") as handle:
        return handle.read()


def parse_unit(unit):
    """Split a unit name into its module, parameter settings and black boxes.

    ard_sch_row:RANK=1 sets a parameter, and ard_sch:-ard_sch_col keeps that submodule out, so that
    only the parent's own logic is synthesized and counted.
    """
    name, _, settings = unit.partition(":")
    module = "ard_" + name[2:] if name.startswith("u_") else name
    params = []
    boxes = []
    for item in [item for item in settings.split(",") if item]:
        if re.fullmatch(r"-[A-Za-z_]\w*", item):
            boxes.append(item[1:])
        elif re.fullmatch(r"[A-Za-z_]\w*=[\w']+", item):
            params.append(item)
        else:
            raise StepError(f"setting {item} of {unit} is neither NAME=VALUE nor -MODULE")
    folder = module + "".join("." + item.replace("=", "") for item in params) + (".own" if boxes else "")
    return module, params, boxes, folder


def parameter_options(params):
    options = []
    for item in params:
        options += ["-G", item]
    return options


def synthesize(args, unit, module, params, boxes, unit_dir):
    netlist = os.path.join(unit_dir, module + ".v")
    stages = os.path.join(unit_dir, "stages")
    command = ["gatesyn", "--top", module, "--threads", str(args.threads), "--same-polarity",
               "--stages", stages, "-o", netlist] + parameter_options(params)
    for box in boxes:
        command += ["--blackbox", box]
    # Name a box by its parameters, as the reference does, so that the stitched netlist matches it
    if boxes:
        command += ["--boxes-by-parameters"]
    for lib in args.libs_wc:
        command += ["--lib", lib]
    for lef in args.lefs:
        command += ["--lef", lef]
    for pattern in args.dont_use:
        command += ["--dont-use", pattern]
    command += ["--sdc", args.sdc, "-F", args.files]
    log_path = os.path.join(unit_dir, "synth.log")
    code = log_run(command, log_path, timeout=args.step_timeout * 60)
    if code != 0:
        raise StepError(f"synthesis exited with {code}; see {log_path}")
    match = re.search(r"\[FLOW-040\] (\d+) cells, (\d+) of them registers", read_text(log_path))
    if not match:
        raise StepError(f"no cell count in {log_path}")
    return netlist, stages, int(match.group(1))


def lay_out(args, module, netlist, unit_dir):
    work = os.path.join(unit_dir, "flow")
    shutil.rmtree(work, ignore_errors=True)
    command = ["make", "-f", os.path.join(args.flow_home, "Makefile"),
               f"DESIGN_CONFIG={os.path.abspath(args.config)}", f"DESIGN_NAME={module}",
               f"UNIT_NETLIST={netlist}", f"OPENROAD_EXE={shutil.which(args.layout_exe) or args.layout_exe}",
               f"NUM_CORES={args.threads}", f"WORK_HOME={work}", "finish"]
    env = dict(os.environ, TMPDIR="/tmp")
    log_path = os.path.join(unit_dir, "layout.log")
    code = log_run(command, log_path, cwd=unit_dir, env=env, timeout=args.step_timeout * 60)
    if code is None:
        raise StepError(f"layout timed out after {args.step_timeout} min; see {log_path}")
    if code != 0:
        raise StepError(f"layout exited with {code}; see {log_path}")
    return os.path.join(work, "results", "asap7", module, "base"), os.path.join(work, "logs", "asap7", module, "base")


def route_drc(log_dir):
    path = os.path.join(log_dir, "5_2_route.log")
    counts = re.findall(r"\[INFO DRT-0199\]\s+Number of violations = (\d+)\.", read_text(path))
    if not counts:
        raise StepError(f"no violation count in {path}")
    return int(counts[-1])


def report_figures(args, results, unit_dir):
    env = dict(os.environ, UNIT_RESULTS=results, UNIT_WC_LIBS=" ".join(args.libs_wc),
               UNIT_BC_LIBS=" ".join(args.libs_bc))
    log_path = os.path.join(unit_dir, "figures.log")
    command = [args.layout_exe, "-exit", os.path.abspath(args.report_tcl)]
    code = log_run(command, log_path, env=env, timeout=args.step_timeout * 60)
    text = read_text(log_path)
    if code != 0 or "unit_report: done" not in text:
        raise StepError(f"figure report exited with {code}; see {log_path}")
    figures = {}
    for key, value in re.findall(r"^unit_report: (\w+) (-?[\d.]+)$", text, re.M):
        figures[key] = float(value)
    needed = ["signal_nets", "unrouted_nets", "cells", "setup_wns_WC", "setup_tns_WC", "hold_wns_BC",
              "hold_wns_WC", "setup_wns_BC"]
    missing = [key for key in needed if key not in figures]
    if missing:
        raise StepError(f"figures {', '.join(missing)} missing from {log_path}")
    return figures


def write_reference(args, module, params, boxes, unit_dir):
    """Write the RTL reference, with the same black boxes as the synthesized netlist."""
    ref_dir = os.path.join(unit_dir, "ref")
    shutil.rmtree(ref_dir, ignore_errors=True)
    os.makedirs(ref_dir)
    command = ["gatesyn", "ref", "--top", module, "-o", os.path.join(ref_dir, "ref.v"),
               "--findings", os.path.join(ref_dir, "ref.found")] + parameter_options(params)
    for box in boxes:
        command += ["--blackbox", box]
    if boxes:
        command += ["--boxes-by-parameters"]
    for lib in args.libs_wc:
        command += ["--lib", lib]
    command += ["-F", args.files]
    log_path = os.path.join(unit_dir, "ref.log")
    code = log_run(command, log_path, timeout=args.step_timeout * 60)
    if code != 0:
        raise StepError(f"reference exited with {code}; see {log_path}")
    # Keep golden_x free, so an x of the RTL must be matched whatever value it takes
    kinds = set(line.split()[0] for line in read_text(os.path.join(ref_dir, "ref.found")).splitlines() if line.strip())
    if kinds & {"z", "latch", "stop"}:
        raise StepError(f"reference findings {', '.join(sorted(kinds & {'z', 'latch', 'stop'}))}; see {ref_dir}/ref.found")
    return ref_dir


def cut_boxes(args, module, netlist, ref_dir, unit_dir):
    """Cut the black boxes out of the parent's netlist and keep the plan that puts them back."""
    box_ports = pnr_cut.read_box_ports(read_text(os.path.join(ref_dir, "ref.v.boxes")))
    try:
        text, plan, summary = pnr_cut.cut(read_text(netlist), box_ports, args.feed_buffer)
    except pnr_cut.CutError as error:
        raise StepError(f"cut of the black boxes: {error}")
    cut_netlist = os.path.join(unit_dir, module + ".cut.v")
    with open(cut_netlist, "w") as handle:
        handle.write(text)
    with open(os.path.join(unit_dir, "cut.json"), "w") as handle:
        json.dump(plan, handle, indent=1)
    return cut_netlist, plan, summary


def check_equivalence(args, module, results, stages, ref_dir, plan, unit_dir):
    eq_dir = os.path.join(unit_dir, "eq")
    shutil.rmtree(eq_dir, ignore_errors=True)
    in_dir = os.path.join(eq_dir, "in")
    os.makedirs(in_dir)
    for name in ["ref.v", "ref.v.boxes"]:
        shutil.copy(os.path.join(ref_dir, name), os.path.join(in_dir, name))

    # Copy the routed netlist and the synthesis hints below the run folder. A cut netlist gets its black
    # boxes back first, each pin joined to the port that was cut from it.
    if plan is None:
        shutil.copy(os.path.join(results, "6_final.v"), os.path.join(in_dir, "net.v"))
    else:
        try:
            text = pnr_cut.stitch(read_text(os.path.join(results, "6_final.v")), plan)
        except pnr_cut.CutError as error:
            raise StepError(f"stitch of the black boxes: {error}")
        with open(os.path.join(in_dir, "net.v"), "w") as handle:
            handle.write(text)
    shutil.copytree(stages, os.path.join(in_dir, "st"))
    libs = ", ".join(f"'{lib}'" for lib in args.libs_wc)
    # List the clock only where the unit has one, since a unit of logic alone has no clk pin
    header = read_text(os.path.join(in_dir, "net.v"))
    header = header[header.index("module "):]
    has_clock = re.search(r"\bclk\b", header[:header.index(";")]) is not None
    with open(os.path.join(eq_dir, "job.yaml"), "w") as job:
        job.write("input_paths:\n")
        job.write("  - ['in/ref.v', 'in/ref.v.boxes']\n")
        job.write("  - ['in/net.v', 'in/ref.v.boxes']\n")
        job.write(f"verilog_design1_top: '{module}'\n")
        job.write(f"verilog_design2_top: '{module}'\n")
        job.write(f"liberty_files: [{libs}]\n")
        job.write("mode: replace\n")
        job.write("golden_x: free\n")
        job.write("coarse_cells: true\n")
        if has_clock:
            job.write("clock: ['clk']\n")
        job.write("hints: ['in/st']\n")
        job.write("report_json: 'report.json'\n")
        job.write("log_file: 'eq.log'\n")
        job.write(f"budget_wall_s: {args.step_timeout * 60}\n")
    code = log_run(["eqcheck", "--config", "job.yaml"],
                   os.path.join(eq_dir, "eqcheck.out"), cwd=eq_dir, timeout=args.step_timeout * 60 + 60)
    verdicts = re.findall(r"Verdict: (\S+) \(exit (\d+)\)", read_text(os.path.join(eq_dir, "eqcheck.out")))
    if code is None:
        return "FAIL (timed out)"
    if code == 0 and verdicts and verdicts[-1][0] == "EQUIVALENT":
        return "pass"
    word = verdicts[-1][0] if verdicts else "no verdict"
    return f"FAIL ({word}, exit {code})"


def run_unit(args, unit):
    row = {"unit": unit, "cells": "-", "routed": "not run", "drc": "-", "setup": "-", "tns": "-",
           "hold": "-", "eq": "not run", "minutes": 0.0, "pass": False, "note": ""}
    began = time.time()
    try:
        module, params, boxes, folder = parse_unit(unit)
        unit_dir = os.path.abspath(os.path.join(args.out, folder))
        os.makedirs(unit_dir, exist_ok=True)
        print(f"pnr: {unit}: synthesis", flush=True)
        netlist, stages, cells = synthesize(args, unit, module, params, boxes, unit_dir)
        ref_dir = write_reference(args, module, params, boxes, unit_dir)
        plan = None
        if boxes:
            netlist, plan, summary = cut_boxes(args, module, netlist, ref_dir, unit_dir)
            # Count the own logic without the box instances, which synthesis counts as cells
            cells -= summary["boxes"]
            print(f"pnr: {unit}: {summary['boxes']} black boxes cut out, {summary['inputs']} inputs and "
                  f"{summary['outputs']} outputs added ({summary['feeds']} inputs buffered to a port), "
                  f"{summary['dropped']} ports that only boxes use left out", flush=True)
        row["cells"] = str(cells)
        if cells > args.cell_limit:
            row["note"] = f"not laid out: {cells} cells, past the limit of {args.cell_limit}"
            return row
        print(f"pnr: {unit}: layout of {cells} cells", flush=True)
        results, log_dir = lay_out(args, module, netlist, unit_dir)
        print(f"pnr: {unit}: figures", flush=True)
        figures = report_figures(args, results, unit_dir)
        drc = route_drc(log_dir)
        row["cells"] = f"{cells}/{int(figures['cells'])}"
        unrouted = int(figures["unrouted_nets"])
        row["routed"] = "yes" if unrouted == 0 else f"{unrouted} open"
        row["drc"] = str(drc)
        row["setup"] = f"{figures['setup_wns_WC']:.1f}"
        row["tns"] = f"{figures['setup_tns_WC']:.1f}"
        row["hold"] = f"{figures['hold_wns_BC']:.1f}"
        other = min(figures["hold_wns_WC"], figures["setup_wns_BC"])
        print(f"pnr: {unit}: equivalence", flush=True)
        row["eq"] = check_equivalence(args, module, results, stages, ref_dir, plan, unit_dir)
        timing_met = min(figures["setup_wns_WC"], figures["hold_wns_BC"], other) >= 0
        row["pass"] = unrouted == 0 and drc == 0 and timing_met and row["eq"] == "pass"
        if other < 0:
            row["note"] = f"hold WC or setup BC {other:.1f} ps"
    except StepError as error:
        row["note"] = f"FAIL: {error}"
    finally:
        row["minutes"] = (time.time() - began) / 60.0
        print(f"pnr: {unit}: {'pass' if row['pass'] else 'FAIL'} in {row['minutes']:.1f} min {row['note']}",
              flush=True)
    return row


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--units", nargs="+", required=True, help="unit instances, smallest first")
    parser.add_argument("--files", required=True, help="synthesis file list")
    parser.add_argument("--sdc", required=True)
    parser.add_argument("--config", required=True, help="layout config.mk")
    parser.add_argument("--report-tcl", required=True, help="Tcl that prints the routed figures")
    parser.add_argument("--libs-wc", nargs="+", required=True, help="slow-corner Liberty files, macros last")
    parser.add_argument("--libs-bc", nargs="+", required=True, help="fast-corner Liberty files, macros last")
    parser.add_argument("--lefs", nargs="*", default=[])
    parser.add_argument("--dont-use", nargs="*", default=[])
    parser.add_argument("--flow-home", default=os.environ.get("FLOW_HOME", ""))
    parser.add_argument("--layout-exe", default="laypnr")
    parser.add_argument("--feed-buffer", nargs=3, metavar=("CELL", "IN", "OUT"),
                        help="buffer cell and pins that carry a black box's output to a port of a cut parent")
    parser.add_argument("--threads", type=int, default=2)
    parser.add_argument("--parallel", type=int, default=1, help="units laid out side by side")
    parser.add_argument("--cell-limit", type=int, default=40000)
    parser.add_argument("--step-timeout", type=int, default=60, help="minutes for each step")
    parser.add_argument("--out", required=True)
    args = parser.parse_args()

    for path in [args.files, args.sdc, args.config, args.report_tcl] + args.libs_wc + args.libs_bc + args.lefs:
        if not os.path.isfile(path):
            print(f"pnr: FAIL: input {path} not found", file=sys.stderr)
            return 2
    if not os.path.isfile(os.path.join(args.flow_home, "Makefile")):
        print("pnr: FAIL: FLOW_HOME does not hold the layout flow", file=sys.stderr)
        return 2
    for tool in ["gatesyn", "eqcheck", args.layout_exe]:
        if not shutil.which(tool):
            print(f"pnr: FAIL: {tool} not found", file=sys.stderr)
            return 2
    args.files = os.path.abspath(args.files)
    args.sdc = os.path.abspath(args.sdc)
    os.makedirs(args.out, exist_ok=True)

    # Take the units one at a time, or several side by side, each on --threads cores
    if args.parallel > 1:
        with concurrent.futures.ThreadPoolExecutor(max_workers=args.parallel) as pool:
            rows = list(pool.map(lambda unit: run_unit(args, unit), args.units))
    else:
        rows = [run_unit(args, unit) for unit in args.units]

    # Print the summary
    lines = [f"{'unit':<22} {'cells syn/placed':>17} {'routed':>8} {'DRC':>5} {'WNS WC':>8} {'TNS WC':>9} "
             f"{'hold BC':>8} {'equivalence':<22} {'min':>5}  result"]
    for row in rows:
        lines.append(f"{row['unit']:<22} {row['cells']:>17} {row['routed']:>8} {row['drc']:>5} {row['setup']:>8} "
                     f"{row['tns']:>9} {row['hold']:>8} {row['eq']:<22} {row['minutes']:5.1f}  "
                     f"{'pass' if row['pass'] else 'FAIL'} {row['note']}".rstrip())
    passed = sum(1 for row in rows if row["pass"])
    lines.append(f"{passed} passed, {len(rows) - passed} failed")
    with open(os.path.join(args.out, "pnr.rpt"), "w") as report:
        report.write("\n".join(lines) + "\n")
    print()
    print("\n".join(lines))
    return 0 if passed == len(rows) else 1


if __name__ == "__main__":
    sys.exit(main())
