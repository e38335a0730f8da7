#!/usr/bin/env python3
"""Run regression cases on the synthesized netlist in Poppy and report their results and run times."""

import argparse
import os
import re
import shlex
import subprocess
import sys
import time

RESULT_RE = re.compile(r"^\s*(\d+) passed, (\d+) failed")
PROGRESS_RE = re.compile(r"^(cycle \d+:|test \S+ seed|ERROR|Error|\S+: \d+ reads, \d+ writes|FIGURE)")


def read_cases(path, names):
    cases = {}
    with open(path) as handle:
        for line in handle:
            words = line.split("#", 1)[0].split()
            if len(words) < 5 or words[0] not in names:
                continue
            cases[words[0]] = {
                "top": words[2],
                "plusargs": [] if words[3] == "-" else words[3].split(","),
                "seed": int(words[4].split(",")[0]),
            }
    missing = [name for name in names if name not in cases]
    if missing:
        sys.exit(f"gate: {', '.join(missing)} not in {path}")
    return cases


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--sim", required=True, help="simulator command and its options")
    parser.add_argument("--list", required=True, help="regression list")
    parser.add_argument("--cases", nargs="+", required=True)
    parser.add_argument("--bench", required=True, help="testbench file list without the design")
    parser.add_argument("--netlist", required=True)
    parser.add_argument("--cells", nargs="+", required=True, help="cell model files")
    parser.add_argument("--plusargs", nargs="*", default=[])
    parser.add_argument("--out", required=True)
    args = parser.parse_args()

    for path in [args.list, args.bench, args.netlist] + args.cells:
        if not os.path.isfile(path):
            print(f"gate: input {path} not found", file=sys.stderr)
            return 2
    cases = read_cases(args.list, args.cases)
    os.makedirs(args.out, exist_ok=True)

    # Build the command of each case: cell models as libraries, so that unused cells are no tops
    rows = []
    for name in args.cases:
        case = cases[name]
        command = shlex.split(args.sim) + ["-F", args.bench, "--top", case["top"]]
        for cell in args.cells:
            command += ["-v", cell]
        command += [args.netlist, f"+seed={case['seed']}"] + case["plusargs"] + args.plusargs
        log_path = os.path.join(args.out, f"{name}.s{case['seed']}.log")
        print(f"gate: {name} seed {case['seed']}: " + " ".join(command), flush=True)

        # Run, echoing progress lines
        passed = failed = None
        began = time.time()
        with open(log_path, "w") as log:
            proc = subprocess.Popen(command, stdout=subprocess.PIPE, stderr=subprocess.STDOUT, text=True)
            for line in proc.stdout:
                log.write(line)
                match = RESULT_RE.match(line)
                if match:
                    passed, failed = int(match.group(1)), int(match.group(2))
                if match or PROGRESS_RE.match(line):
                    print(f"  {line.rstrip()}", flush=True)
            code = proc.wait()
        seconds = time.time() - began

        # A missing result line is a failure
        ok = code == 0 and passed is not None and passed > 0 and failed == 0
        if passed is None:
            note = "no result line"
        else:
            note = f"{passed} passed, {failed} failed"
        rows.append((name, case["seed"], seconds, "PASS" if ok else "FAIL", f"{note}, exit {code}"))
        print(f"gate: {name} {'PASS' if ok else 'FAIL'} in {seconds:.0f} s ({note}); log {log_path}",
              flush=True)

    # Print the summary
    print()
    print(f"Netlist {args.netlist}")
    print(f"  {'case':<24} {'seed':>4} {'time':>8}  result")
    for name, seed, seconds, result, note in rows:
        print(f"  {name:<24} {seed:>4} {seconds:7.0f}s  {result} ({note})")
    failures = [row for row in rows if row[3] != "PASS"]
    print(f"{len(rows) - len(failures)} passed, {len(failures)} failed")
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
