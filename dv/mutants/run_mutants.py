#!/usr/bin/env python3
"""Run the mutant table"""

import argparse
import concurrent.futures
import glob
import os
import re
import shutil
import subprocess
import sys

# Read the regression list as make test does
sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), os.pardir))
from run_tests import read_list  # noqa: E402

KILL_EXIT = 1
BUILD_ERROR_RE = re.compile(r"^\S+\.s?v:\d+: error:", re.M)
FORMAL_PREFIX = "formal:"
EQUIV_PREFIX = "equivalent"
EQUIV_FILE_RE = re.compile(r"\(([^()\s]+\.eqy)\)")


def run_equiv(work, source, row, timeout):
    # Prove the mutated copy equal to the unmutated tree with the row's eqy job
    # The job reads gold/ and gate/ beside it, so both trees are placed in the job's own folder.
    match = EQUIV_FILE_RE.search(row[8])
    if not match:
        return "NORUN", "an equivalent row must name its eqy job in parentheses"
    job = os.path.join(source, match.group(1))
    if not os.path.exists(job):
        return "NORUN", f"no eqy job {match.group(1)}"
    folder = os.path.join(work, "equiv")
    os.makedirs(folder)
    os.symlink(os.path.abspath(source), os.path.join(folder, "gold"))
    os.symlink(os.path.abspath(work), os.path.join(folder, "gate"))
    shutil.copy(job, os.path.join(folder, "job.eqy"))
    try:
        proc = subprocess.run(["eqy", "-f", "-j", "2", "job.eqy"], cwd=folder, stdout=subprocess.PIPE,
                              stderr=subprocess.STDOUT, text=True, timeout=timeout)
    except subprocess.TimeoutExpired:
        return "TIMEOUT", f"the eqy job ran past {timeout} s"
    if proc.returncode == 0 and "Successfully proved designs equivalent" in proc.stdout:
        return "EQUIV", f"proved equivalent by {match.group(1)}"
    last = proc.stdout.strip().splitlines()[-1:] or ["no output"]
    return "NORUN", f"the eqy job did not prove it (exit {proc.returncode}: {last[0][:120]})"


