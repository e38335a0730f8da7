#!/usr/bin/env python3
"""Run the mutant table

Each mutant of an enabled unit is applied to a copy of the tree and its named test is run in the
simulator. A mutant is killed when the test fails on a check or on its cycle watchdog. A wall-clock
time-out or a build failure is not a kill and is reported as such. Each named test is first run on the
unmutated tree, and the rows of a test that fails there are reported as not run.
"""

import argparse
import concurrent.futures
import glob
import os
import re
import shutil
import subprocess
import sys

KILL_EXIT = 1
BUILD_ERROR_RE = re.compile(r"^\S+\.s?v:\d+: error:", re.M)


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--table", default="dv/mutants/mutants.tsv")
    parser.add_argument("--enabled", default="dv/mutants/enabled.txt")
    parser.add_argument("--build", default="build/mutants")
    parser.add_argument("--timeout", type=int, default=300)
    parser.add_argument("--jobs", type=int, default=4)
    args = parser.parse_args()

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
        cmd = ["python3", "dv/run_tests.py", "--list", "dv/tests/cases/regress.txt", "--known", "/dev/null",
               "--build", "build/test", "--jobs", "2", "--sims", "sim", "--only", f"^{test}$",
               "--timeout", str(args.timeout)]
        proc = subprocess.run(cmd, cwd=work, stdout=subprocess.PIPE, stderr=subprocess.STDOUT, text=True)
        logs = ""
        for log in glob.glob(os.path.join(work, "build", "test", "*.log")):
            with open(log, errors="replace") as handle:
                logs += handle.read()
        return proc, logs

    # Run each named test once on the unmutated tree. A test that already fails there cannot kill.
    def run_base(test):
        work = os.path.join(args.build, f"base_{test}")
        copy_tree(work)
        proc, _ = run_test(work, test)
        shutil.rmtree(work, ignore_errors=True)
        return test, proc.returncode == 0

    def run_one(row):
        mid, unit, path, line_no, kind, old, new, test, status = row
        with open(path) as handle:
            lines = handle.readlines()
        index = int(line_no) - 1
        if index >= len(lines) or lines[index].strip() != old:
            return row, "GONE", "the line no longer reads as in the table"
        if not base_ok[test]:
            return row, "BASEFAIL", f"{test} fails without the mutant, so it cannot kill it"
        lines[index] = lines[index].replace(old, new, 1)
        work = os.path.join(args.build, mid)
        copy_tree(work)
        target = os.path.join(work, path)
        with open(target, "w") as handle:
            handle.writelines(lines)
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
    waived = 0
    waived_rows = [row for row in rows if row[8].startswith("waived")]
    if len(waived_rows) > 2:
        print(f"{len(waived_rows)} rows are waived; at most two may be")
        print("0 passed, 1 failed")
        return 1
    for row in rows:
        if row[1] not in enabled:
            continue
        if row[8].startswith("waived"):
            waived += 1
            print(f"WAIVED   {row[0]} {row[1]} {row[2]}:{row[3]}  {row[8]}", flush=True)
            continue
        todo.append(row)

    counts = {"KILLED": 0, "SURVIVED": 0, "TIMEOUT": 0, "NOBUILD": 0, "GONE": 0, "NORUN": 0, "BASEFAIL": 0}
    known = 0
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        base_ok = {}
        for test, passed in pool.map(run_base, sorted({row[7] for row in todo})):
            base_ok[test] = passed
            print(f"{'BASE' if passed else 'BASEFAIL'} {test} {'passes' if passed else 'fails'} without a mutant",
                  flush=True)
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
    print(f"known survivors, listed in the table and not counted: {known}")

    print(f"mutants: {killed} killed, {survived} survived, {errors} not run, {waived} waived")
    print(f"{killed} passed, {survived + errors} failed")
    return 0 if survived + errors == 0 else 1


if __name__ == "__main__":
    sys.exit(main())