def run_formal(work, test, timeout):
    # Run one SymbiYosys task of dv/formal in the copy and read its status
    # A FAIL counts only with a counterexample trace. An error or a time-out decides nothing.
    _, sby_path, task = test.split(":", 2)
    folder = os.path.join(work, "dv", "formal", os.path.dirname(sby_path))
    out = os.path.abspath(os.path.join(work, "build", "formal", os.path.basename(sby_path)[:-4] + "_" + task))
    os.makedirs(os.path.dirname(out), exist_ok=True)
    cmd = ["sby", "-f", os.path.basename(sby_path), "-d", out, task]
    try:
        proc = subprocess.run(cmd, cwd=folder, stdout=subprocess.PIPE, stderr=subprocess.STDOUT, text=True,
                              timeout=timeout)
        output = proc.stdout
    except subprocess.TimeoutExpired:
        return "TIMEOUT", f"{test} ran past {timeout} s"
    status = ""
    if os.path.exists(os.path.join(out, "status")):
        with open(os.path.join(out, "status")) as handle:
            status = (handle.read().split() or [""])[0]
    traces = glob.glob(os.path.join(out, "engine_*", "trace*.vcd"))
    if status == "PASS":
        return "PASS", "proof holds"
    if status == "FAIL" and traces:
        return "FAIL", f"counterexample {os.path.relpath(traces[0], work)}"
    if status == "FAIL":
        return "NORUN", f"{test} failed without a counterexample"
    last = output.strip().splitlines()[-1:] or ["no output"]
    return "NORUN", f"{test} ended {status or 'without a status'} ({last[0][:120]})"


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--table", default="dv/mutants/mutants.tsv")
    parser.add_argument("--enabled", default="dv/mutants/enabled.txt")
    parser.add_argument("--build", default="build/mutants")
    parser.add_argument("--timeout", type=int, default=900)
    parser.add_argument("--formal-timeout", type=int, default=1800)
    parser.add_argument("--jobs", type=int, default=0, help="parallel mutants, 0 for one per core")
    parser.add_argument("--only", default="", help="regular expression on the mutant id")
    parser.add_argument("--formal-summary", default="", help="summary of a make formal run on this tree")
    parser.add_argument("--test-results", default="", help="results of a make test run on this tree")
    args = parser.parse_args()
    if args.jobs <= 0:
        args.jobs = len(os.sched_getaffinity(0))

    with open(args.enabled) as handle:
        enabled = {line.split("#", 1)[0].strip() for line in handle} - {""}
    with open(args.table) as handle:
        rows = [line.rstrip("\n").split("\t") for line in handle
                if line.strip() and not line.startswith("#")][1:]

    def copy_tree(work):
        shutil.rmtree(work, ignore_errors=True)
        os.makedirs(work)
        for item in ("rtl", "dv", "tools", "Makefile"):
            if os.path.isdir(item):
                shutil.copytree(item, os.path.join(work, item), ignore=shutil.ignore_patterns("__pycache__"))
            else:
                shutil.copy(item, os.path.join(work, item))

    def run_test(work, test):
        # Run the test's seeds one at a time and stop at the first failure, which already decides the row
        with open(os.path.join(work, "dv", "tests", "cases", "regress.txt")) as handle:
            entries = [line.split("#", 1)[0].split() for line in handle]
        lines = [" ".join(words[:4] + [seed] + words[5:]) + "\n" for words in entries
                 if len(words) >= 5 and words[0] == test for seed in words[4].split(",")]
        seed_list = os.path.join(work, "build", "seed_list.txt")
        os.makedirs(os.path.dirname(seed_list), exist_ok=True)
        output = ""
        returncode = 1
        for line in lines or ["\n"]:
            with open(seed_list, "w") as handle:
                handle.write(line)
            cmd = ["python3", "dv/run_tests.py", "--list", os.path.abspath(seed_list), "--known", "/dev/null",
                   "--build", "build/test", "--jobs", "1", "--sims", "sim", "--only", f"^{test}$",
                   "--timeout", str(args.timeout)]
            step = subprocess.run(cmd, cwd=work, stdout=subprocess.PIPE, stderr=subprocess.STDOUT, text=True)
            output += step.stdout
            returncode = step.returncode
            if returncode != 0:
                break
        proc = subprocess.CompletedProcess(cmd, returncode, output)
        logs = ""
        for log in glob.glob(os.path.join(work, "build", "test", "*.log")):
            with open(log, errors="replace") as handle:
                logs += handle.read()
        return proc, logs

    # Take the unmutated proofs from make formal when its summary is newer than every source it reads
    formal_passed = set()
    if args.formal_summary and os.path.exists(args.formal_summary):
        stamp = os.path.getmtime(args.formal_summary)
        sources = [os.path.join(top, name) for folder in ("rtl", os.path.join("dv", "formal"))
                   for top, _, names in os.walk(folder) for name in names]
        if all(os.path.getmtime(path) < stamp for path in sources):
            with open(args.formal_summary) as handle:
                formal_passed = {line.split()[0] for line in handle if len(line.split()) > 1
                                 and line.split()[1] == "PASS"}

    # Take the unmutated tests from make test when every seed passed in the simulator and the run started
    # after the last change to any source it reads
    test_passed = set()
    if args.test_results and os.path.exists(args.test_results):
        with open(args.test_results) as handle:
            lines = handle.read().splitlines()
        started = float(lines[0].split()[-1]) if lines and lines[0].startswith("# started") else 0.0
        sources = [os.path.join(top, name) for folder in ("rtl", "dv", "tools")
                   for top, dirs, names in os.walk(folder) for name in names if "__pycache__" not in top]
        if started and all(os.path.getmtime(path) < started for path in sources + ["Makefile"]):
            outcome = {}
            for line in lines[1:]:
                name, seed, sim, verdict = line.split()
                if sim == "sim":
                    outcome[(name, int(seed))] = verdict
            seeds = {}
            for case in read_list(os.path.join("dv", "tests", "cases", "regress.txt")):
                seeds.setdefault(case["name"], []).append(case["seed"])
            test_passed = {name for name, numbers in seeds.items()
                           if all(outcome.get((name, seed)) == "PASS" for seed in numbers)}

    def formal_job_name(test):
        _, sby_path, task = test.split(":", 2)
        return os.path.basename(sby_path)[:-4] + "_" + task

    # Run each named test once on the unmutated tree. A test that already fails there cannot kill.
    def run_base(test):
        if test.startswith(FORMAL_PREFIX) and formal_job_name(test) in formal_passed:
            return test, True, "taken from the make formal run"
        if test in test_passed:
            return test, True, "taken from the make test run"
        work = os.path.join(args.build, "base_" + re.sub(r"[^\w.-]", "_", test))
        copy_tree(work)
        if test.startswith(FORMAL_PREFIX):
            verdict, _ = run_formal(work, test, args.formal_timeout)
            ok = verdict == "PASS"
            why = "" if ok else "proof did not pass"
        else:
            proc, _ = run_test(work, test)
            ok = proc.returncode == 0
            why = "; ".join(line for line in proc.stdout.splitlines() if line.startswith(("FAIL", "SIM_RUN")))
        shutil.rmtree(work, ignore_errors=True)
        return test, ok, why

    def run_one(row):
        mid, unit, path, line_no, kind, old, new, test, status = row
        with open(path) as handle:
            lines = handle.readlines()
        index = int(line_no) - 1
        if index >= len(lines) or lines[index].strip() != old:
            return row, "GONE", "the line no longer reads as in the table"
        if not base_ok.get(test, True):
            return row, "BASEFAIL", f"{test} fails without the mutant, so it cannot kill it"
        lines[index] = lines[index].replace(old, new, 1)
        work = os.path.join(args.build, mid)
        copy_tree(work)
        target = os.path.join(work, path)
        with open(target, "w") as handle:
            handle.writelines(lines)
        if status.startswith(EQUIV_PREFIX):
            verdict, why = run_equiv(work, os.getcwd(), row, args.formal_timeout)
            shutil.rmtree(work, ignore_errors=True)
            return row, verdict, why
        if test.startswith(FORMAL_PREFIX):
            result, why = run_formal(work, test, args.formal_timeout)
            shutil.rmtree(work, ignore_errors=True)
            if result == "FAIL":
                return row, "KILLED", f"by {test}, {why}"
            if result == "PASS":
                return row, "SURVIVED", f"{test} still proves"
            return row, result, why + ", which is not a kill"
        proc, logs = run_test(work, test)
        if "time-out" in proc.stdout:
            verdict, why = "TIMEOUT", "wall-clock time-out, which is not a kill"
        elif "cannot run" in proc.stdout:
            verdict, why = "NORUN", "the test could not run, which is not a kill"
        elif BUILD_ERROR_RE.search(logs):
            verdict, why = "NOBUILD", "the mutant does not build"
        elif proc.returncode == KILL_EXIT:
            verdict, why = "KILLED", f"by {test}"
        else:
            verdict, why = "SURVIVED", f"{test} still passes"
        shutil.rmtree(work, ignore_errors=True)
        return row, verdict, why

    todo = []
    skipped = []
    waived = 0
    waived_rows = [row for row in rows if row[8].startswith("waived")]
    if len(waived_rows) > 2:
        print(f"{len(waived_rows)} rows are waived; at most two may be")
        print("0 passed, 1 failed")
        return 1
    only = re.compile(args.only) if args.only else None
    for row in rows:
        if row[1] not in enabled or (only and not only.search(row[0])):
            continue
        if row[8].startswith("waived"):
            waived += 1
            print(f"WAIVED   {row[0]} {row[1]} {row[2]}:{row[3]}  {row[8]}", flush=True)
            continue
        # Leave the known survivors of a proof to be rerun by hand: the slowest proofs are theirs, and a
        # survivor adds no kill, so only its listing is reported
        if not only and row[7].startswith(FORMAL_PREFIX) and row[8].startswith("known"):
            skipped.append(row)
            print(f"NOT RUN  {row[0]} {row[1]} {row[2]}:{row[3]}  known survivor of {row[7]}, rerun by hand "
                  f"with MUTANTS_ONLY ({row[8]})", flush=True)
            continue
        # Leave a row whose job is not in make formal to be run by hand, and list it
        if not only and row[8].startswith("by hand"):
            skipped.append(row)
            print(f"NOT RUN  {row[0]} {row[1]} {row[2]}:{row[3]}  {row[8]}", flush=True)
            continue
        todo.append(row)

    counts = {"KILLED": 0, "EQUIV": 0, "SURVIVED": 0, "TIMEOUT": 0, "NOBUILD": 0, "GONE": 0, "NORUN": 0,
              "BASEFAIL": 0}
    known = 0
    print(f"mutants: {len(todo)} rows to run with {args.jobs} jobs", flush=True)
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        base_ok = {}
        tests = {row[7] for row in todo if not row[8].startswith(EQUIV_PREFIX)}
        for test, passed, why in pool.map(run_base, sorted(tests)):
            base_ok[test] = passed
            print(f"{'BASE' if passed else 'BASEFAIL'} {test} {'passes' if passed else 'fails'} without a mutant"
                  + (f" ({why})" if why else ""), flush=True)
        for row, verdict, why in pool.map(run_one, todo):
            if verdict in ("SURVIVED", "TIMEOUT") and row[8].startswith("known"):
                known += 1
                print(f"KNOWN    {row[0]} {row[1]} {row[2]}:{row[3]}  {row[5]}  ->  {row[6]}  ({why}; {row[8]})",
                      flush=True)
                continue
            counts[verdict] += 1
            print(f"{verdict:8s} {row[0]} {row[1]} {row[2]}:{row[3]}  {row[5]}  ->  {row[6]}  ({why})", flush=True)
    killed = counts["KILLED"]
    survived = counts["SURVIVED"] + counts["TIMEOUT"]
    errors = counts["NOBUILD"] + counts["GONE"] + counts["NORUN"] + counts["BASEFAIL"]
    print(f"known survivors, listed in the table and not counted: {known}, and {len(skipped)} more not run")

    print(f"mutants: {killed} killed, {counts['EQUIV']} proved equivalent, {survived} survived, {errors} not run, "
          f"{waived} waived")
    print(f"{killed + counts['EQUIV']} passed, {survived + errors} failed")
    return 0 if survived + errors == 0 else 1


if __name__ == "__main__":
    sys.exit(main())
